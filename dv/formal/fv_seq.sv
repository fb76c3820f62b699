module fv_seq
  import dpq_pkg::*;
#(
    parameter  int unsigned NUM_QUEUES = 4,
    localparam int unsigned CMD_UNITS  = 4
) (
    input logic                                        clk,
    input logic                                        rst_n,
    input logic                                        job_valid,
    input logic                                        job_ctx,
    input job_t                                        job_desc,
    input logic     [       NUM_CTX-1:0]               job_abort,
    input logic     [     CMD_UNITS-1:0]               cmd_ready,
    input logic     [     CMD_UNITS-1:0]               cmd_done,
    input logic     [     CMD_UNITS-1:0]               cmd_flag,
    input logic                                        absorb_ready,
    input logic                                        squeeze_valid,
    input logic     [      STREAM_W-1:0]               squeeze_data,
    input logic     [STREAM_BYTES_W-1:0]               squeeze_nbytes,
    input logic                                        squeeze_last,
    input logic                                        sample_ready,
    input logic                                        sample_stop,
    input logic                                        codec_in_ready,
    input logic                                        codec_out_valid,
    input logic     [      STREAM_W-1:0]               codec_out_data,
    input logic     [       NUM_CTX-1:0]               rd_cmd_ready,
    input logic     [       NUM_CTX-1:0]               wr_cmd_ready,
    input logic     [       NUM_CTX-1:0]               rd_valid,
    input logic     [       NUM_CTX-1:0][STREAM_W-1:0] rd_data,
    input logic     [       NUM_CTX-1:0]               rd_err,
    input logic     [       NUM_CTX-1:0]               wr_ready,
    input logic     [       NUM_CTX-1:0]               rd_idle,
    input logic     [       NUM_CTX-1:0]               wr_idle,
    input logic     [       NUM_CTX-1:0]               wr_err,
    input logic                                        key_req_ready,
    input logic                                        key_rsp_valid,
    input key_rsp_e                                    key_rsp_status,
    input logic     [         GEN_W-1:0]               key_rsp_gen,
    input logic     [         KEY_W-1:0]               key_rsp_data,
    input logic     [       NUM_CTX-1:0]               scrub_busy,
    input logic                                        drbg_valid,
    input logic     [        DRBG_W-1:0]               drbg_data
);

  dpq_job_if job ();
  dpq_cmd_if unit_cmd[CMD_UNITS] ();
  dpq_stream_if absorb ();
  dpq_stream_if squeeze ();
  dpq_stream_if sample ();
  dpq_stream_if codec_in ();
  dpq_stream_if codec_out ();
  dpq_dmacmd_if rd_cmd[NUM_CTX] ();
  dpq_dmacmd_if wr_cmd[NUM_CTX] ();
  dpq_stream_if rd_stream[NUM_CTX] ();
  dpq_stream_if wr_stream[NUM_CTX] ();
  dpq_key_if key ();

  logic kec_stop;
  logic [NUM_CTX-1:0] dma_abort;
  logic [NUM_CTX-1:0] scrub_req;
  logic drbg_ready;

  assign job.valid = job_valid;
  assign job.ctx   = job_ctx;
  assign job.job   = job_desc;
  assign job.abort = job_abort;

  // the datapath units are cut: each answers in order for the commands it has taken
  for (genvar unit = 0; unit < CMD_UNITS; unit++) begin : g_unit
    logic [2:0] head;
    assign head = dut.u_seq_iso_chk.model_head[unit];
    assign unit_cmd[unit].ready = cmd_ready[unit];
    assign unit_cmd[unit].done = cmd_done[unit];
    assign unit_cmd[unit].done_ctx = dut.u_seq_iso_chk.model_ctx[unit][head];
    assign unit_cmd[unit].done_flag = cmd_flag[unit];
  end

  assign absorb.ready = absorb_ready;
  assign squeeze.valid = squeeze_valid;
  assign squeeze.data = squeeze_data;
  assign squeeze.nbytes = squeeze_nbytes;
  assign squeeze.last = squeeze_last;
  assign sample.ready = sample_ready;
  assign codec_in.ready = codec_in_ready;
  assign codec_out.valid = codec_out_valid;
  assign codec_out.data = codec_out_data;
  assign codec_out.nbytes = STREAM_BYTES_W'(8);
  assign codec_out.last = 1'b0;

  for (genvar c = 0; c < NUM_CTX; c++) begin : g_ctx
    assign rd_cmd[c].ready = rd_cmd_ready[c];
    assign wr_cmd[c].ready = wr_cmd_ready[c];
    assign rd_stream[c].valid = rd_valid[c];
    assign rd_stream[c].data = rd_data[c];
    assign rd_stream[c].nbytes = STREAM_BYTES_W'(8);
    assign rd_stream[c].last = 1'b0;
    assign wr_stream[c].ready = wr_ready[c];
  end

  assign key.req_ready = key_req_ready;
  assign key.rsp_valid = key_rsp_valid;
  assign key.rsp_status = key_rsp_status;
  assign key.rsp_gen = key_rsp_gen;
  assign key.rsp_data = key_rsp_data;

  dpq_seq #(
      .NUM_QUEUES(NUM_QUEUES)
  ) dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .job        (job.seq),
      .kec_cmd    (unit_cmd[0].seq),
      .smp_cmd    (unit_cmd[1].seq),
      .poly_cmd   (unit_cmd[2].seq),
      .cod_cmd    (unit_cmd[3].seq),
      .kec_absorb (absorb.src),
      .kec_squeeze(squeeze.snk),
      .kec_stop   (kec_stop),
      .smp_bytes  (sample.src),
      .smp_stop   (sample_stop),
      .cod_in     (codec_in.src),
      .cod_out    (codec_out.snk),
      .rd0_cmd    (rd_cmd[0].req),
      .rd1_cmd    (rd_cmd[1].req),
      .wr0_cmd    (wr_cmd[0].req),
      .wr1_cmd    (wr_cmd[1].req),
      .rd0_data   (rd_stream[0].snk),
      .rd1_data   (rd_stream[1].snk),
      .rd_err     (rd_err),
      .wr0_data   (wr_stream[0].src),
      .wr1_data   (wr_stream[1].src),
      .dma_abort  (dma_abort),
      .rd_idle    (rd_idle),
      .wr_idle    (wr_idle),
      .wr_err     (wr_err),
      .key        (key.client),
      .scrub_req  (scrub_req),
      .scrub_busy (scrub_busy),
      .drbg_valid (drbg_valid),
      .drbg_data  (drbg_data),
      .drbg_ready (drbg_ready)
  );

  logic first = 1'b1;
  always_ff @(posedge clk) first <= 1'b0;

  // one key request at a time, answered once
  logic key_open;
  always_ff @(posedge clk) begin
    if (!rst_n) key_open <= 1'b0;
    else if (key.req_valid && key.req_ready) key_open <= 1'b1;
    else if (key_rsp_valid) key_open <= 1'b0;
  end

  logic [STREAM_W-1:0] secret;
  logic secret_ctx;
  logic [NUM_CTX-1:0] owns_secret;
  assign secret = dut.u_seq_iso_chk.secret;
  assign secret_ctx = dut.u_seq_iso_chk.secret_ctx;
  assign owns_secret = dut.u_seq_iso_chk.owns_secret;

  always_comb begin
    if (first) assume (!rst_n);

    // jobs as the scheduler dispatches them
    assume (!job_valid || job.ctx_free[job_ctx]);
    assume (int'(job_desc.queue) < NUM_QUEUES);
    assume (job_desc.opcode inside {OP_KEYGEN, OP_ENCAPS, OP_DECAPS});
    assume (job_desc.pset != PSET_BAD);
    assume (!job_desc.key_slot || job_desc.opcode != OP_ENCAPS);

    // unit handshakes only while the unit holds a command
    for (int unit = 0; unit < CMD_UNITS; unit++) begin
      assume (!cmd_done[unit] || dut.u_seq_iso_chk.model_count[unit] != '0);
    end
    assume (!absorb_ready || dut.u_seq_iso_chk.model_count[0] != '0);
    assume (!squeeze_valid || dut.u_seq_iso_chk.model_count[0] != '0);
    assume (!sample_ready || dut.u_seq_iso_chk.model_count[1] != '0);
    assume (!codec_in_ready || dut.u_seq_iso_chk.model_count[3] != '0);
    assume (!codec_out_valid || dut.u_seq_iso_chk.model_count[3] != '0);
    assume (!key_rsp_valid || key_open);

    // the secret enters with the key store's answer to the secret job, its own reads and the
    // units' output for its commands, and never looks like a seed suffix beat
    assume (secret[STREAM_W-1:16] != '0);
    for (int word = 0; word < KEY_W / STREAM_W; word++) begin
      assume ((key_rsp_valid && owns_secret[dut.u_seq_iso_chk.requester])
              || key_rsp_data[word*STREAM_W+:STREAM_W] != secret);
    end
    for (int c = 0; c < NUM_CTX; c++) begin
      assume (owns_secret[c] || rd_data[c] != secret);
    end
    assume (dut.u_seq_iso_chk.unit_has_secret(0) || squeeze_data != secret);
    assume (dut.u_seq_iso_chk.unit_has_secret(3) || codec_out_data != secret);
    assume (drbg_data != secret);
  end

  // what the bounded depth reaches
  always_comb begin
    if (rst_n && !first) begin
      cover (dut.g_ctx[0].u_seed.key_write && owns_secret[0]);
      cover (absorb.valid && absorb.ready && absorb.data == secret);
      cover (wr_stream[0].valid && wr_stream[0].ready && owns_secret[0]
             && wr_stream[0].data == secret);
      cover (dut.u_seq_iso_chk.running == '1 && key.req_valid);
    end
  end

endmodule
