module tb_sampler;
  import dpq_pkg::*;

  localparam int unsigned MAX_BEATS = 65536;
  localparam int unsigned MAX_COEFS = 65536;
  localparam int unsigned WATCHDOG = 20000;
  localparam int unsigned BEAT_BYTES = STREAM_W / 8;

  logic clk;
  logic rst_n;
  logic squeeze_stop;

  dpq_cmd_if cmd_if ();
  dpq_stream_if byte_if ();
  dpq_spad_if spad_if ();

  // writes drain from the scratchpad queues two cycles after they are taken
  logic spad_wr_idle;
  int unsigned drain_left;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      drain_left <= 0;
    end else if (spad_if.wr_valid && spad_if.wr_ready) begin
      drain_left <= 2;
    end else if (drain_left != 0) begin
      drain_left <= drain_left - 1;
    end
  end

  assign spad_wr_idle = drain_left == 0;

  dpq_sampler dut (
      .clk(clk),
      .rst_n(rst_n),
      .cmd(cmd_if),
      .bytes(byte_if),
      .spad(spad_if),
      .squeeze_stop(squeeze_stop),
      .spad_wr_idle(spad_wr_idle)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // case data
  logic [STREAM_W-1:0] stream_mem[MAX_BEATS];
  logic [COEF_W-1:0] expect_mem[MAX_COEFS];

  int unsigned cycle;
  always @(posedge clk) cycle <= cycle + 1;

  // scratchpad model
  logic [COEF_W-1:0] memory[NUM_CTX][SLOTS][N];
  int unsigned write_count[NUM_CTX][SLOTS][N];
  int unsigned ready_percent;
  int unsigned valid_percent;
  logic ready_pattern;
  int unsigned take_cycle;

  always @(posedge clk) begin
    if (!rst_n) begin
      spad_if.wr_ready <= 1'b0;
    end else begin
      if (spad_if.wr_valid && spad_if.wr_ready) begin
        for (int lane = 0; lane < LANES; lane++) begin
          if (spad_if.wr_en[lane]) begin
            for (int other = lane + 1; other < LANES; other++) begin
              if (spad_if.wr_en[other] && (spad_bank(
                      spad_if.wr_slot, spad_if.wr_addr[lane]
                  ) == spad_bank(
                      spad_if.wr_slot, spad_if.wr_addr[other]
                  ))) begin
                $fatal(1, "lanes %0d and %0d share a bank", lane, other);
              end
            end
            memory[spad_if.wr_part][spad_if.wr_slot][spad_if.wr_addr[lane]] <= spad_if.wr_data[lane];
            write_count[spad_if.wr_part][spad_if.wr_slot][spad_if.wr_addr[lane]] += 1;
          end
        end
      end
      if (ready_pattern) begin
        spad_if.wr_ready <= (cycle - take_cycle) % 5 != 3;
      end else begin
        spad_if.wr_ready <= ($urandom % 100) < ready_percent;
      end
    end
  end

  assign spad_if.rd_ready  = 1'b0;
  assign spad_if.rsp_valid = 1'b0;
  assign spad_if.rsp_data  = '0;

  // byte source, withdraws its beat on squeeze_stop as the keccak does
  int unsigned source_base;
  int unsigned source_period;
  int unsigned source_count;
  int unsigned source_index;
  logic source_on;

  always @(posedge clk) begin
    if (!rst_n || !source_on) begin
      byte_if.valid <= 1'b0;
      byte_if.last  <= 1'b0;
    end else begin
      if (byte_if.valid && byte_if.ready) begin
        source_index = source_index + 1;
        byte_if.valid <= 1'b0;
      end
      if (squeeze_stop) begin
        byte_if.valid <= 1'b0;
      end else if (!(byte_if.valid && !byte_if.ready) && (($urandom % 100) < valid_percent) &&
                   (source_index < source_count)) begin
        byte_if.valid <= 1'b1;
        byte_if.data  <= stream_mem[source_base+source_index%source_period];
        byte_if.last  <= source_index + 1 == source_count;
      end
    end
  end

  assign byte_if.nbytes = STREAM_BYTES_W'(BEAT_BYTES);

  // commands
  int unsigned previous_cycles;

  task automatic reset_dut();
    rst_n = 1'b0;
    cmd_if.valid = 1'b0;
    cmd_if.abort = '0;
    source_on = 1'b0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
  endtask

  task automatic run_case(input int op, input int ctx, input int slot, input int eta,
                          input int stream_offset, input int stream_beats, input int expect_offset,
                          input int backpressure, input int abort_at, input int reset_at,
                          input int cycle_limit, input int queued_slot, input string name);
    cmd_t command;
    cmd_t queued;
    int unsigned dones;
    logic queued_taken;
    logic take_next;
    int unsigned start;
    int unsigned waited;
    int unsigned cycles;
    int unsigned errors;

    for (int part = 0; part < NUM_CTX; part++) begin
      for (int s = 0; s < SLOTS; s++) begin
        for (int address = 0; address < N; address++) begin
          memory[part][s][address] = '1;
          write_count[part][s][address] = 0;
        end
      end
    end
    ready_percent = backpressure == 1 ? 60 : 100;
    valid_percent = backpressure == 1 ? 70 : 100;
    ready_pattern = backpressure == 2;
    source_base = stream_offset;
    source_period = stream_beats;
    source_count = queued_slot >= 0 ? 2 * stream_beats : stream_beats;
    source_index = 0;
    source_on = 1'b1;

    command = '0;
    command.op = op[3:0];
    command.ctx = ctx[0];
    command.slot_a = slot[SLOT_W-1:0];
    command.eta = eta[1:0];
    @(posedge clk);
    #1 cmd_if.valid = 1'b1;
    cmd_if.cmd = command;
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
      if (waited > WATCHDOG) $fatal(1, "%s: command not taken", name);
    end while (!cmd_if.ready);
    start = cycle;
    take_cycle = cycle;
    #1 cmd_if.valid = 1'b0;
    cmd_if.cmd = '0;

    // a second command on the same stream waits with valid high from the cycle after the take
    if (queued_slot >= 0) begin
      queued = command;
      queued.slot_a = queued_slot[SLOT_W-1:0];
      cmd_if.valid = 1'b1;
      cmd_if.cmd = queued;
      dones = 0;
      queued_taken = 1'b0;
      waited = 0;
      while (dones < 2) begin
        take_next = cmd_if.valid && cmd_if.ready;
        @(posedge clk);
        #1;
        waited++;
        if (waited > 2 * WATCHDOG) $fatal(1, "%s: watchdog, %0d of 2 dones", name, dones);
        if (take_next) begin
          queued_taken = 1'b1;
          cmd_if.valid = 1'b0;
          cmd_if.cmd   = '0;
        end
        if (cmd_if.done) begin
          if (dones == 1 && !queued_taken) $fatal(1, "%s: second done before a second take", name);
          if (cmd_if.done_ctx != ctx[0]) $fatal(1, "%s: done_ctx %0d", name, cmd_if.done_ctx);
          dones++;
        end
      end
      @(posedge clk);
      #1;
      if (cmd_if.done) $fatal(1, "%s: third done", name);
    end

    if (reset_at != 0) begin
      repeat (reset_at) @(posedge clk);
      #1 reset_dut();
      @(posedge clk);
      #1;
      if (squeeze_stop || cmd_if.done) $fatal(1, "%s: outputs not quiet after reset", name);
      $display("case %s reset after %0d cycles", name, reset_at);
      return;
    end

    waited = 0;
    while (queued_slot < 0 && !cmd_if.done) begin
      @(posedge clk);
      #1;
      waited++;
      if (waited > WATCHDOG) $fatal(1, "%s: watchdog, no done", name);
      if (abort_at != 0 && waited == abort_at) cmd_if.abort[ctx] = 1'b1;
      if (op == int'(SMP_NTT) && squeeze_stop && !cmd_if.done && waited > 1) begin
        if (byte_if.ready) $fatal(1, "%s: ready while stopped", name);
      end
    end
    cycles = cycle - start;
    cmd_if.abort = '0;
    if (queued_slot < 0) begin
      if (cmd_if.done_ctx != ctx[0]) $fatal(1, "%s: done_ctx %0d", name, cmd_if.done_ctx);
      if (cmd_if.done_flag) $fatal(1, "%s: done_flag set", name);
      if (op == int'(SMP_NTT) && !squeeze_stop) $fatal(1, "%s: squeeze_stop low at done", name);
      @(posedge clk);
      #1;
      if (cmd_if.done) $fatal(1, "%s: second done", name);
    end
    if (op == int'(SMP_NTT) && !squeeze_stop)
      $fatal(1, "%s: squeeze_stop fell before a command", name);
    source_on = 1'b0;
    @(posedge clk);
    #1;

    // every write lands in the command's slot, each address once, with the model's value
    errors = 0;
    for (int part = 0; part < NUM_CTX; part++) begin
      for (int s = 0; s < SLOTS; s++) begin
        for (int address = 0; address < N; address++) begin
          if (part == ctx && (s == slot || s == queued_slot)) begin
            if (write_count[part][s][address] > 1 ||
                (abort_at == 0 && write_count[part][s][address] != 1)) begin
              errors++;
              if (errors < 8) begin
                $display("%s: address %0d written %0d times", name, address,
                         write_count[part][s][address]);
              end
            end else if (write_count[part][s][address] == 1 &&
                         memory[part][s][address] != expect_mem[expect_offset+address]) begin
              errors++;
              if (errors < 8) begin
                $display("%s: address %0d got %0d expected %0d", name, address,
                         memory[part][s][address], expect_mem[expect_offset+address]);
              end
            end
          end else if (write_count[part][s][address] != 0) begin
            errors++;
            if (errors < 8) $display("%s: stray write part %0d slot %0d", name, part, s);
          end
        end
      end
    end
    if (errors != 0) $fatal(1, "%s: %0d mismatches", name, errors);
    if (op == int'(SMP_CBD) && abort_at == 0 && source_index != source_count) begin
      $fatal(1, "%s: took %0d of %0d beats", name, source_index, source_count);
    end
    if (cycle_limit > 0 && cycles > cycle_limit) begin
      $fatal(1, "%s: %0d cycles, limit %0d", name, cycles, cycle_limit);
    end
    if (cycle_limit < 0 && cycles != previous_cycles) begin
      $fatal(1, "%s: %0d cycles, the case before took %0d", name, cycles, previous_cycles);
    end
    previous_cycles = cycles;
    $display("case %s ok, %0d cycles, %0d beats taken%s%s", name, cycles, source_index,
             abort_at != 0 ? ", aborted" : "", queued_slot >= 0 ? ", second command queued" : "");
  endtask

  initial begin
    string casedir;
    string line;
    string name;
    int fd;
    int fields;
    int op;
    int ctx;
    int slot;
    int eta;
    int stream_offset;
    int stream_beats;
    int expect_offset;
    int backpressure;
    int abort_at;
    int reset_at;
    int cycle_limit;
    int queued_slot;
    int cases;

    if (!$value$plusargs("casedir=%s", casedir)) $fatal(1, "no +casedir");
    $readmemh({casedir, "/stream.hex"}, stream_mem);
    $readmemh({casedir, "/expect.hex"}, expect_mem);
    fd = $fopen({casedir, "/cases.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/cases.txt", casedir);

    cycle = 0;
    ready_percent = 100;
    valid_percent = 100;
    ready_pattern = 1'b0;
    take_cycle = 0;
    reset_dut();
    cases = 0;
    while ($fgets(
        line, fd
    ) != 0) begin
      fields = $sscanf(
          line,
          "%d %d %d %d %d %d %d %d %d %d %d %d %s",
          op,
          ctx,
          slot,
          eta,
          stream_offset,
          stream_beats,
          expect_offset,
          backpressure,
          abort_at,
          reset_at,
          cycle_limit,
          queued_slot,
          name
      );
      if (fields != 13) $fatal(1, "bad case line: %s", line);
      run_case(op, ctx, slot, eta, stream_offset, stream_beats, expect_offset, backpressure,
               abort_at, reset_at, cycle_limit, queued_slot, name);
      cases++;
    end
    $fclose(fd);
    if (cases == 0) $fatal(1, "no cases");
    $display("PASS %0d cases", cases);
    $finish;
  end

endmodule
