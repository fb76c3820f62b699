`ifndef SYNTHESIS
module dpq_dsa_poly_chk
  import dpq_dsa_pkg::*;
#(
    parameter int unsigned WRITE_LATENCY = 9,
    parameter int unsigned FIFO_DEPTH = 16,
    parameter int unsigned DONE_BOUND = 300,
    parameter int unsigned ABORT_BOUND = 16
) (
    input logic clk,
    input logic rst_n,
    input logic cmd_valid,
    input logic cmd_ready,
    input logic [3:0] cmd_op,
    input logic [DSA_SLOT_W-1:0] cmd_slot_a,
    input logic [DSA_SLOT_W-1:0] cmd_slot_b,
    input logic [DSA_SLOT_W-1:0] cmd_slot_c,
    input logic cmd_done,
    input logic cmd_flag,
    input logic cmd_abort,
    input logic [2:0] rd_req_valid,
    input logic [2:0] rd_req_ready,
    input logic [2:0][DSA_SLOT_W-1:0] rd_req_slot,
    input logic [2:0][DSA_QUAD_IDX_W-1:0] rd_req_quad,
    input logic [2:0] rd_rsp_valid,
    input logic [1:0] wr_valid,
    input logic [1:0] wr_ready,
    input logic [1:0][DSA_SLOT_W-1:0] wr_slot,
    input logic [1:0][DSA_QUAD_IDX_W-1:0] wr_quad,
    input dsa_quad_t [1:0] wr_data
);

  localparam int unsigned READ_LANES = 3;
  localparam int unsigned WRITE_LANES = 2;
  localparam int unsigned FIFO_W = $clog2(FIFO_DEPTH);
  localparam logic [FIFO_W:0] FIFO_LIMIT = (FIFO_W + 1)'(FIFO_DEPTH);
  localparam logic [DSA_SLOT_W-1:0] SLOT_LIMIT = DSA_SLOT_W'(DSA_SLOTS);
  localparam dsa_coef_t COEF_LIMIT = DSA_COEF_W'(DSA_Q);
  localparam int NEVER = -1000000;

  logic accept;
  dsa_poly_op_e accept_op;
  logic slots_in_range;
  logic slots_legal;
  logic [READ_LANES-1:0] read_taken;
  logic [DSA_PAIR_W-1:0] read_pair[READ_LANES];
  logic [DSA_PAIR_W-1:0] write_pair[WRITE_LANES];
  logic read_pairs_distinct;
  logic write_pairs_distinct;
  logic [WRITE_LANES-1:0] write_reduced;

  assign accept = cmd_valid && cmd_ready;
  assign accept_op = dsa_poly_op_e'(cmd_op);

  // slot rules
  always_comb begin
    slots_in_range = cmd_slot_a < SLOT_LIMIT && cmd_slot_b < SLOT_LIMIT;
    slots_legal = 1'b0;
    case (accept_op)
      DSA_POLY_NTT, DSA_POLY_INTT: slots_legal = cmd_slot_a != cmd_slot_b;
      DSA_POLY_MUL, DSA_POLY_ADD, DSA_POLY_SUB: begin
        slots_in_range = slots_in_range && cmd_slot_c < SLOT_LIMIT;
        slots_legal = cmd_slot_a[1:0] != cmd_slot_b[1:0];
      end
      DSA_POLY_MAC: begin
        slots_in_range = slots_in_range && cmd_slot_c < SLOT_LIMIT;
        slots_legal = cmd_slot_a[1:0] != cmd_slot_b[1:0] &&
            cmd_slot_a[1:0] != cmd_slot_c[1:0] &&
            cmd_slot_b[1:0] != cmd_slot_c[1:0];
      end
      default: ;
    endcase
  end

  a_op_known :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) accept |-> accept_op inside {DSA_POLY_NTT, DSA_POLY_INTT, DSA_POLY_MUL, DSA_POLY_MAC,
                                  DSA_POLY_ADD, DSA_POLY_SUB})
  else $error("dsa poly: unknown operation %0d", cmd_op);

  a_slots_in_range :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) accept |-> slots_in_range)
  else $error("dsa poly: slot out of range");

  a_slots_legal :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) accept |-> slots_legal)
  else
    $error(
        "dsa poly: slots %0d %0d %0d break the rule of operation %0d",
        cmd_slot_a,
        cmd_slot_b,
        cmd_slot_c,
        cmd_op
    );

  // lanes of one cycle name distinct bank pairs
  always_comb begin
    read_taken = rd_req_valid & rd_req_ready;
    for (int lane = 0; lane < READ_LANES; lane++) begin
      read_pair[lane] = dsa_pair(rd_req_slot[lane], rd_req_quad[lane]);
    end
    for (int lane = 0; lane < WRITE_LANES; lane++) begin
      write_pair[lane] = dsa_pair(wr_slot[lane], wr_quad[lane]);
      write_reduced[lane] = 1'b1;
      for (int coef = 0; coef < DSA_QUAD_COEFS; coef++) begin
        if (wr_data[lane][coef] >= COEF_LIMIT) write_reduced[lane] = 1'b0;
      end
    end
    read_pairs_distinct = 1'b1;
    for (int lane = 0; lane < READ_LANES; lane++) begin
      for (int other = lane + 1; other < READ_LANES; other++) begin
        if (rd_req_valid[lane] && rd_req_valid[other] && read_pair[lane] == read_pair[other]) begin
          read_pairs_distinct = 1'b0;
        end
      end
    end
    write_pairs_distinct = !(&wr_valid) || write_pair[0] != write_pair[1];
  end

  a_read_pairs :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) read_pairs_distinct)
  else $error("dsa poly: two read lanes on one bank pair");

  a_write_pairs :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) write_pairs_distinct)
  else $error("dsa poly: two write lanes on one bank pair");

  for (genvar lane = 0; lane < READ_LANES; lane++) begin : g_read
    a_read_ready :
    assert property (@(posedge clk) disable iff (!$sampled(
        rst_n
    )) rd_req_valid[lane] |-> rd_req_ready[lane])
    else $error("dsa poly: read lane %0d would need a stall", lane);

    a_read_slot :
    assert property (@(posedge clk) disable iff (!$sampled(
        rst_n
    )) rd_req_valid[lane] |-> rd_req_slot[lane] < SLOT_LIMIT)
    else $error("dsa poly: read lane %0d names slot %0d", lane, rd_req_slot[lane]);

    a_response :
    assert property (@(posedge clk) disable iff (!$sampled(
        rst_n
    )) read_taken[lane] |-> ##DSA_SPAD_RD_LATENCY rd_rsp_valid[lane])
    else $error("dsa poly: no response on read lane %0d", lane);
  end

  for (genvar lane = 0; lane < WRITE_LANES; lane++) begin : g_write
    a_write_ready :
    assert property (@(posedge clk) disable iff (!$sampled(
        rst_n
    )) wr_valid[lane] |-> wr_ready[lane])
    else $error("dsa poly: write lane %0d would need a stall", lane);

    a_write_slot :
    assert property (@(posedge clk) disable iff (!$sampled(
        rst_n
    )) wr_valid[lane] |-> wr_slot[lane] < SLOT_LIMIT)
    else $error("dsa poly: write lane %0d names slot %0d", lane, wr_slot[lane]);

    a_write_reduced :
    assert property (@(posedge clk) disable iff (!$sampled(
        rst_n
    )) wr_valid[lane] |-> write_reduced[lane])
    else $error("dsa poly: write lane %0d carries a coefficient of q or above", lane);
  end

  // a read taken after the issue cycle of a write to the same quad, but before the write itself,
  // would see the old value; the write of an issue cycle always lands WRITE_LATENCY cycles after it
  int cycle_q;
  int last_read_q[DSA_SLOTS][DSA_QUADS];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cycle_q <= 0;
      for (int slot = 0; slot < DSA_SLOTS; slot++) begin
        for (int quad = 0; quad < DSA_QUADS; quad++) last_read_q[slot][quad] <= NEVER;
      end
    end else begin
      cycle_q <= cycle_q + 1;
      for (int lane = 0; lane < READ_LANES; lane++) begin
        if (read_taken[lane] && rd_req_slot[lane] < SLOT_LIMIT) begin
          last_read_q[rd_req_slot[lane]][rd_req_quad[lane]] <= cycle_q;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      for (int lane = 0; lane < WRITE_LANES; lane++) begin
        if (wr_valid[lane] && wr_ready[lane] && wr_slot[lane] < SLOT_LIMIT) begin
          for (int read = 0; read < READ_LANES; read++) begin
            a_read_same_cycle :
            assert (!(read_taken[read] && rd_req_slot[read] == wr_slot[lane] &&
                      rd_req_quad[read] == wr_quad[lane]))
            else
              $error(
                  "dsa poly: slot %0d quad %0d read in the cycle of its write",
                  wr_slot[lane],
                  wr_quad[lane]
              );
          end
          a_read_after_write :
          assert (last_read_q[wr_slot[lane]][wr_quad[lane]] <= cycle_q - int'(WRITE_LATENCY))
          else
            $error(
                "dsa poly: slot %0d quad %0d read %0d cycles before its write, after it was issued",
                wr_slot[lane],
                wr_quad[lane],
                cycle_q - last_read_q[wr_slot[lane]][wr_quad[lane]]
            );
        end
      end
    end
  end

  // command handshake
  a_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !cmd_ready)
  else $error("dsa poly: ready during reset");

  a_ready_in_abort :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) cmd_abort |-> !cmd_ready)
  else $error("dsa poly: ready while abort is high");

  a_no_write_in_abort :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) cmd_abort |-> wr_valid == '0)
  else $error("dsa poly: write while abort is high");

  a_quiet_in_reset :
  assert property (@(posedge clk) !rst_n |-> rd_req_valid == '0 && wr_valid == '0)
  else $error("dsa poly: lane request during reset");

  a_no_done_after_reset :
  assert property (@(posedge clk) !rst_n |=> !cmd_done)
  else $error("dsa poly: done after a reset cycle");

  a_flag_zero :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) cmd_done |-> !cmd_flag)
  else $error("dsa poly: flag set");

  // one done per command, in order, within the bound
  int open_start_q[FIFO_DEPTH];
  logic [FIFO_W-1:0] head_q;
  logic [FIFO_W-1:0] tail_q;
  logic [FIFO_W:0] count_q;
  int abort_age_q;
  logic [FIFO_W:0] aborted_q;
  logic pop;

  assign pop = cmd_done && count_q != '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_q <= '0;
      tail_q <= '0;
      count_q <= '0;
      abort_age_q <= 0;
      aborted_q <= '0;
    end else begin
      if (accept) begin
        open_start_q[tail_q] <= cycle_q;
        tail_q <= tail_q + 1'b1;
      end
      if (pop) head_q <= head_q + 1'b1;
      count_q <= count_q + (FIFO_W + 1)'(accept) - (FIFO_W + 1)'(pop);
      if (cmd_abort && count_q != '0 && !pop) abort_age_q <= abort_age_q + 1;
      else abort_age_q <= 0;
      if (cmd_abort) aborted_q <= count_q + (FIFO_W + 1)'(accept) - (FIFO_W + 1)'(pop);
      else if (pop && aborted_q != '0) aborted_q <= aborted_q - 1'b1;
    end
  end

  a_done_open :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) cmd_done |-> count_q != '0)
  else $error("dsa poly: done without a command");

  a_fifo_room :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) accept |-> count_q < FIFO_LIMIT)
  else $error("dsa poly: more than %0d commands open", FIFO_DEPTH);

  a_done_bound :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) count_q != '0 |-> cycle_q - open_start_q[head_q] < int'(DONE_BOUND))
  else $error("dsa poly: no done within %0d cycles of a command", DONE_BOUND);

  a_abort_bound :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) abort_age_q < int'(ABORT_BOUND))
  else $error("dsa poly: no done within %0d cycles of abort", ABORT_BOUND);

  // the commands open at an abort are the oldest, and none of them writes again
  a_aborted_quiet :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) aborted_q != '0 |-> wr_valid == '0)
  else $error("dsa poly: write of a command that was aborted");

  // coverage
  cover_back_to_back :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) accept && count_q != '0);
  cover_command_waits :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) cmd_valid && !cmd_ready);
  cover_abort_running :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) cmd_abort && count_q != '0);
  cover_mac :
  cover property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) accept && accept_op == DSA_POLY_MAC);
  cover_two_writes :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) &wr_valid);
  cover_three_reads :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) &rd_req_valid);

endmodule

bind dpq_dsa_poly dpq_dsa_poly_chk #(
    .WRITE_LATENCY(STAGE_RESULT)
) u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .cmd_valid(cmd.valid),
    .cmd_ready(cmd.ready),
    .cmd_op(cmd.cmd.op),
    .cmd_slot_a(cmd.cmd.slot_a),
    .cmd_slot_b(cmd.cmd.slot_b),
    .cmd_slot_c(cmd.cmd.slot_c),
    .cmd_done(cmd.done),
    .cmd_flag(cmd.flag),
    .cmd_abort(cmd.abort),
    .rd_req_valid({rd_c.req_valid, rd_b.req_valid, rd_a.req_valid}),
    .rd_req_ready({rd_c.req_ready, rd_b.req_ready, rd_a.req_ready}),
    .rd_req_slot({rd_c.req_slot, rd_b.req_slot, rd_a.req_slot}),
    .rd_req_quad({rd_c.req_quad, rd_b.req_quad, rd_a.req_quad}),
    .rd_rsp_valid({rd_c.rsp_valid, rd_b.rsp_valid, rd_a.rsp_valid}),
    .wr_valid({wr_b.valid, wr_a.valid}),
    .wr_ready({wr_b.ready, wr_a.ready}),
    .wr_slot({wr_b.slot, wr_a.slot}),
    .wr_quad({wr_b.quad, wr_a.quad}),
    .wr_data({wr_b.data, wr_a.data})
);
`endif
