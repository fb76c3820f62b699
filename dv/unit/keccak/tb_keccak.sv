module tb_keccak;
  import dpq_pkg::*;

  localparam int unsigned MAX_CASES = 4096;
  localparam int unsigned MAX_MSG_WORDS = 65536;
  localparam int unsigned MAX_EXP_WORDS = 32768;
  localparam int unsigned MAX_BEATS = 4096;
  localparam int unsigned CASE_W = 256;
  localparam longint unsigned WATCHDOG_CYCLES = 2_000_000;
  localparam longint unsigned CASE_CYCLES = 40_000;
  localparam int unsigned BLOCK_CYCLE_LIMIT = 26;
  localparam int unsigned HANDOFF_CYCLE_LIMIT = 2;
  localparam int unsigned RESET_CYCLES = 3;

  localparam logic [3:0] KIND_NORMAL = 4'd0;
  localparam logic [3:0] KIND_STOP = 4'd1;
  localparam logic [3:0] KIND_ABORT_ABSORB = 4'd2;
  localparam logic [3:0] KIND_ABORT_SQUEEZE = 4'd3;
  localparam logic [3:0] KIND_PERF = 4'd4;
  localparam logic [3:0] KIND_OTHER_ABORT = 4'd5;
  localparam logic [3:0] KIND_RESET = 4'd6;
  localparam logic [3:0] KIND_RESET_SQUEEZE = 4'd7;
  localparam logic [3:0] KIND_END = 4'd15;

  typedef struct {
    logic [3:0]  op;
    logic [3:0]  kind;
    logic        ctx;
    int unsigned out_len;
    int unsigned msg_len;
    int unsigned msg_word;
    int unsigned exp_word;
    int unsigned absorb_gap;
    int unsigned ready_gap;
    logic [31:0] seed;
    int unsigned event_at;
    int unsigned event_delay;
  } case_t;

  logic clk;
  logic rst_n;
  logic squeeze_stop;

  dpq_cmd_if cmd_bus ();
  dpq_stream_if absorb_bus ();
  dpq_stream_if squeeze_bus ();

  dpq_keccak dut (
      .clk(clk),
      .rst_n(rst_n),
      .cmd(cmd_bus),
      .absorb(absorb_bus),
      .squeeze(squeeze_bus),
      .squeeze_stop(squeeze_stop)
  );

  logic [CASE_W-1:0] case_mem[MAX_CASES];
  logic [STREAM_W-1:0] msg_mem[MAX_MSG_WORDS];
  logic [STREAM_W-1:0] exp_mem[MAX_EXP_WORDS];

  longint unsigned cycle;
  longint unsigned case_start;
  int unsigned current_case;
  int unsigned accepts;
  int unsigned dones;
  bit done_ctx_queue[$];

  // shared between the threads of one case
  int unsigned squeeze_beats;
  longint unsigned absorb_fire_cycle[MAX_BEATS];
  longint unsigned squeeze_fire_cycle[MAX_BEATS];
  longint unsigned event_cycle;
  longint unsigned end_cycle;
  longint unsigned last_out_cycle;
  logic [3:0] previous_kind;

  function automatic logic [31:0] next_random(logic [31:0] value);
    value = value ^ (value << 13);
    value = value ^ (value >> 17);
    value = value ^ (value << 5);
    return value;
  endfunction

  function automatic case_t decode(logic [CASE_W-1:0] line);
    case_t item;
    item.op = line[3:0];
    item.kind = line[7:4];
    item.ctx = line[8];
    item.out_len = 32'(line[31:16]);
    item.msg_len = line[63:32];
    item.msg_word = line[95:64];
    item.exp_word = line[127:96];
    item.absorb_gap = 32'(line[135:128]);
    item.ready_gap = 32'(line[143:136]);
    item.seed = line[175:144];
    item.event_at = 32'(line[191:176]);
    item.event_delay = 32'(line[207:192]);
    return item;
  endfunction

  function automatic string kind_name(logic [3:0] kind);
    case (kind)
      KIND_NORMAL: return "normal";
      KIND_STOP: return "stop";
      KIND_ABORT_ABSORB: return "abort-absorb";
      KIND_ABORT_SQUEEZE: return "abort-squeeze";
      KIND_PERF: return "rate";
      KIND_OTHER_ABORT: return "other-abort";
      KIND_RESET: return "reset";
      KIND_RESET_SQUEEZE: return "reset-squeeze";
      default: return "unknown";
    endcase
  endfunction

  // clock, cycle count and watchdogs
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: %0d cycles", cycle);
    if (cycle - case_start > CASE_CYCLES) begin
      $fatal(1, "watchdog: case %0d stuck for %0d cycles", current_case, CASE_CYCLES);
    end
  end

  // done order and context
  always @(posedge clk) begin
    if (!rst_n) begin
      done_ctx_queue.delete();
    end else begin
      if (cmd_bus.done) begin
        if (done_ctx_queue.size() == 0) $fatal(1, "done without a command");
        if (cmd_bus.done_ctx != done_ctx_queue[0]) $fatal(1, "done_ctx %0d", cmd_bus.done_ctx);
        if (cmd_bus.done_flag) $fatal(1, "done_flag set");
        void'(done_ctx_queue.pop_front());
        dones <= dones + 1;
      end
      if (cmd_bus.valid && cmd_bus.ready) begin
        done_ctx_queue.push_back(cmd_bus.cmd.ctx);
        accepts <= accepts + 1;
      end
    end
  end

  task automatic issue(case_t item);
    cmd_t command;
    logic [63:0] noise;
    noise[31:0] = next_random(item.seed ^ 32'h2545_F491);
    noise[63:32] = next_random(noise[31:0]);
    command = cmd_t'(noise[$bits(cmd_t)-1:0]);
    command.op = item.op;
    command.ctx = item.ctx;
    command.len = LEN_W'(item.out_len);
    cmd_bus.cmd   <= command;
    cmd_bus.valid <= 1'b1;
    do @(posedge clk); while (!cmd_bus.ready);
    cmd_bus.valid <= 1'b0;
  endtask

  task automatic hold_reset();
    absorb_bus.valid <= 1'b0;
    squeeze_bus.ready <= 1'b0;
    rst_n <= 1'b0;
    @(posedge clk);
    repeat (RESET_CYCLES) begin
      @(posedge clk);
      if (cmd_bus.ready || absorb_bus.ready || squeeze_bus.valid || cmd_bus.done) begin
        $fatal(1, "a port is open during reset");
      end
    end
    rst_n <= 1'b1;
  endtask

  task automatic drive_absorb(case_t item);
    logic [31:0] random;
    int unsigned beats;
    int unsigned tail;
    random = item.seed;
    beats  = (item.msg_len == 0) ? 1 : (item.msg_len + 7) / 8;
    tail   = item.msg_len - 8 * (beats - 1);
    for (int unsigned beat = 0; beat < beats; beat++) begin
      if (beat == item.event_at && item.kind == KIND_ABORT_ABSORB) begin
        cmd_bus.abort[item.ctx] <= 1'b1;
        event_cycle = cycle;
      end
      if (beat == item.event_at && item.kind == KIND_RESET) begin
        hold_reset();
        return;
      end
      random = next_random(random);
      while (32'(random[7:0]) < item.absorb_gap) begin
        absorb_bus.valid <= 1'b0;
        @(posedge clk);
        if (cmd_bus.done) return;
        random = next_random(random);
      end
      absorb_bus.valid  <= 1'b1;
      absorb_bus.data   <= msg_mem[item.msg_word+beat];
      absorb_bus.last   <= beat == beats - 1;
      absorb_bus.nbytes <= (beat == beats - 1) ? STREAM_BYTES_W'(tail) : STREAM_BYTES_W'(8);
      do begin
        @(posedge clk);
        if (cmd_bus.done) begin
          absorb_bus.valid <= 1'b0;
          return;
        end
      end while (!absorb_bus.ready);
      absorb_fire_cycle[beat] = cycle;
    end
    absorb_bus.valid <= 1'b0;
  endtask

  task automatic watch_squeeze(case_t item);
    logic [31:0] random;
    logic [63:0] expected;
    logic [63:0] mask;
    int unsigned taken;
    int unsigned left;
    int unsigned wait_cycles;
    int unsigned exp_words;
    logic event_raised;
    random = next_random(item.seed ^ 32'h9E37_79B9);
    taken = 0;
    squeeze_beats = 0;
    event_raised = 1'b0;
    wait_cycles = 0;
    exp_words = (item.kind == KIND_STOP) ? item.event_at + item.event_delay + 2 :
        (item.out_len + 7) / 8;
    if (item.kind == KIND_ABORT_SQUEEZE && item.out_len == 0) exp_words = item.event_at + 4;
    forever begin
      random = next_random(random);
      squeeze_bus.ready <= 32'(random[15:8]) >= item.ready_gap;
      if (item.kind == KIND_OTHER_ABORT) cmd_bus.abort[!item.ctx] <= random[16];

      // the stop or the abort, some cycles after the chosen beat
      if (!event_raised && squeeze_beats >= item.event_at &&
          (item.kind == KIND_STOP || item.kind == KIND_ABORT_SQUEEZE)) begin
        if (wait_cycles == item.event_delay) begin
          if (item.kind == KIND_STOP) squeeze_stop <= 1'b1;
          else cmd_bus.abort[item.ctx] <= 1'b1;
          event_raised = 1'b1;
          event_cycle  = cycle;
        end
        wait_cycles++;
      end

      // one edge of reset while an output beat waits for ready
      if (item.kind == KIND_RESET_SQUEEZE && squeeze_beats >= item.event_at) begin
        squeeze_bus.ready <= 1'b0;
        do @(posedge clk); while (!squeeze_bus.valid);
        rst_n <= 1'b0;
        @(posedge clk);
        rst_n <= 1'b1;
        return;
      end

      @(posedge clk);
      if (!rst_n) return;
      if (cmd_bus.done) begin
        end_cycle = cycle;
        return;
      end

      if (squeeze_bus.valid && squeeze_bus.ready && !squeeze_stop) begin
        if (item.kind == KIND_ABORT_ABSORB) $fatal(1, "output from an aborted absorb");
        if (squeeze_beats >= exp_words) $fatal(1, "more output than expected");
        if (squeeze_beats >= MAX_BEATS) $fatal(1, "too many output beats");
        left = item.out_len - taken;
        expected = exp_mem[item.exp_word+squeeze_beats];
        if (item.out_len == 0) begin
          if (squeeze_bus.last || squeeze_bus.nbytes != 8) begin
            $fatal(1, "unbounded beat with last %0d nbytes %0d", squeeze_bus.last,
                   squeeze_bus.nbytes);
          end
        end else begin
          if (squeeze_bus.last != (left <= 8))
            $fatal(1, "last %0d at %0d bytes", squeeze_bus.last, left);
          if (32'(squeeze_bus.nbytes) != ((left < 8) ? left : 8)) begin
            $fatal(1, "nbytes %0d with %0d bytes left", squeeze_bus.nbytes, left);
          end
        end
        mask = (squeeze_bus.nbytes >= 8) ? '1 : (64'd1 << (8 * squeeze_bus.nbytes)) - 1;
        if ((squeeze_bus.data & mask) !== (expected & mask)) begin
          $fatal(1, "case %0d beat %0d: got %016h expected %016h", current_case, squeeze_beats,
                 squeeze_bus.data & mask, expected & mask);
        end
        squeeze_fire_cycle[squeeze_beats] = cycle;
        squeeze_beats++;
        taken += 32'(squeeze_bus.nbytes);
        if (squeeze_bus.last) begin
          last_out_cycle = cycle;
          if (item.kind inside {KIND_NORMAL, KIND_PERF, KIND_OTHER_ABORT}) begin
            if (taken != item.out_len) $fatal(1, "took %0d of %0d bytes", taken, item.out_len);
            squeeze_bus.ready <= 1'b0;
            if (item.kind == KIND_OTHER_ABORT) cmd_bus.abort[!item.ctx] <= 1'b0;
            return;
          end
        end
      end
    end
  endtask

  function automatic int unsigned rate_bytes(logic [3:0] op);
    case (op)
      KEC_SHA3_512: return 72;
      KEC_SHAKE128: return 168;
      default: return 136;
    endcase
  endfunction

  // steady state from block 2 to block n-2, away from the start and the end
  function automatic void report_rate(string name, longint unsigned span, longint unsigned blocks);
    $display("  %s %0d.%02d cycles per block over %0d blocks", name, span / blocks,
             (span * 100 / blocks) % 100, blocks);
    if (span > longint'(BLOCK_CYCLE_LIMIT) * blocks) begin
      $fatal(1, "%s slower than %0d cycles per block", name, BLOCK_CYCLE_LIMIT);
    end
  endfunction

  task automatic check_rate(case_t item);
    int unsigned lanes;
    int unsigned blocks;
    lanes  = rate_bytes(item.op) / 8;
    blocks = item.msg_len / rate_bytes(item.op);
    if (blocks < 6) $fatal(1, "rate case too short");
    report_rate("absorb", absorb_fire_cycle[(blocks-2)*lanes] - absorb_fire_cycle[2*lanes],
                longint'(blocks) - 4);
    blocks = item.out_len / rate_bytes(item.op);
    if (blocks >= 6) begin
      report_rate("squeeze", squeeze_fire_cycle[(blocks-2)*lanes] - squeeze_fire_cycle[2*lanes],
                  longint'(blocks) - 4);
    end
  endtask

  task automatic run_case(case_t item);
    longint unsigned handoff;
    longint unsigned previous_out_cycle;
    previous_out_cycle = last_out_cycle;
    case_start = cycle;
    issue(item);
    fork
      drive_absorb(item);
      watch_squeeze(item);
    join

    case (item.kind)
      KIND_STOP, KIND_ABORT_ABSORB, KIND_ABORT_SQUEEZE: begin
        if (end_cycle - event_cycle > 2)
          $fatal(1, "done %0d cycles after the event", end_cycle - event_cycle);
        squeeze_stop  <= 1'b0;
        cmd_bus.abort <= '0;
      end
      KIND_OTHER_ABORT: cmd_bus.abort <= '0;
      KIND_PERF: begin
        check_rate(item);
        if (previous_kind == KIND_PERF) begin
          handoff = absorb_fire_cycle[0] - previous_out_cycle;
          $display("  first absorb beat %0d cycles after the previous last output beat", handoff);
          if (handoff > longint'(HANDOFF_CYCLE_LIMIT)) $fatal(1, "slow hand-off between commands");
        end
      end
      default: ;
    endcase
    previous_kind = item.kind;
  endtask

  initial begin
    string casedir;
    case_t item;
    int unsigned count;
    rst_n = 1'b0;
    squeeze_stop = 1'b0;
    cycle = 0;
    case_start = 0;
    accepts = 0;
    dones = 0;
    previous_kind = KIND_NORMAL;
    cmd_bus.valid = 1'b0;
    cmd_bus.cmd = '0;
    cmd_bus.abort = '0;
    absorb_bus.valid = 1'b0;
    absorb_bus.data = '0;
    absorb_bus.nbytes = '0;
    absorb_bus.last = 1'b0;
    squeeze_bus.ready = 1'b0;

    if (!$value$plusargs("casedir=%s", casedir)) $fatal(1, "no +casedir given");
    foreach (case_mem[index]) case_mem[index] = '1;
    $readmemh({casedir, "/cases.hex"}, case_mem);
    $readmemh({casedir, "/msg.hex"}, msg_mem);
    $readmemh({casedir, "/exp.hex"}, exp_mem);
    count = 0;
    while (count < MAX_CASES && case_mem[count][7:4] != KIND_END) count++;
    if (count == 0 || count == MAX_CASES || case_mem[count] != CASE_W'(KIND_END) << 4) begin
      $fatal(1, "case list in %s is missing or has no end line", casedir);
    end

    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    for (int unsigned index = 0; index < count; index++) begin
      current_case = index;
      item = decode(case_mem[index]);
      run_case(item);
      $display("case %0d %s op %0d ctx %0d message %0d bytes output %0d bytes: ok", index,
               kind_name(item.kind), item.op, item.ctx, item.msg_len, item.out_len);
    end

    repeat (4) @(posedge clk);
    if (done_ctx_queue.size() != 0) $fatal(1, "%0d commands without done", done_ctx_queue.size());
    $display("PASS %0d cases, %0d commands, %0d cycles", count, accepts, cycle);
    $finish;
  end

endmodule
