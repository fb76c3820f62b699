module dpq_dsa_seq
  import dpq_dsa_pkg::*;
  import dpq_dsa_ucode_pkg::*;
(
    input logic clk,
    input logic rst_n,

    dpq_dsa_job_if.seq job,
    dpq_dsa_dma_if.seq dma,
    dpq_stream_if.snk  dma_rd,
    dpq_stream_if.src  dma_wr,

           dpq_cmd_if.seq     kec_cmd,
           dpq_stream_if.src  kec_absorb,
           dpq_stream_if.snk  kec_squeeze,
    output logic              kec_stop,
           dpq_dsa_cmd_if.seq poly_cmd,
           dpq_dsa_cmd_if.seq smp_cmd,
           dpq_stream_if.src  smp_bytes,
    input  logic              smp_stop,
           dpq_dsa_cmd_if.seq cod_cmd,
           dpq_stream_if.src  cod_in,
           dpq_stream_if.snk  cod_out,

    output logic scrub_req,
    input  logic scrub_busy,

    input  logic                  drbg_valid,
    input  logic [DSA_DRBG_W-1:0] drbg_data,
    output logic                  drbg_ready
);

  localparam int unsigned LAG_W = 3;

  // control
  logic                                           seed_clear;
  logic                                           aborting;
  logic                                           flush;
  logic                                           check_fail;
  logic        [        QUEUES-1:0]               push;
  usage_t      [        QUEUES-1:0]               push_usage;
  dsa_cmd_t                                       push_command;
  kec_job_t                                       push_job;
  read_route_t                                    push_route;
  logic        [        QUEUES-1:0]               space;
  logic        [        QUEUES-1:0]               empty;
  resources_t  [        QUEUES-1:0]               reads;
  resources_t  [        QUEUES-1:0]               writes;
  logic                                           route_idle;
  logic                                           codec_space;
  logic                                           codec_to_absorb;
  logic                                           sigma_start;
  logic        [  SEED_COUNT_W-1:0]               sigma_words;

  // queue outputs
  logic        [         CMD_W-1:0]               poly_payload;
  logic        [         CMD_W-1:0]               codec_payload;
  logic        [         CMD_W-1:0]               sampler_payload;
  logic        [         JOB_W-1:0]               keccak_payload;
  logic        [       ROUTE_W-1:0]               read_payload;
  logic                                           drbg_payload;
  kec_job_t                                       sponge;
  logic                                           read_valid;
  logic                                           read_take;
  logic                                           read_done;
  logic                                           drbg_job;
  logic                                           drbg_take;
  logic                                           drbg_done;
  logic                                           kec_take;
  logic                                           smp_take;

  // sampler pairing
  logic        [         LAG_W-1:0]               lag_q;
  logic        [               1:0]               age_q;
  logic                                           sampler_matched;
  logic                                           sampler_armed;

  // seed registers
  logic                                           seed_start;
  seed_word_t                                     seed_word;
  logic        [  SEED_COUNT_W-1:0]               seed_words;
  logic                                           seed_suffix;
  logic        [              15:0]               seed_suffix_data;
  logic                                           seed_last;
  logic                                           seed_valid;
  logic                                           seed_ready;
  logic        [      STREAM_W-1:0]               seed_data;
  logic        [STREAM_BYTES_W-1:0]               seed_nbytes;
  logic                                           seed_final;
  logic                                           seed_end;
  logic        [               2:0]               write_valid;
  seed_word_t  [               2:0]               write_word;
  logic        [               2:0][STREAM_W-1:0] write_data;

  dpq_dsa_seq_ctl u_ctl (
      .clk(clk),
      .rst_n(rst_n),
      .start(job.start),
      .job(job.job),
      .abort_request(job.abort),
      .init_done(job.init_done),
      .busy(job.busy),
      .done(job.done),
      .status(job.status),
      .detail(job.detail),
      .iterations(job.iterations),
      .stream_id(dma.stream_id),
      .scrub_busy(scrub_busy),
      .scrub_req(scrub_req),
      .seed_clear(seed_clear),
      .dma_err(dma.err),
      .dma_err_code(dma.err_code),
      .dma_idle(dma.idle),
      .rd_valid(dma.rd_valid),
      .rd_ready(dma.rd_ready),
      .rd_addr(dma.rd_addr),
      .rd_len(dma.rd_len),
      .rd_prefix(dma.rd_prefix),
      .rd_prefix_data(dma.rd_prefix_data),
      .rd_last(dma.rd_last),
      .wr_valid(dma.wr_valid),
      .wr_ready(dma.wr_ready),
      .wr_addr(dma.wr_addr),
      .wr_len(dma.wr_len),
      .wr_done(dma.wr_done),
      .aborting(aborting),
      .flush(flush),
      .push(push),
      .push_usage(push_usage),
      .push_command(push_command),
      .push_job(push_job),
      .push_route(push_route),
      .space(space),
      .empty(empty),
      .reads(reads),
      .writes(writes),
      .route_idle(route_idle),
      .codec_space(codec_space),
      .codec_to_absorb(codec_to_absorb),
      .sigma_start(sigma_start),
      .sigma_words(sigma_words),
      .check_fail(check_fail)
  );

  assign dma.abort  = aborting;
  assign check_fail = (cod_cmd.done && cod_cmd.flag) || (smp_cmd.done && smp_cmd.flag);

  // polynomial unit
  dpq_dsa_seq_queue #(
      .DEPTH(POLY_DEPTH),
      .WIDTH(CMD_W)
  ) u_poly_queue (
      .clk(clk),
      .rst_n(rst_n),
      .flush(aborting),
      .drop_sent(1'b0),
      .push(push[QUEUE_POLY]),
      .push_payload(push_command),
      .push_usage(push_usage[QUEUE_POLY]),
      .space(space[QUEUE_POLY]),
      .empty(empty[QUEUE_POLY]),
      .reads(reads[QUEUE_POLY]),
      .writes(writes[QUEUE_POLY]),
      .enable(1'b1),
      .out_valid(poly_cmd.valid),
      .out_payload(poly_payload),
      .out_ready(poly_cmd.ready),
      .done(poly_cmd.done)
  );

  assign poly_cmd.cmd   = dsa_cmd_t'(poly_payload);
  assign poly_cmd.abort = aborting;

  // codec
  dpq_dsa_seq_queue #(
      .DEPTH(CODEC_DEPTH),
      .WIDTH(CMD_W)
  ) u_codec_queue (
      .clk(clk),
      .rst_n(rst_n),
      .flush(aborting),
      .drop_sent(1'b0),
      .push(push[QUEUE_CODEC]),
      .push_payload(push_command),
      .push_usage(push_usage[QUEUE_CODEC]),
      .space(space[QUEUE_CODEC]),
      .empty(empty[QUEUE_CODEC]),
      .reads(reads[QUEUE_CODEC]),
      .writes(writes[QUEUE_CODEC]),
      .enable(1'b1),
      .out_valid(cod_cmd.valid),
      .out_payload(codec_payload),
      .out_ready(cod_cmd.ready),
      .done(cod_cmd.done)
  );

  assign cod_cmd.cmd   = dsa_cmd_t'(codec_payload);
  assign cod_cmd.abort = aborting;

  // keccak unit
  dpq_dsa_seq_queue #(
      .DEPTH(KECCAK_DEPTH),
      .WIDTH(JOB_W)
  ) u_keccak_queue (
      .clk(clk),
      .rst_n(rst_n),
      .flush(aborting),
      .drop_sent(1'b0),
      .push(push[QUEUE_KECCAK]),
      .push_payload(push_job),
      .push_usage(push_usage[QUEUE_KECCAK]),
      .space(space[QUEUE_KECCAK]),
      .empty(empty[QUEUE_KECCAK]),
      .reads(reads[QUEUE_KECCAK]),
      .writes(writes[QUEUE_KECCAK]),
      .enable(1'b1),
      .out_valid(kec_cmd.valid),
      .out_payload(keccak_payload),
      .out_ready(kec_cmd.ready),
      .done(kec_cmd.done)
  );

  assign sponge   = kec_job_t'(keccak_payload);
  assign kec_take = kec_cmd.valid && kec_cmd.ready;

  always_comb begin
    kec_cmd.cmd = '0;
    kec_cmd.cmd.op = sponge.op;
    kec_cmd.cmd.len = sponge.len;
  end
  assign kec_cmd.abort = {1'b0, aborting};

  // sampler, one command for each sponge squeezed into it and never ahead of that sponge
  dpq_dsa_seq_queue #(
      .DEPTH(SAMPLER_DEPTH),
      .WIDTH(CMD_W)
  ) u_sampler_queue (
      .clk(clk),
      .rst_n(rst_n),
      .flush(aborting),
      .drop_sent(1'b0),
      .push(push[QUEUE_SAMPLER]),
      .push_payload(push_command),
      .push_usage(push_usage[QUEUE_SAMPLER]),
      .space(space[QUEUE_SAMPLER]),
      .empty(empty[QUEUE_SAMPLER]),
      .reads(reads[QUEUE_SAMPLER]),
      .writes(writes[QUEUE_SAMPLER]),
      .enable(lag_q != '0),
      .out_valid(smp_cmd.valid),
      .out_payload(sampler_payload),
      .out_ready(smp_cmd.ready),
      .done(smp_cmd.done)
  );

  assign smp_cmd.cmd = dsa_cmd_t'(sampler_payload);
  assign smp_cmd.abort = aborting;
  assign smp_take = smp_cmd.valid && smp_cmd.ready;

  // lag counts sponges into the sampler that it has not yet taken a command for, and age holds
  // off a stop for the two cycles the sampler may keep one from its previous command
  always_ff @(posedge clk) begin
    if (!rst_n || seed_clear) begin
      lag_q <= '0;
      age_q <= '0;
    end else begin
      lag_q <= lag_q + LAG_W'(kec_take && sponge.route.to_sampler) - LAG_W'(smp_take);
      if (smp_take) age_q <= '0;
      else if (age_q != 2'd2) age_q <= age_q + 1'b1;
    end
  end
  assign sampler_matched = lag_q == '0;
  assign sampler_armed   = age_q == 2'd2;

  // dma read runs
  dpq_dsa_seq_queue #(
      .DEPTH(READ_DEPTH),
      .WIDTH(ROUTE_W)
  ) u_read_queue (
      .clk(clk),
      .rst_n(rst_n),
      .flush(aborting),
      .drop_sent(1'b1),
      .push(push[QUEUE_READ]),
      .push_payload(push_route),
      .push_usage(push_usage[QUEUE_READ]),
      .space(space[QUEUE_READ]),
      .empty(empty[QUEUE_READ]),
      .reads(reads[QUEUE_READ]),
      .writes(writes[QUEUE_READ]),
      .enable(1'b1),
      .out_valid(read_valid),
      .out_payload(read_payload),
      .out_ready(read_take),
      .done(read_done)
  );

  // drbg words
  dpq_dsa_seq_queue #(
      .DEPTH(DRBG_DEPTH),
      .WIDTH(1)
  ) u_drbg_queue (
      .clk(clk),
      .rst_n(rst_n),
      .flush(aborting),
      .drop_sent(1'b1),
      .push(push[QUEUE_DRBG]),
      .push_payload(1'b1),
      .push_usage(push_usage[QUEUE_DRBG]),
      .space(space[QUEUE_DRBG]),
      .empty(empty[QUEUE_DRBG]),
      .reads(reads[QUEUE_DRBG]),
      .writes(writes[QUEUE_DRBG]),
      .enable(1'b1),
      .out_valid(drbg_job),
      .out_payload(drbg_payload),
      .out_ready(drbg_take),
      .done(drbg_done)
  );

  dpq_dsa_seq_route u_route (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .cut(aborting),
      .kec_take(kec_take),
      .kec_job(sponge.route),
      .kec_done(kec_cmd.done),
      .sampler_matched(sampler_matched),
      .sampler_armed(sampler_armed),
      .smp_stop(smp_stop),
      .kec_stop(kec_stop),
      .read_valid(read_valid),
      .read_route(read_route_t'(read_payload)),
      .read_take(read_take),
      .read_done(read_done),
      .drbg_job(drbg_job && drbg_payload),
      .drbg_take(drbg_take),
      .drbg_done(drbg_done),
      .codec_to_absorb(codec_to_absorb),
      .sigma_start(sigma_start),
      .sigma_words(sigma_words),
      .codec_space(codec_space),
      .idle(route_idle),
      .seed_start(seed_start),
      .seed_word(seed_word),
      .seed_words(seed_words),
      .seed_suffix(seed_suffix),
      .seed_suffix_data(seed_suffix_data),
      .seed_last(seed_last),
      .seed_valid(seed_valid),
      .seed_ready(seed_ready),
      .seed_data(seed_data),
      .seed_nbytes(seed_nbytes),
      .seed_final(seed_final),
      .seed_end(seed_end),
      .write_valid(write_valid),
      .write_word(write_word),
      .write_data(write_data),
      .kec_absorb(kec_absorb),
      .kec_squeeze(kec_squeeze),
      .smp_bytes(smp_bytes),
      .cod_in(cod_in),
      .cod_out(cod_out),
      .dma_rd(dma_rd),
      .dma_wr(dma_wr),
      .drbg_valid(drbg_valid),
      .drbg_data(drbg_data),
      .drbg_ready(drbg_ready)
  );

  dpq_dsa_seed u_seed (
      .clk(clk),
      .rst_n(rst_n),
      .clear(seed_clear),
      .read_start(seed_start),
      .read_word(seed_word),
      .read_words(seed_words),
      .read_suffix(seed_suffix),
      .read_suffix_data(seed_suffix_data),
      .read_last(seed_last),
      .read_valid(seed_valid),
      .read_ready(seed_ready),
      .read_data(seed_data),
      .read_nbytes(seed_nbytes),
      .read_final(seed_final),
      .read_end(seed_end),
      .write_valid(write_valid),
      .write_word(write_word),
      .write_data(write_data)
  );

endmodule
