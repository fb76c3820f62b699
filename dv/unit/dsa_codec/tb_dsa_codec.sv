module tb_dsa_codec;
  import dpq_dsa_pkg::*;

  localparam int unsigned MAX_BEATS = 16384;
  localparam int unsigned MAX_COEFS = 524288;
  localparam int unsigned MAX_OUT = 4096;
  localparam int unsigned WATCHDOG = 5000;
  localparam int unsigned ABORT_BOUND = 40;
  localparam int unsigned BEAT_BYTES = dpq_pkg::STREAM_W / 8;
  localparam int unsigned LANES = 3;
  localparam int unsigned FIELDS = 21;
  localparam int unsigned GROUPS = 256;

  logic clk;
  logic rst_n;

  dpq_dsa_cmd_if cmd_if ();
  dpq_stream_if in_if ();
  dpq_stream_if out_if ();
  dpq_dsa_rd_if rd_a_if ();
  dpq_dsa_rd_if rd_b_if ();
  dpq_dsa_rd_if rd_c_if ();
  dpq_dsa_wr_if wr_if ();

  dpq_dsa_codec dut (
      .clk(clk),
      .rst_n(rst_n),
      .cmd(cmd_if),
      .in(in_if),
      .out(out_if),
      .rd_a(rd_a_if),
      .rd_b(rd_b_if),
      .rd_c(rd_c_if),
      .wr(wr_if)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // case data
  logic [dpq_pkg::STREAM_W-1:0] in_mem[MAX_BEATS];
  logic [71:0] out_mem[MAX_OUT];
  dsa_coef_t poly_mem[MAX_COEFS];

  int unsigned cycle;
  always @(posedge clk) cycle <= cycle + 1;

  int unsigned stall_percent;
  int unsigned sink_stall_percent;

  // scratchpad model: a read sees the memory of the cycle it is taken in and answers two cycles
  // later, a write lands in the cycle it is taken
  dsa_quad_t memory[DSA_SLOTS][DSA_QUADS];
  int unsigned write_count[DSA_SLOTS][DSA_QUADS];
  logic [LANES-1:0] taken_now;
  logic [LANES-1:0] pipe_valid[2];
  dsa_quad_t pipe_data[2][LANES];
  logic [LANES-1:0] lane_ready;
  logic wr_ready;

  assign taken_now = {
    rd_c_if.req_valid && rd_c_if.req_ready,
    rd_b_if.req_valid && rd_b_if.req_ready,
    rd_a_if.req_valid && rd_a_if.req_ready
  };
  assign rd_a_if.req_ready = lane_ready[0];
  assign rd_b_if.req_ready = lane_ready[1];
  assign rd_c_if.req_ready = lane_ready[2];
  assign rd_a_if.rsp_valid = pipe_valid[1][0];
  assign rd_b_if.rsp_valid = pipe_valid[1][1];
  assign rd_c_if.rsp_valid = pipe_valid[1][2];
  assign rd_a_if.rsp_data = pipe_data[1][0];
  assign rd_b_if.rsp_data = pipe_data[1][1];
  assign rd_c_if.rsp_data = pipe_data[1][2];
  assign wr_if.ready = wr_ready;

  always @(posedge clk) begin
    if (!rst_n) begin
      pipe_valid[0] <= '0;
      pipe_valid[1] <= '0;
      lane_ready <= '0;
      wr_ready <= 1'b0;
    end else begin
      pipe_valid[0] <= taken_now;
      pipe_valid[1] <= pipe_valid[0];
      pipe_data[1]  <= pipe_data[0];
      if (taken_now[0]) pipe_data[0][0] <= memory[rd_a_if.req_slot][rd_a_if.req_quad];
      if (taken_now[1]) pipe_data[0][1] <= memory[rd_b_if.req_slot][rd_b_if.req_quad];
      if (taken_now[2]) pipe_data[0][2] <= memory[rd_c_if.req_slot][rd_c_if.req_quad];
      if (wr_if.valid && wr_if.ready) begin
        memory[wr_if.slot][wr_if.quad] = wr_if.data;
        write_count[wr_if.slot][wr_if.quad] += 1;
      end
      for (int lane = 0; lane < LANES; lane++) begin
        lane_ready[lane] <= ($urandom % 100) >= stall_percent;
      end
      wr_ready <= ($urandom % 100) >= sink_stall_percent;
    end
  end

  // sk source with gaps
  int unsigned source_base;
  int unsigned source_count;
  int unsigned source_index;
  logic source_on;

  always @(posedge clk) begin
    if (!rst_n || !source_on) begin
      in_if.valid <= 1'b0;
    end else begin
      if (in_if.valid && in_if.ready) begin
        source_index = source_index + 1;
        in_if.valid <= 1'b0;
      end
      if (!(in_if.valid && !in_if.ready) && (($urandom % 100) >= stall_percent) &&
          (source_index < source_count)) begin
        in_if.valid <= 1'b1;
        in_if.data  <= in_mem[source_base+source_index];
        in_if.last  <= source_index + 1 == source_count;
      end
    end
  end

  assign in_if.nbytes = dpq_pkg::STREAM_BYTES_W'(BEAT_BYTES);

  // stream sink with backpressure
  logic [71:0] sink_beats[MAX_OUT];
  int unsigned sink_count;
  int unsigned abort_beats;

  always @(posedge clk) begin
    if (!rst_n) begin
      out_if.ready <= 1'b0;
    end else begin
      if (out_if.valid && out_if.ready) begin
        sink_beats[sink_count] = {3'b0, out_if.last, out_if.nbytes, out_if.data};
        sink_count++;
        if (cmd_if.abort) abort_beats++;
      end
      out_if.ready <= ($urandom % 100) >= sink_stall_percent;
    end
  end

  // done pulses
  int unsigned done_count;
  always @(posedge clk) begin
    if (rst_n && cmd_if.done) done_count++;
  end

  task automatic reset_dut(input int unsigned cycles);
    rst_n = 1'b0;
    cmd_if.valid = 1'b0;
    cmd_if.abort = 1'b0;
    source_on = 1'b0;
    repeat (cycles) @(posedge clk);
    #1 rst_n = 1'b1;
  endtask

  task automatic clear_counts();
    for (int slot = 0; slot < DSA_SLOTS; slot++) begin
      for (int quad = 0; quad < DSA_QUADS; quad++) begin
        write_count[slot][quad] = 0;
      end
    end
  endtask

  task automatic preload(input int slot, input int offset);
    for (int quad = 0; quad < DSA_QUADS; quad++) begin
      for (int lane = 0; lane < DSA_QUAD_COEFS; lane++) begin
        memory[slot][quad][lane] = poly_mem[offset+4*quad+lane];
      end
    end
  endtask

  int group_cycles[GROUPS];
  int unsigned op_cycles[8][3];

  task automatic run_case(input int fields[FIELDS], input string name);
    dsa_cmd_t command;
    int op;
    int pset;
    int slots[3];
    int in_offset;
    int in_beats;
    int expect_offset;
    int out_offset;
    int out_beats;
    int flag;
    int stall;
    int abort_at;
    int reset_at;
    int group;
    int unsigned start;
    int unsigned waited;
    int unsigned cycles;
    int unsigned errors;
    int unsigned dones_before;
    int unsigned abort_cycle;
    logic aborted;

    op = fields[0];
    pset = fields[1];
    slots[0] = fields[2];
    slots[1] = fields[3];
    slots[2] = fields[4];
    in_offset = fields[8];
    in_beats = fields[9];
    expect_offset = fields[13];
    out_offset = fields[14];
    out_beats = fields[15];
    flag = fields[16];
    stall = fields[17];
    abort_at = fields[18];
    reset_at = fields[19];
    group = fields[20];
    aborted = abort_at != 0;

    clear_counts();
    for (int index = 0; index < 3; index++) begin
      if (fields[10+index] >= 0) preload(slots[index], fields[10+index]);
    end
    stall_percent = stall != 0 ? 30 : 0;
    sink_stall_percent = stall == 2 ? 85 : stall_percent;
    source_base = in_offset;
    source_count = in_beats;
    source_index = 0;
    source_on = 1'b1;
    sink_count = 0;
    abort_beats = 0;
    dones_before = done_count;

    command = '0;
    command.op = fields[0][3:0];
    command.pset = dsa_pset_e'(pset[1:0]);
    command.slot_a = slots[0][DSA_SLOT_W-1:0];
    command.slot_b = slots[1][DSA_SLOT_W-1:0];
    command.slot_c = slots[2][DSA_SLOT_W-1:0];
    command.row = fields[5][2:0];
    command.first = fields[6][0];
    command.last = fields[7][0];
    #1 cmd_if.valid = 1'b1;
    cmd_if.cmd = command;
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
      if (waited > WATCHDOG) $fatal(1, "FAIL %s: command not taken", name);
    end while (!cmd_if.ready);
    start = cycle;
    #1 cmd_if.valid = 1'b0;
    cmd_if.cmd = '0;

    if (reset_at != 0) begin
      repeat (reset_at - 1) @(posedge clk);
      #1 reset_dut(reset_at % 2 + 1);
      if (cmd_if.done || cmd_if.ready || out_if.valid || wr_if.valid || in_if.ready ||
          rd_a_if.req_valid || rd_b_if.req_valid || rd_c_if.req_valid) begin
        $fatal(1, "FAIL %s: outputs not quiet after reset", name);
      end
      $display("case %s reset after %0d cycles", name, reset_at);
      return;
    end

    waited = 0;
    abort_cycle = 0;
    while (!cmd_if.done) begin
      @(posedge clk);
      #1;
      waited++;
      if (waited > WATCHDOG) $fatal(1, "FAIL %s: watchdog, no done after %0d cycles", name, waited);
      if (aborted && waited == abort_at) begin
        cmd_if.abort = 1'b1;
        abort_cycle  = cycle;
      end
      if (aborted && abort_cycle != 0 && cycle - abort_cycle > ABORT_BOUND) begin
        $fatal(1, "FAIL %s: no done %0d cycles after abort", name, ABORT_BOUND);
      end
    end
    cycles = cycle - start;
    if (flag >= 0 && cmd_if.flag != flag[0]) begin
      $fatal(1, "FAIL %s: flag %0d expected %0d", name, cmd_if.flag, flag);
    end
    if (aborted) begin
      // ready stays low while abort is high, then the unit is idle
      repeat (3) begin
        @(posedge clk);
        #1;
        if (cmd_if.ready || cmd_if.done) $fatal(1, "FAIL %s: ready or done during abort", name);
      end
      cmd_if.abort = 1'b0;
      if (abort_beats != 0) $fatal(1, "FAIL %s: %0d beats taken in abort", name, abort_beats);
    end
    @(posedge clk);
    #1;
    if (done_count != dones_before + 1) begin
      $fatal(1, "FAIL %s: %0d done pulses", name, done_count - dones_before);
    end
    // a beat the unit left untaken is withdrawn before the next case
    source_on = 1'b0;
    @(posedge clk);
    #1;

    // writes: every quad of slot_c once with the model's value, nothing else
    errors = 0;
    for (int slot = 0; slot < DSA_SLOTS; slot++) begin
      for (int quad = 0; quad < DSA_QUADS; quad++) begin
        if (expect_offset >= 0 && slot == slots[2]) begin
          if (write_count[slot][quad] > 1 || (!aborted && write_count[slot][quad] != 1)) begin
            errors++;
            if (errors < 8) begin
              $display("%s: quad %0d written %0d times", name, quad, write_count[slot][quad]);
            end
          end else if (write_count[slot][quad] == 1) begin
            for (int lane = 0; lane < DSA_QUAD_COEFS; lane++) begin
              if (memory[slot][quad][lane] != poly_mem[expect_offset+4*quad+lane]) begin
                errors++;
                if (errors < 8) begin
                  $display("%s: coefficient %0d got %0d expected %0d", name, 4 * quad + lane,
                           memory[slot][quad][lane], poly_mem[expect_offset+4*quad+lane]);
                end
              end
            end
          end
        end else if (write_count[slot][quad] != 0) begin
          errors++;
          if (errors < 8) $display("%s: stray write slot %0d quad %0d", name, slot, quad);
        end
      end
    end

    // output beats
    if (out_offset >= 0) begin
      if (!aborted && sink_count != out_beats) begin
        $fatal(1, "FAIL %s: %0d output beats, expected %0d", name, sink_count, out_beats);
      end
      for (int beat = 0; beat < sink_count; beat++) begin
        if (sink_beats[beat] != out_mem[out_offset+beat]) begin
          errors++;
          if (errors < 8) begin
            $display("%s: beat %0d got %h expected %h", name, beat, sink_beats[beat],
                     out_mem[out_offset+beat]);
          end
        end
      end
    end else if (sink_count != 0) begin
      $fatal(1, "FAIL %s: unexpected output beats", name);
    end
    if (errors != 0) $fatal(1, "FAIL %s: %0d mismatches", name, errors);
    if (in_offset >= 0 && !aborted && source_index != in_beats) begin
      $fatal(1, "FAIL %s: took %0d of %0d beats", name, source_index, in_beats);
    end

    // constant time within a group
    if (group != 0) begin
      if (group_cycles[group] < 0) begin
        group_cycles[group] = cycles;
      end else if (cycles != group_cycles[group]) begin
        $fatal(1, "FAIL %s: %0d cycles, its group took %0d", name, cycles, group_cycles[group]);
      end
    end
    if (stall == 0 && !aborted && op < 8 && pset < 3) op_cycles[op][pset] = cycles;
    $display("case %s ok, %0d cycles, flag %0d%s", name, cycles, cmd_if.flag,
             aborted ? ", aborted" : "");
  endtask

  initial begin
    string casedir;
    string line;
    string name;
    int fd;
    int count;
    int fields[FIELDS];
    int cases;

    if (!$value$plusargs("casedir=%s", casedir)) $fatal(1, "FAIL no +casedir");
    $readmemh({casedir, "/in.hex"}, in_mem);
    $readmemh({casedir, "/out.hex"}, out_mem);
    $readmemh({casedir, "/poly.hex"}, poly_mem);
    fd = $fopen({casedir, "/cases.txt"}, "r");
    if (fd == 0) $fatal(1, "FAIL cannot open %s/cases.txt", casedir);

    for (int group = 0; group < GROUPS; group++) group_cycles[group] = -1;
    for (int slot = 0; slot < DSA_SLOTS; slot++) begin
      for (int quad = 0; quad < DSA_QUADS; quad++) begin
        for (int lane = 0; lane < DSA_QUAD_COEFS; lane++) begin
          memory[slot][quad][lane] = DSA_COEF_W'($urandom % DSA_Q);
        end
      end
    end
    cycle = 0;
    done_count = 0;
    stall_percent = 0;
    sink_stall_percent = 0;
    reset_dut(3);
    cases = 0;
    while ($fgets(
        line, fd
    ) != 0) begin
      count = $sscanf(
          line,
          "%d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %s",
          fields[0],
          fields[1],
          fields[2],
          fields[3],
          fields[4],
          fields[5],
          fields[6],
          fields[7],
          fields[8],
          fields[9],
          fields[10],
          fields[11],
          fields[12],
          fields[13],
          fields[14],
          fields[15],
          fields[16],
          fields[17],
          fields[18],
          fields[19],
          fields[20],
          name
      );
      if (count != FIELDS + 1) $fatal(1, "FAIL bad case line: %s", line);
      run_case(fields, name);
      cases++;
    end
    $fclose(fd);
    if (cases == 0) $fatal(1, "FAIL no cases");
    for (int op = 0; op < 7; op++) begin
      $display("cycles without stalls, op %0d: %0d %0d %0d", op, op_cycles[op][0],
               op_cycles[op][1], op_cycles[op][2]);
    end
    $display("PASS %0d cases", cases);
    $finish;
  end

endmodule
