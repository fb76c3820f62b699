module tb_sched
  import dpq_pkg::*;
#(
    parameter int unsigned NUM_QUEUES = 16,
    parameter int unsigned NUM_KEY_SLOTS = 64
);

  localparam int unsigned WATCHDOG_CYCLES = 4000000;

  `include "tb_sched_frame.svh"

  task automatic fail(input string what);
    errors++;
    $error("cycle %0d: %s", cycle, what);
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

  initial begin
    rst_n = 1'b0;
    test_init_wait();
    test_basic();
    test_validation();
    test_ring_order();
    test_two_limit();
    test_slot_hold();
    test_fence();
    test_disable();
    test_stale_fetch();
    test_cancel();
    test_cancel_pass();
    test_head_waiting();
    test_doorbell_rewind();
    test_fetch_halt();
    test_cpl_halt();
    test_random_mix();
    test_reset_mid_traffic();
    test_start_bound();
    test_weighted_shares();
    if (errors != 0) $fatal(1, "FAIL: %0d errors", errors);
    $display("PASS: %0d checks", checks);
    $finish;
  end

endmodule
