// grants that start no job, the first-job pass at unequal weights and refills beside waiting
// pass holders, against the rules of the Scheduling section

localparam int unsigned REFUSE_CYCLES = 1024;
localparam int unsigned CONSIDER_AGE = 1 + $clog2(NUM_QUEUES);

// Grant bound. Between two dispatches of the watched queue q, another queue j is granted at
// most floor(((E_q + D_q) * w_j / w_q + (X_j - R) / 2) / R) + 2 times, counting only grants
// made while q is eligible and considered, and only for a j considered at q's grant. X_j is the
// estimate in j's key at q's grant and D_q the overrun of a job of q that ends in between.
int watched = -1;
int watched_estimate;
int key_estimate[NUM_QUEUES];
bit watch_open;
bit counted[NUM_QUEUES];
int grants_between[NUM_QUEUES];
int watched_overrun;
int watched_dispatches;
int bound_worst_count;
int bound_worst_limit;
int bound_violations;
logic [CONSIDER_AGE:0][NUM_QUEUES-1:0] eligible_history;

function automatic logic [NUM_QUEUES-1:0] considered_now();
  logic [NUM_QUEUES-1:0] result;
  result = dut.eligible;
  for (int age = 0; age <= CONSIDER_AGE; age++) result &= eligible_history[age];
  return result;
endfunction

function automatic int grant_limit(input int queue);
  real scaled;
  scaled = real'(watched_estimate + watched_overrun) * real'(weight[queue]) / real'(weight[watched])
      + real'(key_estimate[queue] - int'(REFUSE_CYCLES)) / 2.0;
  return int'($floor(scaled / real'(REFUSE_CYCLES))) + 2;
endfunction

