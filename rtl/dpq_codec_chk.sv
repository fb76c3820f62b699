`ifndef SYNTHESIS
module dpq_codec_chk
  import dpq_pkg::*;
#(
    parameter  int unsigned RSP_DEPTH = 8,
    localparam int unsigned CREDIT_W  = $clog2(RSP_DEPTH + 1)
) (
    input logic                                   clk,
    input logic                                   rst_n,
    input logic                                   cmd_valid,
    input logic                                   cmd_ready,
    input logic [               3:0]              cmd_op,
    input logic                                   cmd_ctx,
    input logic [        SLOT_W-1:0]              cmd_slot_a,
    input logic [        SLOT_W-1:0]              cmd_slot_b,
    input logic                                   cmd_check,
    input logic [               3:0]              cmd_d,
    input logic [       NUM_CTX-1:0]              cmd_abort,
    input logic                                   cmd_done,
    input logic                                   cmd_done_ctx,
    input logic                                   cmd_done_flag,
    input logic                                   in_valid,
    input logic                                   in_ready,
    input logic [      STREAM_W-1:0]              in_data,
    input logic [STREAM_BYTES_W-1:0]              in_nbytes,
    input logic                                   out_valid,
    input logic                                   out_ready,
    input logic [      STREAM_W-1:0]              out_data,
    input logic [STREAM_BYTES_W-1:0]              out_nbytes,
    input logic                                   out_last,
    input logic                                   wr_valid,
    input logic                                   wr_ready,
    input logic                                   wr_part,
    input logic [        SLOT_W-1:0]              wr_slot,
    input logic [         LANES-1:0]              wr_en,
    input logic [         LANES-1:0][SADDR_W-1:0] wr_addr,
    input logic [         LANES-1:0][ COEF_W-1:0] wr_data,
    input logic                                   rd_valid,
    input logic                                   rd_ready,
    input logic                                   rd_part,
    input logic [        SLOT_W-1:0]              rd_slot,
    input logic [         LANES-1:0][SADDR_W-1:0] rd_addr,
    input logic                                   rsp_valid,
    input logic [      CREDIT_W-1:0]              queue_count,
    input logic                                   queue_push,
    input logic                                   queue_pop
);

  localparam int unsigned BEAT_BYTES = STREAM_W / 8;
  localparam int unsigned D_MAX = 12;
  localparam int unsigned BEATS_W = 6;

  logic                             accept;
  logic                             in_beat;
  logic                             out_beat;
  logic                             pending_q;
  logic                             pending_ctx_q;
  logic [         3:0]              pending_op_q;
  logic                             pending_flag_q;
  logic [ BEATS_W-1:0]              pending_beats_q;
  logic                             aborted_q;
  logic [ BEATS_W-1:0]              in_beats_q;
  logic [ BEATS_W-1:0]              out_beats_q;
  logic [CREDIT_W-1:0]              outstanding_q;
  logic [ BEATS_W-1:0]              cmd_beats;
  logic                             decoding;
  logic                             encoding;
  logic                             writing;
  logic                             reading;

  logic                             in_wait_q;
  logic [STREAM_W-1:0]              in_data_q;
  logic                             out_wait_q;
  logic [STREAM_W-1:0]              out_data_q;
  logic                             out_last_q;
  logic                             wr_wait_q;
  logic                             wr_part_q;
  logic [  SLOT_W-1:0]              wr_slot_q;
  logic [   LANES-1:0]              wr_en_q;
  logic [   LANES-1:0][SADDR_W-1:0] wr_addr_q;
  logic [   LANES-1:0][ COEF_W-1:0] wr_data_q;
  logic                             rd_wait_q;
  logic                             rd_part_q;
  logic [  SLOT_W-1:0]              rd_slot_q;
  logic [   LANES-1:0][SADDR_W-1:0] rd_addr_q;
  logic [   LANES-1:0][ BANK_W-1:0] wr_bank;
  logic [   LANES-1:0][ BANK_W-1:0] rd_bank;

  assign accept = cmd_valid && cmd_ready;
  assign in_beat = in_valid && in_ready;
  assign out_beat = out_valid && out_ready;
  assign cmd_beats = (cmd_d == '0 || cmd_d > 4'(D_MAX)) ? BEATS_W'(4 * D_MAX) : BEATS_W'(4 * cmd_d);
  assign decoding = pending_q && pending_op_q == COD_DECODE;
  assign encoding = pending_q && pending_op_q == COD_ENCODE;
  assign writing = pending_q && (pending_op_q == COD_DECODE || pending_op_q == COD_DECOMPRESS);
  assign reading = pending_q && pending_op_q != COD_DECODE;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending_q <= 1'b0;
      pending_ctx_q <= 1'b0;
      pending_op_q <= '0;
      pending_flag_q <= 1'b0;
      pending_beats_q <= '0;
      aborted_q <= 1'b0;
      in_beats_q <= '0;
      out_beats_q <= '0;
      outstanding_q <= '0;
    end else begin
      if (accept) begin
        pending_q <= 1'b1;
        pending_ctx_q <= cmd_ctx;
        pending_op_q <= cmd_op;
        pending_flag_q <= cmd_op == COD_COMPARE || (cmd_op == COD_DECODE && cmd_check &&
                                                    cmd_d == 4'(D_MAX));
        pending_beats_q <= cmd_beats;
        aborted_q <= cmd_abort[cmd_ctx];
        in_beats_q <= '0;
        out_beats_q <= '0;
      end else begin
        if (cmd_done) begin
          pending_q <= 1'b0;
        end
        if (pending_q && cmd_abort[pending_ctx_q]) begin
          aborted_q <= 1'b1;
        end
        in_beats_q  <= in_beats_q + BEATS_W'(in_beat);
        out_beats_q <= out_beats_q + BEATS_W'(out_beat);
      end
      outstanding_q <= outstanding_q + CREDIT_W'(rd_valid && rd_ready) - CREDIT_W'(rsp_valid);
    end
  end

  // previous-cycle copies
  always_ff @(posedge clk) begin
    in_wait_q <= rst_n && in_valid && !in_ready && pending_q && !cmd_done &&
        !cmd_abort[pending_ctx_q];
    in_data_q <= in_data;
    out_wait_q <= rst_n && out_valid && !out_ready;
    out_data_q <= out_data;
    out_last_q <= out_last;
    wr_wait_q <= rst_n && wr_valid && !wr_ready;
    wr_part_q <= wr_part;
    wr_slot_q <= wr_slot;
    wr_en_q <= wr_en;
    wr_addr_q <= wr_addr;
    wr_data_q <= wr_data;
    rd_wait_q <= rst_n && rd_valid && !rd_ready;
    rd_part_q <= rd_part;
    rd_slot_q <= rd_slot;
    rd_addr_q <= rd_addr;
  end

  // command handshake
  done_has_command :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) cmd_done |-> pending_q);
  done_context :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) cmd_done |-> cmd_done_ctx == pending_ctx_q);
  done_flag_use :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) cmd_done && cmd_done_flag |-> pending_flag_q);
  one_command :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) accept |-> !pending_q || cmd_done);
  valid_op :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) accept |-> cmd_op <= COD_DECOMPRESS);
  valid_d :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) accept |-> cmd_d >= 4'd1 && cmd_d <= 4'(D_MAX));
  valid_slots :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) accept |-> cmd_slot_a < SLOT_W'(SLOTS) && cmd_slot_b < SLOT_W'(SLOTS));
  reset_quiet :
  assert property (@(posedge clk)
      !rst_n |=> !cmd_done && !out_valid && !wr_valid && !rd_valid && !in_ready);

  // input stream
  in_only_decode :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) in_beat |-> decoding && !cmd_done);
  in_full_beats :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) in_beat |-> in_nbytes == STREAM_BYTES_W'(BEAT_BYTES));
  in_source_holds :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) in_wait_q |-> in_valid && in_data == in_data_q);
  in_exact_length :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) cmd_done && decoding && !aborted_q |-> in_beats_q == pending_beats_q);

  // output stream
  out_only_encode :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) out_valid |-> encoding);
  out_full_beats :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) out_valid |-> out_nbytes == STREAM_BYTES_W'(BEAT_BYTES));
  out_holds :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) out_wait_q |-> out_valid && out_data == out_data_q && out_last == out_last_q);
  out_last_at_end :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) out_valid |-> out_last == (out_beats_q == pending_beats_q - 1'b1));
  out_exact_length :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) cmd_done && encoding && !aborted_q |-> out_beats_q == pending_beats_q);

  // scratchpad writes
  write_in_command :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) wr_valid |-> writing && !cmd_done);
  write_all_lanes :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) wr_valid |-> wr_en == '1);
  write_holds :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) wr_wait_q |-> wr_valid && wr_part == wr_part_q && wr_slot == wr_slot_q && wr_en == wr_en_q &&
      wr_addr == wr_addr_q && wr_data == wr_data_q);
  write_partition :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) wr_valid |-> wr_part == pending_ctx_q);

  // scratchpad reads
  read_in_command :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) rd_valid |-> reading && !cmd_done);
  read_holds :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) rd_wait_q |-> rd_valid && rd_part == rd_part_q && rd_slot == rd_slot_q &&
      rd_addr == rd_addr_q);
  read_partition :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) rd_valid |-> rd_part == pending_ctx_q);
  reads_bounded :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) outstanding_q <= CREDIT_W'(RSP_DEPTH));
  response_expected :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) rsp_valid |-> outstanding_q != '0);
  reads_drained :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) cmd_done |-> outstanding_q == '0);

  // response queue
  queue_no_overflow :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) queue_push && !queue_pop |-> queue_count < CREDIT_W'(RSP_DEPTH));
  queue_no_underflow :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) queue_pop |-> queue_count != '0);

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    assign wr_bank[lane] = spad_bank(wr_slot, wr_addr[lane]);
    assign rd_bank[lane] = spad_bank(rd_slot, rd_addr[lane]);
    value_below_q :
    assert property (@(posedge clk) disable iff (!$sampled(
        rst_n
    )) wr_valid && wr_en[lane] |-> wr_data[lane] < COEF_W'(Q));
    for (genvar other = lane + 1; other < LANES; other++) begin : g_other
      write_banks :
      assert property (@(posedge clk) disable iff (!$sampled(
          rst_n
      )) wr_valid && wr_en[lane] && wr_en[other] |-> wr_bank[lane] != wr_bank[other]);
      read_banks :
      assert property (@(posedge clk) disable iff (!$sampled(
          rst_n
      )) rd_valid |-> rd_bank[lane] != rd_bank[other]);
    end
  end

  // coverage
  cover_queue_full :
  cover property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) queue_count == CREDIT_W'(RSP_DEPTH));
  cover_out_stall :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) out_valid && !out_ready);
  cover_flag :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) cmd_done && cmd_done_flag);

endmodule

bind dpq_codec dpq_codec_chk u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .cmd_valid(cmd.valid),
    .cmd_ready(cmd.ready),
    .cmd_op(cmd.cmd.op),
    .cmd_ctx(cmd.cmd.ctx),
    .cmd_slot_a(cmd.cmd.slot_a),
    .cmd_slot_b(cmd.cmd.slot_b),
    .cmd_check(cmd.cmd.check),
    .cmd_d(cmd.cmd.d),
    .cmd_abort(cmd.abort),
    .cmd_done(cmd.done),
    .cmd_done_ctx(cmd.done_ctx),
    .cmd_done_flag(cmd.done_flag),
    .in_valid(in_bytes.valid),
    .in_ready(in_bytes.ready),
    .in_data(in_bytes.data),
    .in_nbytes(in_bytes.nbytes),
    .out_valid(out_bytes.valid),
    .out_ready(out_bytes.ready),
    .out_data(out_bytes.data),
    .out_nbytes(out_bytes.nbytes),
    .out_last(out_bytes.last),
    .wr_valid(spad.wr_valid),
    .wr_ready(spad.wr_ready),
    .wr_part(spad.wr_part),
    .wr_slot(spad.wr_slot),
    .wr_en(spad.wr_en),
    .wr_addr(spad.wr_addr),
    .wr_data(spad.wr_data),
    .rd_valid(spad.rd_valid),
    .rd_ready(spad.rd_ready),
    .rd_part(spad.rd_part),
    .rd_slot(spad.rd_slot),
    .rd_addr(spad.rd_addr),
    .rsp_valid(spad.rsp_valid),
    .queue_count(rsp_count),
    .queue_push(spad.rsp_valid && !cut_q),
    .queue_pop(rsp_pop)
);
`endif
