module tb_keystore;
  import dpq_pkg::*;

  parameter int unsigned NUM_QUEUES = 16;
  parameter int unsigned NUM_KEY_SLOTS = 64;

  localparam int unsigned WATCHDOG_CYCLES = 300000;
  localparam int unsigned GEN_WRAP = 1 << GEN_W;
  localparam int unsigned MACRO_DEPTH = 64;
  localparam int unsigned OP_BIND = 0;
  localparam int unsigned OP_UNBIND = 1;
  localparam int unsigned OP_CHECK = 2;
  localparam int unsigned OP_READ = 3;
  localparam int unsigned OP_COMMIT = 4;
  localparam int unsigned OP_RESET = 5;
  localparam int unsigned JOB_PORT = 1;

  typedef struct {
    int unsigned group;
    int unsigned kind;
    int unsigned port;
    int unsigned slot;
    int unsigned queue;
    int unsigned gen;
    int unsigned need_full;
    logic [KEY_W-1:0] data;
    int unsigned status;
    int unsigned rsp_gen;
    logic [KEY_W-1:0] rsp_data;
    int unsigned owner;
    int unsigned bound;
    int unsigned full;
    int unsigned info_gen;
  } op_t;

  logic clk;
  logic rst_n;
  int unsigned cycle;

  dpq_bind_if binding ();
  dpq_key_if check ();
  dpq_key_if job ();

  dpq_keystore #(
      .NUM_QUEUES   (NUM_QUEUES),
      .NUM_KEY_SLOTS(NUM_KEY_SLOTS)
  ) u_dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .binding(binding.store),
      .check  (check.store),
      .job    (job.store)
  );

  op_t ops[$];
  string casedir;
  int unsigned responses_checked;
  int unsigned info_checked;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $fatal(1, "watchdog: no finish after %0d cycles", cycle);
    end
  end

  // seed RAM contents, read from the macro models
  if (NUM_KEY_SLOTS <= MACRO_DEPTH) begin : g_peek
    function automatic logic [KEY_W-1:0] ram_word(int unsigned slot);
      return {
        u_dut.u_ram.g_macro.g_row[0].g_column[1].u_macro.mem[slot],
        u_dut.u_ram.g_macro.g_row[0].g_column[0].u_macro.mem[slot]
      };
    endfunction
  end else begin : g_peek
    function automatic logic [KEY_W-1:0] ram_word(int unsigned slot);
      if (slot < MACRO_DEPTH) begin
        return {
          u_dut.u_ram.g_macro.g_row[0].g_column[1].u_macro.mem[slot],
          u_dut.u_ram.g_macro.g_row[0].g_column[0].u_macro.mem[slot]
        };
      end
      return {
        u_dut.u_ram.g_macro.g_row[1].g_column[1].u_macro.mem[slot-MACRO_DEPTH],
        u_dut.u_ram.g_macro.g_row[1].g_column[0].u_macro.mem[slot-MACRO_DEPTH]
      };
    endfunction
  end

  task automatic read_ops();
    int  fd;
    int  count;
    op_t op;
    fd = $fopen({casedir, "/ops.txt"}, "r");
    if (fd == 0) begin
      $fatal(1, "cannot open %s/ops.txt", casedir);
    end
    while (!$feof(
        fd
    )) begin
      count = $fscanf(
          fd,
          "%d %d %d %d %d %d %d %h %d %d %h %d %d %d %d\n",
          op.group,
          op.kind,
          op.port,
          op.slot,
          op.queue,
          op.gen,
          op.need_full,
          op.data,
          op.status,
          op.rsp_gen,
          op.rsp_data,
          op.owner,
          op.bound,
          op.full,
          op.info_gen
      );
      if (count == 15) begin
        ops.push_back(op);
      end else if (count > 0) begin
        $fatal(1, "unparsed line %0d of ops.txt", ops.size() + 1);
      end
    end
    $fclose(fd);
    if (ops.size() == 0) begin
      $fatal(1, "no operations in %s/ops.txt", casedir);
    end
  endtask

  task automatic idle_ports();
    binding.valid   = 1'b0;
    check.req_valid = 1'b0;
    job.req_valid   = 1'b0;
  endtask

  // one request on a key port, checked against its expected response
  task automatic key_request(virtual dpq_key_if port, key_op_e kind, int unsigned slot,
                             int unsigned queue, int unsigned gen, int unsigned need_full,
                             logic [KEY_W-1:0] data, output key_rsp_e status,
                             output logic [GEN_W-1:0] rsp_gen, output logic [KEY_W-1:0] rsp_data);
    port.req_valid = 1'b1;
    port.req_op = kind;
    port.req_slot = KEY_SLOT_W'(slot);
    port.req_queue = QUEUE_W'(queue);
    port.req_gen = GEN_W'(gen);
    port.req_need_full = need_full[0];
    port.req_data = data;
    do begin
      @(posedge clk);
    end while (!port.req_ready);
    @(negedge clk);
    port.req_valid = 1'b0;
    if (port.rsp_valid !== 1'b1) begin
      $fatal(1, "no response the cycle after a request");
    end
    status   = port.rsp_status;
    rsp_gen  = port.rsp_gen;
    rsp_data = port.rsp_data;
    @(negedge clk);
    if (port.rsp_valid !== 1'b0 || port.rsp_data !== '0) begin
      $fatal(1, "response longer than one cycle");
    end
  endtask

  task automatic bind_request(int unsigned slot, int unsigned queue, bit attach);
    binding.valid  = 1'b1;
    binding.slot   = KEY_SLOT_W'(slot);
    binding.queue  = QUEUE_W'(queue);
    binding.attach = attach;
    do begin
      @(posedge clk);
    end while (!binding.ready);
    @(negedge clk);
    binding.valid = 1'b0;
  endtask

  task automatic run_op(op_t op);
    key_rsp_e status;
    logic [GEN_W-1:0] rsp_gen;
    logic [KEY_W-1:0] rsp_data;
    case (op.kind)
      OP_BIND:   bind_request(op.slot, op.queue, 1'b1);
      OP_UNBIND: bind_request(op.slot, 0, 1'b0);
      default: begin
        key_op_e kind;
        kind = (op.kind == OP_CHECK) ? KEY_CHECK : (op.kind == OP_READ) ? KEY_READ : KEY_COMMIT;
        if (op.port == JOB_PORT) begin
          key_request(job, kind, op.slot, op.queue, op.gen, op.need_full, op.data, status, rsp_gen,
                      rsp_data);
        end else begin
          key_request(check, kind, op.slot, op.queue, op.gen, op.need_full, op.data, status,
                      rsp_gen, rsp_data);
        end
        if (status !== key_rsp_e'(op.status) || rsp_gen !== GEN_W'(op.rsp_gen)
            || rsp_data !== op.rsp_data) begin
          $fatal(1,
                 "op kind %0d slot %0d queue %0d: status %0d gen %0d data %h, expected %0d %0d %h",
                 op.kind, op.slot, op.queue, status, rsp_gen, rsp_data, op.status, op.rsp_gen,
                 op.rsp_data);
        end
        responses_checked++;
      end
    endcase
  endtask

  task automatic check_info(int unsigned slot, int unsigned owner, int unsigned bound,
                            int unsigned full, int unsigned gen);
    binding.info_slot = KEY_SLOT_W'(slot);
    @(posedge clk);
    if (binding.info_owner !== QUEUE_W'(owner) || binding.info_bound !== bound[0]
        || binding.info_full !== full[0] || binding.info_gen !== GEN_W'(gen)) begin
      $fatal(1, "slot %0d info: owner %0d bound %0d full %0d gen %0d, expected %0d %0d %0d %0d",
             slot, binding.info_owner, binding.info_bound, binding.info_full, binding.info_gen,
             owner, bound, full, gen);
    end
    info_checked++;
    @(negedge clk);
  endtask

  // reset with requests offered, then an access in the first cycle after it
  task automatic reset_store();
    int unsigned init_cycles;
    key_rsp_e status;
    logic [GEN_W-1:0] rsp_gen;
    logic [KEY_W-1:0] rsp_data;
    rst_n = 1'b0;
    binding.valid = 1'b1;
    check.req_valid = 1'b1;
    job.req_valid = 1'b1;
    for (int unsigned edge_count = 0; edge_count < 3; edge_count++) begin
      @(posedge clk);
      if (binding.ready || check.req_ready || job.req_ready || check.rsp_valid || job.rsp_valid
          || (edge_count > 0 && binding.init_done)) begin
        $fatal(1, "key store port active in reset");
      end
    end
    @(negedge clk);
    idle_ports();
    rst_n = 1'b1;
    init_cycles = 0;
    fork
      while (!binding.init_done) begin
        @(negedge clk);
        init_cycles++;
      end
      key_request(check, KEY_READ, 1, 0, 0, 1, '0, status, rsp_gen, rsp_data);
    join
    if (init_cycles != NUM_KEY_SLOTS) begin
      $fatal(1, "reset scrub took %0d cycles", init_cycles);
    end
    if (status != KEY_DENIED || rsp_data != '0) begin
      $fatal(1, "first request after reset: status %0d", status);
    end
    for (int unsigned slot = 0; slot < NUM_KEY_SLOTS; slot++) begin
      if (g_peek.ram_word(slot) !== '0) begin
        $fatal(1, "slot %0d not scrubbed after reset", slot);
      end
      check_info(slot, 0, 0, 0, 0);
    end
  endtask

  task automatic test_ops();
    int unsigned index;
    int unsigned batches;
    index   = 0;
    batches = 0;
    while (index < ops.size()) begin
      int unsigned last;
      last = index;
      if (ops[index].group != 0) begin
        while (last + 1 < ops.size() && ops[last+1].group == ops[index].group) begin
          last++;
        end
      end
      if (ops[index].kind == OP_RESET) begin
        reset_store();
      end else if (last == index) begin
        run_op(ops[index]);
      end else begin
        for (int unsigned member = index; member <= last; member++) begin
          automatic op_t op = ops[member];
          fork
            run_op(op);
          join_none
        end
        wait fork;
        batches++;
      end
      for (int unsigned member = index; member <= last; member++) begin
        if (ops[member].kind != OP_RESET) begin
          check_info(ops[member].slot, ops[member].owner, ops[member].bound, ops[member].full,
                     ops[member].info_gen);
        end
      end
      index = last + 1;
      repeat ($urandom_range(0, 1)) @(negedge clk);
    end
    $display("operations: %0d responses and %0d slot infos match the model, %0d issued together",
             responses_checked, info_checked, batches);
  endtask

  // a bind and a commit to one slot in the same cycle
  task automatic test_race();
    int unsigned outcomes[2];
    int unsigned slot;
    key_rsp_e status;
    logic [GEN_W-1:0] gen;
    logic [GEN_W-1:0] rsp_gen;
    logic [KEY_W-1:0] rsp_data;
    logic [KEY_W-1:0] seed;
    slot = 5;
    outcomes = '{0, 0};
    for (int unsigned trial = 0; trial < 8; trial++) begin
      bind_request(slot, 1, 1'b1);
      key_request(check, KEY_CHECK, slot, 1, 0, 0, '0, status, gen, rsp_data);
      seed = {16{$urandom}};
      key_request(job, KEY_COMMIT, slot, 1, int'(gen), 0, seed, status, rsp_gen, rsp_data);
      key_request(job, KEY_READ, slot, 1, 0, 1, '0, status, rsp_gen, rsp_data);
      if (status != KEY_OK || rsp_data !== seed) begin
        $fatal(1, "race setup: committed seed not read back");
      end
      if (trial % 2 == 1) begin
        key_request(check, KEY_CHECK, slot, 1, 0, 0, '0, status, rsp_gen, rsp_data);
      end
      fork
        bind_request(slot, 2, 1'b1);
        key_request(job, KEY_COMMIT, slot, 1, int'(gen), 0, ~seed, status, rsp_gen, rsp_data);
      join
      if (status == KEY_OK) begin
        outcomes[0]++;
      end else if (status == KEY_DENIED) begin
        outcomes[1]++;
      end else begin
        $fatal(1, "race: commit status %0d", status);
      end
      check_info(slot, 2, 1, 0, int'(GEN_W'(gen + 1'b1)));
      if (g_peek.ram_word(slot) !== '0) begin
        $fatal(1, "race: slot not scrubbed by the bind");
      end
      key_request(job, KEY_READ, slot, 1, 0, 1, '0, status, rsp_gen, rsp_data);
      if (status != KEY_DENIED || rsp_data !== '0) begin
        $fatal(1, "race: old owner read status %0d", status);
      end
      key_request(check, KEY_READ, slot, 2, 0, 1, '0, status, rsp_gen, rsp_data);
      if (status != KEY_EMPTY || rsp_data !== '0) begin
        $fatal(1, "race: new owner read status %0d", status);
      end
    end
    if (outcomes[0] == 0 || outcomes[1] == 0) begin
      $fatal(1, "race: only one order seen (%0d committed, %0d denied)", outcomes[0], outcomes[1]);
    end
    $display("bind against commit: %0d committed then scrubbed, %0d denied, slot empty after each",
             outcomes[0], outcomes[1]);
  endtask

  // a slot rebound exactly GEN_WRAP times between a check and a commit
  task automatic test_wrap();
    int unsigned slot;
    int unsigned queue;
    int unsigned taken;
    key_rsp_e status;
    logic [GEN_W-1:0] gen;
    logic [GEN_W-1:0] rsp_gen;
    logic [KEY_W-1:0] rsp_data;
    logic [KEY_W-1:0] seed;
    slot  = NUM_KEY_SLOTS - 2;
    queue = NUM_QUEUES - 2;
    bind_request(slot, queue, 1'b1);
    key_request(check, KEY_CHECK, slot, queue, 0, 0, '0, status, gen, rsp_data);
    if (status != KEY_OK) begin
      $fatal(1, "wrap: check status %0d", status);
    end

    // unbind and bind in turn, one a cycle, ending with a bind to the same queue
    taken = 0;
    binding.valid = 1'b1;
    binding.slot = KEY_SLOT_W'(slot);
    binding.queue = QUEUE_W'(queue);
    binding.attach = 1'b0;
    while (taken < GEN_WRAP) begin
      @(posedge clk);
      if (binding.ready) begin
        taken++;
      end
      @(negedge clk);
      binding.attach = taken[0];
      binding.valid  = taken < GEN_WRAP;
    end
    check_info(slot, queue, 1, 0, int'(gen));

    seed = {16{$urandom}};
    key_request(job, KEY_COMMIT, slot, queue, int'(gen), 0, seed, status, rsp_gen, rsp_data);
    if (status != KEY_DENIED || g_peek.ram_word(slot) !== '0) begin
      $fatal(1, "wrap: commit after %0d rebinds gave status %0d", GEN_WRAP, status);
    end
    check_info(slot, queue, 1, 0, int'(gen));

    // a check by another queue does not arm the slot, a check by the owner does
    key_request(check, KEY_CHECK, slot, queue + 1, 0, 0, '0, status, rsp_gen, rsp_data);
    key_request(job, KEY_COMMIT, slot, queue, int'(gen), 0, seed, status, rsp_gen, rsp_data);
    if (status != KEY_DENIED) begin
      $fatal(1, "wrap: commit after a foreign check gave status %0d", status);
    end
    key_request(check, KEY_CHECK, slot, queue, 0, 0, '0, status, rsp_gen, rsp_data);
    key_request(job, KEY_COMMIT, slot, queue, int'(gen), 0, seed, status, rsp_gen, rsp_data);
    if (status != KEY_OK || g_peek.ram_word(slot) !== seed) begin
      $fatal(1, "wrap: commit after a fresh check gave status %0d", status);
    end
    check_info(slot, queue, 1, 1, int'(gen));
    $display("generation wrap: a commit after %0d rebinds is denied, one after a new check lands",
             GEN_WRAP);
  endtask

  task automatic test_range();
    key_rsp_e status;
    logic [GEN_W-1:0] rsp_gen;
    logic [KEY_W-1:0] rsp_data;
    if (NUM_KEY_SLOTS == MAX_KEY_SLOTS) begin
      $display("slot range: every slot number is in range in this build");
      return;
    end
    bind_request(NUM_KEY_SLOTS, 1, 1'b1);
    bind_request(MAX_KEY_SLOTS - 1, 1, 1'b1);
    check_info(NUM_KEY_SLOTS, 0, 0, 0, 0);
    for (int unsigned slot = NUM_KEY_SLOTS; slot < MAX_KEY_SLOTS; slot += 17) begin
      key_request(job, KEY_COMMIT, slot, 1, 0, 0, '1, status, rsp_gen, rsp_data);
      if (status != KEY_DENIED) begin
        $fatal(1, "commit to slot %0d: status %0d", slot, status);
      end
      key_request(check, KEY_READ, slot, 1, 0, 0, '0, status, rsp_gen, rsp_data);
      if (status != KEY_DENIED || rsp_gen != '0 || rsp_data !== '0) begin
        $fatal(1, "read of slot %0d: status %0d", slot, status);
      end
    end
    for (int unsigned slot = 0; slot < NUM_KEY_SLOTS; slot++) begin
      if (g_peek.ram_word(slot) == '1) begin
        $fatal(1, "out-of-range commit landed in slot %0d", slot);
      end
    end
    $display("slot range: slots %0d and up are denied and leave the RAM alone", NUM_KEY_SLOTS);
  endtask

  initial begin
    cycle = 0;
    responses_checked = 0;
    info_checked = 0;
    rst_n = 1'b0;
    idle_ports();
    binding.info_slot = '0;
    if (!$value$plusargs("casedir=%s", casedir)) begin
      $fatal(1, "no +casedir given");
    end
    read_ops();
    @(negedge clk);
    reset_store();
    $display("reset scrub: %0d slots zero and unbound, first request waited for it", NUM_KEY_SLOTS);
    test_ops();
    test_race();
    test_wrap();
    test_range();
    $display("PASS");
    $finish;
  end

endmodule
