`ifndef SYNTHESIS
module dpq_dsa_sampler_chk
  import dpq_pkg::STREAM_W;
  import dpq_pkg::STREAM_BYTES_W;
  import dpq_dsa_pkg::*;
#(
    parameter  int unsigned WINDOW_BYTES = 16,
    parameter  int unsigned FIFO_DEPTH   = 4,
    localparam int unsigned COUNT_W      = $clog2(WINDOW_BYTES + 1),
    localparam int unsigned FIFO_COUNT_W = $clog2(FIFO_DEPTH) + 1,
    localparam int unsigned QUAD_COUNT_W = DSA_QUAD_IDX_W + 1
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic                           cmd_valid,
    input logic                           cmd_ready,
    input logic      [               3:0] cmd_op,
    input dsa_pset_e                      cmd_pset,
    input logic      [    DSA_SLOT_W-1:0] cmd_slot,
    input logic                           cmd_done,
    input logic                           cmd_flag,
    input logic                           cmd_abort,
    input logic                           bytes_valid,
    input logic                           bytes_ready,
    input logic      [      STREAM_W-1:0] bytes_data,
    input logic      [STREAM_BYTES_W-1:0] bytes_nbytes,
    input logic                           bytes_last,
    input logic                           squeeze_stop,
    input logic                           wr_valid,
    input logic                           wr_ready,
    input logic      [    DSA_SLOT_W-1:0] wr_slot,
    input logic      [DSA_QUAD_IDX_W-1:0] wr_quad,
    input dsa_quad_t                      wr_data,
    input logic      [       COUNT_W-1:0] window_count,
    input logic      [  FIFO_COUNT_W-1:0] fifo_count,
    input logic                           push,
    input logic      [  QUAD_COUNT_W-1:0] push_count,
    input logic      [               1:0] held_count
);

  localparam int unsigned BEAT_BYTES = STREAM_W / 8;
  localparam int unsigned BEAT_COUNT_W = 8;
  localparam int unsigned BALL_BEATS = DSA_BALL_BLOCKS * DSA_SHAKE256_RATE / BEAT_BYTES;
  localparam int unsigned GAMMA1_17 = 1 << 17;
  localparam int unsigned GAMMA1_19 = 1 << 19;

  logic                    accept;
  logic                    beat;
  logic                    write;
  logic                    pending_q;
  logic                    rej_q;
  logic                    mask_q;
  logic                    ball_q;
  logic                    gamma19_q;
  logic [  DSA_SLOT_W-1:0] slot_q;
  logic [BEAT_COUNT_W-1:0] beat_total;
  logic [BEAT_COUNT_W-1:0] beats_q;
  logic [QUAD_COUNT_W-1:0] writes_q;
  logic                    aborted_q;
  logic                    stopped_q;
  logic [            23:0] gamma1;

  assign accept = cmd_valid && cmd_ready;
  assign beat   = bytes_valid && bytes_ready;
  assign write  = wr_valid && wr_ready;
  assign gamma1 = gamma19_q ? 24'(GAMMA1_19) : 24'(GAMMA1_17);

  always_comb begin
    if (mask_q) begin
      beat_total = BEAT_COUNT_W'((gamma19_q ? 640 : 576) / BEAT_BYTES);
    end else begin
      beat_total = BEAT_COUNT_W'(BALL_BEATS);
    end
  end

  // the running command and what it has done so far
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending_q <= 1'b0;
      rej_q <= 1'b0;
      mask_q <= 1'b0;
      ball_q <= 1'b0;
      gamma19_q <= 1'b0;
      slot_q <= '0;
      beats_q <= '0;
      writes_q <= '0;
      aborted_q <= 1'b0;
      stopped_q <= 1'b0;
    end else if (accept) begin
      pending_q <= 1'b1;
      rej_q <= cmd_op == DSA_SMP_REJ_NTT;
      mask_q <= cmd_op == DSA_SMP_MASK;
      ball_q <= cmd_op == DSA_SMP_BALL;
      gamma19_q <= dsa_gamma1_19(cmd_pset);
      slot_q <= cmd_slot;
      beats_q <= '0;
      writes_q <= '0;
      aborted_q <= 1'b0;
      stopped_q <= 1'b0;
    end else begin
      if (cmd_done) pending_q <= 1'b0;
      if (beat) beats_q <= beats_q + 1'b1;
      if (write) writes_q <= writes_q + 1'b1;
      if (pending_q && cmd_abort) aborted_q <= 1'b1;
      if (squeeze_stop) stopped_q <= 1'b1;
    end
  end

  // reset
  reset_outputs_low :
  assert property (@(posedge clk) !rst_n |-> !cmd_ready && !bytes_ready && !wr_valid);
  reset_quiet :
  assert property (@(posedge clk) !rst_n |=> !cmd_done && !cmd_flag && !squeeze_stop);

  // command handshake
  known_op :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) accept |-> cmd_op inside {DSA_SMP_REJ_NTT, DSA_SMP_MASK, DSA_SMP_BALL});
  known_pset :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) accept && cmd_op != DSA_SMP_REJ_NTT |-> cmd_pset != DSA_PSET_BAD);
  slot_in_range :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) accept |-> cmd_slot < DSA_SLOT_W'(DSA_SLOTS));
  one_command :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) accept |-> !pending_q || cmd_done);
  done_has_command :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) cmd_done |-> pending_q);
  flag_with_ball_done :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) cmd_flag |-> cmd_done && ball_q && !aborted_q);
  done_after_every_write :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) cmd_done && !aborted_q |-> writes_q == QUAD_COUNT_W'(DSA_QUADS) && !wr_valid);

  // abort
  abort_not_ready :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) cmd_abort |-> !cmd_ready);
  abort_stops_traffic :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) cmd_abort |-> !wr_valid && !bytes_ready);
  abort_ends :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) pending_q && !cmd_done && cmd_abort |=> cmd_done);

  // byte stream
  beat_in_command :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) beat |-> pending_q && !cmd_done);
  beat_full :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) beat |-> bytes_nbytes == STREAM_BYTES_W'(BEAT_BYTES));
  unbounded_no_last :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) beat && rej_q |-> !bytes_last);
  bounded_length :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) beat && !rej_q |-> beats_q < beat_total && bytes_last == (beats_q == beat_total - 1'b1));
  bounded_all_taken :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) cmd_done && !rej_q && !aborted_q |-> beats_q == beat_total);
  source_holds :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) bytes_valid && !bytes_ready && !squeeze_stop && !cmd_abort |=> bytes_valid && $stable(
      {bytes_data, bytes_nbytes, bytes_last}
  ));

  // squeeze stop: one cycle after the 256th coefficient or an abort, never on a later squeeze
  stop_one_cycle :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) squeeze_stop |=> !squeeze_stop);
  stop_once :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) squeeze_stop |-> !stopped_q);
  stop_in_rej :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) squeeze_stop |-> pending_q && rej_q);
  stop_cause :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) squeeze_stop |-> push_count == QUAD_COUNT_W'(DSA_QUADS) || $past(
      cmd_abort
  ));
  stop_blocks_beats :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) squeeze_stop |-> !bytes_ready && !cmd_ready);
  stop_before_done :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) cmd_done && rej_q && !aborted_q |-> stopped_q && !squeeze_stop);
  no_beat_after_stop :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) stopped_q |-> !bytes_ready);

  // scratchpad writes
  write_in_command :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) wr_valid |-> pending_q && !cmd_done && !aborted_q);
  write_slot :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) wr_valid |-> wr_slot == slot_q);
  write_order :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) wr_valid |-> writes_q < QUAD_COUNT_W'(DSA_QUADS) && wr_quad == writes_q[DSA_QUAD_IDX_W-1:0]);
  write_holds :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) wr_valid && !wr_ready |=> cmd_abort || (wr_valid && $stable(
      {wr_slot, wr_quad, wr_data}
  )));

  for (genvar lane = 0; lane < DSA_QUAD_COEFS; lane++) begin : g_lane
    value_below_q :
    assert property (@(posedge clk) disable iff (!$sampled(
        rst_n
    )) wr_valid |-> wr_data[lane] < dsa_coef_t'(DSA_Q));
    ball_value :
    assert property (@(posedge clk) disable iff (!$sampled(
        rst_n
    )) wr_valid &&
        ball_q |-> wr_data[lane] inside {dsa_coef_t'(0), dsa_coef_t'(1), dsa_coef_t'(DSA_Q - 1)});
    mask_value :
    assert property (@(posedge clk) disable iff (!$sampled(
        rst_n
    )) wr_valid &&
        mask_q |-> 24'(wr_data[lane]) <= gamma1 || 24'(wr_data[lane]) > 24'(DSA_Q) - gamma1);
  end

  // internal bounds
  window_bound :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) window_count <= COUNT_W'(WINDOW_BYTES));
  queue_bound :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) fifo_count <= FIFO_COUNT_W'(FIFO_DEPTH));
  no_push_when_full :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) push |-> fifo_count < FIFO_COUNT_W'(FIFO_DEPTH) || write);
  push_bound :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) push_count <= QUAD_COUNT_W'(DSA_QUADS) && (push -> push_count < QUAD_COUNT_W'(DSA_QUADS)));
  held_bound :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) held_count <= 2'd3);

  // coverage
  cover_write_stall :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) wr_valid && !wr_ready);
  cover_queue_full :
  cover property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) fifo_count == FIFO_COUNT_W'(FIFO_DEPTH));
  cover_stop :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) squeeze_stop && !aborted_q);
  cover_abort_rej :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) cmd_done && aborted_q && rej_q);
  cover_abort_mask :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) cmd_done && aborted_q && mask_q);
  cover_abort_ball :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) cmd_done && aborted_q && ball_q);
  cover_ball_short :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) cmd_flag);

endmodule

bind dpq_dsa_sampler dpq_dsa_sampler_chk #(
    .WINDOW_BYTES(WINDOW_BYTES),
    .FIFO_DEPTH  (FIFO_DEPTH)
) u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .cmd_valid(cmd.valid),
    .cmd_ready(cmd.ready),
    .cmd_op(cmd.cmd.op),
    .cmd_pset(cmd.cmd.pset),
    .cmd_slot(cmd.cmd.slot_c),
    .cmd_done(cmd.done),
    .cmd_flag(cmd.flag),
    .cmd_abort(cmd.abort),
    .bytes_valid(bytes.valid),
    .bytes_ready(bytes.ready),
    .bytes_data(bytes.data),
    .bytes_nbytes(bytes.nbytes),
    .bytes_last(bytes.last),
    .squeeze_stop(squeeze_stop),
    .wr_valid(wr.valid),
    .wr_ready(wr.ready),
    .wr_slot(wr.slot),
    .wr_quad(wr.quad),
    .wr_data(wr.data),
    .window_count(window_count_q),
    .fifo_count(fifo_count_q),
    .push(push),
    .push_count(push_count_q),
    .held_count(held_count_q)
);
`endif
