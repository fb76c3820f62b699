localparam int unsigned INIT_CYCLES = 60;
localparam int unsigned MAX_RING = 1 << (RING_LOG2_MAX + 1);

logic clk = 1'b0;
logic rst_n = 1'b0;
always #1 clk = !clk;

int cycle = 0;
always @(posedge clk) begin
  cycle <= cycle + 1;
  if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: no end after %0d cycles", cycle);
end

dpq_qcfg_if #(.NUM_QUEUES(NUM_QUEUES)) qcfg ();
dpq_dmacmd_if fetch_cmd ();
dpq_stream_if fetch_data ();
dpq_key_if key ();
dpq_job_if job ();
dpq_cpl_if #(.NUM_QUEUES(NUM_QUEUES)) cpl ();
logic fetch_err;

dpq_sched #(
    .NUM_QUEUES(NUM_QUEUES),
    .NUM_KEY_SLOTS(NUM_KEY_SLOTS)
) dut (
    .clk(clk),
    .rst_n(rst_n),
    .qcfg(qcfg.sched),
    .fetch_cmd(fetch_cmd.req),
    .fetch_data(fetch_data.snk),
    .fetch_err(fetch_err),
    .key(key.client),
    .job(job.sched),
    .cpl(cpl.sched)
);

int errors = 0;
int checks = 0;

function automatic logic [IDX_W-1:0] index_mask(input int log2);
  return IDX_W'((1 << (log2 + 1)) - 1);
endfunction

// queue configuration, as the register file would drive it
logic [NUM_QUEUES-1:0][ADDR_W-1:0] desc_base;
logic [NUM_QUEUES-1:0][RING_LOG2_W-1:0] ring_log2;
logic [NUM_QUEUES-1:0] enable;
logic [NUM_QUEUES-1:0] force_disable;
logic [NUM_QUEUES-1:0][WEIGHT_W-1:0] weight;
logic [NUM_QUEUES-1:0][IDX_W-1:0] doorbell;
logic [QUANTUM_W-1:0] quantum;
logic [NUM_QUEUES-1:0] restart;
logic [IDX_W-1:0] restart_index;

assign qcfg.desc_base = desc_base;
assign qcfg.cpl_base = '0;
assign qcfg.ring_log2 = ring_log2;
assign qcfg.enable = enable;
assign qcfg.force_disable = force_disable;
assign qcfg.weight = weight;
assign qcfg.doorbell = doorbell;
assign qcfg.quantum = quantum;
assign qcfg.restart = restart;
assign qcfg.restart_index = restart_index;
