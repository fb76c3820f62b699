module dpq_seq
  import dpq_pkg::*;
  import dpq_ucode_pkg::*;
#(
    parameter int unsigned NUM_QUEUES = 16
) (
    input  logic                           clk,
    input  logic                           rst_n,
           dpq_job_if.seq                  job,
           dpq_cmd_if.seq                  kec_cmd,
           dpq_cmd_if.seq                  smp_cmd,
           dpq_cmd_if.seq                  poly_cmd,
           dpq_cmd_if.seq                  cod_cmd,
           dpq_stream_if.src               kec_absorb,
           dpq_stream_if.snk               kec_squeeze,
    output logic                           kec_stop,
           dpq_stream_if.src               smp_bytes,
    input  logic                           smp_stop,
           dpq_stream_if.src               cod_in,
           dpq_stream_if.snk               cod_out,
           dpq_dmacmd_if.req               rd0_cmd,
           dpq_dmacmd_if.req               rd1_cmd,
           dpq_dmacmd_if.req               wr0_cmd,
           dpq_dmacmd_if.req               wr1_cmd,
           dpq_stream_if.snk               rd0_data,
           dpq_stream_if.snk               rd1_data,
    input  logic             [NUM_CTX-1:0] rd_err,
           dpq_stream_if.src               wr0_data,
           dpq_stream_if.src               wr1_data,
    output logic             [NUM_CTX-1:0] dma_abort,
    input  logic             [NUM_CTX-1:0] rd_idle,
    input  logic             [NUM_CTX-1:0] wr_idle,
    input  logic             [NUM_CTX-1:0] wr_err,
           dpq_key_if.client               key,
    output logic             [NUM_CTX-1:0] scrub_req,
    input  logic             [NUM_CTX-1:0] scrub_busy,
    input  logic                           drbg_valid,
    input  logic             [ DRBG_W-1:0] drbg_data,
    output logic                           drbg_ready
);

  localparam int unsigned COMMAND_UNITS = UNIT_CODEC + 1;

  if (NUM_QUEUES < 1 || NUM_QUEUES > MAX_QUEUES) begin : g_queues_check
    $error("NUM_QUEUES out of range");
  end

  // context signals
  logic       [NUM_CTX-1:0]                                   ctx_start;
  logic       [NUM_CTX-1:0]                                   ctx_ready;
  logic       [NUM_CTX-1:0]                                   ctx_free;
  logic       [NUM_CTX-1:0]                                   ctx_running;
  logic       [NUM_CTX-1:0]                                   ctx_end;
  logic       [NUM_CTX-1:0]                                   end_grant;
  status_e    [NUM_CTX-1:0]                                   ctx_status;
  logic       [NUM_CTX-1:0][       QUEUE_W-1:0]               ctx_queue;
  logic       [NUM_CTX-1:0]                                   ctx_seed_clear;
  logic       [NUM_CTX-1:0]                                   ctx_rd_valid;
  logic       [NUM_CTX-1:0]                                   ctx_rd_ready;
  logic       [NUM_CTX-1:0][        ADDR_W-1:0]               ctx_rd_addr;
  logic       [NUM_CTX-1:0][         LEN_W-1:0]               ctx_rd_len;
  logic       [NUM_CTX-1:0]                                   ctx_wr_valid;
  logic       [NUM_CTX-1:0]                                   ctx_wr_ready;
  logic       [NUM_CTX-1:0][        ADDR_W-1:0]               ctx_wr_addr;
  logic       [NUM_CTX-1:0][         LEN_W-1:0]               ctx_wr_len;
  logic       [NUM_CTX-1:0]                                   ctx_want;
  logic       [NUM_CTX-1:0][         UNITS-1:0]               ctx_need;
  logic       [NUM_CTX-1:0]                                   ctx_grant;
  logic       [NUM_CTX-1:0]                                   ctx_issue;
  logic       [NUM_CTX-1:0]                                   ctx_release;
  logic       [NUM_CTX-1:0]                                   ctx_aborting;
  logic       [NUM_CTX-1:0]                                   ctx_flush;
  logic       [NUM_CTX-1:0]                                   ctx_units_idle;
  logic       [NUM_CTX-1:0][ COMMAND_UNITS-1:0]               ctx_issue_unit;
  cmd_t       [NUM_CTX-1:0]                                   ctx_unit_cmd;
  cmd_t       [NUM_CTX-1:0]                                   ctx_sample_cmd;
  logic       [NUM_CTX-1:0][       ENTRY_W-1:0]               ctx_issue_entry;
  logic       [NUM_CTX-1:0][ COMMAND_UNITS-1:0]               ctx_unit_done;
  logic       [NUM_CTX-1:0]                                   ctx_push_first;
  xfer_t      [NUM_CTX-1:0]                                   ctx_first;
  logic       [NUM_CTX-1:0]                                   ctx_push_second;
  xfer_t      [NUM_CTX-1:0]                                   ctx_second;
  logic       [NUM_CTX-1:0]                                   ctx_compare_differ;
  field_e     [NUM_CTX-1:0]                                   ctx_compare_first;
  field_e     [NUM_CTX-1:0]                                   ctx_compare_second;
  logic       [NUM_CTX-1:0]                                   ctx_select_bar;
  logic       [NUM_CTX-1:0]                                   ctx_key_write;
  logic       [NUM_CTX-1:0]                                   ctx_key_request;
  key_op_e    [NUM_CTX-1:0]                                   ctx_key_op;
  logic       [NUM_CTX-1:0]                                   ctx_key_done;
  logic       [NUM_CTX-1:0][         KEY_W-1:0]               ctx_key_seed;
  job_t       [NUM_CTX-1:0]                                   ctx_job;
  logic       [NUM_CTX-1:0][    KEY_SLOT_W-1:0]               ctx_slot;
  logic       [NUM_CTX-1:0][         GEN_W-1:0]               ctx_slot_gen;
  logic       [NUM_CTX-1:0][ COMMAND_UNITS-1:0][ ENTRY_W-1:0] done_entry;

  // route signals
  logic       [NUM_CTX-1:0]                                   route_space;
  logic       [NUM_CTX-1:0]                                   route_idle;
  logic       [NUM_CTX-1:0][         UNITS-1:0]               route_busy;
  logic       [NUM_CTX-1:0][       SOURCES-1:0]               route_done;
  logic       [NUM_CTX-1:0][       SOURCES-1:0][ ENTRY_W-1:0] route_done_entry;
  logic       [NUM_CTX-1:0][       SOURCES-1:0]               route_done_second;
  logic       [NUM_CTX-1:0]                                   route_seed_start;
  seed_read_t [NUM_CTX-1:0]                                   route_seed_spec;
  logic       [NUM_CTX-1:0][               7:0]               route_seed_suffix0;
  logic       [NUM_CTX-1:0][               7:0]               route_seed_suffix1;
  logic       [NUM_CTX-1:0][       SOURCES-1:0]               route_seed_write_valid;
  field_e     [NUM_CTX-1:0][       SOURCES-1:0]               route_seed_write_field;
  logic       [NUM_CTX-1:0][       SOURCES-1:0][         1:0] route_seed_write_word;
  logic       [NUM_CTX-1:0][       SOURCES-1:0][STREAM_W-1:0] route_seed_write_data;
  logic       [NUM_CTX-1:0]                                   route_dma_valid;
  logic       [NUM_CTX-1:0]                                   route_dma_ready;
  logic       [NUM_CTX-1:0]                                   dma_ready;
  logic       [NUM_CTX-1:0][      STREAM_W-1:0]               route_dma_data;
  logic       [NUM_CTX-1:0]                                   route_write_valid;
  logic       [NUM_CTX-1:0]                                   route_write_ready;
  logic       [NUM_CTX-1:0]                                   write_valid;
  logic       [NUM_CTX-1:0][      STREAM_W-1:0]               route_write_data;
  logic       [NUM_CTX-1:0][STREAM_BYTES_W-1:0]               route_write_nbytes;
  logic       [NUM_CTX-1:0]                                   route_write_last;
  logic       [NUM_CTX-1:0]                                   route_codec_out_valid;
  logic       [NUM_CTX-1:0]                                   route_codec_out_ready;
  logic       [NUM_CTX-1:0]                                   route_codec_in_valid;
  logic       [NUM_CTX-1:0]                                   route_codec_in_ready;
  logic       [NUM_CTX-1:0][      STREAM_W-1:0]               route_codec_in_data;
  logic       [NUM_CTX-1:0][STREAM_BYTES_W-1:0]               route_codec_in_nbytes;
  logic       [NUM_CTX-1:0]                                   route_codec_in_last;
  logic       [NUM_CTX-1:0]                                   route_absorb_valid;
  logic       [NUM_CTX-1:0]                                   route_absorb_ready;
  logic       [NUM_CTX-1:0][      STREAM_W-1:0]               route_absorb_data;
  logic       [NUM_CTX-1:0][STREAM_BYTES_W-1:0]               route_absorb_nbytes;
  logic       [NUM_CTX-1:0]                                   route_absorb_last;
  logic       [NUM_CTX-1:0]                                   route_squeeze_valid;
  logic       [NUM_CTX-1:0]                                   route_squeeze_ready;
  logic       [NUM_CTX-1:0]                                   route_sample_valid;
  logic       [NUM_CTX-1:0]                                   route_sample_ready;
  logic       [NUM_CTX-1:0][      STREAM_W-1:0]               route_sample_data;
  logic       [NUM_CTX-1:0][STREAM_BYTES_W-1:0]               route_sample_nbytes;
  logic       [NUM_CTX-1:0]                                   route_sample_last;
  logic       [NUM_CTX-1:0]                                   route_squeeze_done;
  logic       [NUM_CTX-1:0]                                   route_drbg_valid;
  logic       [NUM_CTX-1:0]                                   route_drbg_ready;

  // contexts
  for (genvar c = 0; c < NUM_CTX; c++) begin : g_ctx
    dpq_seq_ctx #(
        .CTX(1'(c))
    ) u_ctx (
        .clk            (clk),
        .rst_n          (rst_n),
        .start          (ctx_start[c]),
        .job            (job.job),
        .abort_request  (job.abort[c]),
        .ready          (ctx_ready[c]),
        .free           (ctx_free[c]),
        .running        (ctx_running[c]),
        .end_request    (ctx_end[c]),
        .end_grant      (end_grant[c]),
        .end_status     (ctx_status[c]),
        .queue          (ctx_queue[c]),
        .job_out        (ctx_job[c]),
        .scrub_busy     (scrub_busy[c]),
        .scrub_req      (scrub_req[c]),
        .seed_clear     (ctx_seed_clear[c]),
        .rd_err         (rd_err[c]),
        .wr_err         (wr_err[c]),
        .rd_idle        (rd_idle[c]),
        .wr_idle        (wr_idle[c]),
        .rd_valid       (ctx_rd_valid[c]),
        .rd_ready       (ctx_rd_ready[c]),
        .rd_addr        (ctx_rd_addr[c]),
        .rd_len         (ctx_rd_len[c]),
        .wr_valid       (ctx_wr_valid[c]),
        .wr_ready       (ctx_wr_ready[c]),
        .wr_addr        (ctx_wr_addr[c]),
        .wr_len         (ctx_wr_len[c]),
        .want           (ctx_want[c]),
        .need           (ctx_need[c]),
        .grant          (ctx_grant[c]),
        .issue          (ctx_issue[c]),
        .release_units  (ctx_release[c]),
        .aborting       (ctx_aborting[c]),
        .flush          (ctx_flush[c]),
        .units_idle     (ctx_units_idle[c]),
        .issue_unit     (ctx_issue_unit[c]),
        .unit_cmd       (ctx_unit_cmd[c]),
        .sample_cmd     (ctx_sample_cmd[c]),
        .issue_entry    (ctx_issue_entry[c]),
        .unit_done      (ctx_unit_done[c]),
        .unit_done_entry(done_entry[c]),
        .codec_flag     (cod_cmd.done_flag),
        .push_first     (ctx_push_first[c]),
        .first          (ctx_first[c]),
        .push_second    (ctx_push_second[c]),
        .second         (ctx_second[c]),
        .route_space    (route_space[c]),
        .route_idle     (route_idle[c]),
        .xfer_done      (route_done[c]),
        .xfer_entry     (route_done_entry[c]),
        .xfer_second    (route_done_second[c]),
        .compare_differ (ctx_compare_differ[c]),
        .compare_first  (ctx_compare_first[c]),
        .compare_second (ctx_compare_second[c]),
        .select_bar     (ctx_select_bar[c]),
        .key_write      (ctx_key_write[c]),
        .key_request    (ctx_key_request[c]),
        .key_op         (ctx_key_op[c]),
        .key_done       (ctx_key_done[c]),
        .key_status     (key.rsp_status)
    );

    assign ctx_slot[c] = ctx_job[c].slot;
    assign ctx_slot_gen[c] = ctx_job[c].slot_gen;

    dpq_stream_if seed_stream ();

    dpq_seed #(
        .WRITE_PORTS(SOURCES)
    ) u_seed (
        .clk           (clk),
        .rst_n         (rst_n),
        .clear         (ctx_seed_clear[c]),
        .read_start    (route_seed_start[c]),
        .read_first    (route_seed_spec[c].first),
        .read_second   (route_seed_spec[c].second),
        .read_both     (route_seed_spec[c].two),
        .read_suffixes (route_seed_spec[c].suffixes),
        .read_select   (route_seed_spec[c].select),
        .read_suffix0  (route_seed_suffix0[c]),
        .read_suffix1  (route_seed_suffix1[c]),
        .select_bar    (ctx_select_bar[c]),
        .read          (seed_stream.src),
        .write_valid   (route_seed_write_valid[c]),
        .write_field   (route_seed_write_field[c]),
        .write_word    (route_seed_write_word[c]),
        .write_data    (route_seed_write_data[c]),
        .key_write     (ctx_key_write[c]),
        .key_data      (key.rsp_data),
        .key_seed      (ctx_key_seed[c]),
        .compare_first (ctx_compare_first[c]),
        .compare_second(ctx_compare_second[c]),
        .compare_differ(ctx_compare_differ[c])
    );

    dpq_seq_route u_route (
        .clk             (clk),
        .rst_n           (rst_n),
        .flush           (ctx_flush[c]),
        .push_first      (ctx_push_first[c]),
        .first           (ctx_first[c]),
        .push_second     (ctx_push_second[c]),
        .second          (ctx_second[c]),
        .space           (route_space[c]),
        .idle            (route_idle[c]),
        .unit_busy       (route_busy[c]),
        .done_valid      (route_done[c]),
        .done_entry      (route_done_entry[c]),
        .done_second     (route_done_second[c]),
        .dma_valid       (route_dma_valid[c]),
        .dma_ready       (route_dma_ready[c]),
        .dma_data        (route_dma_data[c]),
        .write_valid     (route_write_valid[c]),
        .write_ready     (route_write_ready[c]),
        .write_data      (route_write_data[c]),
        .write_nbytes    (route_write_nbytes[c]),
        .write_last      (route_write_last[c]),
        .seed_start      (route_seed_start[c]),
        .seed_spec       (route_seed_spec[c]),
        .seed_suffix0    (route_seed_suffix0[c]),
        .seed_suffix1    (route_seed_suffix1[c]),
        .seed_valid      (seed_stream.valid),
        .seed_ready      (seed_stream.ready),
        .seed_data       (seed_stream.data),
        .seed_nbytes     (seed_stream.nbytes),
        .seed_write_valid(route_seed_write_valid[c]),
        .seed_write_field(route_seed_write_field[c]),
        .seed_write_word (route_seed_write_word[c]),
        .seed_write_data (route_seed_write_data[c]),
        .codec_out_valid (route_codec_out_valid[c]),
        .codec_out_ready (route_codec_out_ready[c]),
        .codec_out_data  (cod_out.data),
        .codec_in_valid  (route_codec_in_valid[c]),
        .codec_in_ready  (route_codec_in_ready[c]),
        .codec_in_data   (route_codec_in_data[c]),
        .codec_in_nbytes (route_codec_in_nbytes[c]),
        .codec_in_last   (route_codec_in_last[c]),
        .absorb_valid    (route_absorb_valid[c]),
        .absorb_ready    (route_absorb_ready[c]),
        .absorb_data     (route_absorb_data[c]),
        .absorb_nbytes   (route_absorb_nbytes[c]),
        .absorb_last     (route_absorb_last[c]),
        .squeeze_valid   (route_squeeze_valid[c]),
        .squeeze_ready   (route_squeeze_ready[c]),
        .squeeze_data    (kec_squeeze.data),
        .squeeze_nbytes  (kec_squeeze.nbytes),
        .squeeze_last    (kec_squeeze.last),
        .sample_valid    (route_sample_valid[c]),
        .sample_ready    (route_sample_ready[c]),
        .sample_data     (route_sample_data[c]),
        .sample_nbytes   (route_sample_nbytes[c]),
        .sample_last     (route_sample_last[c]),
        .squeeze_done    (route_squeeze_done[c]),
        .drbg_valid      (route_drbg_valid[c]),
        .drbg_ready      (route_drbg_ready[c]),
        .drbg_data       (drbg_data)
    );

  end

  // wiring of the per-context ports
  assign job.ctx_free = ctx_free;
  assign dma_abort = ctx_flush;

  assign rd0_cmd.valid = ctx_rd_valid[0];
  assign rd0_cmd.addr = ctx_rd_addr[0];
  assign rd0_cmd.len = ctx_rd_len[0];
  assign rd0_cmd.queue = ctx_queue[0];
  assign ctx_rd_ready[0] = rd0_cmd.ready;
  assign rd1_cmd.valid = ctx_rd_valid[1];
  assign rd1_cmd.addr = ctx_rd_addr[1];
  assign rd1_cmd.len = ctx_rd_len[1];
  assign rd1_cmd.queue = ctx_queue[1];
  assign ctx_rd_ready[1] = rd1_cmd.ready;
  assign wr0_cmd.valid = ctx_wr_valid[0];
  assign wr0_cmd.addr = ctx_wr_addr[0];
  assign wr0_cmd.len = ctx_wr_len[0];
  assign wr0_cmd.queue = ctx_queue[0];
  assign ctx_wr_ready[0] = wr0_cmd.ready;
  assign wr1_cmd.valid = ctx_wr_valid[1];
  assign wr1_cmd.addr = ctx_wr_addr[1];
  assign wr1_cmd.len = ctx_wr_len[1];
  assign wr1_cmd.queue = ctx_queue[1];
  assign ctx_wr_ready[1] = wr1_cmd.ready;

  assign route_dma_valid[0] = rd0_data.valid;
  assign route_dma_data[0] = rd0_data.data;
  assign rd0_data.ready = dma_ready[0];
  assign route_dma_valid[1] = rd1_data.valid;
  assign route_dma_data[1] = rd1_data.data;
  assign rd1_data.ready = dma_ready[1];

  assign wr0_data.valid = write_valid[0];
  assign wr0_data.data = route_write_data[0];
  assign wr0_data.nbytes = route_write_nbytes[0];
  assign wr0_data.last = route_write_last[0];
  assign route_write_ready[0] = wr0_data.ready;
  assign wr1_data.valid = write_valid[1];
  assign wr1_data.data = route_write_data[1];
  assign wr1_data.nbytes = route_write_nbytes[1];
  assign wr1_data.last = route_write_last[1];
  assign route_write_ready[1] = wr1_data.ready;

  // issue, arbitration and the shared ports
  dpq_seq_issue u_issue (
      .clk                  (clk),
      .rst_n                (rst_n),
      .job_valid            (job.valid),
      .job_ctx              (job.ctx),
      .init_done            (job.init_done),
      .end_valid            (job.end_valid),
      .end_ctx              (job.end_ctx),
      .end_status           (job.end_status),
      .kec_cmd              (kec_cmd),
      .smp_cmd              (smp_cmd),
      .poly_cmd             (poly_cmd),
      .cod_cmd              (cod_cmd),
      .kec_absorb           (kec_absorb),
      .squeeze_valid        (kec_squeeze.valid),
      .squeeze_ready        (kec_squeeze.ready),
      .kec_stop             (kec_stop),
      .smp_bytes            (smp_bytes),
      .smp_stop             (smp_stop),
      .cod_in               (cod_in),
      .codec_out_valid      (cod_out.valid),
      .codec_out_ready      (cod_out.ready),
      .drbg_valid           (drbg_valid),
      .drbg_ready           (drbg_ready),
      .key_req_valid        (key.req_valid),
      .key_req_ready        (key.req_ready),
      .key_req_op           (key.req_op),
      .key_req_slot         (key.req_slot),
      .key_req_queue        (key.req_queue),
      .key_req_gen          (key.req_gen),
      .key_req_need_full    (key.req_need_full),
      .key_req_data         (key.req_data),
      .key_rsp_valid        (key.rsp_valid),
      .ctx_start            (ctx_start),
      .ctx_ready            (ctx_ready),
      .ctx_running          (ctx_running),
      .ctx_end              (ctx_end),
      .end_grant            (end_grant),
      .ctx_status           (ctx_status),
      .ctx_queue            (ctx_queue),
      .ctx_slot             (ctx_slot),
      .ctx_slot_gen         (ctx_slot_gen),
      .ctx_want             (ctx_want),
      .ctx_need             (ctx_need),
      .ctx_grant            (ctx_grant),
      .ctx_issue            (ctx_issue),
      .ctx_release          (ctx_release),
      .ctx_aborting         (ctx_aborting),
      .ctx_units_idle       (ctx_units_idle),
      .ctx_issue_unit       (ctx_issue_unit),
      .ctx_unit_cmd         (ctx_unit_cmd),
      .ctx_sample_cmd       (ctx_sample_cmd),
      .ctx_issue_entry      (ctx_issue_entry),
      .ctx_unit_done        (ctx_unit_done),
      .done_entry           (done_entry),
      .ctx_key_request      (ctx_key_request),
      .ctx_key_op           (ctx_key_op),
      .ctx_key_done         (ctx_key_done),
      .ctx_key_seed         (ctx_key_seed),
      .route_busy           (route_busy),
      .route_dma_ready      (route_dma_ready),
      .dma_ready            (dma_ready),
      .route_write_valid    (route_write_valid),
      .write_valid          (write_valid),
      .route_codec_out_valid(route_codec_out_valid),
      .route_codec_out_ready(route_codec_out_ready),
      .route_codec_in_valid (route_codec_in_valid),
      .route_codec_in_ready (route_codec_in_ready),
      .route_codec_in_data  (route_codec_in_data),
      .route_codec_in_nbytes(route_codec_in_nbytes),
      .route_codec_in_last  (route_codec_in_last),
      .route_absorb_valid   (route_absorb_valid),
      .route_absorb_ready   (route_absorb_ready),
      .route_absorb_data    (route_absorb_data),
      .route_absorb_nbytes  (route_absorb_nbytes),
      .route_absorb_last    (route_absorb_last),
      .route_squeeze_valid  (route_squeeze_valid),
      .route_squeeze_ready  (route_squeeze_ready),
      .route_sample_valid   (route_sample_valid),
      .route_sample_ready   (route_sample_ready),
      .route_sample_data    (route_sample_data),
      .route_sample_nbytes  (route_sample_nbytes),
      .route_sample_last    (route_sample_last),
      .route_squeeze_done   (route_squeeze_done),
      .route_drbg_valid     (route_drbg_valid),
      .route_drbg_ready     (route_drbg_ready)
  );

endmodule
