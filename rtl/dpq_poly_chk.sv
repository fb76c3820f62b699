`ifndef SYNTHESIS
module dpq_poly_chk
  import dpq_pkg::*;
  import dpq_poly_pkg::*;
#(
    parameter int unsigned FIFO_DEPTH = 16,
    parameter int unsigned DONE_BOUND = 256
) (
    input logic clk,
    input logic rst_n,
    input logic cmd_valid,
    input logic cmd_ready,
    input logic [3:0] cmd_op,
    input logic cmd_ctx,
    input logic [SLOT_W-1:0] cmd_slot_a,
    input logic [SLOT_W-1:0] cmd_slot_b,
    input logic [SLOT_W-1:0] cmd_slot_c,
    input logic cmd_done,
    input logic cmd_done_ctx,
    input logic cmd_done_flag,
    input logic [NUM_CTX-1:0] cmd_abort,
    input logic [NUM_CTX-1:0] lock,
    input logic rd_part,
    input logic [BANKS-1:0] rd_en,
    input logic [BANKS-1:0] wr_en,
    input logic [BANKS-1:0][COEF_W-1:0] wr_data,
    input logic wr_part,
    input logic issue_access,
    input poly_op_e issue_op,
    input logic issue_ctx,
    input logic route_access,
    input poly_op_e route_op,
    input logic route_ctx,
    input logic route_live,
    input logic route_last,
    input logic route_early,
    input logic route_late,
    input logic [ACCESSES-1:0] read_en,
    input logic [ACCESSES-1:0][BANK_W-1:0] read_bank,
    input logic [ACCESSES-1:0] write_en,
    input logic [ACCESSES-1:0][BANK_W-1:0] write_bank
);

  localparam int unsigned FIFO_W = $clog2(FIFO_DEPTH);
  localparam logic [FIFO_W:0] FIFO_LIMIT = (FIFO_W + 1)'(FIFO_DEPTH);
  localparam logic [SLOT_W-1:0] SLOT_LIMIT = SLOT_W'(SLOTS);
  localparam logic [COEF_W-1:0] COEF_LIMIT = COEF_W'(Q);

  logic accept;
  poly_op_e accept_op;
  logic slots_in_range;
  logic slots_legal;
  logic [BANKS-1:0][ACCESSES-1:0] read_hits;
  logic [BANKS-1:0][ACCESSES-1:0] write_hits;
  logic read_lock_ok;
  logic write_lock_due_q;
  logic write_lock_ctx_q;
  logic write_lock_ok;

  assign accept = cmd_valid && cmd_ready;
  assign accept_op = poly_op_e'(cmd_op);

  // slot rules
  always_comb begin
    slots_in_range = cmd_slot_a < SLOT_LIMIT && cmd_slot_b < SLOT_LIMIT;
    slots_legal = 1'b0;
    case (accept_op)
      POLY_NTT, POLY_INTT: slots_legal = cmd_slot_a != cmd_slot_b;
      POLY_BASEMUL, POLY_BASEMUL_ACC: begin
        slots_in_range = slots_in_range && cmd_slot_c < SLOT_LIMIT;
        slots_legal = cmd_slot_a[1:0] != cmd_slot_b[1:0];
        if (cmd_slot_c != cmd_slot_a && cmd_slot_c != cmd_slot_b) begin
          slots_legal = slots_legal && cmd_slot_c[1:0] != cmd_slot_a[1:0] &&
              cmd_slot_c[1:0] != cmd_slot_b[1:0];
        end
      end
      POLY_ADD, POLY_SUB: begin
        slots_in_range = slots_in_range && cmd_slot_c < SLOT_LIMIT;
        slots_legal = cmd_slot_a[2] != cmd_slot_b[2];
      end
      default: ;
    endcase
  end

  a_op_known :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) accept |-> op_known(accept_op))
  else $error("poly: unknown operation %0d", cmd_op);

  a_slots_in_range :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) accept |-> slots_in_range)
  else $error("poly: slot out of range");

  a_slots_legal :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) accept |-> slots_legal)
  else $error("poly: slots %0d %0d %0d break the bank rule", cmd_slot_a, cmd_slot_b, cmd_slot_c);

  // one access per bank and cycle
  always_comb begin
    for (int port = 0; port < BANKS; port++) begin
      for (int index = 0; index < ACCESSES; index++) begin
        read_hits[port][index]  = read_en[index] && read_bank[index] == BANK_W'(port);
        write_hits[port][index] = write_en[index] && write_bank[index] == BANK_W'(port);
      end
    end
  end

  for (genvar port = 0; port < BANKS; port++) begin : g_bank
    a_one_read :
    assert property (@(posedge clk) disable iff (!$sampled(rst_n)) $onehot0(read_hits[port]))
    else $error("poly: two reads of bank %0d in one cycle", port);

    a_one_write :
    assert property (@(posedge clk) disable iff (!$sampled(rst_n)) $onehot0(write_hits[port]))
    else $error("poly: two writes of bank %0d in one cycle", port);

    a_reduced :
    assert property (@(posedge clk) disable iff (!$sampled(
        rst_n
    )) wr_en[port] |-> wr_data[port] < COEF_LIMIT)
    else $error("poly: bank %0d written with %0d", port, wr_data[port]);
  end

  a_one_route :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) !(route_early && route_late))
  else $error("poly: base-case and butterfly results meet at the write ports");

  // partition lock covers every access of a transform, add or subtract
  assign read_lock_ok = !(issue_access && op_locks(
      issue_op
  )) || (lock[issue_ctx] && rd_part == issue_ctx);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_lock_due_q <= 1'b0;
      write_lock_ctx_q <= 1'b0;
    end else begin
      write_lock_due_q <= route_access && op_locks(route_op);
      write_lock_ctx_q <= route_ctx;
    end
  end

  assign write_lock_ok = !write_lock_due_q ||
      (lock[write_lock_ctx_q] && wr_part == write_lock_ctx_q);

  a_read_locked :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) read_lock_ok)
  else $error("poly: read without the partition lock");

  a_write_locked :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) write_lock_ok)
  else $error("poly: write without the partition lock");

  // done follows the command's last write by one cycle
  logic [1:0] final_route_q;

  always_ff @(posedge clk) begin
    if (!rst_n) final_route_q <= '0;
    else final_route_q <= {final_route_q[0], route_live && route_last};
  end

  a_done_after_write :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) cmd_done == final_route_q[1])
  else $error("poly: done not one cycle after the last write");

  a_flag_zero :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) cmd_done |-> !cmd_done_flag)
  else $error("poly: done_flag set");

  // reset leaves the ports quiet
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |=> !cmd_done && rd_en == '0 && wr_en == '0 && lock == '0)
  else $error("poly: port active after a reset cycle");

  a_reset_not_ready :
  assert property (@(posedge clk) !rst_n |-> !cmd_ready)
  else $error("poly: ready during reset");

  // one done per command, in order, within the bound
  logic [31:0] cycle_q;
  logic [FIFO_DEPTH-1:0] open_ctx_q;
  logic [FIFO_DEPTH-1:0][31:0] open_start_q;
  logic [FIFO_W-1:0] head_q;
  logic [FIFO_W-1:0] tail_q;
  logic [FIFO_W:0] count_q;
  logic pop;
  logic [31:0] open_age;

  assign pop = cmd_done && count_q != '0;
  assign open_age = cycle_q - open_start_q[head_q];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cycle_q <= '0;
      head_q  <= '0;
      tail_q  <= '0;
      count_q <= '0;
    end else begin
      cycle_q <= cycle_q + 1;
      if (accept) begin
        open_ctx_q[tail_q] <= cmd_ctx;
        open_start_q[tail_q] <= cycle_q;
        tail_q <= tail_q + 1'b1;
      end
      if (pop) head_q <= head_q + 1'b1;
      count_q <= count_q + (FIFO_W + 1)'(accept) - (FIFO_W + 1)'(pop);
    end
  end

  a_done_open :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) cmd_done |-> count_q != '0)
  else $error("poly: done without a command");

  a_done_order :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) pop |-> cmd_done_ctx == open_ctx_q[head_q])
  else $error("poly: done for context %0d out of order", cmd_done_ctx);

  a_fifo_room :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) accept |-> count_q < FIFO_LIMIT)
  else $error("poly: more than %0d commands open", FIFO_DEPTH);

  a_done_bound :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) count_q != '0 |-> open_age < DONE_BOUND)
  else $error("poly: no done within %0d cycles of a command", DONE_BOUND);

  a_lock_released :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) count_q == '0 |-> lock == '0)
  else $error("poly: lock held with no command open");

  // coverage
  cover_command_waits :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) cmd_valid && !cmd_ready);
  cover_command_behind :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) accept && count_q != '0);
  cover_abort_running :
  cover property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) count_q != '0 && cmd_abort[open_ctx_q[head_q]]);
  cover_both_contexts :
  cover property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) accept && count_q != '0 && cmd_ctx != open_ctx_q[head_q]);

endmodule

bind dpq_poly dpq_poly_chk u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .cmd_valid(cmd.valid),
    .cmd_ready(cmd.ready),
    .cmd_op(cmd.cmd.op),
    .cmd_ctx(cmd.cmd.ctx),
    .cmd_slot_a(cmd.cmd.slot_a),
    .cmd_slot_b(cmd.cmd.slot_b),
    .cmd_slot_c(cmd.cmd.slot_c),
    .cmd_done(cmd.done),
    .cmd_done_ctx(cmd.done_ctx),
    .cmd_done_flag(cmd.done_flag),
    .cmd_abort(cmd.abort),
    .lock(bank.lock),
    .rd_part(bank.rd_part),
    .rd_en(bank.rd_en),
    .wr_en(bank.wr_en),
    .wr_data(bank.wr_data),
    .wr_part(bank.wr_part),
    .issue_access(issue.access),
    .issue_op(issue.site.op),
    .issue_ctx(issue.ctx),
    .route_access(route_access),
    .route_op(route_site.op),
    .route_ctx(route_ctx),
    .route_live(route_live),
    .route_last(route_last),
    .route_early(route_early),
    .route_late(route_late),
    .read_en(read_en),
    .read_bank(read_bank),
    .write_en(write_en),
    .write_bank(write_bank)
);
`endif
