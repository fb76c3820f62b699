module dpq_sched_deficit
  import dpq_pkg::*;
  import dpq_sched_pkg::*;
#(
    parameter  int unsigned NUM_QUEUES  = 16,
    localparam int unsigned QUEUE_SEL_W = $clog2(NUM_QUEUES)
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic        [  QUANTUM_W-1:0] quantum,
    input  logic        [ NUM_QUEUES-1:0] backlogged,
    input  logic        [ NUM_QUEUES-1:0] restart,
    input  logic                          refill,
    input  logic                          charge_valid,
    input  logic        [QUEUE_SEL_W-1:0] charge_queue,
    input  logic        [   CHARGE_W-1:0] charge_amount,
    input  logic        [    SHARE_W-1:0] charge_share,
    input  logic                          correct_valid,
    input  logic        [QUEUE_SEL_W-1:0] correct_queue,
    input  logic        [   CHARGE_W-1:0] correct_charge,
    input  logic        [    CYCLE_W-1:0] correct_cycles,
    input  logic        [    SHARE_W-1:0] correct_share,
    output logic signed [  BALANCE_W-1:0] balance       [NUM_QUEUES],
    output logic        [ NUM_QUEUES-1:0] in_debt,
    output logic                          busy,
    output logic                          updated
);

  localparam int unsigned DELTA_W = CORRECT_CYCLES_W + 2;
  localparam int unsigned PRODUCT_W = DELTA_W + SHARE_W;
  localparam int unsigned SUM_W = BALANCE_W + 1;
  localparam logic signed [BALANCE_W-1:0] BALANCE_MIN = {1'b1, {(BALANCE_W - 1) {1'b0}}};
  localparam logic [CYCLE_W-1:0] CYCLES_MAX = CYCLE_W'(2 ** CORRECT_CYCLES_W - 1);
  localparam int unsigned PENDING = NUM_CTX;

  logic signed [BALANCE_W-1:0] balance_q[NUM_QUEUES];

  // refill credit, the same for every weight in balance units. The quantum is registered before
  // the multiply because it arrives late from the register file, and the credit counts as
  // changing for the one cycle in which it is stale. A balance above a lowered cap is clamped in
  // the cycle after, which is marked as an update too, so that the key tree settles on it.
  logic [QUANTUM_W-1:0] quantum_q;
  logic [CREDIT_W-1:0] credit_q;
  logic credit_changed_q;
  logic credit_clamp_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      quantum_q <= '0;
      credit_q <= '0;
      credit_changed_q <= 1'b1;
      credit_clamp_q <= 1'b1;
    end else begin
      quantum_q <= quantum;
      credit_q <= CREDIT_W'(quantum_q) * CREDIT_W'(WEIGHT_LCM);
      credit_changed_q <= quantum != quantum_q;
      credit_clamp_q <= credit_changed_q;
    end
  end

  // corrections wait here in end order
  localparam int unsigned PENDING_W = $clog2(PENDING + 1);
  localparam int unsigned PENDING_SEL_W = $clog2(PENDING);

  logic [PENDING_W-1:0] pending_count_q;
  logic [PENDING-1:0][QUEUE_SEL_W-1:0] pending_queue_q;
  logic signed [DELTA_W-1:0] pending_delta_q[PENDING];
  logic [PENDING-1:0][SHARE_W-1:0] pending_share_q;
  logic signed [DELTA_W-1:0] kept_delta[PENDING];
  logic [CORRECT_CYCLES_W-1:0] cycles_clamped;
  logic signed [DELTA_W-1:0] delta_in;
  logic take_pending;
  logic [PENDING_W-1:0] count_after_take;

  assign cycles_clamped = (correct_cycles > CYCLES_MAX) ? CORRECT_CYCLES_W'(CYCLES_MAX)
      : CORRECT_CYCLES_W'(correct_cycles);
  assign delta_in = DELTA_W'(correct_charge) - DELTA_W'(cycles_clamped);

  // update pipeline: select, scale, add, clamp
  logic select_valid_q;
  logic [QUEUE_SEL_W-1:0] select_queue_q;
  logic signed [DELTA_W-1:0] select_delta_q;
  logic [SHARE_W-1:0] select_share_q;
  logic scale_valid_q;
  logic [QUEUE_SEL_W-1:0] scale_queue_q;
  logic signed [PRODUCT_W-1:0] scale_product_q;
  logic signed [BALANCE_W-1:0] scale_balance_q;
  logic sum_valid_q;
  logic [QUEUE_SEL_W-1:0] sum_queue_q;
  logic signed [SUM_W-1:0] sum_q;
  logic in_flight;
  logic signed [BALANCE_W-1:0] sum_clamped;
  logic signed [SUM_W-1:0] sum_credit;

  assign in_flight = select_valid_q || scale_valid_q || sum_valid_q;

  // a restart zeroes the queue's corrections still waiting
  for (genvar entry = 0; entry < PENDING; entry++) begin : g_kept
    assign kept_delta[entry] = restart[pending_queue_q[entry]] ? '0 : pending_delta_q[entry];
  end
  assign take_pending = pending_count_q != '0 && !in_flight && !charge_valid;
  assign count_after_take = pending_count_q - PENDING_W'(take_pending);
  assign sum_credit = SUM_W'(credit_q);

  always_comb begin
    if (sum_q < SUM_W'(BALANCE_MIN)) sum_clamped = BALANCE_MIN;
    else if (sum_q > sum_credit) sum_clamped = BALANCE_W'(sum_credit);
    else sum_clamped = BALANCE_W'(sum_q);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending_count_q <= '0;
      pending_queue_q <= '0;
      pending_share_q <= '0;
      for (int entry = 0; entry < PENDING; entry++) pending_delta_q[entry] <= '0;
      select_valid_q <= 1'b0;
      select_queue_q <= '0;
      select_delta_q <= '0;
      select_share_q <= '0;
      scale_valid_q <= 1'b0;
      scale_queue_q <= '0;
      scale_product_q <= '0;
      scale_balance_q <= '0;
      sum_valid_q <= 1'b0;
      sum_queue_q <= '0;
      sum_q <= '0;
    end else begin
      for (int entry = 0; entry < PENDING; entry++) pending_delta_q[entry] <= kept_delta[entry];
      if (take_pending) begin
        for (int entry = 0; entry < PENDING - 1; entry++) begin
          pending_queue_q[entry] <= pending_queue_q[entry+1];
          pending_delta_q[entry] <= kept_delta[entry+1];
          pending_share_q[entry] <= pending_share_q[entry+1];
        end
      end
      if (correct_valid) begin
        pending_queue_q[PENDING_SEL_W'(count_after_take)] <= correct_queue;
        pending_delta_q[PENDING_SEL_W'(count_after_take)] <= delta_in;
        pending_share_q[PENDING_SEL_W'(count_after_take)] <= correct_share;
      end
      pending_count_q <= count_after_take + PENDING_W'(correct_valid);

      // a charge never meets an update in flight, because it waits for busy to fall; a
      // correction is applied with the share its job was charged with
      select_valid_q  <= charge_valid || take_pending;
      if (charge_valid) begin
        select_queue_q <= charge_queue;
        select_delta_q <= -DELTA_W'(charge_amount);
        select_share_q <= charge_share;
      end else if (take_pending) begin
        select_queue_q <= pending_queue_q[0];
        select_delta_q <= kept_delta[0];
        select_share_q <= pending_share_q[0];
      end

      // a restart drops the queue's updates in flight
      scale_valid_q <= select_valid_q && !restart[select_queue_q];
      scale_queue_q <= select_queue_q;
      scale_product_q <= select_delta_q * $signed({1'b0, select_share_q});
      scale_balance_q <= balance_q[select_queue_q];

      sum_valid_q <= scale_valid_q && !restart[scale_queue_q];
      sum_queue_q <= scale_queue_q;
      sum_q <= SUM_W'(scale_balance_q) + SUM_W'(scale_product_q);
    end
  end

  // balance update, at most one kind per cycle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int queue = 0; queue < NUM_QUEUES; queue++) balance_q[queue] <= '0;
    end else begin
      for (int queue = 0; queue < NUM_QUEUES; queue++) begin
        logic signed [BALANCE_W-1:0] current;
        logic signed [BALANCE_W-1:0] credit;
        logic signed [BALANCE_W-1:0] refilled;
        current  = balance_q[queue];
        credit   = BALANCE_W'(credit_q);
        refilled = (current >= 0) ? credit : current + credit;
        if (!backlogged[queue] && refilled > 0) refilled = '0;
        if (restart[queue]) balance_q[queue] <= '0;
        else if (sum_valid_q && sum_queue_q == QUEUE_SEL_W'(queue)) balance_q[queue] <= sum_clamped;
        else if (refill) balance_q[queue] <= refilled;
        else if (current > credit) balance_q[queue] <= credit;
      end
    end
  end

  for (genvar queue = 0; queue < NUM_QUEUES; queue++) begin : g_debt
    assign in_debt[queue] = balance_q[queue] < 0;
  end

  assign balance = balance_q;
  assign busy = pending_count_q != '0 || in_flight || credit_changed_q;
  assign updated = sum_valid_q || refill || credit_changed_q || credit_clamp_q;

endmodule
