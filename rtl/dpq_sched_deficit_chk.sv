`ifndef SYNTHESIS
module dpq_sched_deficit_chk
  import dpq_pkg::*;
  import dpq_sched_pkg::*;
#(
    parameter int unsigned NUM_QUEUES  = 16,
    parameter int unsigned QUEUE_SEL_W = 4
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic        [  QUANTUM_W-1:0] quantum,
    input logic        [ NUM_QUEUES-1:0] backlogged,
    input logic        [ NUM_QUEUES-1:0] restart,
    input logic                          refill,
    input logic                          charge,
    input logic        [QUEUE_SEL_W-1:0] charge_queue,
    input logic        [   CHARGE_W-1:0] charge_amount,
    input logic        [    SHARE_W-1:0] charge_share,
    input logic                          busy,
    input logic                          updated,
    input logic                          correct,
    input logic        [QUEUE_SEL_W-1:0] correct_queue,
    input logic        [   CHARGE_W-1:0] correct_charge,
    input logic        [    CYCLE_W-1:0] correct_cycles,
    input logic        [            1:0] pending,
    input logic signed [  BALANCE_W-1:0] balance       [NUM_QUEUES]
);

  localparam int unsigned CHARGE_DELAY = 4;
  localparam longint BALANCE_MIN = -(longint'(1) << (BALANCE_W - 1));
  localparam logic signed [BALANCE_W-1:0] CAP_RESET = BALANCE_W'(
      longint'(QUANTUM_RESET) * WEIGHT_LCM
  );

  // the cap in balance units, w * QUANTUM cycles whatever the weight
  logic signed [BALANCE_W-1:0] cap;
  logic signed [BALANCE_W-1:0] cap_1;
  logic signed [BALANCE_W-1:0] cap_2;
  logic signed [BALANCE_W-1:0] cap_3;
  assign cap = BALANCE_W'(longint'(quantum) * WEIGHT_LCM);

  // the delays start at the cap of the reset quantum, because the properties read them in the
  // first edges after a reset too short to fill them
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cap_1 <= CAP_RESET;
      cap_2 <= CAP_RESET;
      cap_3 <= CAP_RESET;
    end else begin
      cap_1 <= cap;
      cap_2 <= cap_1;
      cap_3 <= cap_2;
    end
  end

  for (genvar queue = 0; queue < NUM_QUEUES; queue++) begin : g_queue
    logic signed [BALANCE_W-1:0] current;
    logic signed [BALANCE_W-1:0] last;

    assign current = balance[queue];
    always_ff @(posedge clk) last <= current;

    // a refill uses a new quantum two cycles after it arrives, and a balance above the new cap
    // is clamped in the cycle after that
    a_below_cap :
    assert property (@(posedge clk) disable iff (!$sampled(rst_n)) current <= cap_3);
    // the key tree settles from the cycle before a balance moves
    a_change_marked :
    assert property (@(posedge clk) disable iff (!$sampled(
        rst_n
    )) $past(
        rst_n
    ) && current != last |-> $past(
        updated
    ) || $past(
        restart[queue]
    ));
    a_idle_capped_at_zero :
    assert property (@(posedge clk) disable iff (!$sampled(
        rst_n
    )) refill && !backlogged[queue] |=> current <= 0);
    a_restart_zeroes :
    assert property (@(posedge clk) disable iff (!$sampled(rst_n)) restart[queue] |=> current == 0);
    a_refill_adds :
    assert property (@(posedge clk) disable iff (!$sampled(
        rst_n
    )) refill && backlogged[queue] |=> current > last || current == cap_2);

    c_refill_caps :
    cover property (@(posedge clk) disable iff (!$sampled(
        rst_n
    )) refill && backlogged[queue] && current >= 0);
    c_idle_capped :
    cover property (@(posedge clk) disable iff (!$sampled(
        rst_n
    )) refill && !backlogged[queue] && current < 0 && longint'(current) + longint'(cap) > 0);
  end

  // a charge lands exactly, scaled by the weight, four cycles later
  logic [CHARGE_DELAY-1:0] charge_age;
  logic [QUEUE_SEL_W-1:0] charged_queue;
  longint charged_expect;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      charge_age <= '0;
      charged_queue <= '0;
      charged_expect <= 0;
    end else begin
      charge_age <= {charge_age[CHARGE_DELAY-2:0], charge};
      if (charge) begin
        charged_queue <= charge_queue;
        charged_expect <= longint'(balance[charge_queue])
            - longint'(charge_amount) * longint'(charge_share);
      end
    end
  end

  a_charge_exact :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) charge_age[CHARGE_DELAY-1] |-> longint'(balance[charged_queue]) ==
      ((charged_expect < BALANCE_MIN) ? BALANCE_MIN : charged_expect));

  a_corrections_fit :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) correct |-> pending < 2'd2);
  a_one_update :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) !(refill && charge));
  a_quiet_while_busy :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) busy |-> !refill && !charge);

  c_correction_refunds :
  cover property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) correct && correct_cycles < CYCLE_W'(correct_charge));
  c_correction_charges :
  cover property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) correct && correct_cycles > CYCLE_W'(correct_charge));
  c_restart :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) restart != '0);
  c_charge_in_debt :
  cover property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) charge && balance[charge_queue] < 0);

  logic unused_chk;
  assign unused_chk = ^correct_queue;

endmodule

bind dpq_sched_deficit dpq_sched_deficit_chk #(
    .NUM_QUEUES (NUM_QUEUES),
    .QUEUE_SEL_W(QUEUE_SEL_W)
) u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .quantum(quantum),
    .backlogged(backlogged),
    .restart(restart),
    .refill(refill),
    .charge(charge_valid),
    .charge_queue(charge_queue),
    .charge_amount(charge_amount),
    .charge_share(charge_share),
    .busy(busy),
    .updated(updated),
    .correct(correct_valid),
    .correct_queue(correct_queue),
    .correct_charge(correct_charge),
    .correct_cycles(correct_cycles),
    .pending(count_after_take),
    .balance(balance_q)
);
`endif