always @(posedge clk) begin
  if (!rst_n || watched < 0) begin
    watch_open = 0;
    eligible_history <= '0;
  end else begin
    logic [NUM_QUEUES-1:0] considered;
    considered = considered_now();
    eligible_history <= {eligible_history[CONSIDER_AGE-1:0], dut.eligible};
    if (job.end_valid && ctx_running[int'(job.end_ctx)] && ctx_queue[int'(job.end_ctx)] == watched)
    begin
      int overrun;
      overrun = job_cycles[watched][ctx_index[int'(job.end_ctx)]] - watched_estimate;
      if (watch_open && overrun > watched_overrun) watched_overrun = overrun;
    end
    if (job.valid && int'(job.job.queue) == watched) watched_dispatches++;
    if (dut.grant_go) begin
      int pick;
      pick = int'(dut.order_pick);
      if (pick == watched) begin
        // every grant of the watched queue is dispatched, so it closes one window and opens the
        // next, and the considered queues are taken at it
        if (watch_open) check_window();
        watch_open = 1;
        watched_overrun = 0;
        for (int queue = 0; queue < NUM_QUEUES; queue++) begin
          counted[queue] = considered[queue];
          grants_between[queue] = 0;
        end
      end else if (watch_open && counted[pick] && considered[watched]) begin
        grants_between[pick]++;
      end
    end
  end
end

task automatic check_window();
  for (int queue = 0; queue < NUM_QUEUES; queue++) begin
    int limit;
    if (queue == watched || !counted[queue]) continue;
    limit = grant_limit(queue);
    checks++;
    if (grants_between[queue] > limit) begin
      bound_violations++;
      fail($sformatf(
           "queue %0d granted %0d times between dispatches of queue %0d, limit %0d",
           queue,
           grants_between[queue],
           watched,
           limit
           ));
    end
    if (grants_between[queue] * bound_worst_limit > bound_worst_count * limit) begin
      bound_worst_count = grants_between[queue];
      bound_worst_limit = limit;
    end
  end
endtask

task automatic watch(input int queue, input int estimate_cycles);
  watched = queue;
  watched_estimate = estimate_cycles;
  watched_dispatches = 0;
  bound_worst_count = 0;
  bound_worst_limit = 1;
  bound_violations = 0;
endtask

task automatic report_watch(input string name, input int least_dispatches);
  checks++;
  $display(
      "%s: queue %0d dispatched %0d times, most grants of another queue %0d against a limit of %0d",
      name, watched, watched_dispatches, bound_worst_count, bound_worst_limit);
  if (watched_dispatches < least_dispatches)
    fail($sformatf(
         "%s: queue %0d dispatched only %0d times, expected %0d or more",
         name,
         watched,
         watched_dispatches,
         least_dispatches
         ));
  watched = -1;
endtask

// refused descriptors of each kind: an invalid one keyed with R, and slot refusals keyed with
// the estimate of their operation
function automatic logic [DESC_W-1:0] refused_desc(input int queue, input int kind);
  tag_serial++;
  case (kind)
    0:
    return make_desc(
        2,
        1,
        0,
        0,
        0,
        64'(tag_serial),
        buffer_addr(
            queue, 0
        ) | 64'h8,
        buffer_addr(
            queue, 1
        ),
        buffer_addr(
            queue, 2)
    );
    1: return job_desc(queue, 3, 1, 1, 60);
    default: return job_desc(queue, 1, 0, 1, 61);
  endcase
endfunction

function automatic int refused_estimate(input int kind);
  case (kind)
    0: return REFUSE_CYCLES;
    1: return estimate(3, 1, 1);
    default: return estimate(1, 0, 1);
  endcase
endfunction

// Twelve queues post only refused descriptors and keep their rings full, beside one queue
// backlogged with Encaps-768 jobs that run a little short or long of their estimate. A fast
// memory keeps some refuser eligible at nearly every decision. The second round gives the
// queues different weights.
task automatic case_refused_flood();
  int errors_at_start = errors;
  int target = 4 % NUM_QUEUES;
  int refusers = NUM_QUEUES - 4;
  bit stop_feeding;
  for (int round = 0; round < 2; round++) begin
    reset_all();
    wait_init();
    mem_latency_min = 4;
    mem_latency_max = 8;
    write_latency_min = 2;
    write_latency_max = 4;
    stop_feeding = 0;
    if (round == 1) begin
      weight[target] = 4'd2;
      for (int queue = 0; queue < NUM_QUEUES; queue++)
      if (queue != target) weight[queue] = 4'(1 + queue % 3);
    end
    enable[target] = 1'b1;
    for (int number = 0; number < refusers; number++) begin
      int queue = (target + 1 + number) % NUM_QUEUES;
      key_estimate[queue] = refused_estimate(number % 3);
      enable[queue] = 1'b1;
    end
    watch(target, estimate(2, 1, 0));
    fork
      while (!stop_feeding) post(target, job_desc(target, 2, 1), $urandom_range(4800, 6200));
      for (int number = 0; number < refusers; number++) begin
        automatic int queue = (target + 1 + number) % NUM_QUEUES;
        automatic int kind = number % 3;
        fork
          while (!stop_feeding) post(queue, refused_desc(queue, kind), 40);
        join_none
      end
    join_none
    repeat (150000) @(negedge clk);
    stop_feeding = 1;
    disable fork;
    report_watch($sformatf("refused_flood round %0d", round), 40);
    mem_latency_min   = 20;
    mem_latency_max   = 60;
    write_latency_min = 4;
    write_latency_max = 12;
    for (int queue = 0; queue < NUM_QUEUES; queue++) ring_doorbell(queue);
    wait_idle();
  end
  $display("case refused_flood: %0d errors", errors - errors_at_start);
endtask

// Queues disabled for one cycle at each of their grants, or at the hand-off, beside a queue
// backlogged with Encaps-768 jobs. Each cancelled grant is charged R, so the backlogged queue
// keeps its turns. Then one grant is cancelled at the hand-off alone: no job starts, the head
// stays, and the balance falls by R at the weight of the head's key.
int cancels_seen;
bit attack_on;
logic [NUM_QUEUES-1:0] attacker;
bit attack_at_handoff;
always @(posedge clk) if (rst_n && dut.cancel_go) cancels_seen++;

always @(negedge clk) begin
  if (rst_n && attack_on) begin
    int pick;
    pick = -1;
    if (!attack_at_handoff && dut.grant_go && attacker[dut.order_pick]) pick = int'(dut.order_pick);
    if (attack_at_handoff && dut.commit_go && attacker[dut.cur_q]) pick = int'(dut.cur_q);
    if (pick >= 0) begin
      automatic int queue = pick;
      enable[queue] = 1'b0;
      refetch_ok[queue] = 1;
      fork
        begin
          @(negedge clk);
          enable[queue] = 1'b1;
        end
      join_none
    end
  end
end

task automatic case_disable_at_grant();
  int errors_at_start = errors;
  int target = 9 % NUM_QUEUES;
  int attackers = 6;
  bit stop_feeding;
  for (int round = 0; round < 2; round++) begin
    int cancels_before;
    reset_all();
    wait_init();
    stop_feeding = 0;
    attacker = '0;
    attack_at_handoff = round == 1;
    enable[target] = 1'b1;
    for (int number = 0; number < attackers; number++) begin
      int queue = (target + 1 + number) % NUM_QUEUES;
      attacker[queue] = 1'b1;
      key_estimate[queue] = estimate(2, 0, 0);
      enable[queue] = 1'b1;
    end
    watch(target, estimate(2, 1, 0));
    cancels_before = cancels_seen;
    attack_on = 1;
    fork
      while (!stop_feeding) post(target, job_desc(target, 2, 1), 5300);
      for (int number = 0; number < attackers; number++) begin
        automatic int queue = (target + 1 + number) % NUM_QUEUES;
        fork
          post(queue, job_desc(queue, 2, 0), 3000);
        join_none
      end
    join_none
    repeat (100000) @(negedge clk);
    attack_on = 0;
    stop_feeding = 1;
    disable fork;
    checks++;
    $display("disable_at_grant round %0d: %0d grants cancelled", round,
             cancels_seen - cancels_before);
    if (cancels_seen - cancels_before < 50)
      fail($sformatf("disable_at_grant: only %0d cancelled grants", cancels_seen - cancels_before));
    for (int number = 0; number < attackers; number++) begin
      int queue = (target + 1 + number) % NUM_QUEUES;
      if (handed[queue] != 0) fail($sformatf("disable_at_grant: queue %0d started a job", queue));
    end
    report_watch($sformatf("disable_at_grant round %0d", round), 15);
    for (int queue = 0; queue < NUM_QUEUES; queue++) ring_doorbell(queue);
    wait_idle();
  end
  $display("case disable_at_grant: %0d errors", errors - errors_at_start);
endtask

task automatic case_disable_at_handoff();
  int errors_at_start = errors;
  int queue = 3 % NUM_QUEUES;
  longint balance_before;
  longint balance_after;
  int head_before;
  reset_all();
  wait_init();
  weight[queue] = 4'd3;
  enable[queue] = 1'b1;
  post(queue, job_desc(queue, 3, 2), 2000);
  // the weight changes after the head is keyed, so the charge takes the weight of the fetch
  while (!dut.held_valid_q[queue]) @(negedge clk);
  weight[queue] = 4'd5;
  while (!dut.commit_go) @(negedge clk);
  balance_before = longint'(dut.balance[queue]);
  head_before = int'(qcfg.head[queue]);
  enable[queue] = 1'b0;
  refetch_ok[queue] = 1;
  @(negedge clk);
  enable[queue] = 1'b1;
  while (dut.deficit_busy || dut.u_deficit.in_flight) @(negedge clk);
  repeat (2) @(negedge clk);
  balance_after = longint'(dut.balance[queue]);
  checks++;
  if (job.valid || handed[queue] != 0 || int'(qcfg.head[queue]) != head_before)
    fail("disable_at_handoff: the job started");
  if (balance_before - balance_after != longint'(REFUSE_CYCLES) * (dpq_sched_pkg::WEIGHT_LCM / 3))
    fail($sformatf(
         "disable_at_handoff: balance fell by %0d, expected %0d",
         balance_before - balance_after,
         longint'(REFUSE_CYCLES) * (dpq_sched_pkg::WEIGHT_LCM / 3)
         ));
  if (!dut.pass_q[queue]) fail("disable_at_handoff: the first-job pass was used");
  wait_done(queue);
  checks++;
  if (handed[queue] != 1) fail("disable_at_handoff: the job did not run once enabled");
  $display("case disable_at_handoff: %0d errors", errors - errors_at_start);
endtask

// The first-job pass at unequal weights. A newcomer that no contender outweighs starts after at
// most one job of each other queue, whatever its debt. A light newcomer among heavier
// backlogged queues waits by its key, so in debt it lets the others run more than once.
task automatic case_pass_weights();
  int errors_at_start = errors;
  bit stop_feeding;
  for (int round = 0; round < 2; round++) begin
    int newcomer = 13 % NUM_QUEUES;
    int mark;
    int most;
    int per_queue[NUM_QUEUES];
    int others;
    reset_all();
    wait_init();
    stop_feeding = 0;
    others = (round == 0) ? 6 : 3;
    for (int queue = 0; queue < NUM_QUEUES; queue++) begin
      weight[queue] = (round == 0) ? 4'(1 + queue % 4) : 4'd8;
      enable[queue] = 1'b1;
    end
    weight[newcomer] = (round == 0) ? 4'd8 : 4'd1;
    for (int queue = 0; queue < others; queue++) begin
      automatic int feeder = queue;
      fork
        while (!stop_feeding) begin
          int opcode = $urandom_range(1, 3);
          int pset = $urandom_range(0, 2);
          post(feeder, job_desc(feeder, opcode, pset), estimate(opcode, pset, 0));
        end
      join_none
    end
    // a job far past its estimate leaves the newcomer in debt
    post(newcomer, job_desc(newcomer, 1, 0), 9000);
    wait_done(newcomer);
    repeat (300) @(negedge clk);
    mark = started_log_queue.size();
    post(newcomer, job_desc(newcomer, 2, 0), 3700);
    while (handed[newcomer] < 2) @(negedge clk);
    foreach (per_queue[i]) per_queue[i] = 0;
    for (int entry = mark; entry < started_log_queue.size() - 1; entry++) begin
      per_queue[started_log_queue[entry]]++;
    end
    most = 0;
    for (int queue = 0; queue < NUM_QUEUES; queue++) begin
      if (queue != newcomer && per_queue[queue] > most) most = per_queue[queue];
    end
    checks++;
    $display(
        "pass_weights round %0d: newcomer of weight %0d after at most %0d jobs of one other queue",
        round, weight[newcomer], most);
    if (round == 0 && most > 1)
      fail($sformatf("pass_weights: heaviest newcomer started after %0d jobs of one queue", most));
    if (round == 1 && most < 2)
      fail("pass_weights: a light newcomer in debt still started within one job of each queue");
    stop_feeding = 1;
    disable fork;
    for (int queue = 0; queue < NUM_QUEUES; queue++) ring_doorbell(queue);
    wait_idle();
  end
  $display("case pass_weights: %0d errors", errors - errors_at_start);
endtask

// Four queues post one Encaps-768 job each time they are idle, after a software delay of 1,000
// cycles, beside one backlogged queue at the same weight. Each repost brings a first-job pass,
// so some pass holder waits nearly all the time. Refills go on beside the rotation grants, so
// the backlogged queue leaves its debt and takes its turn: between two of its dispatches the
// other queues start at most ceil(E / QUANTUM) + 2 jobs each.
task automatic case_paced_refill();
  int errors_at_start = errors;
  int backlogged_queue = 4 % NUM_QUEUES;
  int paced_count = 4;
  int limit;
  int last_mark;
  int most;
  int dispatches;
  bit stop_feeding;
  reset_all();
  wait_init();
  mem_latency_min = 100;
  mem_latency_max = 100;
  write_latency_min = 100;
  write_latency_max = 100;
  stop_feeding = 0;
  for (int queue = 0; queue <= paced_count; queue++) enable[queue] = 1'b1;
  limit = (estimate(2, 1, 0) + int'(quantum) - 1) / int'(quantum) + 2;
  fork
    while (!stop_feeding) post(backlogged_queue, job_desc(backlogged_queue, 2, 1), 5300);
    for (int queue = 0; queue < paced_count; queue++) begin
      automatic int feeder = queue;
      fork
        while (!stop_feeding) begin
          while (!queue_done(feeder)) @(negedge clk);
          repeat (1000) @(negedge clk);
          post(feeder, job_desc(feeder, 2, 1), 5300);
        end
      join_none
    end
  join_none
  repeat (20000) @(negedge clk);
  last_mark = started_log_queue.size();
  dispatches = 0;
  most = 0;
  repeat (400000) @(negedge clk);
  begin
    int per_queue[NUM_QUEUES];
    foreach (per_queue[i]) per_queue[i] = 0;
    for (int entry = last_mark; entry < started_log_queue.size(); entry++) begin
      int queue = started_log_queue[entry];
      if (queue == backlogged_queue) begin
        dispatches++;
        foreach (per_queue[i]) begin
          if (per_queue[i] > most) most = per_queue[i];
          per_queue[i] = 0;
        end
      end else begin
        per_queue[queue]++;
      end
    end
    foreach (per_queue[i]) if (per_queue[i] > most) most = per_queue[i];
  end
  stop_feeding = 1;
  disable fork;
  checks++;
  $display(
      "paced_refill: backlogged queue dispatched %0d times, at most %0d jobs of one paced queue between, limit %0d",
      dispatches, most, limit);
  if (dispatches < 5)
    fail($sformatf("paced_refill: backlogged queue dispatched %0d times", dispatches));
  if (most > limit)
    fail($sformatf("paced_refill: %0d jobs of one paced queue between, limit %0d", most, limit));
  mem_latency_min   = 20;
  mem_latency_max   = 60;
  write_latency_min = 4;
  write_latency_max = 12;
  for (int queue = 0; queue < NUM_QUEUES; queue++) ring_doorbell(queue);
  wait_idle();
  $display("case paced_refill: %0d errors", errors - errors_at_start);
endtask

// Two colluding queues disable themselves at each of their grants, then empty their ring and
// post the same head again, beside backlogged queues of which queues 1 to 3 are in debt. A
// re-post after the head's two cancelled grants brings no new pass, so the rotation cannot be
// held by the two, and every backlogged queue keeps being dispatched.
bit collude_on;
logic [NUM_QUEUES-1:0] colluder;

always @(negedge clk) begin
  if (rst_n && collude_on && dut.grant_go && colluder[dut.order_pick]) begin
    automatic int queue = int'(dut.order_pick);
    enable[queue] = 1'b0;
    refetch_ok[queue] = 1;
    fork
      begin
        @(negedge clk);
        enable[queue]   = 1'b1;
        doorbell[queue] = qcfg.head[queue];
        repeat (3) @(negedge clk);
        doorbell[queue] = IDX_W'(producer[queue]);
      end
    join_none
  end
end

task automatic case_collusion();
  int errors_at_start = errors;
  int debtors = 3;
  int window = 100000;
  int least_dispatches = 3;
  int mark;
  int cancels_before;
  int per_queue[NUM_QUEUES];
  bit stop_feeding;
  reset_all();
  wait_init();
  stop_feeding = 0;
  colluder = '0;
  colluder[4%NUM_QUEUES] = 1'b1;
  colluder[5%NUM_QUEUES] = 1'b1;
  for (int queue = 0; queue < NUM_QUEUES; queue++) enable[queue] = 1'b1;

  // jobs far past their estimate leave the first queues in debt
  for (int queue = 1; queue <= debtors; queue++) post(queue, job_desc(queue, 2, 1), 10000);
  for (int queue = 1; queue <= debtors; queue++) wait_done(queue);

  collude_on = 1;
  cancels_before = cancels_seen;
  fork
    for (int queue = 0; queue < NUM_QUEUES; queue++) begin
      automatic int feeder = queue;
      if (colluder[feeder]) post(feeder, job_desc(feeder, 2, 1), 1000);
      else
        fork
          while (!stop_feeding) post(feeder, job_desc(feeder, 2, 1), 1000);
        join_none
    end
  join_none
  repeat (20000) @(negedge clk);
  mark = started_log_queue.size();
  repeat (window) @(negedge clk);
  foreach (per_queue[i]) per_queue[i] = 0;
  for (int entry = mark; entry < started_log_queue.size(); entry++) begin
    per_queue[started_log_queue[entry]]++;
  end
  collude_on   = 0;
  stop_feeding = 1;
  disable fork;

  $display("collusion: %0d grants cancelled, %0d jobs started in %0d cycles",
           cancels_seen - cancels_before, started_log_queue.size() - mark, window);
  for (int queue = 0; queue < NUM_QUEUES; queue++)
    $display("collusion: queue %0d dispatched %0d times", queue, per_queue[queue]);
  for (int queue = 0; queue < NUM_QUEUES; queue++) begin
    if (colluder[queue]) continue;
    checks++;
    if (per_queue[queue] < (queue <= debtors ? 1 : least_dispatches))
      fail($sformatf(
           "collusion: backlogged queue %0d dispatched %0d times in %0d cycles",
           queue,
           per_queue[queue],
           window
           ));
  end
  for (int queue = 0; queue < NUM_QUEUES; queue++) begin
    enable[queue] = 1'b1;
    ring_doorbell(queue);
  end
  wait_idle();
  $display("case collusion: %0d errors", errors - errors_at_start);
endtask

// A force-disable that reaches the scheduler between a pass holder's grant and its hand-off, on
// an idle engine with both contexts free. The grant is cancelled once and charged R once, and
// the head is not granted again while the queue stays disabled. Once enabled, it runs once.
task automatic case_force_disable_once();
  int errors_at_start = errors;
  int queue = 7 % NUM_QUEUES;
  int cancels_before;
  longint balance_before;
  longint balance_after;
  reset_all();
  wait_init();
  enable[queue] = 1'b1;
  post(queue, job_desc(queue, 2, 1), 2000);
  while (!(dut.grant_go && int'(dut.order_pick) == queue)) @(negedge clk);
  balance_before = longint'(dut.balance[queue]);
  cancels_before = cancels_seen;
  force_disable[queue] = 1'b1;
  refetch_ok[queue] = 1;
  repeat (2000) @(negedge clk);
  balance_after = longint'(dut.balance[queue]);
  checks++;
  if (cancels_seen - cancels_before != 1 || handed[queue] != 0)
    fail($sformatf(
         "force_disable_once: %0d grants cancelled and %0d jobs started while disabled",
         cancels_seen - cancels_before,
         handed[queue]
         ));
  if (balance_before - balance_after != longint'(REFUSE_CYCLES) * dpq_sched_pkg::WEIGHT_LCM)
    fail($sformatf(
         "force_disable_once: balance fell by %0d, expected %0d",
         balance_before - balance_after,
         longint'(REFUSE_CYCLES) * dpq_sched_pkg::WEIGHT_LCM
         ));
  force_disable[queue] = 1'b0;
  wait_done(queue);
  checks++;
  if (handed[queue] != 1) fail("force_disable_once: the job did not run once enabled");
  $display("case force_disable_once: %0d errors", errors - errors_at_start);
endtask
