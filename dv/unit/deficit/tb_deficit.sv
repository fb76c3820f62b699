module tb_deficit;
  import dpq_pkg::*;
  import dpq_sched_pkg::*;

  localparam int unsigned NUM_QUEUES = 4;
  localparam int unsigned QUEUE_SEL_W = $clog2(NUM_QUEUES);
  localparam int unsigned WATCHDOG_CYCLES = 10000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = !clk;

  int cycle = 0;
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: no end after %0d cycles", cycle);
  end

  logic [QUANTUM_W-1:0] quantum;
  logic [NUM_QUEUES-1:0] backlogged;
  logic [NUM_QUEUES-1:0] restart;
  logic refill;
  logic charge_valid;
  logic [QUEUE_SEL_W-1:0] charge_queue;
  logic [CHARGE_W-1:0] charge_amount;
  logic [SHARE_W-1:0] charge_share;
  logic correct_valid;
  logic [QUEUE_SEL_W-1:0] correct_queue;
  logic [CHARGE_W-1:0] correct_charge;
  logic [CYCLE_W-1:0] correct_cycles;
  logic [SHARE_W-1:0] correct_share;
  logic signed [BALANCE_W-1:0] balance[NUM_QUEUES];
  logic [NUM_QUEUES-1:0] in_debt;
  logic busy;
  logic updated;

  dpq_sched_deficit #(
      .NUM_QUEUES(NUM_QUEUES)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .quantum(quantum),
      .backlogged(backlogged),
      .restart(restart),
      .refill(refill),
      .charge_valid(charge_valid),
      .charge_queue(charge_queue),
      .charge_amount(charge_amount),
      .charge_share(charge_share),
      .correct_valid(correct_valid),
      .correct_queue(correct_queue),
      .correct_charge(correct_charge),
      .correct_cycles(correct_cycles),
      .correct_share(correct_share),
      .balance(balance),
      .in_debt(in_debt),
      .busy(busy),
      .updated(updated)
  );

  int errors = 0;
  int checks = 0;

  task automatic fail(input string what);
    errors++;
    $display("FAIL cycle %0d: %s", cycle, what);
  endtask

  task automatic wait_quiet();
    do @(negedge clk); while (busy);
  endtask

  // P_QUANTUM is lowered under a queue whose balance a refill has just raised to the old cap.
  // Any value from 1 to 65535 may be written at any time (Registers, privileged page), and
  // after the change no balance may stay above the new cap of 840 * P_QUANTUM.
  task automatic case_quantum_lowered();
    longint cap;
    @(negedge clk);
    rst_n = 1'b0;
    quantum = 16'(QUANTUM_RESET);
    backlogged = '0;
    restart = '0;
    refill = 1'b0;
    charge_valid = 1'b0;
    charge_queue = '0;
    charge_amount = '0;
    charge_share = '0;
    correct_valid = 1'b0;
    correct_queue = '0;
    correct_charge = '0;
    correct_cycles = '0;
    correct_share = '0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    wait_quiet();

    backlogged[0] = 1'b1;
    refill = 1'b1;
    @(negedge clk);
    refill = 1'b0;
    wait_quiet();
    cap = longint'(QUANTUM_RESET) * WEIGHT_LCM;
    checks++;
    if (longint'(balance[0]) != cap)
      fail($sformatf("refill from zero gave %0d, expected %0d", balance[0], cap));

    quantum = 16'd100;
    cap = 100 * WEIGHT_LCM;
    repeat (8) @(negedge clk);
    checks++;
    if (longint'(balance[0]) > cap)
      fail($sformatf("balance %0d above the cap %0d after the quantum change", balance[0], cap));
  endtask

  initial begin
    case_quantum_lowered();
    if (errors != 0) $fatal(1, "FAIL: %0d errors", errors);
    $display("PASS: %0d checks", checks);
    $finish;
  end

endmodule
