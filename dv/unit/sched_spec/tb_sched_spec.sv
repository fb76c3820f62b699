module tb_sched_spec
  import dpq_pkg::*;
#(
    parameter int unsigned NUM_QUEUES = 16,
    parameter int unsigned NUM_KEY_SLOTS = 64
);

  localparam int unsigned WATCHDOG_CYCLES = 4000000;

  `include "tb_sched_frame.svh"

  task automatic fail(input string what);
    errors++;
    $display("FAIL cycle %0d: %s", cycle, what);
  endtask

  // test knobs
  int mem_latency_min = 20;
  int mem_latency_max = 60;
  int mem_ready_pct = 80;
  int beat_gap_pct = 10;
  int key_ready_pct = 70;
  int cpl_ready_pct = 80;
  int write_latency_min = 4;
  int write_latency_max = 12;
  int scrub_cycles = 30;
  int abort_latency_max = 12;

  `include "tb_sched_models.svh"
  `include "tb_sched_tests.svh"
  `include "tb_sched_grants.svh"

  // head index changes, as software reads them from Q_HEAD
  int head_moved_at[NUM_QUEUES];
  logic [NUM_QUEUES-1:0][IDX_W-1:0] head_last;
  always @(posedge clk) begin
    for (int queue = 0; queue < NUM_QUEUES; queue++) begin
      if (rst_n && qcfg.head[queue] != head_last[queue]) head_moved_at[queue] = cycle;
    end
    head_last <= qcfg.head;
  end

  // One tenant writes its own Q_CTRL.ENABLE every few cycles while its ring holds a descriptor.
  // Another queue posts one job to an idle engine, and by the start bound of the Scheduling
  // section its job starts ahead of any other job, so it must start well within the window.
  task automatic case_enable_toggle(input int period);
    int errors_at_start = errors;
    int toggler = 0;
    int victim = 5 % NUM_QUEUES;
    int window = 20000;
    int posted_at;
    bit toggling = 1;
    reset_all();
    wait_init();
    enable[victim] = 1'b1;
    post(toggler, job_desc(toggler, 2, 1), 300);
    fork
      while (toggling) begin
        repeat (period) @(negedge clk);
        if (toggling) begin
          refetch_ok[toggler] = 1;
          enable[toggler] = !enable[toggler];
        end
      end
    join_none
    repeat (200) @(negedge clk);
    posted_at = cycle;
    post(victim, job_desc(victim, 2, 1), 300);
    while (handed[victim] == 0 && cycle - posted_at < window) @(negedge clk);
    checks++;
    if (handed[victim] == 0)
      fail($sformatf(
           "enable toggled every %0d cycles on queue %0d: queue %0d not started after %0d cycles",
           period,
           toggler,
           victim,
           cycle - posted_at
           ));
    else
      $display(
          "enable toggled every %0d cycles: queue %0d started after %0d cycles",
          period,
          victim,
          cycle - posted_at
      );
    toggling = 0;
    @(negedge clk);
    refetch_ok[toggler] = 1;
    enable[toggler] = 1'b1;
    wait_done(victim);
    wait_done(toggler);
    checks++;
    if (records_written[victim] != 1 || records_written[toggler] != 1)
      fail("enable toggle: no recovery once the toggling stopped");
    $display("case enable_toggle %0d: %0d errors", period, errors - errors_at_start);
  endtask

  // The key of a descriptor that will be refused uses the refusal charge of 1,024 cycles as its
  // estimate (Scheduling section). Queue a heads with a refused Decaps-1024, queue b with a
  // KeyGen-512, at nearly equal balances with b slightly ahead, so a's key is the larger and a's
  // head goes first.
  task automatic case_refused_key();
    int errors_at_start = errors;
    int first = 2 % NUM_QUEUES;
    int second = 3 % NUM_QUEUES;
    logic [DESC_W-1:0] refused;
    reset_all();
    wait_init();
    enable[first]  = 1'b1;
    enable[second] = 1'b1;
    tag_serial++;
    refused = make_desc(
        3,
        2,
        0,
        1,
        0,
        64'(tag_serial),
        buffer_addr(
            first, 0
        ),
        buffer_addr(
            first, 1
        ) | 64'h1,
        buffer_addr(
            first, 2)
    );
    checks++;
    if (refusal(refused, first) != ST_DESC_INVALID) fail("refused_key: descriptor is valid");
    // two jobs in flight, the second queue's a little shorter, then fenced heads behind them
    post(first, job_desc(first, 2, 1), 5000, ST_OK, 0);
    post(first, refused, 100, ST_OK, 0);
    post(second, job_desc(second, 2, 1), 4970, ST_OK, 0);
    post(second, job_desc(second, 1, 0, 0, 0, 1), 100, ST_OK, 0);
    @(negedge clk);
    doorbell[first]  = IDX_W'(producer[first]);
    doorbell[second] = IDX_W'(producer[second]);
    while (handed[second] < 2 || int'(qcfg.head[first]) != 2) @(negedge clk);
    repeat (20) @(negedge clk);
    checks++;
    $display("refused_key: head of queue %0d left at cycle %0d, of queue %0d at cycle %0d", first,
             head_moved_at[first], second, head_moved_at[second]);
    if (head_moved_at[first] > head_moved_at[second])
      fail($sformatf(
           "refused_key: the refused head of queue %0d went after the KeyGen of queue %0d",
           first,
           second
           ));
    wait_done(first);
    wait_done(second);
    $display("case refused_key: %0d errors", errors - errors_at_start);
  endtask

  initial begin
    rst_n = 1'b0;
    for (int period = 1; period <= 5; period++) case_enable_toggle(period);
    case_refused_key();
    case_refused_flood();
    case_disable_at_grant();
    case_disable_at_handoff();
    case_pass_weights();
    case_paced_refill();
    case_collusion();
    case_force_disable_once();
    if (errors != 0) $fatal(1, "FAIL: %0d errors", errors);
    $display("PASS: %0d checks", checks);
    $finish;
  end

endmodule
