module fv_regs
  import dpq_pkg::*;
#(
    parameter int unsigned NUM_QUEUES    = 4,
    parameter int unsigned NUM_KEY_SLOTS = 16
) (
    input logic                              clk,
    input logic                              rst_n,
    input logic [AXIL_ADDR_W-1:0]            awaddr,
    input logic [            2:0]            awprot,
    input logic                              awvalid,
    input logic [AXIL_DATA_W-1:0]            wdata,
    input logic [            3:0]            wstrb,
    input logic                              wvalid,
    input logic                              bready,
    input logic [AXIL_ADDR_W-1:0]            araddr,
    input logic [            2:0]            arprot,
    input logic                              arvalid,
    input logic                              rready,
    input logic [ NUM_QUEUES-1:0][IDX_W-1:0] head,
    input logic [ NUM_QUEUES-1:0]            busy,
    input logic [ NUM_QUEUES-1:0]            halted,
    input logic [ NUM_QUEUES-1:0][      3:0] halt_code,
    input logic [ NUM_QUEUES-1:0][IDX_W-1:0] halt_index,
    input logic [ NUM_QUEUES-1:0][IDX_W-1:0] cpl_index,
    input logic [ NUM_QUEUES-1:0]            done_pulse,
    input logic [ NUM_QUEUES-1:0]            error_pulse,
    input logic                              sched_init_done,
    input logic                              bind_ready,
    input logic [    QUEUE_W-1:0]            info_owner,
    input logic                              info_bound,
    input logic                              info_full,
    input logic [      GEN_W-1:0]            info_gen,
    input logic                              store_init_done
);

  dpq_qcfg_if #(.NUM_QUEUES(NUM_QUEUES)) qcfg ();
  dpq_bind_if binding ();

  logic awready;
  logic wready;
  logic [1:0] bresp;
  logic bvalid;
  logic arready;
  logic [AXIL_DATA_W-1:0] rdata;
  logic [1:0] rresp;
  logic rvalid;
  logic [NUM_QUEUES-1:0] irq;

  assign qcfg.head = head;
  assign qcfg.busy = busy;
  assign qcfg.halted = halted;
  assign qcfg.halt_code = halt_code;
  assign qcfg.halt_index = halt_index;
  assign qcfg.cpl_index = cpl_index;
  assign qcfg.done_pulse = done_pulse;
  assign qcfg.error_pulse = error_pulse;
  assign qcfg.init_done = sched_init_done;
  assign binding.ready = bind_ready;
  assign binding.info_owner = info_owner;
  assign binding.info_bound = info_bound;
  assign binding.info_full = info_full;
  assign binding.info_gen = info_gen;
  assign binding.init_done = store_init_done;

  dpq_regs #(
      .NUM_QUEUES   (NUM_QUEUES),
      .NUM_KEY_SLOTS(NUM_KEY_SLOTS)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axil_awaddr (awaddr),
      .s_axil_awprot (awprot),
      .s_axil_awvalid(awvalid),
      .s_axil_awready(awready),
      .s_axil_wdata  (wdata),
      .s_axil_wstrb  (wstrb),
      .s_axil_wvalid (wvalid),
      .s_axil_wready (wready),
      .s_axil_bresp  (bresp),
      .s_axil_bvalid (bvalid),
      .s_axil_bready (bready),
      .s_axil_araddr (araddr),
      .s_axil_arprot (arprot),
      .s_axil_arvalid(arvalid),
      .s_axil_arready(arready),
      .s_axil_rdata  (rdata),
      .s_axil_rresp  (rresp),
      .s_axil_rvalid (rvalid),
      .s_axil_rready (rready),
      .qcfg          (qcfg.regs),
      .binding       (binding.regs),
      .irq           (irq)
  );

  logic first = 1'b1;
  always_ff @(posedge clk) first <= 1'b0;

  // every input is free after the first cycle, which is in reset
  always_comb begin
    if (first) assume (!rst_n);
  end

endmodule
