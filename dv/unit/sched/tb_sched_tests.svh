// software side: rings, doorbells and waiting

int producer[NUM_QUEUES];
int tag_serial = 0;

function automatic logic [ADDR_W-1:0] ring_base(input int queue);
  return ADDR_W'(40'h12_0000_0000 + longint'(queue) * 40'h0010_0000);
endfunction

function automatic logic [63:0] buffer_addr(input int queue, input int field);
  return 64'h0000_0034_5670_0000 + 64'(queue) * 64'h1_0000 + 64'(field) * 64'h1000;
endfunction

function automatic logic [DESC_W-1:0] job_desc(input int queue, input int opcode, input int pset,
                                               input bit key_slot = 0, input int slot = 0,
                                               input bit fence = 0);
  tag_serial++;
  return make_desc(
      opcode,
      pset,
      key_slot,
      fence,
      slot,
      {
        16'hC0DE, 16'(queue), 32'(tag_serial)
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
  for (int slot = 0; slot < NUM_KEY_SLOTS; slot++) begin
    slot_bound[slot] = 1'b0;
    slot_full[slot]  = 1'b0;
    slot_owner[slot] = 0;
    slot_gen[slot]   = GEN_W'(slot * 7 + 3);
  end
  started_log_queue.delete();
  foreach (status_seen[i]) status_seen[i] = 0;
  repeat (4) @(negedge clk);
  rst_n = 1'b1;
endtask

task automatic wait_init();
  while (!job.init_done) @(negedge clk);
endtask

task automatic bind_slot(input int slot, input int queue, input bit full);
  slot_bound[slot] = 1'b1;
  slot_owner[slot] = queue;
  slot_full[slot]  = full;
endtask

function automatic int space(input int queue);
  return (1 << ring_log2[queue]) - ring_distance(queue, producer[queue], int'(cpl_index_q[queue]));
endfunction

task automatic post(input int queue, input logic [DESC_W-1:0] image, input int run_cycles = 200,
                    input status_e run_status = ST_OK, input bit ring = 1);
  if (space(queue) <= 0 && int'(doorbell[queue]) != producer[queue]) ring_doorbell(queue);
  while (space(queue) <= 0) @(negedge clk);
  store_desc(queue, producer[queue], image);
  plan[queue][producer[queue]].image = image;
  plan[queue][producer[queue]].run_cycles = run_cycles;
  plan[queue][producer[queue]].run_status = run_status;
  plan[queue][producer[queue]].posted = 1;
  producer[queue] = int'(IDX_W'(producer[queue] + 1) & index_mask(ring_log2[queue]));
  if (ring) begin
    @(negedge clk);
    doorbell[queue] = IDX_W'(producer[queue]);
  end
endtask

task automatic ring_doorbell(input int queue);
  @(negedge clk);
  doorbell[queue] = IDX_W'(producer[queue]);
endtask

function automatic bit queue_done(input int queue);
  return int'(cpl_index_q[queue]) == producer[queue] && !qcfg.busy[queue];
endfunction

task automatic wait_done(input int queue, input int limit = 200000);
  int start = cycle;
  while (!queue_done(
      queue
  )) begin
    @(negedge clk);
    if (cycle - start > limit) begin
      fail($sformatf(
           "queue %0d not done: cpl %0d producer %0d busy %0d",
           queue,
           cpl_index_q[queue],
           producer[queue],
           qcfg.busy[queue]
           ));
      return;
    end
  end
endtask

task automatic wait_idle(input int limit = 400000);
  int start = cycle;
  bit idle;
  do begin
    @(negedge clk);
    idle = 1;
    for (int queue = 0; queue < NUM_QUEUES; queue++) begin
      if (enable[queue] && !force_disable[queue] && !qcfg.halted[queue] && !queue_done(queue))
        idle = 0;
    end
    if (cycle - start > limit) begin
      fail("engine not idle");
      for (int queue = 0; queue < NUM_QUEUES; queue++) begin
        $display(
            "q%0d cpl %0d prod %0d door %0d head %0d busy %0d halted %0d held %0d back %0d elig %0d pend %0d debt %0d",
            queue, cpl_index_q[queue], producer[queue], doorbell[queue], qcfg.head[queue],
            qcfg.busy[queue], qcfg.halted[queue], dut.held_valid_q[queue], dut.backlogged[queue],
            dut.eligible[queue], dut.pending[queue], dut.in_debt[queue]);
      end
      $display("state %0d ctx_busy %b free %b", dut.state_q, dut.ctx_busy_q, job.ctx_free);
      return;
    end
  end while (!idle);
endtask

task automatic restart_queue(input int queue, input int index);
  @(negedge clk);
  restart[queue] = 1'b1;
  restart_index  = IDX_W'(index);
  @(negedge clk);
  restart[queue] = 1'b0;
  expect_head[queue] = index;
  refetch_ok[queue] = 1;
  for (int entry = 0; entry < MAX_RING; entry++) begin
    dispatched[queue][entry]  = 0;
    ended_flag[queue][entry]  = 0;
    refusal_due[queue][entry] = 0;
    fetch_count[queue][entry] = 0;
  end
endtask

task automatic report(input string name, input int errors_at_start);
  if (errors != errors_at_start) $fatal(1, "%s: FAIL (%0d errors)", name, errors - errors_at_start);
  if (fetch_before_init != 0) $fatal(1, "%s: a fetch before init_done", name);
  $display("test %s ok (%0d checks so far, cycle %0d)", name, checks, cycle);
endtask

// tests

task automatic test_basic();
  int errors_at_start = errors;
  int queue = 0;
  int count = 0;
  reset_all();
  for (int slot = 0; slot < 4; slot++) bind_slot(slot, queue, slot % 2 == 0);
  enable[queue] = 1'b1;
  for (int opcode = 1; opcode <= 3; opcode++) begin
    for (int pset = 0; pset <= 2; pset++) begin
      for (int key_slot = 0; key_slot <= (opcode == 2 ? 0 : 1); key_slot++) begin
        post(queue, job_desc(queue, opcode, pset, key_slot[0], key_slot ? 2 : 0), $urandom_range(
             20, 300));
        count++;
      end
    end
  end
  wait_done(queue);
  checks++;
  if (records_written[queue] != count || handed[queue] != count)
    fail($sformatf(
         "basic: %0d records, %0d jobs of %0d", records_written[queue], handed[queue], count));
  report("basic", errors_at_start);
endtask

task automatic test_init_wait();
  int errors_at_start = errors;
  int queue = 1 % NUM_QUEUES;
  reset_all();
  enable[queue] = 1'b1;
  post(queue, job_desc(queue, 2, 1), 50);
  checks++;
  if (job.init_done) fail("init_done rose before the descriptor was posted");
  wait_init();
  wait_done(queue);
  checks++;
  if (records_written[queue] != 1) fail("no record after init");
  report("init_wait", errors_at_start);
endtask

task automatic test_validation();
  int errors_at_start = errors;
  int queue = 1 % NUM_QUEUES;
  int other = 2 % NUM_QUEUES;
  logic [63:0] good0;
  logic [63:0] good1;
  logic [63:0] good2;
  logic [DESC_W-1:0] cases[$];
  int count[8];
  int bad_ops[4] = '{0, 4, 7, 15};
  reset_all();
  wait_init();
  ring_log2[queue] = 4'd4;
  bind_slot(0, queue, 1'b1);
  bind_slot(1, queue, 1'b0);
  bind_slot(2, other, 1'b1);
  good0 = buffer_addr(queue, 0);
  good1 = buffer_addr(queue, 1);
  good2 = buffer_addr(queue, 2);
  // opcode, parameter set and reserved control bits
  foreach (bad_ops[i]) begin
    cases.push_back(make_desc(bad_ops[i], 1, 0, 0, 0, 64'h1000 + i, good0, good1, good2));
  end
  cases.push_back(make_desc(2, 3, 0, 0, 0, 64'h1010, good0, good1, good2));
  cases.push_back(make_desc(1, 0, 0, 0, 0, 64'h1011, good0, good1, good2, 32'h0000_8000));
  cases.push_back(make_desc(3, 2, 0, 0, 0, 64'h1012, good0, good1, good2, 32'h8000_0000));
  // key slot rules
  cases.push_back(make_desc(2, 0, 1, 0, 0, 64'h1020, good0, good1, good2));
  cases.push_back(make_desc(1, 0, 1, 0, NUM_KEY_SLOTS % 128, 64'h1021, good0, good1, good2));
  cases.push_back(make_desc(3, 1, 1, 0, 127, 64'h1022, good0, good1, good2));
  // alignment and address range of the buffers each operation uses
  cases.push_back(make_desc(1, 0, 0, 0, 0, 64'h1030, good0 | 8, good1, good2));
  cases.push_back(make_desc(1, 0, 0, 0, 0, 64'h1031, good0, good1 | 1, good2));
  cases.push_back(make_desc(1, 0, 1, 0, 0, 64'h1032, good0, good1 | 4, good2 | 2));
  cases.push_back(make_desc(1, 2, 0, 0, 0, 64'h1033, good0, good1, 64'hFFFF_FFFF_FFFF_FFFF));
  cases.push_back(make_desc(2, 1, 0, 0, 0, 64'h1034, good0 | 64'h100_0000_0000, good1, good2));
  cases.push_back(make_desc(2, 1, 0, 0, 0, 64'h1035, good0, good1, good2 | 64'h8000_0000_0000_0000
                  ));
  cases.push_back(make_desc(2, 2, 0, 0, 0, 64'h1036, good0, good1 | 12, good2));
  cases.push_back(make_desc(3, 0, 0, 0, 0, 64'h1037, good0 | 2, good1, good2));
  cases.push_back(make_desc(3, 0, 1, 0, 0, 64'h1038, good0 | 7, good1, good2));
  cases.push_back(
      make_desc(
      3, 1, 1, 0, 0, 64'h1039, 64'hFFFF_0000_0000_0003, good1 | 64'h1_0000_0000_0000, good2));
  cases.push_back(make_desc(3, 1, 0, 0, 0, 64'h103A, good0, good1, good2 | 64'h10));
  cases.push_back(make_desc(3, 1, 0, 0, 0, 64'h103B, good0, good1, good2 | 64'h18));
  // ownership and contents of the slot
  cases.push_back(make_desc(3, 0, 1, 0, 1, 64'h1040, good0, good1, good2));
  cases.push_back(make_desc(1, 0, 1, 0, 1, 64'h1041, good0, good1, good2));
  cases.push_back(make_desc(3, 0, 1, 0, 2, 64'h1042, good0, good1, good2));
  cases.push_back(make_desc(1, 1, 1, 0, 2, 64'h1043, good0, good1, good2));
  cases.push_back(make_desc(1, 1, 1, 0, 5, 64'h1044, good0, good1, good2));
  cases.push_back(make_desc(3, 2, 1, 0, 0, 64'h1045, good0, good1, good2));
  cases.push_back(make_desc(2, 2, 0, 1, 9, 64'h1046, good0, good1, good2));
  enable[queue] = 1'b1;
  foreach (cases[i]) begin
    status_e want;
    want = refusal(cases[i], queue);
    count[int'(want)]++;
    post(queue, cases[i], 40);
  end
  wait_done(queue);
  checks++;
  if (records_written[queue] != cases.size()) fail("validation: records missing");
  if (handed[queue] != count[ST_OK]) fail("validation: refused descriptors reached a context");
  $display("validation table: %0d valid, %0d DESC_INVALID, %0d SLOT_DENIED, %0d SLOT_EMPTY",
           count[ST_OK], count[ST_DESC_INVALID], count[ST_SLOT_DENIED], count[ST_SLOT_EMPTY]);
  if (count[ST_DESC_INVALID] < 15 || count[ST_SLOT_DENIED] < 3 || count[ST_SLOT_EMPTY] < 1)
    fail("validation: the table lost its cases");
  report("validation", errors_at_start);
endtask

task automatic test_ring_order();
  int errors_at_start = errors;
  int short_ring = 2 % NUM_QUEUES;
  int long_ring = 3 % NUM_QUEUES;
  reset_all();
  wait_init();
  ring_log2[short_ring] = 4'd1;
  ring_log2[long_ring] = 4'd2;
  enable[short_ring] = 1'b1;
  enable[long_ring] = 1'b1;
  fork
    for (int job_number = 0; job_number < 24; job_number++) begin
      post(short_ring, job_number % 5 == 4 ? make_desc(0, 0, 0, 0, 0, 64'(job_number), 0, 0, 0
           ) : job_desc(short_ring, 2, job_number % 3), $urandom_range(10, 120));
    end
    for (int job_number = 0; job_number < 30; job_number++) begin
      post(long_ring, job_desc(long_ring, 1 + job_number % 3, 0), $urandom_range(10, 200), ST_OK,
           job_number % 3 == 2 || job_number == 29);
    end
  join
  wait_done(short_ring);
  wait_done(long_ring);
  checks++;
  if (records_written[short_ring] != 24 || records_written[long_ring] != 30)
    fail($sformatf(
         "ring order: %0d and %0d records", records_written[short_ring], records_written[long_ring]
         ));
  report("ring_order", errors_at_start);
endtask

// two descriptors dispatched and not completed at most, with slow record writes
task automatic test_two_limit();
  int errors_at_start = errors;
  int queue = 4 % NUM_QUEUES;
  int peak = 0;
  reset_all();
  wait_init();
  write_latency_min = 150;
  write_latency_max = 250;
  ring_log2[queue] = 4'd3;
  enable[queue] = 1'b1;
  fork
    begin
      for (int job_number = 0; job_number < 10; job_number++) begin
        post(queue, job_number % 4 == 1 ? make_desc(9, 0, 0, 0, 0, 64'(job_number), 0, 0, 0
             ) : job_desc(queue, 2, 1), $urandom_range(20, 60));
      end
      wait_done(queue);
    end
    while (!queue_done(
        queue
    ) || producer[queue] != 10) begin
      @(negedge clk);
      if (ring_distance(queue, int'(qcfg.head[queue]), int'(cpl_index_q[queue])) > peak)
        peak = ring_distance(queue, int'(qcfg.head[queue]), int'(cpl_index_q[queue]));
    end
  join
  write_latency_min = 4;
  write_latency_max = 12;
  checks++;
  if (peak != 2) fail($sformatf("two-limit: peak of %0d outstanding, expected 2", peak));
  report("two_limit", errors_at_start);
endtask

// a job that names a slot waits for an older job of its queue on that slot
int start_cycle[NUM_QUEUES][MAX_RING];
int end_cycle  [NUM_QUEUES][MAX_RING];
always @(posedge clk) begin
  if (rst_n && job.valid) start_cycle[int'(job.job.queue)][int'(job.job.index)] = cycle;
  if (rst_n && job.end_valid)
    end_cycle[ctx_queue[int'(job.end_ctx)]][ctx_index[int'(job.end_ctx)]] = cycle;
end

task automatic test_slot_hold();
  int errors_at_start = errors;
  int queue = 5 % NUM_QUEUES;
  reset_all();
  wait_init();
  bind_slot(10, queue, 1'b1);
  bind_slot(11, queue, 1'b1);
  bind_slot(12, queue, 1'b1);
  enable[queue] = 1'b1;
  // each slot job right behind an older one on the same slot, or on another slot
  post(queue, job_desc(queue, 1, 2, 1, 10), 900, ST_OK, 0);
  post(queue, job_desc(queue, 3, 1, 1, 10), 100, ST_OK, 0);
  post(queue, job_desc(queue, 1, 0, 1, 11), 900, ST_OK, 0);
  post(queue, job_desc(queue, 3, 0, 1, 12), 100, ST_OK, 0);
  post(queue, job_desc(queue, 3, 2, 1, 11), 100, ST_OK, 0);
  post(queue, job_desc(queue, 3, 2, 1, 11), 100, ST_OK, 0);
  ring_doorbell(queue);
  wait_done(queue);
  checks++;
  if (start_cycle[queue][1] <= end_cycle[queue][0]) fail("slot hold: slot 10 reused in flight");
  if (start_cycle[queue][3] > end_cycle[queue][2]) fail("slot hold: slot 12 waited for slot 11");
  if (start_cycle[queue][5] <= end_cycle[queue][4]) fail("slot hold: slot 11 reused in flight");
  report("slot_hold", errors_at_start);
endtask

// a fenced job waits for every older job of its queue. A second queue with short jobs makes
// the scheduler refill while the fenced queue holds credit, so the refill cap is exercised.
task automatic test_fence();
  int errors_at_start = errors;
  int queue = 6 % NUM_QUEUES;
  int busy_queue = 7 % NUM_QUEUES;
  bit stop_feeding = 0;
  reset_all();
  wait_init();
  weight[queue] = 4'd8;
  enable[queue] = 1'b1;
  enable[busy_queue] = 1'b1;
  fork
    while (!stop_feeding) post(busy_queue, job_desc(busy_queue, 1, 0), $urandom_range(30, 80));
  join_none
  post(queue, job_desc(queue, 1, 0), 2500, ST_OK, 0);
  post(queue, job_desc(queue, 2, 1, 0, 0, 1), 100, ST_OK, 0);
  post(queue, job_desc(queue, 2, 1), 1500, ST_OK, 0);
  post(queue, job_desc(queue, 2, 1), 100, ST_OK, 0);
  post(queue, job_desc(queue, 2, 0, 0, 0, 1), 100, ST_OK, 0);
  ring_doorbell(queue);
  wait_done(queue);
  stop_feeding = 1;
  disable fork;
  ring_doorbell(busy_queue);
  wait_done(busy_queue);
  checks++;
  if (start_cycle[queue][1] <= end_cycle[queue][0]) fail("fence: fenced job beside an older one");
  if (start_cycle[queue][3] > end_cycle[queue][2]) fail("fence: an unfenced job waited");
  if (start_cycle[queue][4] <= end_cycle[queue][3] || start_cycle[queue][4] <= end_cycle[queue][2])
    fail("fence: second fenced job beside an older one");
  report("fence", errors_at_start);
endtask

// disable and force-disable with jobs in flight
task automatic test_disable();
  int errors_at_start = errors;
  int queue = 7 % NUM_QUEUES;
  int forced = 8 % NUM_QUEUES;
  int fetched;
  int aborts_before;
  reset_all();
  wait_init();
  enable[queue]  = 1'b1;
  enable[forced] = 1'b1;
  for (int job_number = 0; job_number < 6; job_number++) begin
    post(queue, job_desc(queue, 3, 2), 3000);
  end
  while (handed[queue] < 2) @(negedge clk);
  repeat ($urandom_range(5, 100)) @(negedge clk);
  aborts_before = aborts_seen;
  enable[queue] = 1'b0;
  while (qcfg.busy[queue]) @(negedge clk);
  fetched = fetches_seen;
  checks++;
  if (aborts_seen - aborts_before != 2)
    fail($sformatf("disable: %0d aborts", aborts_seen - aborts_before));
  if (status_seen[ST_ABORTED] != 2 || records_written[queue] != 2)
    fail($sformatf(
         "disable: %0d aborted records of %0d", status_seen[ST_ABORTED], records_written[queue]));
  repeat (500) @(negedge clk);
  if (fetches_seen != fetched || handed[queue] != 2) fail("disable: work continued while disabled");
  refetch_ok[queue] = 1;
  enable[queue] = 1'b1;
  wait_done(queue);
  checks++;
  if (records_written[queue] != 6 || handed[queue] != 6) fail("disable: resume");
  // force-disable behaves the same
  for (int job_number = 0; job_number < 3; job_number++) post(forced, job_desc(forced, 1, 0), 2000);
  while (handed[forced] < 1) @(negedge clk);
  repeat (50) @(negedge clk);
  force_disable[forced] = 1'b1;
  while (qcfg.busy[forced]) @(negedge clk);
  checks++;
  if (records_written[forced] != handed[forced]) fail("force: records of aborted jobs");
  refetch_ok[forced] = 1;
  force_disable[forced] = 1'b0;
  wait_done(forced);
  checks++;
  if (records_written[forced] != 3) fail("force: resume");
  report("disable", errors_at_start);
endtask

// a fetch that returns after its queue was disabled is thrown away, even when the queue is
// enabled again by then, so a descriptor rewritten meanwhile is fetched afresh
// a disable that lands while the scheduler waits for the slot check cancels the dispatch: no
// job, no record, the head stays, and the descriptor runs once the queue is enabled again
task automatic test_cancel();
  int errors_at_start = errors;
  int queue = 6 % NUM_QUEUES;
  int head_before;
  reset_all();
  wait_init();
  bind_slot(20, queue, 1'b1);
  enable[queue] = 1'b1;
  key_delay_max = 300;
  post(queue, job_desc(queue, 1, 1, 1, 20), 500);
  while (!(key.req_valid && key.req_ready)) @(negedge clk);
  head_before   = int'(qcfg.head[queue]);
  enable[queue] = 1'b0;
  while (qcfg.busy[queue]) @(negedge clk);
  repeat (400) @(negedge clk);
  checks++;
  if (handed[queue] != 0 || records_written[queue] != 0 || int'(qcfg.head[queue]) != head_before)
    fail($sformatf(
         "cancel: %0d handed, %0d records, head %0d",
         handed[queue],
         records_written[queue],
         qcfg.head[queue]
         ));
  key_delay_max = 4;
  refetch_ok[queue] = 1;
  enable[queue] = 1'b1;
  wait_done(queue);
  checks++;
  if (handed[queue] != 1 || records_written[queue] != 1) fail("cancel: resume");
  report("cancel", errors_at_start);
endtask

// a grant cancelled by a one-cycle disable keeps the first-job pass and the queue's place: a
// newcomer deep in debt still starts after at most one job of each other queue, counted from
// its doorbell. The second round has rich queues and slow fetches, so other jobs start while
// the newcomer's head is fetched.
task automatic test_cancel_pass();
  int errors_at_start = errors;
  int worst = 0;
  bit stop_feeding = 0;
  for (int round = 0; round < 2; round++) begin
    int newcomer = (round == 0 ? 3 : 12) % NUM_QUEUES;
    int mark;
    int per_queue[NUM_QUEUES];
    stop_feeding = 0;
    reset_all();
    wait_init();
    quantum = (round == 0) ? 16'(QUANTUM_RESET) : 16'hFFFF;
    bind_slot(20, newcomer, 1'b1);
    for (int queue = 0; queue < NUM_QUEUES; queue++) enable[queue] = 1'b1;
    for (int queue = 0; queue < NUM_QUEUES; queue++) begin
      automatic int feeder = queue;
      if (feeder == newcomer) continue;
      fork
        while (!stop_feeding) begin
          int opcode = $urandom_range(1, 3);
          int pset = $urandom_range(0, 2);
          post(feeder, job_desc(feeder, opcode, pset), estimate(opcode, pset, 0));
        end
      join_none
    end
    // a job that runs far past its estimate leaves the newcomer deep in debt
    post(newcomer, job_desc(newcomer, 1, 0), 40000);
    wait_done(newcomer);
    repeat (500) @(negedge clk);
    if (round == 1) begin
      mem_latency_min = 1500;
      mem_latency_max = 2500;
    end
    key_delay_max = 300;
    mark = started_log_queue.size();
    post(newcomer, job_desc(newcomer, 1, 1, 1, 20), 4300);
    while (!(key.req_valid && key.req_ready && int'(key.req_queue) == newcomer)) @(negedge clk);
    repeat (5) @(negedge clk);
    enable[newcomer] = 1'b0;
    @(negedge clk);
    refetch_ok[newcomer] = 1;
    enable[newcomer] = 1'b1;
    key_delay_max = 4;
    while (handed[newcomer] < 2) @(negedge clk);
    foreach (per_queue[i]) per_queue[i] = 0;
    for (int entry = mark; entry < started_log_queue.size() - 1; entry++) begin
      per_queue[started_log_queue[entry]]++;
    end
    for (int queue = 0; queue < NUM_QUEUES; queue++) begin
      if (queue != newcomer && per_queue[queue] > worst) worst = per_queue[queue];
    end
    stop_feeding = 1;
    disable fork;
    mem_latency_min = 20;
    mem_latency_max = 60;
    wait_done(newcomer);
  end
  checks++;
  $display("cancel pass: worst %0d jobs of one other queue before the newcomer", worst);
  if (worst > 1) fail("cancel pass: start bound broken after a cancelled grant");
  report("cancel_pass", errors_at_start);
endtask

// occupy both contexts with long jobs of another queue
task automatic fill_contexts(input int queue, input int run_cycles);
  enable[queue] = 1'b1;
  post(queue, job_desc(queue, 2, 1), run_cycles);
  post(queue, job_desc(queue, 2, 1), run_cycles);
  while (handed[queue] < 2) @(negedge clk);
endtask

// Q_HEAD names the next descriptor to dispatch, so a fetched descriptor that waits for a
// context has not advanced it
task automatic test_head_waiting();
  int errors_at_start = errors;
  int queue = 2 % NUM_QUEUES;
  int other = 9 % NUM_QUEUES;
  int fetched;
  reset_all();
  wait_init();
  fill_contexts(other, 1500);
  enable[queue] = 1'b1;
  fetched = fetches_seen;
  post(queue, job_desc(queue, 2, 0), 100);
  post(queue, job_desc(queue, 2, 0), 100);
  while (fetches_seen == fetched) @(negedge clk);
  repeat (mem_latency_max + 40) @(negedge clk);
  checks++;
  if (handed[queue] != 0 || int'(qcfg.head[queue]) != 0)
    fail($sformatf("head while waiting: %0d handed, Q_HEAD %0d", handed[queue], qcfg.head[queue]));
  while (handed[queue] < 1) @(negedge clk);
  @(negedge clk);
  checks++;
  if (int'(qcfg.head[queue]) != 1)
    fail($sformatf("head after the first dispatch: Q_HEAD %0d", qcfg.head[queue]));
  wait_done(queue);
  wait_done(other);
  report("head_waiting", errors_at_start);
endtask

// a doorbell written back to Q_HEAD after the head was fetched, or while its fetch is in
// flight: the descriptor runs once and nothing past the doorbell is fetched
task automatic test_doorbell_rewind();
  int errors_at_start = errors;
  int queue = 10 % NUM_QUEUES;
  int other = 11 % NUM_QUEUES;
  int fetched;
  reset_all();
  wait_init();
  for (int round = 0; round < 2; round++) begin
    int head_before;
    if (round == 0) fill_contexts(other, 1200);
    else begin
      mem_latency_min = 300;
      mem_latency_max = 320;
    end
    enable[queue] = 1'b1;
    head_before = int'(qcfg.head[queue]);
    fetched = fetches_seen;
    post(queue, job_desc(queue, 2, 1), 150);
    while (fetches_seen == fetched) @(negedge clk);
    // round 0: fetched and waiting for a context, round 1: fetch in flight
    if (round == 0) repeat (mem_latency_max + 40) @(negedge clk);
    else repeat (20) @(negedge clk);
    doorbell[queue] = IDX_W'(head_before);
    fetched = fetches_seen;
    repeat (2500) @(negedge clk);
    checks++;
    if (handed[queue] != round + 1 || records_written[queue] != round + 1)
      fail($sformatf(
           "doorbell rewind %0d: %0d handed, %0d records",
           round,
           handed[queue],
           records_written[queue]
           ));
    if (fetches_seen != fetched) fail($sformatf("doorbell rewind %0d: fetched again", round));
    if (int'(qcfg.head[queue]) != head_before + 1)
      fail($sformatf("doorbell rewind %0d: Q_HEAD %0d", round, qcfg.head[queue]));
    // the producer catches up with the head again, and nothing more runs
    doorbell[queue] = IDX_W'(producer[queue]);
    repeat (300) @(negedge clk);
    checks++;
    if (handed[queue] != round + 1 || fetches_seen != fetched)
      fail($sformatf("doorbell rewind %0d: ran again after the producer caught up", round));
    wait_done(other);
  end
  mem_latency_min = 20;
  mem_latency_max = 60;
  report("doorbell_rewind", errors_at_start);
endtask

task automatic test_stale_fetch();
  int errors_at_start = errors;
  int queue = 12 % NUM_QUEUES;
  int fetched;
  logic [DESC_W-1:0] rewritten;
  reset_all();
  wait_init();
  mem_latency_min = 200;
  mem_latency_max = 240;
  enable[queue] = 1'b1;
  fetched = fetches_seen;
  post(queue, job_desc(queue, 2, 2), 100);
  while (fetches_seen == fetched) @(negedge clk);
  repeat (20) @(negedge clk);
  enable[queue] = 1'b0;
  rewritten = job_desc(queue, 3, 1);
  store_desc(queue, 0, rewritten);
  plan[queue][0].image = rewritten;
  repeat (20) @(negedge clk);
  refetch_ok[queue] = 1;
  enable[queue] = 1'b1;
  wait_done(queue);
  mem_latency_min = 20;
  mem_latency_max = 60;
  checks++;
  if (fetches_seen != fetched + 2 || records_written[queue] != 1) fail("stale fetch kept");
  report("stale_fetch", errors_at_start);
endtask

// bus error on a descriptor fetch halts the queue after its jobs are gone
int error_pulses[NUM_QUEUES];
always @(posedge clk) begin
  if (!rst_n) begin
    for (int queue = 0; queue < NUM_QUEUES; queue++) error_pulses[queue] = 0;
  end else begin
    for (int queue = 0; queue < NUM_QUEUES; queue++) begin
      if (qcfg.error_pulse[queue]) error_pulses[queue]++;
    end
  end
end

task automatic expect_halt(input int queue, input halt_e code, input int index);
  int start = cycle;
  while (!qcfg.halted[queue] && cycle - start < 100000) @(negedge clk);
  @(negedge clk);
  checks++;
  if (!qcfg.halted[queue] || qcfg.busy[queue] || qcfg.halt_code[queue] != 4'(code)
      || int'(qcfg.halt_index[queue]) != index || error_pulses[queue] != 1 || !cpl.drop[queue]
      || records_under_drop[queue] > 1)
    fail($sformatf(
         "halt of queue %0d: halted %0d busy %0d code %0d index %0d pulses %0d, %0d %s",
         queue,
         qcfg.halted[queue],
         qcfg.busy[queue],
         qcfg.halt_code[queue],
         qcfg.halt_index[queue],
         error_pulses[queue],
         records_under_drop[queue],
         "records sent while dropping"
         ));
endtask

task automatic test_fetch_halt();
  int errors_at_start = errors;
  int queue = 9 % NUM_QUEUES;
  int other = 10 % NUM_QUEUES;
  int fetched;
  reset_all();
  wait_init();
  enable[queue] = 1'b1;
  enable[other] = 1'b1;
  error_beat[longint'(ring_base(queue))+2*DESC_BYTES] = 3;
  for (int job_number = 0; job_number < 4; job_number++) post(queue, job_desc(queue, 2, 0), 2500);
  // both jobs in flight when the third descriptor's fetch fails: neither gets a record, so the
  // first descriptor without one is index 0
  expect_halt(queue, HALT_DESC_BUS, 0);
  checks++;
  if (records_written[queue] != 0 || handed[queue] != 2 || status_seen[ST_ABORTED] != 0)
    fail($sformatf("fetch halt: %0d records of %0d jobs", records_written[queue], handed[queue]));
  // the halted queue stays put while another one runs
  fetched = fetches_seen;
  for (int job_number = 0; job_number < 4; job_number++) post(other, job_desc(other, 1, 1), 600);
  wait_done(other);
  checks++;
  if (handed[queue] != 2 || records_written[other] != 4 || fetches_seen != fetched + 4)
    fail("fetch halt: other queue");
  restart_queue(queue, int'(cpl_index_q[queue]));
  checks++;
  if (qcfg.halted[queue] || qcfg.head[queue] != cpl_index_q[queue] || qcfg.halt_code[queue] != 0)
    fail("restart did not clear the halt");
  wait_done(queue);
  checks++;
  if (records_written[queue] != 4) fail("fetch halt: rerun after restart");
  report("fetch_halt", errors_at_start);
endtask

task automatic test_cpl_halt();
  int errors_at_start = errors;
  int queue = 11 % NUM_QUEUES;
  reset_all();
  wait_init();
  enable[queue] = 1'b1;
  fail_queue = queue;
  fail_index = 1;
  for (int job_number = 0; job_number < 5; job_number++) post(queue, job_desc(queue, 3, 0), 300);
  expect_halt(queue, HALT_CPL_BUS, 1);
  checks++;
  if (records_written[queue] != 1) fail("cpl halt: records before the failed one");
  restart_queue(queue, 1);
  wait_done(queue);
  checks++;
  if (records_written[queue] != 5) fail("cpl halt: rerun after restart");
  report("cpl_halt", errors_at_start);
endtask

// equal weights: a queue that becomes active starts after at most one job of each other
// queue. With a large QUANTUM a queue can afford several jobs a round, so only the pointer
// keeps the order fair.
task automatic test_start_bound();
  int errors_at_start = errors;
  int worst = 0;
  int trials = 0;
  bit stop_feeding = 0;
  int positions[3];
  positions = '{0, NUM_QUEUES / 2, NUM_QUEUES - 1};
  for (int round = 0; round < 6; round++) begin
    int newcomer = positions[round%3];
    stop_feeding = 0;
    reset_all();
    wait_init();
    quantum = (round < 3) ? 16'(QUANTUM_RESET) : 16'hFFFF;
    for (int queue = 0; queue < NUM_QUEUES; queue++) enable[queue] = 1'b1;
    for (int queue = 0; queue < NUM_QUEUES; queue++) begin
      automatic int feeder = queue;
      if (feeder == newcomer) continue;
      fork
        while (!stop_feeding) begin
          int opcode = $urandom_range(1, 3);
          int pset = $urandom_range(0, 2);
          post(feeder, job_desc(feeder, opcode, pset), estimate(opcode, pset, 0) * $urandom_range(
               80, 120) / 100);
        end
      join_none
    end
    for (int trial = 0; trial < 3; trial++) begin
      int mark;
      int per_queue[NUM_QUEUES];
      repeat ($urandom_range(2000, 9000)) @(negedge clk);
      mark = started_log_queue.size();
      post(newcomer, job_desc(newcomer, 2, 1), 5300);
      while (handed[newcomer] <= trial) @(negedge clk);
      foreach (per_queue[i]) per_queue[i] = 0;
      for (int entry = mark; entry < started_log_queue.size() - 1; entry++) begin
        per_queue[started_log_queue[entry]]++;
      end
      for (int queue = 0; queue < NUM_QUEUES; queue++) begin
        if (queue != newcomer && per_queue[queue] > worst) worst = per_queue[queue];
      end
      trials++;
      wait_done(newcomer);
    end
    stop_feeding = 1;
    disable fork;
  end
  checks++;
  $display("start bound: worst %0d jobs of one other queue before the newcomer, %0d trials", worst,
           trials);
  if (worst > 1) fail("start bound broken");
  report("start_bound", errors_at_start);
endtask

// weights 1 to 8: service follows the weights. Service is counted at dispatch as the job's
// measured length. Over any interval with every queue backlogged, |S_i / w_i - S_j / w_j| must
// stay within (M + w_i * Q) / w_i + (M + w_j * Q) / w_j, M being the largest charge or job
// length, which is what plain deficit round-robin with deficits between -M and w * Q keeps.
real served[NUM_QUEUES];
bit serving = 0;
always @(posedge clk) begin
  if (rst_n && job.valid && serving) begin
    served[int'(job.job.queue)] += real'(plan[int'(job.job.queue)][int'(job.job.index)].run_cycles + 1);
  end
end

task automatic test_weighted_shares();
  int errors_at_start = errors;
  int queues = NUM_QUEUES < 8 ? NUM_QUEUES : 8;
  int weight_sum;
  int total;
  int longest;
  real worst_excess;
  bit stop_feeding = 0;
  int base_cycles[NUM_QUEUES];
  reset_all();
  wait_init();
  weight_sum = 0;
  for (int queue = 0; queue < queues; queue++) begin
    weight[queue] = 4'(queue + 1);
    weight_sum += queue + 1;
    enable[queue] = 1'b1;
  end
  // jobs of even queues run short of the charged estimate and odd ones long, so only the
  // correction at job end keeps the books; the largest charge or length is Decaps-1024 at 150%
  longest = estimate(3, 2, 0) * 150 / 100 + 1;
  for (int queue = 0; queue < queues; queue++) begin
    automatic int feeder = queue;
    fork
      while (!stop_feeding) begin
        int opcode = $urandom_range(1, 3);
        int pset = $urandom_range(0, 2);
        int percent = (feeder % 2 == 0) ? $urandom_range(50, 80) : $urandom_range(120, 150);
        post(feeder, job_desc(feeder, opcode, pset), estimate(opcode, pset, 0) * percent / 100);
      end
    join_none
  end
  // skip the start, then measure
  repeat (60000) @(negedge clk);
  foreach (served[i]) served[i] = 0.0;
  foreach (base_cycles[i]) base_cycles[i] = cycles_written[i];
  serving = 1;
  repeat (900000) @(negedge clk);
  serving = 0;
  stop_feeding = 1;
  total = 0;
  for (int queue = 0; queue < queues; queue++) total += cycles_written[queue] - base_cycles[queue];
  for (int queue = 0; queue < queues; queue++) begin
    real share;
    real target;
    share  = real'(cycles_written[queue] - base_cycles[queue]) / real'(total);
    target = real'(queue + 1) / real'(weight_sum);
    $display("weight %0d: share %0.4f of %0.4f (%0.1f%% off), %0.0f cycles dispatched", queue + 1,
             share, target, 100.0 * (share - target) / target, served[queue]);
  end
  worst_excess = 0.0;
  for (int first = 0; first < queues; first++) begin
    for (int second = first + 1; second < queues; second++) begin
      real gap;
      real bound;
      gap = served[first] / real'(first + 1) - served[second] / real'(second + 1);
      if (gap < 0) gap = -gap;
      bound = real'(longest + (first + 1) * int'(quantum)) / real'(first + 1)
          + real'(longest + (second + 1) * int'(quantum)) / real'(second + 1);
      if (gap / bound > worst_excess) worst_excess = gap / bound;
    end
  end
  checks++;
  $display("weighted service: worst pair gap %0.2f of its bound", worst_excess);
  if (worst_excess > 1.0) fail("weighted service outside the deficit bound");
  disable fork;
  report("weighted_shares", errors_at_start);
endtask

// reset with every interface busy
task automatic test_reset_mid_traffic();
  int errors_at_start = errors;
  reset_all();
  wait_init();
  for (int queue = 0; queue < NUM_QUEUES; queue++) begin
    enable[queue] = 1'b1;
    post(queue, job_desc(queue, 1 + queue % 3, queue % 3), 400, ST_OK, 0);
    post(queue, job_desc(queue, 1 + queue % 3, queue % 3), 400, ST_OK, 1);
  end
  repeat ($urandom_range(200, 600)) @(negedge clk);
  reset_all();
  repeat (2) @(posedge clk);
  checks++;
  if (job.valid || fetch_cmd.valid || cpl.valid || key.req_valid || qcfg.busy != '0
      || qcfg.halted != '0 || qcfg.head != '0)
    fail("state survived reset");
  wait_init();
  enable[0] = 1'b1;
  post(0, job_desc(0, 2, 2), 100);
  wait_done(0);
  checks++;
  if (records_written[0] != 1) fail("no run after reset");
  report("reset_mid_traffic", errors_at_start);
endtask

// random mix on every queue
task automatic test_random_mix();
  int errors_at_start = errors;
  int posted_total = 0;
  reset_all();
  wait_init();
  mem_latency_min = 5;
  mem_latency_max = 150;
  beat_gap_pct = 30;
  for (int slot = 0; slot < NUM_KEY_SLOTS; slot++) begin
    if ($urandom_range(0, 3) != 0)
      bind_slot(slot, $urandom_range(0, NUM_QUEUES - 1), $urandom_range(0, 1));
  end
  for (int queue = 0; queue < NUM_QUEUES; queue++) begin
    ring_log2[queue] = 4'($urandom_range(1, 5));
    weight[queue] = 4'($urandom_range(1, 8));
    enable[queue] = 1'b1;
  end
  quantum = 16'($urandom_range(64, 2048));
  fork
    for (int queue = 0; queue < NUM_QUEUES; queue++) begin
      automatic int feeder = queue;
      fork
        begin
          for (int job_number = 0; job_number < 12; job_number++) begin
            int opcode = $urandom_range(0, 9) == 0 ? $urandom_range(0, 15) : $urandom_range(1, 3);
            int pset = $urandom_range(0, 9) == 0 ? 3 : $urandom_range(0, 2);
            bit key_slot = $urandom_range(0, 2) == 0;
            bit fence = $urandom_range(0, 5) == 0;
            int slot = $urandom_range(0, NUM_KEY_SLOTS - 1);
            status_e run_status = $urandom_range(0, 9) == 0 ? ST_BUS_ERROR : ST_OK;
            tag_serial++;
            post(feeder, make_desc(
                 opcode,
                 pset,
                 key_slot,
                 fence,
                 slot,
                 64'(tag_serial),
                 buffer_addr(
                     feeder, 0
                 ) | 64'($urandom_range(
                     0, 20
                 ) == 0),
                 buffer_addr(
                     feeder, 1
                 ),
                 buffer_addr(
                     feeder, 2)
                 ), $urandom_range(10, 900), run_status, $urandom_range(0, 3) != 0);
            posted_total++;
          end
          ring_doorbell(feeder);
        end
      join_none
    end
    wait fork;
  join
  wait_idle();
  mem_latency_min = 20;
  mem_latency_max = 60;
  beat_gap_pct = 10;
  checks++;
  begin
    int written = 0;
    for (int queue = 0; queue < NUM_QUEUES; queue++) written += records_written[queue];
    if (written != posted_total)
      fail($sformatf("random: %0d records of %0d", written, posted_total));
  end
  report("random_mix", errors_at_start);
endtask
