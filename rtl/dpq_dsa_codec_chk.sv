`ifndef SYNTHESIS
module dpq_dsa_codec_chk
  import dpq_dsa_pkg::*;
#(
    parameter  int unsigned READ_DEPTH = 8,
    localparam int unsigned COUNT_W    = $clog2(READ_DEPTH + 1),
    localparam int unsigned BEAT_W     = dpq_pkg::STREAM_W,
    localparam int unsigned NBYTES_W   = dpq_pkg::STREAM_BYTES_W
) (
    input logic                                               clk,
    input logic                                               rst_n,
    input logic                                               cmd_valid,
    input logic                                               cmd_ready,
    input dsa_cmd_t                                           cmd,
    input logic                                               cmd_abort,
    input logic                                               cmd_done,
    input logic                                               cmd_flag,
    input logic                                               in_valid,
    input logic                                               in_ready,
    input logic                                               out_valid,
    input logic                                               out_ready,
    input logic      [        BEAT_W-1:0]                     out_data,
    input logic      [      NBYTES_W-1:0]                     out_nbytes,
    input logic                                               out_last,
    input logic      [               2:0]                     rd_req_valid,
    input logic      [               2:0]                     rd_req_ready,
    input logic      [               2:0][    DSA_SLOT_W-1:0] rd_req_slot,
    input logic      [               2:0][DSA_QUAD_IDX_W-1:0] rd_req_quad,
    input logic      [               2:0]                     rd_rsp_valid,
    input logic      [               2:0]                     queue_pop,
    input logic      [               2:0][       COUNT_W-1:0] queue_count,
    input logic                                               wr_valid,
    input logic                                               wr_ready,
    input logic      [    DSA_SLOT_W-1:0]                     wr_slot,
    input logic      [DSA_QUAD_IDX_W-1:0]                     wr_quad,
    input dsa_quad_t                                          wr_data
);

  localparam int unsigned BEAT_BYTES = BEAT_W / 8;
  localparam int unsigned COUNT_MAX_W = 8;
  localparam int unsigned FLIGHT_W = 3;

  logic                                                 accept;
  logic                                                 in_beat;
  logic                                                 out_beat;
  logic                                                 wr_beat;
  logic        [               2:0]                     rd_taken;

  // command being run
  logic                                                 pending_q;
  dsa_cod_op_e                                          pending_op_q;
  dsa_pset_e                                            pending_pset_q;
  logic        [               2:0][    DSA_SLOT_W-1:0] pending_slots_q;
  logic                                                 pending_last_q;
  logic                                                 aborted_q;
  logic        [   COUNT_MAX_W-1:0]                     in_beats_q;
  logic        [   COUNT_MAX_W-1:0]                     out_beats_q;
  logic        [     DSA_QUADS-1:0]                     written_q;
  logic        [               2:0][  DSA_QUAD_IDX_W:0] requested_q;
  logic        [               2:0][      FLIGHT_W-1:0] flight_q;
  logic        [   COUNT_MAX_W-1:0]                     in_expected;
  logic        [   COUNT_MAX_W-1:0]                     out_expected;
  logic        [               2:0]                     lane_used;
  logic                                                 unpacking;
  logic                                                 streaming;
  logic                                                 flag_op;
  dsa_cod_op_e                                          op;
  dsa_pset_e                                            pset;

  // previous-cycle copies
  logic                                                 out_wait_q;
  logic        [        BEAT_W-1:0]                     out_data_q;
  logic        [      NBYTES_W-1:0]                     out_nbytes_q;
  logic                                                 out_last_q;
  logic                                                 wr_wait_q;
  logic        [    DSA_SLOT_W-1:0]                     wr_slot_q;
  logic        [DSA_QUAD_IDX_W-1:0]                     wr_quad_q;
  dsa_quad_t                                            wr_data_q;
  logic        [               2:0]                     rd_wait_q;
  logic        [               2:0][    DSA_SLOT_W-1:0] rd_slot_q;
  logic        [               2:0][DSA_QUAD_IDX_W-1:0] rd_quad_q;

  assign accept = cmd_valid && cmd_ready;
  assign in_beat = in_valid && in_ready;
  assign out_beat = out_valid && out_ready;
  assign wr_beat = wr_valid && wr_ready;
  assign rd_taken = rd_req_valid & rd_req_ready;
  assign op = pending_op_q;
  assign pset = pending_pset_q;

  // expected sizes
  always_comb begin
    in_expected = '0;
    out_expected = '0;
    lane_used = '0;
    unique case (op)
      DSA_COD_UNPACK_ETA: in_expected = (pset == DSA_PSET_65) ? 8'd16 : 8'd12;
      DSA_COD_UNPACK_T0: in_expected = 8'd52;
      DSA_COD_W1_ENCODE: begin
        out_expected = (pset == DSA_PSET_44) ? 8'd24 : 8'd16;
        lane_used = 3'b001;
      end
      DSA_COD_CHECK_Z: lane_used = 3'b001;
      DSA_COD_HINT: lane_used = 3'b111;
      DSA_COD_PACK_Z: begin
        out_expected = (pset == DSA_PSET_44) ? 8'd72 : 8'd80;
        lane_used = 3'b001;
      end
      DSA_COD_PACK_HINT: out_expected = (pset == DSA_PSET_65) ? 8'd8 : 8'd11;
      default: ;
    endcase
  end

  assign unpacking = pending_q && (op == DSA_COD_UNPACK_ETA || op == DSA_COD_UNPACK_T0);
  assign streaming = pending_q && (op == DSA_COD_W1_ENCODE || op == DSA_COD_PACK_Z ||
                                   op == DSA_COD_PACK_HINT);
  assign flag_op = op == DSA_COD_UNPACK_ETA || op == DSA_COD_CHECK_Z || op == DSA_COD_HINT;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending_q <= 1'b0;
      pending_op_q <= DSA_COD_UNPACK_ETA;
      pending_pset_q <= DSA_PSET_44;
      pending_slots_q <= '0;
      pending_last_q <= 1'b0;
      aborted_q <= 1'b0;
      in_beats_q <= '0;
      out_beats_q <= '0;
      written_q <= '0;
      requested_q <= '0;
    end else if (accept) begin
      pending_q <= 1'b1;
      pending_op_q <= dsa_cod_op_e'(cmd.op);
      pending_pset_q <= cmd.pset;
      pending_slots_q <= {cmd.slot_c, cmd.slot_b, cmd.slot_a};
      pending_last_q <= cmd.last;
      aborted_q <= 1'b0;
      in_beats_q <= '0;
      out_beats_q <= '0;
      written_q <= '0;
      requested_q <= '0;
    end else begin
      if (cmd_done) begin
        pending_q <= 1'b0;
      end
      if (pending_q && cmd_abort) begin
        aborted_q <= 1'b1;
      end
      in_beats_q  <= in_beats_q + COUNT_MAX_W'(in_beat);
      out_beats_q <= out_beats_q + COUNT_MAX_W'(out_beat);
      if (wr_beat) begin
        written_q[wr_quad] <= 1'b1;
      end
      for (int lane = 0; lane < 3; lane++) begin
        requested_q[lane] <= requested_q[lane] + (DSA_QUAD_IDX_W + 1)'(rd_taken[lane]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flight_q <= '0;
    end else begin
      for (int lane = 0; lane < 3; lane++) begin
        flight_q[lane] <= flight_q[lane] + FLIGHT_W'(rd_taken[lane]) -
            FLIGHT_W'(rd_rsp_valid[lane]);
      end
    end
  end

  always_ff @(posedge clk) begin
    out_wait_q <= rst_n && out_valid && !out_ready;
    out_data_q <= out_data;
    out_nbytes_q <= out_nbytes;
    out_last_q <= out_last;
    wr_wait_q <= rst_n && wr_valid && !wr_ready;
    wr_slot_q <= wr_slot;
    wr_quad_q <= wr_quad;
    wr_data_q <= wr_data;
    rd_wait_q <= {3{rst_n}} & rd_req_valid & ~rd_req_ready;
    rd_slot_q <= rd_req_slot;
    rd_quad_q <= rd_req_quad;
  end

  // reset
  reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !cmd_ready && !cmd_done && !in_ready && !out_valid &&
                   !wr_valid && rd_req_valid == '0);

  // commands
  done_has_command :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) cmd_done |-> pending_q);
  one_command :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) accept |-> !pending_q || cmd_done);
  known_op :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) accept |-> cmd.op <= DSA_COD_PACK_HINT);
  known_pset :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) accept |-> cmd.pset != DSA_PSET_BAD);
  hint_row :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) accept && cmd.op == DSA_COD_HINT |-> 4'(cmd.row) < dsa_k(
      cmd.pset
  ) && (!cmd.first || cmd.row == '0));
  no_ready_in_abort :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) cmd_abort |-> !cmd_ready);
  flag_of_check :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) cmd_done && cmd_flag |-> flag_op);

  // sk bytes in
  in_in_command :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) in_ready |-> unpacking && !cmd_done);
  in_exact_length :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) cmd_done && unpacking && !aborted_q |-> in_beats_q == in_expected);

  // stream out
  out_in_command :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) out_valid |-> streaming && !cmd_done);
  out_not_in_abort :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) out_valid |-> !cmd_abort);
  out_holds :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) out_wait_q && !cmd_abort |-> out_valid && out_data == out_data_q &&
      out_nbytes == out_nbytes_q && out_last == out_last_q);
  out_full_beats :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) out_valid && !(op == DSA_COD_PACK_HINT && out_last) |-> out_nbytes == NBYTES_W'(BEAT_BYTES));
  out_short_beat :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) out_valid && out_last |-> out_nbytes != '0 && out_nbytes <= NBYTES_W'(BEAT_BYTES));
  out_last_at_end :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) out_valid |-> out_last ==
      ((out_beats_q == out_expected - 1'b1) &&
       (op == DSA_COD_PACK_HINT || (op == DSA_COD_W1_ENCODE && pending_last_q))));
  out_exact_length :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) cmd_done && streaming && !aborted_q |-> out_beats_q == out_expected);

  // scratchpad writes
  write_in_command :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) wr_valid |-> unpacking && !cmd_done);
  write_slot :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) wr_valid |-> wr_slot == pending_slots_q[2]);
  write_holds :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) wr_wait_q |-> wr_valid && wr_slot == wr_slot_q && wr_quad == wr_quad_q &&
      wr_data == wr_data_q);
  write_once :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) wr_beat |-> !written_q[wr_quad]);
  write_all :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) cmd_done && unpacking && !aborted_q |-> written_q == '1);

  for (genvar coef = 0; coef < DSA_QUAD_COEFS; coef++) begin : g_coef
    write_below_q :
    assert property (@(posedge clk) disable iff (!$sampled(
        rst_n
    )) wr_valid |-> wr_data[coef] < DSA_COEF_W'(DSA_Q));
  end

  // scratchpad reads and response queues
  for (genvar lane = 0; lane < 3; lane++) begin : g_read
    read_in_command :
    assert property (@(posedge clk) disable iff (!$sampled(
        rst_n
    )) rd_req_valid[lane] |-> pending_q && lane_used[lane] && !cmd_done);
    read_holds :
    assert property (@(posedge clk) disable iff (!$sampled(
        rst_n
    )) rd_wait_q[lane] |-> rd_req_valid[lane] && rd_req_slot[lane] == rd_slot_q[lane] &&
        rd_req_quad[lane] == rd_quad_q[lane]);
    read_slot :
    assert property (@(posedge clk) disable iff (!$sampled(
        rst_n
    )) rd_req_valid[lane] |-> rd_req_slot[lane] == pending_slots_q[lane]);
    read_in_order :
    assert property (@(posedge clk) disable iff (!$sampled(
        rst_n
    )) rd_req_valid[lane] |-> (DSA_QUAD_IDX_W + 1)'(rd_req_quad[lane]) == requested_q[lane]);
    response_expected :
    assert property (@(posedge clk) disable iff (!$sampled(
        rst_n
    )) rd_rsp_valid[lane] |-> flight_q[lane] != '0);
    reads_drained :
    assert property (@(posedge clk) disable iff (!$sampled(
        rst_n
    )) cmd_done |-> flight_q[lane] == '0 && !rd_req_valid[lane]);
    queue_bounded :
    assert property (@(posedge clk) disable iff (!$sampled(
        rst_n
    )) queue_count[lane] <= COUNT_W'(READ_DEPTH));
    queue_no_underflow :
    assert property (@(posedge clk) disable iff (!$sampled(
        rst_n
    )) queue_pop[lane] |-> queue_count[lane] != '0);
  end

  // coverage
  cover_out_stall :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) out_valid && !out_ready);
  cover_write_stall :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) wr_valid && !wr_ready);
  cover_queue_full :
  cover property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) queue_count[0] == COUNT_W'(READ_DEPTH));
  cover_flag :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) cmd_done && cmd_flag);
  cover_abort :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) cmd_done && aborted_q);

endmodule

bind dpq_dsa_codec dpq_dsa_codec_chk u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .cmd_valid(cmd.valid),
    .cmd_ready(cmd.ready),
    .cmd(cmd.cmd),
    .cmd_abort(cmd.abort),
    .cmd_done(cmd.done),
    .cmd_flag(cmd.flag),
    .in_valid(in.valid),
    .in_ready(in.ready),
    .out_valid(out.valid),
    .out_ready(out.ready),
    .out_data(out.data),
    .out_nbytes(out.nbytes),
    .out_last(out.last),
    .rd_req_valid({rd_c.req_valid, rd_b.req_valid, rd_a.req_valid}),
    .rd_req_ready({rd_c.req_ready, rd_b.req_ready, rd_a.req_ready}),
    .rd_req_slot({rd_c.req_slot, rd_b.req_slot, rd_a.req_slot}),
    .rd_req_quad({rd_c.req_quad, rd_b.req_quad, rd_a.req_quad}),
    .rd_rsp_valid({rd_c.rsp_valid, rd_b.rsp_valid, rd_a.rsp_valid}),
    .queue_pop({pop_bc, pop_bc, pop_a}),
    .queue_count({u_read_c.count_q, u_read_b.count_q, u_read_a.count_q}),
    .wr_valid(wr.valid),
    .wr_ready(wr.ready),
    .wr_slot(wr.slot),
    .wr_quad(wr.quad),
    .wr_data(wr.data)
);
`endif
