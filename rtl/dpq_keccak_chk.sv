`ifndef SYNTHESIS
module dpq_keccak_chk
  import dpq_pkg::*;
  import dpq_keccak_pkg::*;
(
    input logic                           clk,
    input logic                           rst_n,
    input logic                           cmd_valid,
    input logic                           cmd_ready,
    input logic [                    3:0] cmd_op,
    input logic                           cmd_ctx,
    input logic [              LEN_W-1:0] cmd_len,
    input logic                           done,
    input logic                           done_ctx,
    input logic                           done_flag,
    input logic [            NUM_CTX-1:0] abort,
    input logic                           absorb_valid,
    input logic                           absorb_ready,
    input logic [           STREAM_W-1:0] absorb_data,
    input logic [     STREAM_BYTES_W-1:0] absorb_nbytes,
    input logic                           absorb_last,
    input logic                           squeeze_valid,
    input logic                           squeeze_ready,
    input logic [           STREAM_W-1:0] squeeze_data,
    input logic [     STREAM_BYTES_W-1:0] squeeze_nbytes,
    input logic                           squeeze_last,
    input logic                           squeeze_stop,
    input logic [                    1:0] phase,
    input logic                           active,
    input logic [     KECCAK_ROUND_W-1:0] round,
    input logic [KECCAK_LANE_INDEX_W-1:0] rate_lanes,
    input logic [KECCAK_LANE_INDEX_W-1:0] write_lane,
    input logic [KECCAK_LANE_INDEX_W-1:0] out_lanes
);

  localparam logic [1:0] PHASE_IDLE = 2'd0;
  localparam logic [1:0] PHASE_ABSORB = 2'd1;
  localparam logic [1:0] PHASE_SQUEEZE = 2'd2;
  localparam logic [STREAM_BYTES_W-1:0] FULL_BEAT = STREAM_BYTES_W'(KECCAK_LANE_BYTES);

  logic             accept;
  logic             absorb_fire;
  logic             squeeze_fire;
  logic             busy;
  logic             current_ctx;
  logic             unbounded;
  logic [LEN_W-1:0] out_length;
  logic [LEN_W-1:0] out_sent;
  logic             message_taken;
  logic [LEN_W-1:0] beat_total;
  logic             end_event;
  logic [      1:0] phase_past;
  logic             squeeze_entered;

  assign accept = cmd_valid && cmd_ready;
  assign absorb_fire = absorb_valid && absorb_ready;
  assign squeeze_fire = squeeze_valid && squeeze_ready;
  assign beat_total = out_sent + LEN_W'(squeeze_nbytes);
  assign end_event = (squeeze_fire && squeeze_last) || abort[current_ctx] ||
      (unbounded && squeeze_stop);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      phase_past <= PHASE_IDLE;
    end else begin
      phase_past <= phase;
    end
  end

  assign squeeze_entered = phase == PHASE_SQUEEZE && phase_past != PHASE_SQUEEZE;

  // command tracking
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy <= 1'b0;
      current_ctx <= 1'b0;
      unbounded <= 1'b0;
      out_length <= '0;
      out_sent <= '0;
      message_taken <= 1'b0;
    end else begin
      if (accept) begin
        busy <= 1'b1;
        current_ctx <= cmd_ctx;
        unbounded <= cmd_len == '0;
        out_length <= cmd_len;
        out_sent <= '0;
        message_taken <= 1'b0;
      end else begin
        if (done) busy <= 1'b0;
        if (squeeze_fire) out_sent <= beat_total;
        if (absorb_fire && absorb_last) message_taken <= 1'b1;
      end
    end
  end

  // command handshake
  a_one_command :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) accept |-> !busy || done);
  a_done_taken :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) done |-> busy);
  a_done_ctx :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) done |-> done_ctx == current_ctx);
  a_done_flag :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) done |-> !done_flag);
  a_known_op :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) accept |-> cmd_op <= 4'(KEC_SHAKE256));
  a_done_cause :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) done |-> $past(end_event));

  // ends of a command
  a_done_after_last :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) squeeze_fire && squeeze_last |=> done);
  a_abort_ends :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) busy && !done && abort[current_ctx] |=> done && !absorb_ready && !squeeze_valid);
  a_stop_ends :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) phase == PHASE_SQUEEZE && unbounded && squeeze_stop |=> done && !squeeze_valid);
  a_stop_low_at_squeeze :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) squeeze_entered && unbounded |-> !squeeze_stop || abort[current_ctx]);

  // absorb side
  a_absorb_busy :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) absorb_ready |-> busy && !done);
  a_absorb_after_last :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) absorb_ready |-> !message_taken);
  a_absorb_full_beat :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) absorb_valid && !absorb_last |-> absorb_nbytes == FULL_BEAT);
  a_absorb_short_beat :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) absorb_valid && absorb_last |-> absorb_nbytes <= FULL_BEAT);
  a_absorb_hold :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) absorb_valid && !absorb_ready && abort == '0 |=> absorb_valid && $stable(
      {absorb_data, absorb_nbytes, absorb_last}
  ));

  // squeeze side
  a_squeeze_busy :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) squeeze_valid |-> busy && !done);
  a_squeeze_after_message :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) squeeze_valid |-> message_taken);
  a_squeeze_hold :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) squeeze_valid && !squeeze_ready && !abort[current_ctx] &&
      !(unbounded && squeeze_stop) |=> squeeze_valid && $stable(
      {squeeze_data, squeeze_nbytes, squeeze_last}
  ));
  a_squeeze_beat :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) squeeze_valid |-> squeeze_nbytes != '0 && squeeze_nbytes <= FULL_BEAT &&
      (squeeze_last || squeeze_nbytes == FULL_BEAT));
  a_squeeze_unbounded :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) squeeze_valid && unbounded |-> !squeeze_last);
  a_squeeze_length :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) squeeze_valid &&
      !unbounded |-> beat_total <= out_length && squeeze_last == (beat_total == out_length));

  // internal invariants
  a_round_range :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) round < KECCAK_ROUND_W'(KECCAK_ROUNDS) && (active || round == '0));
  a_rate :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) phase != PHASE_IDLE |-> rate_lanes inside {5'd9, 5'd17, 5'd21});
  a_write_lane :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) phase == PHASE_ABSORB |-> write_lane < rate_lanes);
  a_out_lanes :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) out_lanes <= rate_lanes && (phase == PHASE_SQUEEZE || out_lanes == '0));
  a_phase :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) phase != 2'd3 && (cmd_ready -> phase == PHASE_IDLE));

  // scenarios
  c_stop_withdraws :
  cover property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) squeeze_valid && !squeeze_ready && unbounded && squeeze_stop);
  c_abort_absorbing :
  cover property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) phase == PHASE_ABSORB && abort[current_ctx] && active);
  c_abort_squeezing :
  cover property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) phase == PHASE_SQUEEZE && abort[current_ctx] && active);
  c_absorb_while_permuting :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) absorb_fire && active);
  c_squeeze_while_permuting :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) squeeze_fire && active);

endmodule

bind dpq_keccak dpq_keccak_chk u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .cmd_valid(cmd.valid),
    .cmd_ready(cmd.ready),
    .cmd_op(cmd.cmd.op),
    .cmd_ctx(cmd.cmd.ctx),
    .cmd_len(cmd.cmd.len),
    .done(cmd.done),
    .done_ctx(cmd.done_ctx),
    .done_flag(cmd.done_flag),
    .abort(cmd.abort),
    .absorb_valid(absorb.valid),
    .absorb_ready(absorb.ready),
    .absorb_data(absorb.data),
    .absorb_nbytes(absorb.nbytes),
    .absorb_last(absorb.last),
    .squeeze_valid(squeeze.valid),
    .squeeze_ready(squeeze.ready),
    .squeeze_data(squeeze.data),
    .squeeze_nbytes(squeeze.nbytes),
    .squeeze_last(squeeze.last),
    .squeeze_stop(squeeze_stop),
    .phase(phase_q),
    .active(active_q),
    .round(round_q),
    .rate_lanes(rate_lanes_q),
    .write_lane(write_lane_q),
    .out_lanes(out_lanes_q)
);
`endif
