module tb_dsa_poly;
  import dpq_dsa_pkg::*;

  localparam int unsigned MAX_WORDS = 4096;
  localparam int unsigned MAX_BLOCKS = 512;
  localparam int unsigned MAX_OPEN = 8;
  localparam int unsigned WATCHDOG = 100000;
  localparam int unsigned WAIT_LIMIT = 4000;
  localparam int unsigned ABORT_LIMIT = 16;
  localparam int unsigned STREAM_FILL = 16;
  localparam int unsigned OPS = 6;
  localparam int unsigned READ_LANES = 3;
  localparam int unsigned WRITE_LANES = 2;

  // targets per command, from acceptance to done
  localparam int unsigned TRANSFORM_BUDGET = 300;
  localparam int unsigned POINTWISE_BUDGET = 74;

  // script steps and command flags, as written by gen.py
  localparam int unsigned STEP_END = 0;
  localparam int unsigned STEP_CASE = 1;
  localparam int unsigned STEP_LOAD = 2;
  localparam int unsigned STEP_CMD = 3;
  localparam int unsigned STEP_WAIT = 4;
  localparam int unsigned STEP_CHECK = 5;
  localparam int unsigned STEP_ABORT = 6;
  localparam int unsigned STEP_RESET = 7;
  localparam int unsigned STEP_IDLE = 8;
  localparam int unsigned STEP_STREAM = 9;
  localparam int unsigned FLAG_WAIT = 1;
  localparam int unsigned FLAG_MEASURE = 2;
  localparam int unsigned FLAG_WATCH = 4;
  localparam int unsigned FLAG_FIRST_CYCLE = 8;

  // watched quad states
  localparam byte UNWATCHED = 0;
  localparam byte HOLDS_DATA = 1;
  localparam byte CONSUMED = 2;

  logic clk;
  logic rst_n;
  int unsigned cycle;

  dpq_dsa_cmd_if cmd_if ();
  dpq_dsa_rd_if rd_a_if ();
  dpq_dsa_rd_if rd_b_if ();
  dpq_dsa_rd_if rd_c_if ();
  dpq_dsa_wr_if wr_a_if ();
  dpq_dsa_wr_if wr_b_if ();

  dpq_dsa_poly dut (
      .clk  (clk),
      .rst_n(rst_n),
      .cmd  (cmd_if),
      .rd_a (rd_a_if),
      .rd_b (rd_b_if),
      .rd_c (rd_c_if),
      .wr_a (wr_a_if),
      .wr_b (wr_b_if)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) $fatal(1, "watchdog: %0d cycles", cycle);
  end

  // case files
  logic [31:0] script[MAX_WORDS];
  dsa_coef_t data[MAX_BLOCKS*DSA_N];

  function automatic string op_name(int unsigned op);
    case (op)
      0: return "ntt";
      1: return "inverse ntt";
      2: return "mul";
      3: return "mac";
      4: return "add";
      5: return "sub";
      default: return "unknown";
    endcase
  endfunction

  function automatic string kind_name(int unsigned kind);
    case (kind)
      0: return "ntt";
      1: return "inverse ntt";
      2: return "ring product";
      3: return "mul";
      4: return "mac";
      5: return "add";
      6: return "sub";
      7: return "back to back";
      8: return "abort";
      9: return "reset";
      default: return "unknown";
    endcase
  endfunction

  function automatic int unsigned op_budget(int unsigned op);
    return op <= 1 ? TRANSFORM_BUDGET : POINTWISE_BUDGET;
  endfunction

  // open commands, oldest first
  int unsigned open_op[MAX_OPEN];
  int unsigned open_flags[MAX_OPEN];
  int unsigned open_start[MAX_OPEN];
  int unsigned pushed;
  int unsigned popped;
  int unsigned dropped;
  int unsigned measured_count[OPS];
  int unsigned measured_min[OPS];
  int unsigned measured_max[OPS];
  int unsigned stream_issue;
  int unsigned stream_first_accept;
  int unsigned stream_commands;
  int unsigned last_done;
  int unsigned aborted_until;

  // scratchpad model: reads answer two cycles after the request, writes land in their cycle
  // after that cycle's reads
  dsa_quad_t memory[DSA_SLOTS][DSA_QUADS];
  logic [READ_LANES-1:0] req_valid;
  logic [READ_LANES-1:0][DSA_SLOT_W-1:0] req_slot;
  logic [READ_LANES-1:0][DSA_QUAD_IDX_W-1:0] req_quad;
  logic [READ_LANES-1:0] first_valid;
  logic [READ_LANES-1:0] second_valid;
  dsa_quad_t first_data[READ_LANES];
  dsa_quad_t second_data[READ_LANES];
  logic [WRITE_LANES-1:0] wr_valid;
  logic [WRITE_LANES-1:0][DSA_SLOT_W-1:0] wr_slot;
  logic [WRITE_LANES-1:0][DSA_QUAD_IDX_W-1:0] wr_quad;
  dsa_quad_t wr_data[WRITE_LANES];
  int unsigned reads_taken;
  int unsigned writes_taken;

  assign req_valid = {rd_c_if.req_valid, rd_b_if.req_valid, rd_a_if.req_valid};
  assign req_slot = {rd_c_if.req_slot, rd_b_if.req_slot, rd_a_if.req_slot};
  assign req_quad = {rd_c_if.req_quad, rd_b_if.req_quad, rd_a_if.req_quad};
  assign wr_valid = {wr_b_if.valid, wr_a_if.valid};
  assign wr_slot = {wr_b_if.slot, wr_a_if.slot};
  assign wr_quad = {wr_b_if.quad, wr_a_if.quad};
  assign wr_data[0] = wr_a_if.data;
  assign wr_data[1] = wr_b_if.data;

  // the model is never busy, so every lane is ready out of reset
  assign rd_a_if.req_ready = rst_n;
  assign rd_b_if.req_ready = rst_n;
  assign rd_c_if.req_ready = rst_n;
  assign wr_a_if.ready = rst_n;
  assign wr_b_if.ready = rst_n;

  assign rd_a_if.rsp_valid = second_valid[0];
  assign rd_b_if.rsp_valid = second_valid[1];
  assign rd_c_if.rsp_valid = second_valid[2];
  assign rd_a_if.rsp_data = second_valid[0] ? second_data[0] : 'x;
  assign rd_b_if.rsp_data = second_valid[1] ? second_data[1] : 'x;
  assign rd_c_if.rsp_data = second_valid[2] ? second_data[2] : 'x;

  // transform watch: every quad of the two slots alternates between one write and one read
  logic watch_on;
  logic [DSA_SLOT_W-1:0] watch_slot_a;
  logic [DSA_SLOT_W-1:0] watch_slot_b;
  byte watch_state[DSA_SLOTS][DSA_QUADS];
  int watch_reads[DSA_SLOTS][DSA_QUADS];
  int watch_writes[DSA_SLOTS][DSA_QUADS];

  always @(posedge clk) begin
    if (!rst_n) begin
      first_valid  <= '0;
      second_valid <= '0;
    end else begin
      // bank pairs of one cycle, and requests the model would have to stall
      for (int lane = 0; lane < READ_LANES; lane++) begin
        if (req_valid[lane] && int'(req_slot[lane]) >= DSA_SLOTS) begin
          $fatal(1, "cycle %0d: read lane %0d names slot %0d", cycle, lane, req_slot[lane]);
        end
        for (int other = lane + 1; other < READ_LANES; other++) begin
          if (req_valid[lane] && req_valid[other] && dsa_pair(
                  req_slot[lane], req_quad[lane]
              ) == dsa_pair(
                  req_slot[other], req_quad[other]
              )) begin
            $fatal(1, "cycle %0d: read lanes %0d and %0d meet on bank pair %0d", cycle, lane,
                   other, dsa_pair(req_slot[lane], req_quad[lane]));
          end
        end
      end
      if (wr_valid[0] && wr_valid[1] && dsa_pair(
              wr_slot[0], wr_quad[0]
          ) == dsa_pair(
              wr_slot[1], wr_quad[1]
          )) begin
        $fatal(1, "cycle %0d: write lanes meet on bank pair %0d", cycle, dsa_pair(wr_slot[0],
                                                                                  wr_quad[0]));
      end

      for (int lane = 0; lane < READ_LANES; lane++) begin
        first_valid[lane] <= req_valid[lane];
        if (req_valid[lane]) begin
          first_data[lane] <= memory[req_slot[lane]][req_quad[lane]];
          reads_taken += 1;
        end
        second_data[lane] <= first_data[lane];
      end
      second_valid <= first_valid;

      if (watch_on) begin
        for (int lane = 0; lane < READ_LANES; lane++) begin
          if (req_valid[lane] && watch_state[req_slot[lane]][req_quad[lane]] != UNWATCHED) begin
            if (watch_state[req_slot[lane]][req_quad[lane]] == CONSUMED) begin
              $fatal(1, "cycle %0d: slot %0d quad %0d read before the layer that feeds it wrote it",
                     cycle, req_slot[lane], req_quad[lane]);
            end
            watch_state[req_slot[lane]][req_quad[lane]] = CONSUMED;
            watch_reads[req_slot[lane]][req_quad[lane]] += 1;
          end
        end
        for (int lane = 0; lane < WRITE_LANES; lane++) begin
          if (wr_valid[lane] && watch_state[wr_slot[lane]][wr_quad[lane]] != UNWATCHED) begin
            if (watch_state[wr_slot[lane]][wr_quad[lane]] == HOLDS_DATA) begin
              $fatal(1, "cycle %0d: slot %0d quad %0d rewritten before the next layer read it",
                     cycle, wr_slot[lane], wr_quad[lane]);
            end
            watch_state[wr_slot[lane]][wr_quad[lane]] = HOLDS_DATA;
            watch_writes[wr_slot[lane]][wr_quad[lane]] += 1;
          end
        end
      end

      for (int lane = 0; lane < WRITE_LANES; lane++) begin
        if (wr_valid[lane]) begin
          if (int'(wr_slot[lane]) >= DSA_SLOTS) begin
            $fatal(1, "cycle %0d: write lane %0d names slot %0d", cycle, lane, wr_slot[lane]);
          end
          for (int coef = 0; coef < DSA_QUAD_COEFS; coef++) begin
            if (wr_data[lane][coef] >= DSA_COEF_W'(DSA_Q)) begin
              $fatal(1, "cycle %0d: slot %0d quad %0d written with %0d", cycle, wr_slot[lane],
                     wr_quad[lane], wr_data[lane][coef]);
            end
          end
          memory[wr_slot[lane]][wr_quad[lane]] = wr_data[lane];
          writes_taken += 1;
        end
      end
    end

    // with the model always ready, a request in reset or a write in abort is the unit's fault
    if ((req_valid != '0 || wr_valid != '0) && !rst_n) begin
      $fatal(1, "cycle %0d: lane request while in reset", cycle);
    end
    if (wr_valid != '0 && cmd_if.abort) $fatal(1, "cycle %0d: write while abort is high", cycle);
    if (wr_valid != '0 && aborted_until > popped + dropped) begin
      $fatal(1, "cycle %0d: write of a command that was aborted", cycle);
    end
  end

  always @(negedge clk) begin
    int unsigned head;
    int unsigned cycles;
    if (rst_n && cmd_if.done) begin
      if (pushed == popped + dropped) $fatal(1, "cycle %0d: done with no open command", cycle);
      if (cmd_if.flag) $fatal(1, "cycle %0d: flag set", cycle);
      head = (popped + dropped) % MAX_OPEN;
      cycles = cycle - open_start[head];
      last_done = cycle;
      if ((open_flags[head] & FLAG_MEASURE) != 0) begin
        if (cycles > op_budget(open_op[head])) begin
          $fatal(1, "%s took %0d cycles, over its budget of %0d", op_name(open_op[head]), cycles,
                 op_budget(open_op[head]));
        end
        measured_count[open_op[head]] += 1;
        if (cycles < measured_min[open_op[head]]) measured_min[open_op[head]] = cycles;
        if (cycles > measured_max[open_op[head]]) measured_max[open_op[head]] = cycles;
      end
      popped = popped + 1;
    end
  end

  task automatic wait_idle();
    int unsigned waited;
    waited = 0;
    while (pushed != popped + dropped) begin
      @(negedge clk);
      waited++;
      if (waited > WAIT_LIMIT) $fatal(1, "no done within %0d cycles", WAIT_LIMIT);
    end
  endtask

  task automatic load_slot(input int unsigned slot, input int unsigned block);
    for (int unsigned quad = 0; quad < DSA_QUADS; quad++) begin
      for (int unsigned coef = 0; coef < DSA_QUAD_COEFS; coef++) begin
        memory[slot][quad][coef] = data[block*DSA_N+quad*DSA_QUAD_COEFS+coef];
      end
    end
  endtask

  task automatic check_slot(input int number, input int unsigned slot, input int unsigned block);
    dsa_coef_t expected;
    for (int unsigned quad = 0; quad < DSA_QUADS; quad++) begin
      for (int unsigned coef = 0; coef < DSA_QUAD_COEFS; coef++) begin
        expected = data[block*DSA_N+quad*DSA_QUAD_COEFS+coef];
        if (memory[slot][quad][coef] !== expected) begin
          $fatal(1, "case %0d: slot %0d coefficient %0d holds %0d, expected %0d", number, slot,
                 quad * DSA_QUAD_COEFS + coef, memory[slot][quad][coef], expected);
        end
      end
    end
  endtask

  task automatic watch_arm(input int unsigned slot_a, input int unsigned slot_b);
    for (int slot = 0; slot < DSA_SLOTS; slot++) begin
      for (int quad = 0; quad < DSA_QUADS; quad++) begin
        watch_state[slot][quad]  = UNWATCHED;
        watch_reads[slot][quad]  = 0;
        watch_writes[slot][quad] = 0;
      end
    end
    for (int quad = 0; quad < DSA_QUADS; quad++) begin
      watch_state[slot_a][quad] = HOLDS_DATA;
      watch_state[slot_b][quad] = CONSUMED;
    end
    watch_slot_a = DSA_SLOT_W'(slot_a);
    watch_slot_b = DSA_SLOT_W'(slot_b);
    watch_on = 1'b1;
  endtask

  // layers 0, 2, 4 and 6 read slot_a and write slot_b, the odd layers the reverse
  task automatic watch_finish();
    watch_on = 1'b0;
    for (int quad = 0; quad < DSA_QUADS; quad++) begin
      if (watch_reads[watch_slot_a][quad] != 4 || watch_writes[watch_slot_a][quad] != 4 ||
          watch_reads[watch_slot_b][quad] != 4 || watch_writes[watch_slot_b][quad] != 4) begin
        $fatal(1,
               "quad %0d: slot_a read %0d and written %0d times, slot_b read %0d and written %0d",
               quad, watch_reads[watch_slot_a][quad], watch_writes[watch_slot_a][quad],
               watch_reads[watch_slot_b][quad], watch_writes[watch_slot_b][quad]);
      end
    end
    $display("  every quad of both slots written once and read once per layer");
  endtask

  task automatic run_command(input logic [31:0] word, input int unsigned flags);
    dsa_cmd_t command;
    int unsigned tail;
    command = '0;
    command.op = word[3:0];
    command.slot_a = word[13:8];
    command.slot_b = word[21:16];
    command.slot_c = word[29:24];
    if ((flags & FLAG_WATCH) != 0) watch_arm(int'(command.slot_a), int'(command.slot_b));
    cmd_if.valid = 1'b1;
    cmd_if.cmd   = command;
    #1;
    if ((flags & FLAG_FIRST_CYCLE) != 0 && !cmd_if.ready) begin
      $fatal(1, "command not taken in the first cycle it was offered");
    end
    while (!cmd_if.ready) begin
      @(negedge clk);
      #1;
    end
    if (pushed - popped - dropped >= MAX_OPEN) $fatal(1, "more than %0d commands open", MAX_OPEN);
    tail = pushed % MAX_OPEN;
    open_op[tail] = int'(command.op);
    open_flags[tail] = flags;
    open_start[tail] = cycle;
    if (stream_commands == 0) stream_first_accept = cycle;
    stream_commands += 1;
    pushed = pushed + 1;
    @(negedge clk);
    cmd_if.valid = 1'b0;
    cmd_if.cmd   = 'x;
    if ((flags & FLAG_WAIT) != 0) wait_idle();
    if ((flags & FLAG_WATCH) != 0) watch_finish();
  endtask

  // a stream's commands issue back to back, so it takes its issue cycles and one pipeline fill
  task automatic finish_stream();
    int unsigned total;
    if (stream_issue == 0) return;
    total = last_done - stream_first_accept;
    $display(
        "  %0d commands in %0d cycles from the first acceptance to the last done, %0d of issue",
        stream_commands, total, stream_issue);
    if (total > stream_issue + STREAM_FILL) begin
      $fatal(1, "stream took %0d cycles, over %0d of issue plus one fill of %0d", total,
             stream_issue, STREAM_FILL);
    end
    stream_issue = 0;
  endtask

  task automatic run_abort(input int unsigned delay, input int unsigned length);
    int unsigned started;
    int unsigned open;
    repeat (delay) @(negedge clk);
    cmd_if.abort = 1'b1;
    started = cycle;
    open = pushed - popped - dropped;
    aborted_until = pushed;
    #1;
    if (cmd_if.ready) $fatal(1, "ready while abort is high");
    repeat (length) @(negedge clk);
    cmd_if.abort = 1'b0;
    while (pushed != popped + dropped) begin
      if (cycle - started > ABORT_LIMIT) begin
        $fatal(1, "command still open %0d cycles after abort", ABORT_LIMIT);
      end
      @(negedge clk);
    end
    #1;
    if (!cmd_if.ready) $fatal(1, "not ready once abort has fallen");
    if (open != 0) begin
      $display("  %0d open commands done within %0d cycles of abort", open, last_done - started);
    end
  endtask

  initial begin
    string casedir;
    int unsigned pc;
    int unsigned kind;
    int unsigned arg1;
    int unsigned arg2;
    int unsigned arg3;
    int number;
    int unsigned case_kind;

    if (!$value$plusargs("casedir=%s", casedir)) $fatal(1, "no +casedir given");
    $readmemh({casedir, "/script.hex"}, script);
    $readmemh({casedir, "/data.hex"}, data);

    for (int slot = 0; slot < DSA_SLOTS; slot++) begin
      for (int quad = 0; quad < DSA_QUADS; quad++) begin
        for (int coef = 0; coef < DSA_QUAD_COEFS; coef++) begin
          memory[slot][quad][coef] = DSA_COEF_W'($urandom_range(DSA_Q - 1));
        end
      end
    end
    for (int op = 0; op < OPS; op++) begin
      measured_count[op] = 0;
      measured_min[op]   = WATCHDOG;
      measured_max[op]   = 0;
    end
    watch_on = 1'b0;
    pushed = 0;
    popped = 0;
    dropped = 0;
    reads_taken = 0;
    writes_taken = 0;
    stream_issue = 0;
    stream_commands = 0;
    aborted_until = 0;
    cmd_if.valid = 1'b0;
    cmd_if.cmd = '0;
    cmd_if.abort = 1'b0;
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    pc = 0;
    number = -1;
    case_kind = 0;
    forever begin
      if (pc + 4 > MAX_WORDS) $fatal(1, "script runs past %0d words", MAX_WORDS);
      kind = script[pc];
      arg1 = script[pc+1];
      arg2 = script[pc+2];
      arg3 = script[pc+3];
      pc += 4;
      if (kind == STEP_END) break;
      case (kind)
        STEP_CASE: begin
          if (number >= 0) $display("case %0d %s: ok", number, kind_name(case_kind));
          number = int'(arg1);
          case_kind = arg2;
        end
        STEP_LOAD: load_slot(arg1, arg2);
        STEP_CMD: run_command(arg1, arg2);
        STEP_WAIT: begin
          wait_idle();
          finish_stream();
        end
        STEP_CHECK: check_slot(number, arg1, arg2);
        STEP_ABORT: run_abort(arg1, arg2);
        STEP_RESET: begin
          repeat (arg1) @(negedge clk);
          rst_n = 1'b0;
          cmd_if.valid = 1'b0;
          repeat (arg2) @(negedge clk);
          dropped = pushed - popped;
          aborted_until = 0;
          rst_n = 1'b1;
        end
        STEP_IDLE: repeat (arg1) @(negedge clk);
        STEP_STREAM: begin
          stream_issue = arg1;
          stream_commands = 0;
        end
        default: $fatal(1, "unknown script step %0d at word %0d", kind, pc - 4);
      endcase
      if (arg3 != 0) $fatal(1, "script step %0d at word %0d has a stray word", kind, pc - 4);
    end
    if (number >= 0) $display("case %0d %s: ok", number, kind_name(case_kind));
    wait_idle();

    for (int op = 0; op < OPS; op++) begin
      if (measured_count[op] == 0) $fatal(1, "no %s was measured", op_name(op));
      $display("cycles %s: %0d to %0d from acceptance to done over %0d commands, target %0d",
               op_name(op), measured_min[op], measured_max[op], measured_count[op], op_budget(op));
    end
    $display("%0d quad reads and %0d quad writes, no lane ever stalled", reads_taken, writes_taken);
    $display("PASS");
    $finish;
  end

endmodule
