`ifndef SYNTHESIS
module dpq_sampler_chk
  import dpq_pkg::*;
#(
    parameter int unsigned WINDOW_BYTES = 20,
    localparam int unsigned COUNT_W = $clog2(WINDOW_BYTES + 1)
) (
    input logic                                   clk,
    input logic                                   rst_n,
    input logic                                   cmd_valid,
    input logic                                   cmd_ready,
    input logic [               3:0]              cmd_op,
    input logic                                   cmd_ctx,
    input logic [        SLOT_W-1:0]              cmd_slot,
    input logic [               1:0]              cmd_eta,
    input logic                                   cmd_done,
    input logic [       NUM_CTX-1:0]              cmd_abort,
    input logic                                   cmd_done_ctx,
    input logic                                   cmd_done_flag,
    input logic                                   bytes_valid,
    input logic                                   bytes_ready,
    input logic [      STREAM_W-1:0]              bytes_data,
    input logic [STREAM_BYTES_W-1:0]              bytes_nbytes,
    input logic                                   wr_valid,
    input logic                                   wr_ready,
    input logic                                   wr_part,
    input logic [        SLOT_W-1:0]              wr_slot,
    input logic [         LANES-1:0]              wr_en,
    input logic [         LANES-1:0][SADDR_W-1:0] wr_addr,
    input logic [         LANES-1:0][ COEF_W-1:0] wr_data,
    input logic                                   rd_valid,
    input logic                                   squeeze_stop,
    input logic [       COUNT_W-1:0]              window_count,
    input logic [         SADDR_W:0]              index
);

  localparam int unsigned BEAT_BYTES = STREAM_W / 8;
  localparam int unsigned SHAKE128_BLOCK_BYTES = 168;
  localparam int unsigned NTT_TAKE = 6;
  localparam int unsigned BLOCK_REQUESTS = SHAKE128_BLOCK_BYTES / NTT_TAKE;
  localparam int unsigned CBD_REQUESTS = N / LANES;
  localparam int unsigned REQUEST_COUNT_W = 16;

  logic accept;
  logic beat;
  logic pending_q;
  logic pending_ctx_q;
  logic pending_ntt_q;
  logic live_q;
  logic accept_q;
  logic stop_q;
  logic bytes_wait_q;
  logic [STREAM_W-1:0] bytes_data_q;
  logic [STREAM_BYTES_W-1:0] bytes_nbytes_q;
  logic wr_wait_q;
  logic [LANES-1:0][BANK_W-1:0] wr_bank;
  logic wr_part_q;
  logic [SLOT_W-1:0] wr_slot_q;
  logic [LANES-1:0] wr_en_q;
  logic [LANES-1:0][SADDR_W-1:0] wr_addr_q;
  logic [LANES-1:0][COEF_W-1:0] wr_data_q;
  logic cut_seen_q;
  logic [REQUEST_COUNT_W-1:0] requests_q;

  assign accept = cmd_valid && cmd_ready;
  assign beat   = bytes_valid && bytes_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending_q <= 1'b0;
      pending_ctx_q <= 1'b0;
      pending_ntt_q <= 1'b0;
    end else if (accept) begin
      pending_q <= 1'b1;
      pending_ctx_q <= cmd_ctx;
      pending_ntt_q <= cmd_op == SMP_NTT;
    end else if (cmd_done) begin
      pending_q <= 1'b0;
    end
  end

  // write requests of the running command, and whether an abort reached it
  always_ff @(posedge clk) begin
    if (!rst_n || accept) begin
      cut_seen_q <= 1'b0;
      requests_q <= '0;
    end else begin
      if (pending_q && cmd_abort[pending_ctx_q]) begin
        cut_seen_q <= 1'b1;
      end
      if (wr_valid && wr_ready) begin
        requests_q <= requests_q + 1'b1;
      end
    end
  end

  // previous-cycle copies
  always_ff @(posedge clk) begin
    live_q <= rst_n;
    accept_q <= accept;
    stop_q <= squeeze_stop;
    bytes_wait_q <= rst_n && bytes_valid && !bytes_ready && !squeeze_stop && pending_q &&
        !cmd_done && !cmd_abort[pending_ctx_q];
    bytes_data_q <= bytes_data;
    bytes_nbytes_q <= bytes_nbytes;
    wr_wait_q <= rst_n && wr_valid && !wr_ready;
    wr_part_q <= wr_part;
    wr_slot_q <= wr_slot;
    wr_en_q <= wr_en;
    wr_addr_q <= wr_addr;
    wr_data_q <= wr_data;
  end

  // command handshake
  done_has_command :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) cmd_done |-> pending_q);
  done_context :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) cmd_done |-> cmd_done_ctx == pending_ctx_q);
  done_flag_low :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) cmd_done |-> !cmd_done_flag);
  one_command :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) accept |-> !pending_q || cmd_done);
  valid_op :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) accept |-> cmd_op == SMP_NTT || cmd_op == SMP_CBD);
  valid_eta :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) accept && cmd_op == SMP_CBD |-> cmd_eta == 2'd2 || cmd_eta == 2'd3);
  valid_slot :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) accept |-> cmd_slot < SLOT_W'(SLOTS));

  // reset quiet
  reset_quiet :
  assert property (@(posedge clk) !rst_n |=> !cmd_done && !wr_valid && !squeeze_stop);

  // byte stream
  beat_in_command :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) beat |-> pending_q);
  beat_full :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) beat |-> bytes_nbytes == STREAM_BYTES_W'(BEAT_BYTES));
  no_beat_after_stop :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) squeeze_stop |-> !bytes_ready);
  source_holds :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) bytes_wait_q |-> bytes_valid && bytes_data == bytes_data_q && bytes_nbytes == bytes_nbytes_q);

  // squeeze stop
  stop_only_ntt :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) live_q && !stop_q && squeeze_stop |-> pending_ntt_q);
  stop_holds :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) live_q && stop_q && !squeeze_stop |-> accept_q);
  stop_before_ntt_done :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) cmd_done && pending_ntt_q |-> squeeze_stop);

  // scratchpad writes
  write_in_command :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) wr_valid |-> pending_q && !cmd_done);
  cbd_write_lanes :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) wr_valid && !pending_ntt_q |-> wr_en == '1);

  // SampleNTT makes one write request for every six bytes, with or without lanes, and ends on a
  // SHAKE128 block boundary, so its write traffic and its length follow the block count only
  ntt_whole_blocks :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) cmd_done && pending_ntt_q &&
      !cut_seen_q |-> requests_q != '0 && requests_q % REQUEST_COUNT_W'(BLOCK_REQUESTS) == '0);
  cbd_requests :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) cmd_done && !pending_ntt_q && !cut_seen_q |-> requests_q == REQUEST_COUNT_W'(CBD_REQUESTS));
  write_holds :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) wr_wait_q |-> wr_valid && wr_part == wr_part_q && wr_slot == wr_slot_q && wr_en == wr_en_q &&
      wr_addr == wr_addr_q && wr_data == wr_data_q);
  no_reads :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) !rd_valid);

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    value_below_q :
    assert property (@(posedge clk) disable iff (!$sampled(
        rst_n
    )) wr_valid && wr_en[lane] |-> wr_data[lane] < COEF_W'(Q));
    assign wr_bank[lane] = spad_bank(wr_slot, wr_addr[lane]);
    for (genvar other = lane + 1; other < LANES; other++) begin : g_other
      distinct_banks :
      assert property (@(posedge clk) disable iff (!$sampled(
          rst_n
      )) wr_valid && wr_en[lane] && wr_en[other] |-> wr_bank[lane] != wr_bank[other]);
    end
  end

  // internal bounds
  window_bound :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) window_count <= COUNT_W'(WINDOW_BYTES));
  index_bound :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) index <= (SADDR_W + 1)'(N));

  // coverage
  cover_write_stall :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) wr_valid && !wr_ready);
  cover_stop :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) live_q && !stop_q && squeeze_stop);
  cover_empty_request :
  cover property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) wr_valid && wr_ready && wr_en == '0);

endmodule

bind dpq_sampler dpq_sampler_chk u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .cmd_valid(cmd.valid),
    .cmd_ready(cmd.ready),
    .cmd_op(cmd.cmd.op),
    .cmd_ctx(cmd.cmd.ctx),
    .cmd_slot(cmd.cmd.slot_a),
    .cmd_eta(cmd.cmd.eta),
    .cmd_done(cmd.done),
    .cmd_abort(cmd.abort),
    .cmd_done_ctx(cmd.done_ctx),
    .cmd_done_flag(cmd.done_flag),
    .bytes_valid(bytes.valid),
    .bytes_ready(bytes.ready),
    .bytes_data(bytes.data),
    .bytes_nbytes(bytes.nbytes),
    .wr_valid(spad.wr_valid),
    .wr_ready(spad.wr_ready),
    .wr_part(spad.wr_part),
    .wr_slot(spad.wr_slot),
    .wr_en(spad.wr_en),
    .wr_addr(spad.wr_addr),
    .wr_data(spad.wr_data),
    .rd_valid(spad.rd_valid),
    .squeeze_stop(squeeze_stop),
    .window_count(window_count_q),
    .index(index_q)
);
`endif
