module tb_fairness
  import dpq_pkg::*;
#(
    parameter int unsigned NUM_QUEUES = 16,
    parameter int unsigned NUM_KEY_SLOTS = 64
);

  localparam int unsigned WATCHDOG_CYCLES = 40_000_000;
  localparam int unsigned WINDOW = 1000;
  localparam int unsigned MIXED_RECORDS = 4000;
  localparam int unsigned PACED_RECORDS = 2400;
  localparam int unsigned PACED_SKIP = 100;
  localparam real TARGET_ERROR = 0.05;

  `include "tb_sched_frame.svh"

  // counted and reported, with $fatal at the end, so that both tests always run
  task automatic fail(input string what);
    errors++;
    $display("FAIL cycle %0d: %s", cycle, what);
  endtask

  // model timing: a 100-cycle memory for fetches and record writes, and a context scrub of
  // 128 rows after each job
  int mem_latency_min = 100;
  int mem_latency_max = 100;
  int mem_ready_pct = 100;
  int beat_gap_pct = 0;
  int key_ready_pct = 100;
  int cpl_ready_pct = 100;
  int write_latency_min = 100;
  int write_latency_max = 100;
  int scrub_cycles = 130;
  int abort_latency_max = 12;

  `include "tb_sched_models.svh"

  // operations of the mix, with the engine's CYCLES on an idle engine and a 100-cycle memory as
  // the logs of make test show them: records of the top-level latency tests, and jobs that ran
  // alone in the sequencer's unit test (unit.seq, case number)
  typedef struct {
    int opcode;
    int pset;
    bit key_slot;
    int cycles;
    string name;
    string source;
  } operation_t;

  operation_t operations[$];

  task automatic add_operation(input int opcode, input int pset, input bit key_slot,
                               input int cycles, input string name, input string source);
    operation_t entry;
    entry.opcode = opcode;
    entry.pset = pset;
    entry.key_slot = key_slot;
    entry.cycles = cycles;
    entry.name = name;
    entry.source = source;
    operations.push_back(entry);
  endtask

  task automatic define_mix();
    operations.delete();
    add_operation(2, 0, 0, 3214, "Encaps-512", "unit.seq case 1");
    add_operation(2, 1, 0, 4870, "Encaps-768", "top.latency_encaps768");
    add_operation(2, 2, 0, 6799, "Encaps-1024", "unit.seq case 2");
    add_operation(3, 0, 0, 5171, "Decaps-512", "unit.seq case 10");
    add_operation(3, 1, 0, 7481, "Decaps-768", "top.latency_decaps768");
    add_operation(3, 1, 1, 10269, "Decaps-768 from a slot", "top.latency_decaps768_slot");
    add_operation(3, 2, 1, 14833, "Decaps-1024 from a slot", "unit.seq case 11");
    add_operation(1, 0, 1, 2329, "KeyGen-512 to a slot", "unit.seq case 6");
    add_operation(1, 1, 1, 3843, "KeyGen-768 to a slot", "top.latency_decaps768_slot");
    add_operation(1, 2, 0, 6246, "KeyGen-1024", "unit.seq case 7");
  endtask

  // software side

  int producer[NUM_QUEUES];
  int tag_serial = 0;

  function automatic logic [ADDR_W-1:0] ring_base(input int queue);
    return ADDR_W'(40'h12_0000_0000 + longint'(queue) * 40'h0010_0000);
  endfunction

  function automatic logic [63:0] buffer_addr(input int queue, input int field);
    return 64'h0000_0034_5670_0000 + 64'(queue) * 64'h1_0000 + 64'(field) * 64'h1000;
  endfunction

  function automatic logic [DESC_W-1:0] job_desc(input int queue, input operation_t operation);
    tag_serial++;
    return make_desc(
        operation.opcode,
        operation.pset,
        operation.key_slot,
        1'b0,
        queue,
        {
          16'hFA1E, 16'(queue), 32'(tag_serial)
        },
        buffer_addr(
            queue, 0
        ),
        buffer_addr(
            queue, 1
        ),
        buffer_addr(
            queue, 2)
    );
  endfunction

  task automatic reset_all();
    @(negedge clk);
    rst_n = 1'b0;
    desc_base = '0;
    ring_log2 = '0;
    enable = '0;
    force_disable = '0;
    weight = '0;
    doorbell = '0;
    quantum = 16'(QUANTUM_RESET);
    restart = '0;
    restart_index = '0;
    fail_queue = -1;
    error_beat.delete();
    for (int queue = 0; queue < NUM_QUEUES; queue++) begin
      desc_base[queue] = ring_base(queue);
      ring_log2[queue] = 4'd3;
      weight[queue] = 4'd1;
      producer[queue] = 0;
      expect_head[queue] = 0;
      refetch_ok[queue] = 0;
      handed[queue] = 0;
      refused_count[queue] = 0;
      records_written[queue] = 0;
      cycles_written[queue] = 0;
      written_index[queue] = 0;
      for (int index = 0; index < MAX_RING; index++) begin
        plan[queue][index].posted = 0;
        fetch_count[queue][index] = 0;
        dispatched[queue][index]  = 0;
        ended_flag[queue][index]  = 0;
        refusal_due[queue][index] = 0;
      end
    end
    // each queue owns the slot of its own number, full
    for (int slot = 0; slot < NUM_KEY_SLOTS; slot++) begin
      slot_bound[slot] = slot < NUM_QUEUES;
      slot_full[slot]  = slot < NUM_QUEUES;
      slot_owner[slot] = slot;
      slot_gen[slot]   = GEN_W'(slot * 7 + 3);
    end
    started_log_queue.delete();
    foreach (status_seen[i]) status_seen[i] = 0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    while (!job.init_done) @(negedge clk);
  endtask

  function automatic int space(input int queue);
    return (1 << ring_log2[queue]) -
        ring_distance(queue, producer[queue], int'(cpl_index_q[queue]));
  endfunction

  function automatic bit queue_done(input int queue);
    return int'(cpl_index_q[queue]) == producer[queue] && !qcfg.busy[queue];
  endfunction

  task automatic post(input int queue, input operation_t operation);
    logic [DESC_W-1:0] image;
    while (space(queue) <= 0) @(cpl_index_q);
    image = job_desc(queue, operation);
    store_desc(queue, producer[queue], image);
    plan[queue][producer[queue]].image = image;
    plan[queue][producer[queue]].run_cycles = operation.cycles;
    plan[queue][producer[queue]].run_status = ST_OK;
    plan[queue][producer[queue]].posted = 1;
    producer[queue] = int'(IDX_W'(producer[queue] + 1) & index_mask(ring_log2[queue]));
    @(negedge clk);
    doorbell[queue] = IDX_W'(producer[queue]);
  endtask

  // records in write order, with the cycles each queue had spent not backlogged by then

  typedef int count_t[NUM_QUEUES];
  bit recording = 0;
  int record_queue[$];
  int record_cycles[$];
  count_t record_idle[$];
  count_t idle_cycles;

  always @(negedge clk) begin
    if (rst_n && recording) begin
      for (int queue = 0; queue < NUM_QUEUES; queue++) begin
        if (!enable[queue] || (doorbell[queue] & index_mask(ring_log2[queue])) == qcfg.head[queue])
          idle_cycles[queue]++;
      end
      for (int queue = 0; queue < NUM_QUEUES; queue++) begin
        if (cpl.done_pulse[queue]) begin
          record_queue.push_back(queue);
          record_cycles.push_back(int'(write_rec[queue].cycles));
          record_idle.push_back(idle_cycles);
        end
      end
    end
  end

  task automatic start_recording();
    record_queue.delete();
    record_cycles.delete();
    record_idle.delete();
    foreach (idle_cycles[queue]) idle_cycles[queue] = 0;
    recording = 1;
  endtask

  task automatic wait_records(input int count);
    while (record_queue.size() < count) @(negedge clk);
    recording = 0;
  endtask

  // the measurement of the specification: for every window of WINDOW consecutive records, a
  // queue's share of the CYCLES against its weight over the weights of the queues backlogged
  // throughout the window
  real worst_error[NUM_QUEUES];
  int worst_window[NUM_QUEUES];
  longint window_jobs[NUM_QUEUES];
  int judged_windows[NUM_QUEUES];

  task automatic measure_windows(output int windows);
    longint sum_queue[NUM_QUEUES];
    int jobs_queue[NUM_QUEUES];
    longint sum_all;
    int count;
    count   = record_queue.size();
    windows = 0;
    foreach (worst_error[queue]) begin
      worst_error[queue] = 0.0;
      worst_window[queue] = -1;
      window_jobs[queue] = 0;
      judged_windows[queue] = 0;
      sum_queue[queue] = 0;
      jobs_queue[queue] = 0;
    end
    sum_all = 0;
    for (int record = 0; record < count; record++) begin
      int first;
      sum_queue[record_queue[record]] += record_cycles[record];
      jobs_queue[record_queue[record]]++;
      sum_all += record_cycles[record];
      first = record - int'(WINDOW) + 1;
      if (first < 0) continue;
      if (first > 0) begin
        sum_queue[record_queue[first-1]] -= record_cycles[first-1];
        jobs_queue[record_queue[first-1]]--;
        sum_all -= record_cycles[first-1];
      end
      windows++;
      begin
        int weight_sum;
        bit steady[NUM_QUEUES];
        weight_sum = 0;
        for (int queue = 0; queue < NUM_QUEUES; queue++) begin
          steady[queue] = record_idle[record][queue] == record_idle[first][queue];
          if (steady[queue]) weight_sum += int'(weight[queue]);
        end
        for (int queue = 0; queue < NUM_QUEUES; queue++) begin
          real share;
          real weighted;
          real error;
          if (!steady[queue]) continue;
          share = real'(sum_queue[queue]) / real'(sum_all);
          weighted = real'(weight[queue]) / real'(weight_sum);
          error = (share > weighted ? share - weighted : weighted - share) / weighted;
          judged_windows[queue]++;
          window_jobs[queue] += jobs_queue[queue];
          if (error > worst_error[queue]) begin
            worst_error[queue]  = error;
            worst_window[queue] = first;
          end
        end
      end
    end
  endtask

  // 16 backlogged queues, weights 1 to 8 twice, every queue drawing from the mix
  task automatic test_mixed();
    int windows;
    bit stop_feeding = 0;
    int missed = 0;
    longint run_cycles[NUM_QUEUES];
    longint run_all;
    int weight_sum;
    reset_all();
    for (int queue = 0; queue < NUM_QUEUES; queue++) begin
      weight[queue] = 4'(queue % 8 + 1);
      enable[queue] = 1'b1;
    end
    start_recording();
    for (int queue = 0; queue < NUM_QUEUES; queue++) begin
      automatic int feeder = queue;
      fork
        while (!stop_feeding) post(feeder, operations[$urandom_range(0, operations.size()-1)]);
      join_none
    end
    wait_records(MIXED_RECORDS);
    stop_feeding = 1;
    disable fork;
    measure_windows(windows);

    $display("fairness: %0d records from %0d queues, %0d windows of %0d records, cycle %0d",
             record_queue.size(), NUM_QUEUES, windows, WINDOW, cycle);
    run_all = 0;
    weight_sum = 0;
    foreach (run_cycles[queue]) run_cycles[queue] = 0;
    foreach (record_queue[record]) begin
      run_cycles[record_queue[record]] += record_cycles[record];
      run_all += record_cycles[record];
    end
    for (int queue = 0; queue < NUM_QUEUES; queue++) weight_sum += int'(weight[queue]);
    $display(
        "weight  queues  jobs per window  run share  weighted share  worst error  at window  target");
    for (int level = 1; level <= 8; level++) begin
      real worst;
      int where;
      int queues;
      longint jobs;
      longint level_cycles;
      int judged;
      string names;
      worst = 0.0;
      where = -1;
      queues = 0;
      jobs = 0;
      level_cycles = 0;
      judged = 0;
      names = "";
      for (int queue = 0; queue < NUM_QUEUES; queue++) begin
        if (int'(weight[queue]) != level) continue;
        queues++;
        names = {names, $sformatf(" %0d", queue)};
        level_cycles += run_cycles[queue];
        jobs += window_jobs[queue];
        judged += judged_windows[queue];
        checks++;
        if (judged_windows[queue] != windows)
          fail($sformatf(
               "queue %0d was not backlogged throughout %0d of %0d windows",
               queue,
               windows - judged_windows[queue],
               windows
               ));
        if (worst_window[queue] >= 0 && worst_error[queue] >= worst) begin
          worst = worst_error[queue];
          where = worst_window[queue];
        end
      end
      if (queues == 0) continue;
      $display("%6d %7s %16.1f %9.2f%% %14.2f%% %11.1f%% %10d %6.1f%%", level, names,
               real'(jobs) / real'(judged), 100.0 * real'(level_cycles) / real'(queues * run_all),
               100.0 * real'(level) / real'(weight_sum), 100.0 * worst, where,
               100.0 * TARGET_ERROR);
      checks++;
      if (worst > TARGET_ERROR) missed++;
    end
    if (windows == 0) fail("fairness: no window measured");
    if (missed != 0)
      fail($sformatf("fairness: %0d weights miss the %0.0f%% target", missed, 100.0 * TARGET_ERROR
           ));
  endtask

  // one weight-1 queue that posts one descriptor each time it is idle, among weight-8 queues
  // that stay backlogged. Its pass never counts as waiting beside heavier contenders, so pacing
  // must not earn it more than its weighted share, give or take the longest job of the mix.
  task automatic test_paced();
    bit stop_feeding = 0;
    int paced = NUM_QUEUES - 1;
    int paced_jobs = 0;
    longint paced_cycles = 0;
    longint all_cycles = 0;
    int weight_sum;
    int longest;
    real share;
    real weighted;
    reset_all();
    weight_sum = 0;
    for (int queue = 0; queue < NUM_QUEUES; queue++) begin
      weight[queue] = queue == paced ? 4'd1 : 4'd8;
      weight_sum += int'(weight[queue]);
      enable[queue] = 1'b1;
    end
    start_recording();
    for (int queue = 0; queue < NUM_QUEUES; queue++) begin
      automatic int feeder = queue;
      fork
        while (!stop_feeding) begin
          if (feeder == paced) while (!queue_done(feeder)) @(negedge clk);
          post(feeder, operations[$urandom_range(0, operations.size()-1)]);
        end
      join_none
    end
    wait_records(PACED_RECORDS);
    stop_feeding = 1;
    disable fork;
    for (int record = PACED_SKIP; record < record_queue.size(); record++) begin
      all_cycles += record_cycles[record];
      if (record_queue[record] == paced) begin
        paced_cycles += record_cycles[record];
        paced_jobs++;
      end
    end
    share = real'(paced_cycles) / real'(all_cycles);
    weighted = 1.0 / real'(weight_sum);
    longest = 0;
    foreach (operations[i]) if (operations[i].cycles > longest) longest = operations[i].cycles;
    checks++;
    if (paced_jobs == 0) fail("paced queue: no records");
    if (real'(paced_cycles) > weighted * real'(all_cycles) + real'(longest))
      fail($sformatf(
           "paced queue: %0d cycles, more than its weighted share of %0.0f and one job of %0d",
           paced_cycles,
           weighted * real'(all_cycles),
           longest
           ));
    $display(
        "paced weight-1 queue among %0d weight-8 queues: %0d of %0d records, share %0.2f%% of the cycles against a weighted share of %0.2f%% (%0.1f times)",
        NUM_QUEUES - 1, paced_jobs, record_queue.size() - PACED_SKIP, 100.0 * share,
        100.0 * weighted, share / weighted);
  endtask

  initial begin
    define_mix();
    $display("operations of the mix:");
    foreach (operations[i])
    $display(
        "  %6d cycles  %s, from %s", operations[i].cycles, operations[i].name, operations[i].source
    );
    test_mixed();
    test_paced();
    if (errors != 0) begin
      $display("FAIL: %0d errors", errors);
      $fatal(1, "FAIL: %0d errors", errors);
    end
    $display("PASS: %0d checks", checks);
    $finish;
  end

endmodule
