module tb_dsa_sampler;
  import dpq_pkg::STREAM_W;
  import dpq_pkg::KEC_SHAKE128;
  import dpq_pkg::KEC_SHAKE256;
  import dpq_pkg::cmd_t;
  import dpq_dsa_pkg::*;

  localparam int unsigned MAX_LINES = 256;
  localparam int unsigned MAX_BYTES = 65536;
  localparam int unsigned MAX_COEFS = MAX_LINES * DSA_N;
  localparam int unsigned BEAT_BYTES = STREAM_W / 8;
  localparam longint unsigned WATCHDOG_CYCLES = 4000;
  localparam int unsigned ABORT_DONE_LIMIT = 2;
  localparam int unsigned RESET_CYCLES = 2;
  localparam int unsigned LATE_DRAIN_CYCLES = 64;
  localparam int unsigned LATE_DRAIN_FROM = DSA_QUADS - 3;
  localparam int unsigned RANDOM_READY_PERCENT = 70;
  localparam int unsigned WR_ALWAYS = 0;
  localparam int unsigned WR_RANDOM = 1;
  localparam int unsigned WR_TWO_IN_THREE = 2;
  localparam int unsigned WR_LATE_DRAIN = 3;
  localparam int unsigned TIMING_MEASURE = 1;
  localparam int unsigned TIMING_FULL_RATE = 2;
  localparam int unsigned TIMING_GROUP_FIRST = 10;

  typedef struct {
    int op;
    int pset;
    int slot;
    int source;
    int data_offset;
    int data_bytes;
    int xof_len;
    int expect_offset;
    int flag;
    int wr_mode;
    int abort_at;
    int reset_at;
    int chain;
    int timing;
  } line_t;

  logic clk;
  logic rst_n;
  logic squeeze_stop;

  dpq_cmd_if kec_cmd ();
  dpq_stream_if absorb_if ();
  dpq_stream_if squeeze_if ();
  dpq_stream_if feed_if ();
  dpq_dsa_cmd_if smp_cmd ();
  dpq_dsa_wr_if wr_if ();

  dpq_keccak u_keccak (
      .clk(clk),
      .rst_n(rst_n),
      .cmd(kec_cmd),
      .absorb(absorb_if),
      .squeeze(squeeze_if),
      .squeeze_stop(squeeze_stop)
  );

  dpq_dsa_sampler dut (
      .clk(clk),
      .rst_n(rst_n),
      .cmd(smp_cmd),
      .bytes(feed_if),
      .squeeze_stop(squeeze_stop),
      .wr(wr_if)
  );

  // the sampler reads the keccak, or the testbench's own stream for crafted bytes
  logic direct_sel;
  logic direct_valid;
  logic direct_last;
  logic [STREAM_W-1:0] direct_data;

  assign feed_if.valid = direct_sel ? direct_valid : squeeze_if.valid;
  assign feed_if.data = direct_sel ? direct_data : squeeze_if.data;
  assign feed_if.nbytes = direct_sel ? 4'(BEAT_BYTES) : squeeze_if.nbytes;
  assign feed_if.last = direct_sel ? direct_last : squeeze_if.last;
  assign squeeze_if.ready = !direct_sel && feed_if.ready;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // case data
  line_t lines[MAX_LINES];
  string names[MAX_LINES];
  int line_count;
  logic [7:0] byte_mem[MAX_BYTES];
  dsa_coef_t expect_mem[MAX_COEFS];

  // cycle count and watchdog
  longint unsigned cycle;
  longint unsigned progress_cycle;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle - progress_cycle > WATCHDOG_CYCLES) begin
      $fatal(1, "FAIL watchdog: no sampler progress for %0d cycles", WATCHDOG_CYCLES);
    end
  end

  logic smp_running;
  logic smp_stopped;

  // scratchpad model
  dsa_quad_t spad_mem[DSA_SLOTS][DSA_QUADS];
  logic written[DSA_SLOTS][DSA_QUADS];
  int wr_mode;
  int late_hold;
  int current_slot;
  int writes;

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_if.ready <= 1'b0;
      late_hold = 0;
    end else begin
      if (wr_if.valid && wr_if.ready) begin
        if (!smp_running) $fatal(1, "FAIL write with no command running");
        if (int'(wr_if.slot) != current_slot) $fatal(1, "FAIL write to slot %0d", wr_if.slot);
        if (written[wr_if.slot][wr_if.quad]) $fatal(1, "FAIL quad %0d written twice", wr_if.quad);
        for (int lane = 0; lane < DSA_QUAD_COEFS; lane++) begin
          if (wr_if.data[lane] >= dsa_coef_t'(DSA_Q)) $fatal(1, "FAIL coefficient not below q");
        end
        written[wr_if.slot][wr_if.quad]  = 1'b1;
        spad_mem[wr_if.slot][wr_if.quad] = wr_if.data;
        writes++;
        if (writes == LATE_DRAIN_FROM) late_hold = LATE_DRAIN_CYCLES;
      end else if (late_hold != 0) begin
        late_hold--;
      end
      case (wr_mode)
        WR_RANDOM: wr_if.ready <= $urandom_range(99) < RANDOM_READY_PERCENT;
        WR_TWO_IN_THREE: wr_if.ready <= cycle % 3 != 2;
        WR_LATE_DRAIN: wr_if.ready <= late_hold == 0;
        default: wr_if.ready <= 1'b1;
      endcase
    end
  end

  // sampler monitor
  int smp_accepts;
  int smp_dones;
  int smp_killed;
  logic done_flag;
  int kec_dones;
  longint unsigned accept_cycle;
  longint unsigned done_cycle;
  longint unsigned first_beat_cycle;
  longint unsigned last_beat_cycle;
  int beats;
  int stalls;
  int exposure;

  always @(posedge clk) begin
    if (!rst_n) begin
      if (smp_running) smp_killed++;
      smp_running = 1'b0;
      smp_stopped = 1'b0;
    end else begin
      if (smp_cmd.done) begin
        if (!smp_running) $fatal(1, "FAIL done with no command running");
        smp_running = 1'b0;
        smp_dones++;
        done_flag = smp_cmd.flag;
        done_cycle = cycle;
        progress_cycle = cycle;
      end
      if (feed_if.valid && feed_if.ready) begin
        if (beats == 0) first_beat_cycle = cycle;
        last_beat_cycle = cycle;
        beats++;
      end else if (feed_if.valid && beats != 0 && !squeeze_stop && !smp_stopped && smp_running) begin
        stalls++;
      end
      if (squeeze_if.valid && !squeeze_if.ready && (smp_stopped || !smp_running)) exposure++;
      if (squeeze_stop) smp_stopped = 1'b1;
      if (smp_cmd.valid && smp_cmd.ready) begin
        smp_running = 1'b1;
        smp_stopped = 1'b0;
        smp_accepts++;
        accept_cycle = cycle;
        progress_cycle = cycle;
        beats = 0;
        stalls = 0;
        writes = 0;
        current_slot = int'(smp_cmd.cmd.slot_c);
        for (int quad = 0; quad < DSA_QUADS; quad++) written[current_slot][quad] = 1'b0;
      end
      if (kec_cmd.done) kec_dones++;
    end
  end

  // run state shared by the threads of one group of lines
  logic kill;
  logic aborted;
  logic was_reset;
  logic after_reset;
  longint unsigned release_cycle;
  int timing_cycles[int];
  string timing_name[int];

  task automatic next_cycle();
    @(posedge clk);
    #1;
  endtask

  // keccak commands and their absorbed messages, or the direct stream
  task automatic keccak_line(input line_t item);
    cmd_t command;
    int   target;
    int   sent;
    command = '0;
    command.op = item.op == int'(DSA_SMP_REJ_NTT) ? 4'(KEC_SHAKE128) : 4'(KEC_SHAKE256);
    command.len = 16'(item.xof_len);
    target = kec_dones + 1;
    kec_cmd.valid = 1'b1;
    kec_cmd.cmd = command;
    do begin
      @(posedge clk);
    end while (!kec_cmd.ready && !kill);
    #1 kec_cmd.valid = 1'b0;
    kec_cmd.cmd = '0;
    sent = 0;
    while (sent < item.data_bytes && !kill && !aborted) begin
      absorb_if.valid  = 1'b1;
      absorb_if.last   = sent + BEAT_BYTES >= item.data_bytes;
      absorb_if.nbytes = absorb_if.last ? 4'(item.data_bytes - sent) : 4'(BEAT_BYTES);
      absorb_if.data   = '0;
      for (int index = 0; index < BEAT_BYTES; index++) begin
        if (sent + index < item.data_bytes) begin
          absorb_if.data[8*index+:8] = byte_mem[item.data_offset+sent+index];
        end
      end
      do begin
        @(posedge clk);
      end while (!absorb_if.ready && !kill && !aborted);
      if (absorb_if.ready) sent += BEAT_BYTES;
      #1 absorb_if.valid = 1'b0;
    end
    while (kec_dones < target && !kill) next_cycle();
  endtask

  task automatic direct_line(input line_t item);
    int sent;
    direct_valid = 1'b0;
    sent = 0;
    while (sent < item.data_bytes && !kill && !aborted && !smp_stopped) begin
      direct_valid = 1'b1;
      direct_last  = item.op != int'(DSA_SMP_REJ_NTT) && sent + BEAT_BYTES >= item.data_bytes;
      direct_data  = '0;
      for (int index = 0; index < BEAT_BYTES; index++) begin
        if (sent + index < item.data_bytes) begin
          direct_data[8*index+:8] = byte_mem[item.data_offset+sent+index];
        end
      end
      @(posedge clk);
      if (feed_if.ready) sent += BEAT_BYTES;
      #1;
    end
    direct_valid = 1'b0;
    direct_last  = 1'b0;
  endtask

  task automatic source_group(input int first, input int last);
    for (int index = first; index <= last && !kill; index++) begin
      if (lines[index].source == 0) begin
        keccak_line(lines[index]);
      end else begin
        while (!smp_running && !kill) next_cycle();
        direct_line(lines[index]);
      end
    end
  endtask

  // sampler commands, each checked against the model once it is done
  task automatic check_line(input int index, input longint unsigned cycles);
    line_t item;
    int errors;
    item = lines[index];
    if (done_flag != 1'(item.flag)) begin
      $fatal(1, "FAIL %s: flag %0d, expected %0d", names[index], done_flag, item.flag);
    end
    errors = 0;
    for (int quad = 0; quad < DSA_QUADS; quad++) begin
      for (int lane = 0; lane < DSA_QUAD_COEFS; lane++) begin
        if (!written[item.slot][quad] ||
            spad_mem[item.slot][quad][lane] != expect_mem[item.expect_offset+4*quad+lane]) begin
          errors++;
          if (errors < 8) begin
            $display("%s: coefficient %0d is %0d, expected %0d", names[index], 4 * quad + lane,
                     spad_mem[item.slot][quad][lane], expect_mem[item.expect_offset+4*quad+lane]);
          end
        end
      end
    end
    if (errors != 0) $fatal(1, "FAIL %s: %0d coefficients differ", names[index], errors);
    if (writes != DSA_QUADS) $fatal(1, "FAIL %s: %0d writes", names[index], writes);
    if (item.timing == TIMING_FULL_RATE && stalls != 0) begin
      $fatal(1, "FAIL %s: %0d cycles without a beat taken", names[index], stalls);
    end
    if (item.timing >= TIMING_GROUP_FIRST) begin
      if (!timing_cycles.exists(item.timing)) begin
        timing_cycles[item.timing] = int'(cycles);
        timing_name[item.timing]   = names[index];
      end else if (timing_cycles[item.timing] != int'(cycles)) begin
        $fatal(1, "FAIL %s: %0d cycles, %s took %0d", names[index], cycles,
               timing_name[item.timing], timing_cycles[item.timing]);
      end
    end
    if (item.timing == TIMING_MEASURE && !direct_sel) begin
      $display("%s: %0d cycles from the take to done, first beat after %0d cycles", names[index],
               cycles, first_beat_cycle - accept_cycle);
      $display("%s: %0d beats in %0d cycles, %0.2f candidates a cycle", names[index], beats,
               last_beat_cycle - first_beat_cycle + 1,
               real'(beats * BEAT_BYTES) / 3.0 / real'(last_beat_cycle - first_beat_cycle + 1));
    end
    $display("case %s ok, %0d cycles, %0d beats%s", names[index], cycles, beats,
             item.flag != 0 ? ", short" : "");
  endtask

  task automatic sampler_group(input int first, input int last);
    dsa_cmd_t command;
    int target;
    for (int index = first; index <= last && !kill; index++) begin
      command = '0;
      command.op = 4'(lines[index].op);
      command.pset = dsa_pset_e'(lines[index].pset);
      command.slot_a = 6'($urandom_range(DSA_SLOTS - 1));
      command.slot_b = 6'($urandom_range(DSA_SLOTS - 1));
      command.slot_c = 6'(lines[index].slot);
      target = smp_dones + 1;
      smp_cmd.valid = 1'b1;
      smp_cmd.cmd = command;
      do begin
        @(posedge clk);
      end while (!smp_cmd.ready && !kill);
      if (after_reset && index == first && cycle != release_cycle) begin
        $fatal(1, "FAIL %s: not taken in the first cycle after the reset", names[index]);
      end
      #1 smp_cmd.valid = 1'b0;
      smp_cmd.cmd = '0;
      while (smp_dones < target && !kill) next_cycle();
      if (!kill && !aborted) check_line(index, done_cycle - accept_cycle);
    end
  endtask

  // abort or reset in mid-command
  task automatic event_group(input line_t item, input string name);
    int   target;
    logic stopped_at_abort;
    if (item.abort_at == 0 && item.reset_at == 0) return;
    target = smp_accepts + 1;
    while (smp_accepts < target) next_cycle();
    repeat (item.abort_at + item.reset_at - 1) next_cycle();
    if (item.abort_at != 0) begin
      if (!smp_running) $fatal(1, "FAIL %s: command ended before the abort", name);
      target = smp_dones + 1;
      stopped_at_abort = smp_stopped;
      aborted = 1'b1;
      smp_cmd.abort = 1'b1;
      kec_cmd.abort = '1;
      repeat (ABORT_DONE_LIMIT) next_cycle();
      if (smp_dones != target)
        $fatal(1, "FAIL %s: no done within %0d cycles of the abort", name, ABORT_DONE_LIMIT);
      next_cycle();
      if (smp_dones != target) $fatal(1, "FAIL %s: more than one done", name);
      smp_cmd.abort = 1'b0;
      kec_cmd.abort = '0;
      $display("case %s ok, aborted %0d cycles after the take%s", name, item.abort_at,
               stopped_at_abort ? ", after the stop" : "");
    end else begin
      rst_n = 1'b0;
      kill = 1'b1;
      was_reset = 1'b1;
      clear_drives();
      repeat (RESET_CYCLES) next_cycle();
      rst_n = 1'b1;
      release_cycle = cycle;
      #1;
      if (squeeze_stop || smp_cmd.done || wr_if.valid || feed_if.ready) begin
        $fatal(1, "FAIL %s: outputs not quiet in the first cycle after the reset", name);
      end
      $display("case %s ok, reset %0d cycles after the take", name, item.reset_at);
    end
  endtask

  task automatic clear_drives();
    kec_cmd.valid = 1'b0;
    kec_cmd.cmd = '0;
    kec_cmd.abort = '0;
    absorb_if.valid = 1'b0;
    absorb_if.data = '0;
    absorb_if.nbytes = '0;
    absorb_if.last = 1'b0;
    smp_cmd.valid = 1'b0;
    smp_cmd.cmd = '0;
    smp_cmd.abort = 1'b0;
    direct_valid = 1'b0;
    direct_last = 1'b0;
    direct_data = '0;
  endtask

  task automatic run_group(input int first, input int last);
    longint unsigned start;
    int exposed;
    kill = 1'b0;
    aborted = 1'b0;
    was_reset = 1'b0;
    direct_sel = lines[first].source != 0;
    wr_mode = lines[first].wr_mode;
    exposure = 0;
    start = cycle;
    fork
      source_group(first, last);
      sampler_group(first, last);
      event_group(lines[first], names[first]);
    join
    after_reset = was_reset;
    exposed = exposure;
    if (last > first && lines[first].wr_mode == WR_LATE_DRAIN) begin
      $display("%s: keccak offered beats while the sampler drained for %0d cycles", names[first],
               exposed);
      if (exposed == 0)
        $fatal(1, "FAIL %s: the next squeeze never met a draining sampler", names[first]);
    end
    if (last > first && lines[first].timing == TIMING_MEASURE) begin
      $display("%s: %0d entries back to back, %0.1f cycles an entry", names[first],
               last - first + 1, real'(done_cycle - start) / real'(last - first + 1));
    end
  endtask

  initial begin
    string casedir;
    string line;
    string name;
    line_t item;
    int fd;
    int fields;
    int first;
    int last;

    if (!$value$plusargs("casedir=%s", casedir)) $fatal(1, "FAIL no +casedir");
    $readmemh({casedir, "/bytes.hex"}, byte_mem);
    $readmemh({casedir, "/expect.hex"}, expect_mem);
    fd = $fopen({casedir, "/cases.txt"}, "r");
    if (fd == 0) $fatal(1, "FAIL cannot open %s/cases.txt", casedir);
    line_count = 0;
    while ($fgets(
        line, fd
    ) != 0) begin
      fields = $sscanf(
          line,
          "%s %d %d %d %d %d %d %d %d %d %d %d %d %d %d",
          name,
          item.op,
          item.pset,
          item.slot,
          item.source,
          item.data_offset,
          item.data_bytes,
          item.xof_len,
          item.expect_offset,
          item.flag,
          item.wr_mode,
          item.abort_at,
          item.reset_at,
          item.chain,
          item.timing
      );
      if (fields != 15) $fatal(1, "FAIL bad case line: %s", line);
      if (line_count == MAX_LINES) $fatal(1, "FAIL more than %0d case lines", MAX_LINES);
      lines[line_count] = item;
      names[line_count] = name;
      line_count++;
    end
    $fclose(fd);
    if (line_count == 0) $fatal(1, "FAIL no cases");

    cycle = 0;
    progress_cycle = 0;
    smp_accepts = 0;
    smp_dones = 0;
    smp_killed = 0;
    kec_dones = 0;
    beats = 0;
    writes = 0;
    current_slot = -1;
    wr_mode = WR_ALWAYS;
    after_reset = 1'b0;
    direct_sel = 1'b0;
    clear_drives();
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;

    first = 0;
    while (first < line_count) begin
      last = first;
      while (lines[last].chain != 0 && last + 1 < line_count) last++;
      run_group(first, last);
      first = last + 1;
    end

    repeat (4) @(posedge clk);
    if (smp_accepts != smp_dones + smp_killed) begin
      $fatal(1, "FAIL %0d commands taken, %0d done, %0d ended by a reset", smp_accepts, smp_dones,
             smp_killed);
    end
    $display("PASS %0d commands, %0d cycles", line_count, cycle);
    $finish;
  end

endmodule
