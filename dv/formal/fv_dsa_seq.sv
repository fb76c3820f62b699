module fv_dsa_seq
  import dpq_dsa_pkg::*;
#(
    localparam int unsigned STREAM_W = dpq_pkg::STREAM_W,
    localparam int unsigned NBYTES_W = dpq_pkg::STREAM_BYTES_W,
    localparam int unsigned UNITS    = 3
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      job_start,
    input dsa_job_t                  job_desc,
    input logic                      job_abort,
    input logic                      dma_rd_ready,
    input logic                      dma_wr_ready,
    input logic                      dma_wr_done,
    input logic                      dma_idle,
    input logic                      dma_err,
    input dsa_bus_e                  dma_err_code,
    input logic                      rd_valid,
    input logic     [  STREAM_W-1:0] rd_data,
    input logic     [  NBYTES_W-1:0] rd_nbytes,
    input logic                      rd_last,
    input logic                      wr_ready,
    input logic                      kec_ready,
    input logic                      kec_done,
    input logic                      kec_flag,
    input logic                      absorb_ready,
    input logic                      squeeze_valid,
    input logic     [  STREAM_W-1:0] squeeze_data,
    input logic     [  NBYTES_W-1:0] squeeze_nbytes,
    input logic                      squeeze_last,
    input logic     [     UNITS-1:0] unit_ready,
    input logic     [     UNITS-1:0] unit_done,
    input logic     [     UNITS-1:0] unit_flag,
    input logic                      smp_bytes_ready,
    input logic                      smp_stop,
    input logic                      cod_in_ready,
    input logic                      cod_out_valid,
    input logic     [  STREAM_W-1:0] cod_out_data,
    input logic     [  NBYTES_W-1:0] cod_out_nbytes,
    input logic                      cod_out_last,
    input logic                      scrub_busy,
    input logic                      drbg_valid,
    input logic     [DSA_DRBG_W-1:0] drbg_data
);

  localparam int unsigned POLY = 0;
  localparam int unsigned SAMPLER = 1;
  localparam int unsigned CODEC = 2;

  dpq_dsa_job_if job ();
  dpq_dsa_dma_if dma ();
  dpq_stream_if dma_rd ();
  dpq_stream_if dma_wr ();
  dpq_cmd_if kec_cmd ();
  dpq_stream_if kec_absorb ();
  dpq_stream_if kec_squeeze ();
  dpq_dsa_cmd_if poly_cmd ();
  dpq_dsa_cmd_if smp_cmd ();
  dpq_dsa_cmd_if cod_cmd ();
  dpq_stream_if smp_bytes ();
  dpq_stream_if cod_in ();
  dpq_stream_if cod_out ();

  logic kec_stop;
  logic scrub_req;
  logic drbg_ready;

  // every unit, the DMA and the register file are cut at the sequencer's ports
  assign job.start = job_start;
  assign job.job = job_desc;
  assign job.abort = job_abort;

  assign dma.rd_ready = dma_rd_ready;
  assign dma.wr_ready = dma_wr_ready;
  assign dma.wr_done = dma_wr_done;
  assign dma.idle = dma_idle;
  assign dma.err = dma_err;
  assign dma.err_code = dma_err_code;

  assign dma_rd.valid = rd_valid;
  assign dma_rd.data = rd_data;
  assign dma_rd.nbytes = rd_nbytes;
  assign dma_rd.last = rd_last;
  assign dma_wr.ready = wr_ready;

  assign kec_cmd.ready = kec_ready;
  assign kec_cmd.done = kec_done;
  assign kec_cmd.done_ctx = 1'b0;
  assign kec_cmd.done_flag = kec_flag;
  assign kec_absorb.ready = absorb_ready;
  assign kec_squeeze.valid = squeeze_valid;
  assign kec_squeeze.data = squeeze_data;
  assign kec_squeeze.nbytes = squeeze_nbytes;
  assign kec_squeeze.last = squeeze_last;

  assign poly_cmd.ready = unit_ready[POLY];
  assign poly_cmd.done = unit_done[POLY];
  assign poly_cmd.flag = unit_flag[POLY];
  assign smp_cmd.ready = unit_ready[SAMPLER];
  assign smp_cmd.done = unit_done[SAMPLER];
  assign smp_cmd.flag = unit_flag[SAMPLER];
  assign cod_cmd.ready = unit_ready[CODEC];
  assign cod_cmd.done = unit_done[CODEC];
  assign cod_cmd.flag = unit_flag[CODEC];

  assign smp_bytes.ready = smp_bytes_ready;
  assign cod_in.ready = cod_in_ready;
  assign cod_out.valid = cod_out_valid;
  assign cod_out.data = cod_out_data;
  assign cod_out.nbytes = cod_out_nbytes;
  assign cod_out.last = cod_out_last;

  dpq_dsa_seq dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .job        (job.seq),
      .dma        (dma.seq),
      .dma_rd     (dma_rd.snk),
      .dma_wr     (dma_wr.src),
      .kec_cmd    (kec_cmd.seq),
      .kec_absorb (kec_absorb.src),
      .kec_squeeze(kec_squeeze.snk),
      .kec_stop   (kec_stop),
      .poly_cmd   (poly_cmd.seq),
      .smp_cmd    (smp_cmd.seq),
      .smp_bytes  (smp_bytes.src),
      .smp_stop   (smp_stop),
      .cod_cmd    (cod_cmd.seq),
      .cod_in     (cod_in.src),
      .cod_out    (cod_out.snk),
      .scrub_req  (scrub_req),
      .scrub_busy (scrub_busy),
      .drbg_valid (drbg_valid),
      .drbg_data  (drbg_data),
      .drbg_ready (drbg_ready)
  );

  logic first = 1'b1;
  always_ff @(posedge clk) first <= 1'b0;

  // the register file starts a job only while the sequencer is idle and has finished its
  // reset scrub; every other input is free
  always_comb begin
    if (first) assume (!rst_n);
    assume (!job_start || (!job.busy && job.init_done));
  end

endmodule
