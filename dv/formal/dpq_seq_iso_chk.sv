`ifndef SYNTHESIS
module dpq_seq_iso_chk
  import dpq_pkg::*;
#(
    localparam int unsigned CMD_UNITS = 4,
    localparam int unsigned SOURCES   = 5,
    localparam int unsigned MODEL     = 8,
    localparam int unsigned MODEL_W   = $clog2(MODEL),
    localparam int unsigned KEY_WORDS = KEY_W / STREAM_W
) (
    input logic                                                 clk,
    input logic                                                 rst_n,
    input logic                                                 job_valid,
    input logic                                                 job_ctx,
    input logic    [  QUEUE_W-1:0]                              job_queue,
    input logic    [  NUM_CTX-1:0]                              ctx_free,
    input logic    [CMD_UNITS-1:0]                              cmd_valid,
    input logic    [CMD_UNITS-1:0]                              cmd_ready,
    input logic    [CMD_UNITS-1:0]                              cmd_ctx,
    input logic    [CMD_UNITS-1:0]                              cmd_done,
    input logic    [  NUM_CTX-1:0][CMD_UNITS-1:0]               issue_unit,
    input logic    [  NUM_CTX-1:0]                              key_request,
    input logic    [  NUM_CTX-1:0]                              key_done,
    input logic    [  NUM_CTX-1:0]                              key_write,
    input logic                                                 key_req_valid,
    input key_op_e                                              key_req_op,
    input logic    [  QUEUE_W-1:0]                              key_req_queue,
    input logic    [    KEY_W-1:0]                              key_req_data,
    input logic                                                 key_rsp_valid,
    input logic    [    KEY_W-1:0]                              key_rsp_data,
    input logic    [  NUM_CTX-1:0][  SOURCES-1:0]               seed_write_valid,
    input logic    [  NUM_CTX-1:0][  SOURCES-1:0][STREAM_W-1:0] seed_write_data,
    input logic    [  NUM_CTX-1:0]                              seed_read_valid,
    input logic    [  NUM_CTX-1:0][ STREAM_W-1:0]               seed_read_data,
    input logic    [  NUM_CTX-1:0]                              rd_cmd_valid,
    input logic    [  NUM_CTX-1:0][  QUEUE_W-1:0]               rd_cmd_queue,
    input logic    [  NUM_CTX-1:0]                              wr_cmd_valid,
    input logic    [  NUM_CTX-1:0][  QUEUE_W-1:0]               wr_cmd_queue,
    input logic    [  NUM_CTX-1:0]                              rd_valid,
    input logic    [  NUM_CTX-1:0][ STREAM_W-1:0]               rd_data,
    input logic    [  NUM_CTX-1:0]                              wr_valid,
    input logic    [  NUM_CTX-1:0][ STREAM_W-1:0]               wr_data,
    input logic                                                 absorb_valid,
    input logic                                                 absorb_ready,
    input logic    [ STREAM_W-1:0]                              absorb_data,
    input logic                                                 codec_in_valid,
    input logic                                                 codec_in_ready,
    input logic    [ STREAM_W-1:0]                              codec_in_data,
    input logic                                                 sample_valid,
    input logic                                                 sample_ready,
    input logic    [ STREAM_W-1:0]                              sample_data,
    input logic                                                 squeeze_valid,
    input logic    [ STREAM_W-1:0]                              squeeze_data,
    input logic                                                 codec_out_valid,
    input logic    [ STREAM_W-1:0]                              codec_out_data,
    input logic    [  NUM_CTX-1:0]                              route_absorb_valid,
    input logic    [  NUM_CTX-1:0][ STREAM_W-1:0]               route_absorb_data,
    input logic    [  NUM_CTX-1:0]                              route_codec_in_valid,
    input logic    [  NUM_CTX-1:0][ STREAM_W-1:0]               route_codec_in_data,
    input logic    [  NUM_CTX-1:0]                              route_sample_valid,
    input logic    [  NUM_CTX-1:0][ STREAM_W-1:0]               route_sample_data,
    input logic    [  NUM_CTX-1:0]                              route_squeeze_valid,
    input logic    [  NUM_CTX-1:0]                              route_codec_out_valid
);

  localparam int unsigned KECCAK = 0;
  localparam int unsigned SAMPLER = 1;
  localparam int unsigned CODEC = 3;

  // job of each context, from its start until the context is free again
  logic [NUM_CTX-1:0] running;
  logic [NUM_CTX-1:0][QUEUE_W-1:0] queue;
  logic past_valid;

  // context of the last key request and of the last command issued to each unit
  logic requester;
  logic [CMD_UNITS-1:0] issuer;

  // commands each unit has taken and not yet ended, by context
  logic [CMD_UNITS-1:0][MODEL-1:0] model_ctx;
  logic [CMD_UNITS-1:0][MODEL-1:0] model_tag;
  logic [CMD_UNITS-1:0][MODEL_W-1:0] model_head;
  logic [CMD_UNITS-1:0][MODEL_W-1:0] model_tail;
  logic [CMD_UNITS-1:0][MODEL_W:0] model_count;

  // secret of one context's job, used by the proof
  logic [STREAM_W-1:0] secret;
  logic secret_ctx;
  logic [QUEUE_W-1:0] secret_queue;
  logic [NUM_CTX-1:0] owns_secret;

  always_ff @(posedge clk) begin
    secret <= secret;
    secret_ctx <= secret_ctx;
    secret_queue <= secret_queue;
  end

  for (genvar c = 0; c < NUM_CTX; c++) begin : g_owner
    assign owns_secret[c] = running[c] && queue[c] == secret_queue && 1'(c) == secret_ctx;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      running <= '0;
      past_valid <= 1'b0;
      model_head <= '0;
      model_tail <= '0;
      model_count <= '0;
    end else begin
      past_valid <= 1'b1;
      for (int c = 0; c < NUM_CTX; c++) begin
        if (job_valid && job_ctx == 1'(c)) begin
          running[c] <= 1'b1;
          queue[c]   <= job_queue;
        end else if (ctx_free[c]) begin
          running[c] <= 1'b0;
        end
      end
      for (int unit = 0; unit < CMD_UNITS; unit++) begin
        if (cmd_valid[unit] && cmd_ready[unit]) begin
          model_ctx[unit][model_tail[unit]] <= cmd_ctx[unit];
          model_tag[unit][model_tail[unit]] <= owns_secret[cmd_ctx[unit]];
          model_tail[unit] <= model_tail[unit] + 1'b1;
        end
        if (cmd_done[unit] && model_count[unit] != '0) model_head[unit] <= model_head[unit] + 1'b1;
        model_count[unit] <= model_count[unit] + (MODEL_W + 1)'(cmd_valid[unit] && cmd_ready[unit])
            - (MODEL_W + 1)'(cmd_done[unit] && model_count[unit] != '0);
      end
    end
    for (int c = 0; c < NUM_CTX; c++) begin
      if (key_request[c]) requester <= 1'(c);
      for (int unit = 0; unit < CMD_UNITS; unit++) begin
        if (issue_unit[c][unit]) issuer[unit] <= 1'(c);
      end
    end
  end

  // a unit runs only commands of context c, or of the secret's job
  function automatic logic unit_runs(int unsigned unit, logic c);
    logic only;
    only = model_count[unit] != '0;
    for (int index = 0; index < MODEL; index++) begin
      if (MODEL_W'(index - int'(model_head[unit])) < model_count[unit]
          && model_ctx[unit][index] != c) begin
        only = 1'b0;
      end
    end
    return only;
  endfunction

  function automatic logic unit_secret(int unsigned unit);
    logic only;
    only = model_count[unit] != '0;
    for (int index = 0; index < MODEL; index++) begin
      if (MODEL_W'(index - int'(model_head[unit])) < model_count[unit]
          && !model_tag[unit][index]) begin
        only = 1'b0;
      end
    end
    return only;
  endfunction

  function automatic logic unit_has_secret(int unsigned unit);
    logic any;
    any = 1'b0;
    for (int index = 0; index < MODEL; index++) begin
      if (MODEL_W'(index - int'(model_head[unit])) < model_count[unit]
          && model_tag[unit][index]) begin
        any = 1'b1;
      end
    end
    return any;
  endfunction

  function automatic logic key_has(logic [KEY_W-1:0] value);
    logic found;
    found = 1'b0;
    for (int word = 0; word < KEY_WORDS; word++) begin
      if (value[word*STREAM_W+:STREAM_W] == secret) found = 1'b1;
    end
    return found;
  endfunction

  // control: commands, requests and shared streams follow the context that owns them
  logic [CMD_UNITS-1:0] command_own_ctx;
  logic [NUM_CTX-1:0] dma_own_queue;
  logic key_own_queue;
  logic [NUM_CTX-1:0] key_to_requester;
  logic absorb_own;
  logic codec_in_own;
  logic sample_own;
  logic [NUM_CTX-1:0] squeeze_own;
  logic [NUM_CTX-1:0] codec_out_own;

  for (genvar unit = 0; unit < CMD_UNITS; unit++) begin : g_unit
    assign command_own_ctx[unit] = !(cmd_valid[unit] && cmd_ready[unit])
        || cmd_ctx[unit] == issuer[unit];
  end

  for (genvar c = 0; c < NUM_CTX; c++) begin : g_ctx
    assign dma_own_queue[c] = (!rd_cmd_valid[c] || (running[c] && rd_cmd_queue[c] == queue[c]))
        && (!wr_cmd_valid[c] || (running[c] && wr_cmd_queue[c] == queue[c]));
    assign key_to_requester[c] = !key_done[c] || (requester == 1'(c));
    assign squeeze_own[c] = !(squeeze_valid && route_squeeze_valid[c]) || unit_runs(KECCAK, 1'(c));
    assign codec_out_own[c] = !(codec_out_valid && route_codec_out_valid[c]) || unit_runs(
        CODEC, 1'(c)
    );
  end

  assign key_own_queue = !key_req_valid || (running[requester]
      && key_req_queue == queue[requester]);

  // a beat taken by a unit comes from the route of the context whose commands the unit runs
  function automatic logic beat_from_runner(int unsigned unit, logic [NUM_CTX-1:0] valid,
                                            logic [NUM_CTX-1:0][STREAM_W-1:0] data,
                                            logic [STREAM_W-1:0] beat);
    logic found;
    found = 1'b0;
    for (int c = 0; c < NUM_CTX; c++) begin
      if (unit_runs(unit, 1'(c)) && valid[c] && data[c] == beat) found = 1'b1;
    end
    return found;
  endfunction

  assign absorb_own = !(absorb_valid && absorb_ready) || beat_from_runner(
      KECCAK, route_absorb_valid, route_absorb_data, absorb_data
  );
  assign codec_in_own = !(codec_in_valid && codec_in_ready) || beat_from_runner(
      CODEC, route_codec_in_valid, route_codec_in_data, codec_in_data
  );
  assign sample_own = !(sample_valid && sample_ready) || beat_from_runner(
      SAMPLER, route_sample_valid, route_sample_data, sample_data
  );

  // data: the secret reaches the seed registers, streams and units of its own job only
  logic [NUM_CTX-1:0] seed_clean;
  logic [NUM_CTX-1:0] stream_clean;
  logic commit_clean;
  logic units_clean;

  for (genvar c = 0; c < NUM_CTX; c++) begin : g_data
    logic writes_clean;
    always_comb begin
      writes_clean = !key_write[c] || !key_has(key_rsp_data);
      for (int port = 0; port < SOURCES; port++) begin
        if (seed_write_valid[c][port] && seed_write_data[c][port] == secret) writes_clean = 1'b0;
      end
    end
    assign seed_clean[c] = owns_secret[c] || (writes_clean
        && !(seed_read_valid[c] && seed_read_data[c] == secret));
    assign stream_clean[c] = owns_secret[c] || !(wr_valid[c] && wr_data[c] == secret);
  end

  assign commit_clean = !key_req_valid || key_req_op != KEY_COMMIT || owns_secret[requester]
      || !key_has(
      key_req_data
  );
  assign units_clean = (!(absorb_valid && absorb_ready && absorb_data == secret) || unit_secret(
      KECCAK
  )) && (!(codec_in_valid && codec_in_ready && codec_in_data == secret) || unit_secret(
      CODEC
  )) && (!(sample_valid && sample_ready && sample_data == secret) || unit_secret(
      SAMPLER
  ));

`ifdef FORMAL
  assert_command_own_ctx :
  assert property (@(posedge clk) !rst_n || !past_valid || command_own_ctx == '1);

  assert_dma_own_queue :
  assert property (@(posedge clk) !rst_n || !past_valid || dma_own_queue == '1);

  assert_key_own_queue :
  assert property (@(posedge clk) !rst_n || !past_valid || key_own_queue);

  assert_key_to_requester :
  assert property (@(posedge clk) !rst_n || !past_valid || key_to_requester == '1);

  assert_stream_in_own :
  assert property (@(posedge clk) !rst_n || !past_valid || (absorb_own && codec_in_own
      && sample_own));

  assert_stream_out_own :
  assert property (@(posedge clk) !rst_n || !past_valid || (squeeze_own == '1
      && codec_out_own == '1));

  assert_seed_clean :
  assert property (@(posedge clk) !rst_n || !past_valid || seed_clean == '1);

  assert_stream_clean :
  assert property (@(posedge clk) !rst_n || !past_valid || stream_clean == '1);

  assert_commit_clean :
  assert property (@(posedge clk) !rst_n || !past_valid || commit_clean);

  assert_units_clean :
  assert property (@(posedge clk) !rst_n || !past_valid || units_clean);
`else
  assert_command_own_ctx :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) past_valid |-> command_own_ctx == '1);

  assert_dma_own_queue :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) past_valid |-> dma_own_queue == '1);

  assert_key_own_queue :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) past_valid |-> key_own_queue);

  assert_key_to_requester :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) past_valid |-> key_to_requester == '1);

  assert_stream_in_own :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) past_valid |-> absorb_own && codec_in_own && sample_own);

  assert_stream_out_own :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) past_valid |-> squeeze_own == '1 && codec_out_own == '1);
`endif

endmodule

bind dpq_seq dpq_seq_iso_chk u_seq_iso_chk (
    .clk                  (clk),
    .rst_n                (rst_n),
    .job_valid            (job.valid),
    .job_ctx              (job.ctx),
    .job_queue            (job.job.queue),
    .ctx_free             (job.ctx_free),
    .cmd_valid            ({cod_cmd.valid, poly_cmd.valid, smp_cmd.valid, kec_cmd.valid}),
    .cmd_ready            ({cod_cmd.ready, poly_cmd.ready, smp_cmd.ready, kec_cmd.ready}),
    .cmd_ctx              ({cod_cmd.cmd.ctx, poly_cmd.cmd.ctx, smp_cmd.cmd.ctx, kec_cmd.cmd.ctx}),
    .cmd_done             ({cod_cmd.done, poly_cmd.done, smp_cmd.done, kec_cmd.done}),
    .issue_unit           ({g_ctx[1].u_ctx.issue_unit, g_ctx[0].u_ctx.issue_unit}),
    .key_request          ({g_ctx[1].u_ctx.key_request, g_ctx[0].u_ctx.key_request}),
    .key_done             ({g_ctx[1].u_ctx.key_done, g_ctx[0].u_ctx.key_done}),
    .key_write            ({g_ctx[1].u_seed.key_write, g_ctx[0].u_seed.key_write}),
    .key_req_valid        (key.req_valid),
    .key_req_op           (key.req_op),
    .key_req_queue        (key.req_queue),
    .key_req_data         (key.req_data),
    .key_rsp_valid        (key.rsp_valid),
    .key_rsp_data         (key.rsp_data),
    .seed_write_valid     ({g_ctx[1].u_seed.write_valid, g_ctx[0].u_seed.write_valid}),
    .seed_write_data      ({g_ctx[1].u_seed.write_data, g_ctx[0].u_seed.write_data}),
    .seed_read_valid      ({g_ctx[1].u_route.seed_valid, g_ctx[0].u_route.seed_valid}),
    .seed_read_data       ({g_ctx[1].u_route.seed_data, g_ctx[0].u_route.seed_data}),
    .rd_cmd_valid         ({rd1_cmd.valid, rd0_cmd.valid}),
    .rd_cmd_queue         ({rd1_cmd.queue, rd0_cmd.queue}),
    .wr_cmd_valid         ({wr1_cmd.valid, wr0_cmd.valid}),
    .wr_cmd_queue         ({wr1_cmd.queue, wr0_cmd.queue}),
    .rd_valid             ({rd1_data.valid, rd0_data.valid}),
    .rd_data              ({rd1_data.data, rd0_data.data}),
    .wr_valid             ({wr1_data.valid, wr0_data.valid}),
    .wr_data              ({wr1_data.data, wr0_data.data}),
    .absorb_valid         (kec_absorb.valid),
    .absorb_ready         (kec_absorb.ready),
    .absorb_data          (kec_absorb.data),
    .codec_in_valid       (cod_in.valid),
    .codec_in_ready       (cod_in.ready),
    .codec_in_data        (cod_in.data),
    .sample_valid         (smp_bytes.valid),
    .sample_ready         (smp_bytes.ready),
    .sample_data          (smp_bytes.data),
    .squeeze_valid        (kec_squeeze.valid),
    .squeeze_data         (kec_squeeze.data),
    .codec_out_valid      (cod_out.valid),
    .codec_out_data       (cod_out.data),
    .route_absorb_valid   ({g_ctx[1].u_route.absorb_valid, g_ctx[0].u_route.absorb_valid}),
    .route_absorb_data    ({g_ctx[1].u_route.absorb_data, g_ctx[0].u_route.absorb_data}),
    .route_codec_in_valid ({g_ctx[1].u_route.codec_in_valid, g_ctx[0].u_route.codec_in_valid}),
    .route_codec_in_data  ({g_ctx[1].u_route.codec_in_data, g_ctx[0].u_route.codec_in_data}),
    .route_sample_valid   ({g_ctx[1].u_route.sample_valid, g_ctx[0].u_route.sample_valid}),
    .route_sample_data    ({g_ctx[1].u_route.sample_data, g_ctx[0].u_route.sample_data}),
    .route_squeeze_valid  ({g_ctx[1].u_route.squeeze_valid, g_ctx[0].u_route.squeeze_valid}),
    .route_codec_out_valid({g_ctx[1].u_route.codec_out_valid, g_ctx[0].u_route.codec_out_valid})
);
`endif
