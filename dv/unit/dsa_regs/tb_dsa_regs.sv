module tb_dsa_regs
  import dpq_dsa_pkg::*;
#(
    parameter int unsigned MIN_LOOP_LIMIT = DSA_LOOP_LIMIT_FLOOR
);

  localparam int unsigned WATCHDOG_CYCLES = 400000;
  localparam int unsigned AW = DSA_AXIL_ADDR_W;
  localparam logic [1:0] OKAY = DSA_AXI_RESP_OKAY;
  localparam logic [1:0] SLVERR = DSA_AXI_RESP_SLVERR;
  localparam longint unsigned TOP = 64'h100_0000_0000;
  localparam int unsigned REGS = 21;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = !clk;

  logic [AW-1:0] awaddr;
  logic [2:0] awprot;
  logic awvalid;
  logic awready;
  logic [31:0] wdata;
  logic [3:0] wstrb;
  logic wvalid;
  logic wready;
  logic [1:0] bresp;
  logic bvalid;
  logic bready;
  logic [AW-1:0] araddr;
  logic [2:0] arprot;
  logic arvalid;
  logic arready;
  logic [31:0] rdata;
  logic [1:0] rresp;
  logic rvalid;
  logic rready;
  logic irq;

  dpq_dsa_job_if job ();

  dpq_dsa_regs #(
      .MIN_LOOP_LIMIT(MIN_LOOP_LIMIT),
      .AXI_DATA_WIDTH(128)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .s_axil_awaddr(awaddr),
      .s_axil_awprot(awprot),
      .s_axil_awvalid(awvalid),
      .s_axil_awready(awready),
      .s_axil_wdata(wdata),
      .s_axil_wstrb(wstrb),
      .s_axil_wvalid(wvalid),
      .s_axil_wready(wready),
      .s_axil_bresp(bresp),
      .s_axil_bvalid(bvalid),
      .s_axil_bready(bready),
      .s_axil_araddr(araddr),
      .s_axil_arprot(arprot),
      .s_axil_arvalid(arvalid),
      .s_axil_arready(arready),
      .s_axil_rdata(rdata),
      .s_axil_rresp(rresp),
      .s_axil_rvalid(rvalid),
      .s_axil_rready(rready),
      .job(job.regs),
      .irq(irq)
  );

  // cycle count and watchdog
  int cycle = 0;
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: no end after %0d cycles", cycle);
  end

  int errors = 0;
  int checks = 0;

  task automatic fail(input string what);
    errors++;
    $error("%s", what);
  endtask

  // sequencer side
  logic seq_init_done;
  logic seq_done;
  logic seq_busy;
  dsa_status_e seq_status;
  logic [3:0] seq_detail;
  logic [DSA_ITER_W-1:0] seq_iterations;

  assign job.init_done = seq_init_done;
  assign job.done = seq_done;
  assign job.busy = seq_busy;
  assign job.status = seq_status;
  assign job.detail = seq_detail;
  assign job.iterations = seq_iterations;

  // start and abort pulses as the sequencer sees them
  int starts = 0;
  int aborts = 0;
  int abort_cycle = 0;
  int start_cycle = 0;
  dsa_job_t started;
  always @(posedge clk) begin
    if (rst_n && job.start) begin
      starts <= starts + 1;
      start_cycle <= cycle;
      started <= job.job;
    end
    if (rst_n && job.abort) begin
      aborts <= aborts + 1;
      abort_cycle <= cycle;
    end
  end

  // cycle of the last write whose address and data have both been taken
  int aw_taken_cycle = 0;
  int w_taken_cycle = 0;
  always @(posedge clk) begin
    if (rst_n && awvalid && awready) aw_taken_cycle <= cycle;
    if (rst_n && wvalid && wready) w_taken_cycle <= cycle;
  end

  // done pulses as the register file sees them
  int done_cycle = 0;
  always @(posedge clk) begin
    if (rst_n && seq_done) done_cycle <= cycle;
  end

  // outcome of the last job, as the tests posted it
  dsa_status_e last_code = DSA_ST_OK;
  logic [3:0] last_detail = '0;

  // the behavioural sequencer is busy from a start to its done
  always @(posedge clk) begin
    if (!rst_n) seq_busy <= 1'b0;
    else if (job.start) seq_busy <= 1'b1;
    else if (seq_done) seq_busy <= 1'b0;
  end

  always @(posedge clk) begin
    if (!rst_n && irq !== 1'b0) fail("irq high in reset");
  end

  // handshake timing knobs
  bit random_timing = 0;

  function automatic int pick_delay();
    return random_timing ? $urandom_range(0, 3) : 0;
  endfunction

  task automatic send_aw(input logic [AW-1:0] addr, input int lead);
    repeat (lead) @(negedge clk);
    awaddr  = addr;
    awprot  = 3'($urandom_range(0, 7));
    awvalid = 1'b1;
    do @(posedge clk); while (!awready);
    @(negedge clk);
    awvalid = 1'b0;
  endtask

  task automatic send_w(input logic [31:0] data, input logic [3:0] strb, input int lead);
    repeat (lead) @(negedge clk);
    wdata  = data;
    wstrb  = strb;
    wvalid = 1'b1;
    do @(posedge clk); while (!wready);
    @(negedge clk);
    wvalid = 1'b0;
  endtask

  task automatic take_b(input int wait_cycles, output logic [1:0] resp);
    do @(posedge clk); while (!bvalid);
    repeat (wait_cycles) begin
      @(negedge clk);
      @(posedge clk);
      if (!bvalid) fail("B withdrawn before BREADY");
    end
    @(negedge clk);
    bready = 1'b1;
    @(posedge clk);
    resp = bresp;
    @(negedge clk);
    bready = 1'b0;
  endtask

  task automatic take_r(input int wait_cycles, output logic [1:0] resp, output logic [31:0] data);
    do @(posedge clk); while (!rvalid);
    repeat (wait_cycles) begin
      @(negedge clk);
      @(posedge clk);
      if (!rvalid) fail("R withdrawn before RREADY");
    end
    @(negedge clk);
    rready = 1'b1;
    @(posedge clk);
    resp = rresp;
    data = rdata;
    @(negedge clk);
    rready = 1'b0;
  endtask

  task automatic axil_write(input logic [AW-1:0] addr, input logic [31:0] data,
                            input logic [3:0] strb, output logic [1:0] resp);
    int aw_delay = pick_delay();
    int w_delay = pick_delay();
    int b_delay = pick_delay();
    fork
      send_aw(addr, aw_delay);
      send_w(data, strb, w_delay);
      take_b(b_delay, resp);
    join
  endtask

  task automatic axil_read(input logic [AW-1:0] addr, output logic [1:0] resp,
                           output logic [31:0] data);
    int ar_delay = pick_delay();
    int r_delay = pick_delay();
    fork
      begin
        repeat (ar_delay) @(negedge clk);
        araddr  = addr;
        arprot  = 3'($urandom_range(0, 7));
        arvalid = 1'b1;
        do @(posedge clk); while (!arready);
        @(negedge clk);
        arvalid = 1'b0;
      end
      take_r(r_delay, resp, data);
    join
  endtask

  // checked accesses
  task automatic expect_write(input logic [AW-1:0] addr, input logic [31:0] data,
                              input logic [1:0] want, input string what);
    logic [1:0] resp;
    axil_write(addr, data, 4'hF, resp);
    checks++;
    if (resp !== want)
      fail($sformatf(
           "%s: write %03h <= %08h gave resp %0d, expected %0d", what, addr, data, resp, want));
  endtask

  task automatic expect_read(input logic [AW-1:0] addr, input logic [1:0] want_resp,
                             input logic [31:0] want_data, input string what);
    logic [ 1:0] resp;
    logic [31:0] data;
    axil_read(addr, resp, data);
    checks++;
    if (resp !== want_resp || data !== want_data)
      fail($sformatf(
           "%s: read %03h gave %08h resp %0d, expected %08h resp %0d",
           what,
           addr,
           data,
           resp,
           want_data,
           want_resp
           ));
  endtask

  task automatic read_value(input logic [AW-1:0] addr, output logic [31:0] data);
    logic [1:0] resp;
    axil_read(addr, resp, data);
    checks++;
    if (resp !== OKAY) fail($sformatf("read %03h gave resp %0d", addr, resp));
  endtask

  task automatic idle_inputs();
    awvalid = 1'b0;
    wvalid  = 1'b0;
    arvalid = 1'b0;
    bready  = 1'b0;
    rready  = 1'b0;
    awaddr  = '0;
    awprot  = '0;
    wdata   = '0;
    wstrb   = '0;
    araddr  = '0;
    arprot  = '0;
  endtask

  task automatic clear_seq_side();
    seq_done = 1'b0;
    seq_status = DSA_ST_OK;
    seq_detail = '0;
    seq_iterations = '0;
  endtask

  task automatic report(input string name, input int errors_before);
    if (errors != errors_before) $fatal(1, "FAIL: %s (%0d errors)", name, errors - errors_before);
    $display("test %s ok (%0d checks so far)", name, checks);
  endtask

  // register description, written from the register table

  function automatic logic [31:0] reset_value(input int index);
    case (index)
      'h00 >> 2: return DSA_ID_VALUE;
      'h3C >> 2: return 32'(MIN_LOOP_LIMIT);
      'h50 >> 2: return {16'(MIN_LOOP_LIMIT), 15'd0, 1'b1};
      default:   return '0;
    endcase
  endfunction

  // bits kept by a read-write register
  function automatic logic [31:0] rw_mask(input logic [11:0] offset);
    case (offset)
      DSA_REG_JOB: return 32'h0000_0133;
      DSA_REG_SK_ADDR_HI, DSA_REG_MSG_ADDR_HI, DSA_REG_CTX_ADDR_HI, DSA_REG_SIG_ADDR_HI,
      DSA_REG_STREAM_ID:
      return 32'h0000_00FF;
      DSA_REG_IRQ_ENABLE: return 32'h0000_0001;
      DSA_REG_LOOP_LIMIT: return 32'h0000_FFFF;
      default: return 32'hFFFF_FFFF;
    endcase
  endfunction

  function automatic bit is_job_register(input logic [11:0] offset);
    return offset >= DSA_REG_JOB && offset <= DSA_REG_LOOP_LIMIT;
  endfunction

  function automatic bit is_read_only(input logic [11:0] offset);
    return offset inside {DSA_REG_ID, DSA_REG_ITERATIONS, DSA_REG_CYCLES, DSA_REG_PARAMS};
  endfunction

  typedef struct {
    int unsigned pset;
    int unsigned mode;
    bit hedged;
    longint unsigned sk_addr;
    longint unsigned msg_addr;
    longint unsigned msg_len;
    longint unsigned ctx_addr;
    longint unsigned ctx_len;
    longint unsigned sig_addr;
    int unsigned stream_id;
    int unsigned loop_limit;
  } setup_t;

  function automatic longint unsigned sk_size(input int unsigned pset);
    case (pset)
      0: return 2560;
      1: return 4032;
      default: return 4896;
    endcase
  endfunction

  function automatic longint unsigned sig_size(input int unsigned pset);
    case (pset)
      0: return 2420;
      1: return 3309;
      default: return 4627;
    endcase
  endfunction

  function automatic bit ends_past_top(input longint unsigned addr, input longint unsigned len);
    return addr + len > TOP;
  endfunction

  // the configuration check, first broken rule in the order of the status detail codes
  function automatic int unsigned expected_cfg(input setup_t s);
    if (s.pset == 3) return 1;
    if (s.mode == 3) return 2;
    if (s.mode == 0 && s.ctx_len > 255) return 3;
    if (s.sk_addr % 16 != 0) return 4;
    if (s.mode == 2 && s.msg_addr % 16 != 0) return 5;
    if (s.sig_addr % 16 != 0) return 6;
    if (ends_past_top(s.sk_addr, sk_size(s.pset))) return 7;
    if (ends_past_top(s.sig_addr, sig_size(s.pset))) return 7;
    if (s.mode == 2 && ends_past_top(s.msg_addr, 64)) return 7;
    if (s.mode != 2 && ends_past_top(s.msg_addr, s.msg_len)) return 7;
    if (s.mode == 0 && ends_past_top(s.ctx_addr, s.ctx_len)) return 7;
    return 0;
  endfunction

  function automatic setup_t default_setup();
    setup_t s;
    s.pset = 0;
    s.mode = 0;
    s.hedged = 0;
    s.sk_addr = 64'h10_0000_1000;
    s.msg_addr = 64'h20_0000_0003;
    s.msg_len = 100;
    s.ctx_addr = 64'h30_0000_0005;
    s.ctx_len = 10;
    s.sig_addr = 64'h40_0000_2000;
    s.stream_id = 8'h5A;
    s.loop_limit = MIN_LOOP_LIMIT;
    return s;
  endfunction

  task automatic program_job(input setup_t s);
    expect_write(DSA_REG_JOB, 32'(s.pset) | (32'(s.mode) << 4) | (32'(s.hedged) << 8), OKAY, "JOB");
    expect_write(DSA_REG_SK_ADDR_LO, s.sk_addr[31:0], OKAY, "SK_ADDR_LO");
    expect_write(DSA_REG_SK_ADDR_HI, 32'(s.sk_addr[39:32]), OKAY, "SK_ADDR_HI");
    expect_write(DSA_REG_MSG_ADDR_LO, s.msg_addr[31:0], OKAY, "MSG_ADDR_LO");
    expect_write(DSA_REG_MSG_ADDR_HI, 32'(s.msg_addr[39:32]), OKAY, "MSG_ADDR_HI");
    expect_write(DSA_REG_MSG_LEN, s.msg_len[31:0], OKAY, "MSG_LEN");
    expect_write(DSA_REG_CTX_ADDR_LO, s.ctx_addr[31:0], OKAY, "CTX_ADDR_LO");
    expect_write(DSA_REG_CTX_ADDR_HI, 32'(s.ctx_addr[39:32]), OKAY, "CTX_ADDR_HI");
    expect_write(DSA_REG_CTX_LEN, s.ctx_len[31:0], OKAY, "CTX_LEN");
    expect_write(DSA_REG_SIG_ADDR_LO, s.sig_addr[31:0], OKAY, "SIG_ADDR_LO");
    expect_write(DSA_REG_SIG_ADDR_HI, 32'(s.sig_addr[39:32]), OKAY, "SIG_ADDR_HI");
    expect_write(DSA_REG_STREAM_ID, s.stream_id, OKAY, "STREAM_ID");
    expect_write(DSA_REG_LOOP_LIMIT, s.loop_limit, OKAY, "LOOP_LIMIT");
  endtask

  // the job as the sequencer must see it
  task automatic check_job(input setup_t s, input string what);
    int unsigned want_cfg = expected_cfg(s);
    checks++;
    if (int'(started.pset) != int'(s.pset) || int'(started.mode) != int'(s.mode)
        || started.hedged !== s.hedged || started.sk_addr !== s.sk_addr[39:0]
        || started.msg_addr !== s.msg_addr[39:0] || started.msg_len !== s.msg_len[31:0]
        || started.ctx_addr !== s.ctx_addr[39:0] || started.ctx_len !== s.ctx_len[7:0]
        || started.sig_addr !== s.sig_addr[39:0] || started.stream_id !== s.stream_id[7:0]
        || started.loop_limit !== s.loop_limit[15:0])
      fail($sformatf("%s: job fields differ from the registers", what));
    checks++;
    if (int'(started.cfg_error) != int'(want_cfg))
      fail($sformatf(
           "%s: cfg_error %0d, expected %0d (pset %0d mode %0d sk %h msg %h+%0d ctx %h+%0d sig %h)",
           what,
           started.cfg_error,
           want_cfg,
           s.pset,
           s.mode,
           s.sk_addr,
           s.msg_addr,
           s.msg_len,
           s.ctx_addr,
           s.ctx_len,
           s.sig_addr
           ));
  endtask

  // write CTRL and report whether a start pulse followed
  task automatic write_ctrl(input logic [31:0] value, output bit started_now);
    int previous = starts;
    expect_write(DSA_REG_CTRL, value, OKAY, "CTRL");
    repeat (2) @(negedge clk);
    started_now = starts != previous;
  endtask

  int start_write_cycle = 0;

  task automatic start_job(input string what);
    bit started_now;
    write_ctrl(32'h1, started_now);
    start_write_cycle = (aw_taken_cycle > w_taken_cycle) ? aw_taken_cycle : w_taken_cycle;
    checks++;
    if (!started_now) fail($sformatf("%s: START gave no start pulse", what));
  endtask

  // sequencer done pulse for one cycle
  task automatic finish_job(input dsa_status_e status, input logic [3:0] detail,
                            input logic [15:0] iterations);
    @(negedge clk);
    seq_status = status;
    seq_detail = detail;
    seq_iterations = iterations;
    seq_done = 1'b1;
    @(negedge clk);
    seq_done = 1'b0;
    last_code = status;
    last_detail = detail;
    seq_status = dsa_status_e'($urandom_range(0, 5));
    seq_detail = 4'($urandom);
    seq_iterations = 16'($urandom);
  endtask

  function automatic logic [31:0] status_word(input bit busy, input bit init_done,
                                              input bit ignored, input bit ended,
                                              input logic [7:0] code, input logic [3:0] detail);
    return {12'd0, detail, code, 4'd0, ended, ignored, init_done, busy};
  endfunction

  task automatic pulse_reset(input int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
  endtask

  // tests

  task automatic test_reset_quiet();
    int errors_at_start = errors;
    logic [1:0] resp;
    logic [31:0] data;
    @(negedge clk);
    rst_n   = 1'b0;
    awvalid = 1'b1;
    wvalid  = 1'b1;
    arvalid = 1'b1;
    bready  = 1'b1;
    rready  = 1'b1;
    awaddr  = DSA_REG_IRQ_ENABLE;
    wdata   = 32'd1;
    wstrb   = 4'hF;
    araddr  = DSA_REG_ID;
    repeat (6) begin
      @(posedge clk);
      checks++;
      if (awready || wready || arready || bvalid || rvalid || irq)
        fail("a ready, valid or irq is high in reset");
      @(negedge clk);
    end
    idle_inputs();
    rst_n = 1'b1;
    // a read and a write in the first cycle after reset
    fork
      begin
        araddr  = DSA_REG_ID;
        arvalid = 1'b1;
        awaddr  = DSA_REG_STREAM_ID;
        awvalid = 1'b1;
        wdata   = 32'h33;
        wstrb   = 4'hF;
        wvalid  = 1'b1;
        @(posedge clk);
        checks++;
        if (!arready || !awready || !wready) fail("not ready in the first cycle after reset");
        @(negedge clk);
        arvalid = 1'b0;
        awvalid = 1'b0;
        wvalid  = 1'b0;
      end
      take_r(0, resp, data);
    join
    checks++;
    if (resp !== OKAY || data !== DSA_ID_VALUE) fail("first read after reset");
    take_b(0, resp);
    checks++;
    if (resp !== OKAY) fail("first write after reset");
    expect_read(DSA_REG_STREAM_ID, OKAY, 32'h33, "first write after reset landed");
    pulse_reset(1);
    report("reset_quiet", errors_at_start);
  endtask

  task automatic test_reset_values();
    int errors_at_start = errors;
    logic [11:0] unmapped[5] = '{12'h054, 12'h058, 12'h100, 12'h800, 12'hFFC};
    for (int index = 0; index < REGS; index++) begin
      expect_read(AW'(index * 4), OKAY, reset_value(index), $sformatf("reset value %02h", index * 4
                  ));
    end
    // byte offset bits are ignored
    expect_read(12'h001, OKAY, DSA_ID_VALUE, "ID at offset 1");
    expect_read(12'h053, OKAY, reset_value('h50 >> 2), "PARAMS at offset 3");
    // unmapped words
    foreach (unmapped[i]) expect_read(unmapped[i], SLVERR, '0, "unmapped read");
    // INIT_DONE mirrors the sequencer
    @(negedge clk);
    seq_init_done = 1'b1;
    expect_read(DSA_REG_STATUS, OKAY, status_word(0, 1, 0, 0, 0, 0), "INIT_DONE");
    report("reset_values", errors_at_start);
  endtask

  task automatic test_access();
    int errors_at_start = errors;
    logic [11:0] offset;
    logic [31:0] value;
    logic [31:0] previous;
    logic [1:0] resp;
    for (int index = 0; index < REGS; index++) begin
      offset = 12'(index * 4);
      value  = $urandom;
      if (offset == DSA_REG_LOOP_LIMIT) value = 32'(MIN_LOOP_LIMIT) + 7;
      read_value(offset, previous);
      if (is_read_only(offset)) begin
        expect_write(offset, value, SLVERR, "read-only register");
        expect_read(offset, OKAY, previous, "read-only register unchanged");
      end else if (is_job_register(offset) || offset == DSA_REG_IRQ_ENABLE) begin
        expect_write(offset, value, OKAY, "read-write register");
        expect_read(offset, OKAY, value & rw_mask(offset), "read-write register kept bits");
        // partial strobes are refused and change nothing
        for (int strobe = 0; strobe < 15; strobe++) begin
          axil_write(offset, ~value, 4'(strobe), resp);
          checks++;
          if (resp !== SLVERR) fail($sformatf("strobe %h at %03h not refused", strobe, offset));
        end
        expect_read(offset, OKAY, value & rw_mask(offset), "partial strobes changed nothing");
      end
    end
    // CTRL reads as zero, and a CTRL write of zero does nothing
    expect_write(DSA_REG_CTRL, 32'h0, OKAY, "CTRL zero");
    expect_read(DSA_REG_CTRL, OKAY, '0, "CTRL reads zero");
    // STATUS takes writes and keeps every bit but the W1C one
    expect_write(DSA_REG_STATUS, 32'hFFFF_FFFF, OKAY, "STATUS write");
    expect_read(DSA_REG_STATUS, OKAY, status_word(0, 1, 0, 0, 0, 0), "STATUS after write");
    // IRQ_STATUS W1C of a clear bit
    expect_write(DSA_REG_IRQ_STATUS, 32'hFFFF_FFFF, OKAY, "IRQ_STATUS write");
    expect_read(DSA_REG_IRQ_STATUS, OKAY, '0, "IRQ_STATUS stays clear");
    // unmapped writes
    expect_write(12'h054, 32'h1, SLVERR, "unmapped write");
    expect_write(12'hFFC, 32'h1, SLVERR, "unmapped write");
    // the remaining bits of a HI register
    expect_write(DSA_REG_SK_ADDR_HI, 32'hFFFF_FFA5, OKAY, "HI register");
    expect_read(DSA_REG_SK_ADDR_HI, OKAY, 32'hA5, "HI register keeps [7:0]");
    // writes at byte offsets reach the word
    expect_write(DSA_REG_STREAM_ID | 12'h3, 32'h7E, OKAY, "STREAM_ID at offset 3");
    expect_read(DSA_REG_STREAM_ID, OKAY, 32'h7E, "STREAM_ID at offset 3 landed");
    report("access", errors_at_start);
  endtask

  task automatic test_loop_limit();
    int errors_at_start = errors;
    int unsigned values[$];
    values = {
      0,
      1,
      MIN_LOOP_LIMIT - 1,
      MIN_LOOP_LIMIT,
      MIN_LOOP_LIMIT + 1,
      9361,
      9362,
      9363,
      32'h0001_0000 + MIN_LOOP_LIMIT,
      32'hFFFF_FFFF,
      32'h8000_0000 | 1000
    };
    expect_write(DSA_REG_LOOP_LIMIT, 1000, OKAY, "LOOP_LIMIT 1000");
    foreach (values[i]) begin
      logic [31:0] want;
      bit accepted = values[i] >= MIN_LOOP_LIMIT && values[i] <= 9362;
      read_value(DSA_REG_LOOP_LIMIT, want);
      expect_write(DSA_REG_LOOP_LIMIT, values[i], accepted ? OKAY : SLVERR, $sformatf(
                   "LOOP_LIMIT %0d", values[i]));
      if (accepted) want = values[i];
      expect_read(DSA_REG_LOOP_LIMIT, OKAY, want, $sformatf("LOOP_LIMIT after %0d", values[i]));
    end
    report("loop_limit", errors_at_start);
  endtask

  // run a job through to its done, checking the start, the outcome registers and CYCLES
  task automatic run_job(input setup_t s, input int length, input string what);
    dsa_status_e status;
    logic [3:0] detail;
    logic [15:0] iterations;
    program_job(s);
    start_job(what);
    check_job(s, what);
    expect_read(DSA_REG_STATUS, OKAY, status_word(1, 1, 0, 0, last_code, last_detail), what);
    status = dsa_status_e'($urandom_range(0, 5));
    detail = 4'($urandom);
    iterations = 16'($urandom);
    while (cycle < start_cycle + length) @(negedge clk);
    finish_job(status, detail, iterations);
    expect_read(DSA_REG_STATUS, OKAY, status_word(0, 1, 0, 1, status, detail), {what, " status"});
    expect_read(DSA_REG_ITERATIONS, OKAY, 32'(iterations), {what, " iterations"});
    // from the cycle the START write's address and data are both taken to the done pulse
    expect_read(DSA_REG_CYCLES, OKAY, 32'(done_cycle - start_write_cycle), {what, " cycles"});
    checks++;
    if (done_cycle - start_cycle < length) fail({what, ": done came early"});
    expect_read(DSA_REG_IRQ_STATUS, OKAY, 32'h1, {what, " irq status"});
    expect_write(DSA_REG_IRQ_STATUS, 32'h1, OKAY, "IRQ_STATUS clear");
    expect_read(DSA_REG_IRQ_STATUS, OKAY, 32'h0, {what, " irq status cleared"});
  endtask

  task automatic test_config();
    int errors_at_start = errors;
    longint unsigned lengths[5] = '{0, 1, 135, 4096, 64'hFFFF_FFFF};
    setup_t s;
    longint unsigned top_aligned;
    // every rule alone, at its boundary
    s = default_setup();
    run_job(s, 20, "valid job");
    for (int pset = 0; pset < 4; pset++) begin
      for (int mode = 0; mode < 4; mode++) begin
        s = default_setup();
        s.pset = pset;
        s.mode = mode;
        s.msg_addr = 64'h20_0000_0040;
        run_job(s, 3, $sformatf("pset %0d mode %0d", pset, mode));
      end
    end
    s = default_setup();
    s.ctx_len = 255;
    run_job(s, 3, "ctx 255");
    s.ctx_len = 256;
    run_job(s, 3, "ctx 256");
    s.ctx_len = 32'hFFFF_FFFF;
    run_job(s, 3, "ctx 2^32-1");
    s.mode = 1;
    run_job(s, 3, "ctx 2^32-1 in RAW");
    s.mode = 2;
    s.msg_addr = 64'h20_0000_0040;
    run_job(s, 3, "ctx 2^32-1 in MU");
    for (int offset = 1; offset < 16; offset += 7) begin
      s = default_setup();
      s.sk_addr += offset;
      run_job(s, 3, $sformatf("sk offset %0d", offset));
      s = default_setup();
      s.sig_addr += offset;
      run_job(s, 3, $sformatf("sig offset %0d", offset));
      for (int mode = 0; mode < 3; mode++) begin
        s = default_setup();
        s.mode = mode;
        s.msg_addr = 64'h20_0000_0040 + offset;
        run_job(s, 3, $sformatf("msg offset %0d mode %0d", offset, mode));
      end
    end
    // buffers ending exactly at 2^40, and past it
    for (int pset = 0; pset < 3; pset++) begin
      s = default_setup();
      s.pset = pset;
      s.sk_addr = TOP - sk_size(pset);
      run_job(s, 3, "sk ends at 2^40");
      s.sk_addr += 16;
      run_job(s, 3, "sk ends 16 past 2^40");
      s = default_setup();
      s.pset = pset;
      top_aligned = (TOP - sig_size(pset)) & ~64'hF;
      s.sig_addr = top_aligned;
      run_job(s, 3, "sig ends below 2^40");
      s.sig_addr = top_aligned + 16;
      run_job(s, 3, "sig ends past 2^40");
    end
    foreach (lengths[i]) begin
      longint unsigned len = lengths[i];
      for (int mode = 0; mode < 2; mode++) begin
        s = default_setup();
        s.mode = mode;
        s.msg_len = len;
        s.msg_addr = TOP - len;
        run_job(s, 3, $sformatf("msg of %0d ends at 2^40", len));
        s.msg_addr = TOP - len + 1;
        if (s.msg_addr < TOP) run_job(s, 3, $sformatf("msg of %0d ends 1 past 2^40", len));
      end
    end
    s = default_setup();
    s.msg_len = 0;
    s.msg_addr = TOP - 1;
    run_job(s, 3, "empty msg at the last byte");
    s = default_setup();
    s.mode = 2;
    s.msg_addr = TOP - 64;
    run_job(s, 3, "mu ends at 2^40");
    s.msg_addr = TOP - 48;
    run_job(s, 3, "mu ends past 2^40");
    s.msg_len  = 32'hFFFF_FFFF;
    s.msg_addr = TOP - 64;
    run_job(s, 3, "mu ignores MSG_LEN");
    for (int len = 0; len < 256; len += 85) begin
      s = default_setup();
      s.ctx_len = len;
      s.ctx_addr = TOP - len;
      run_job(s, 3, $sformatf("ctx of %0d ends at 2^40", len));
      s.ctx_addr = TOP - len + 1;
      if (s.ctx_addr < TOP) run_job(s, 3, $sformatf("ctx of %0d ends past 2^40", len));
      s.mode = 1;
      run_job(s, 3, "ctx past 2^40 in RAW");
    end
    report("config", errors_at_start);
  endtask

  // random configurations biased to the boundaries, against the rule order
  function automatic longint unsigned pick_addr(input longint unsigned len);
    case ($urandom_range(
        0, 5
    ))
      0: return TOP - len;
      1: return TOP - len + 1;
      2: return (TOP - len) & ~64'hF;
      3: return 64'($urandom) << 8;
      4: return {$urandom, $urandom} & (TOP - 1);
      default: return 64'($urandom_range(0, 64)) * 16;
    endcase
  endfunction

  task automatic test_config_random();
    int errors_at_start = errors;
    setup_t s;
    for (int trial = 0; trial < 150; trial++) begin
      s = default_setup();
      s.pset = ($urandom_range(0, 9) == 0) ? 3 : $urandom_range(0, 2);
      s.mode = ($urandom_range(0, 9) == 0) ? 3 : $urandom_range(0, 2);
      s.hedged = 1'($urandom);
      s.msg_len = ($urandom_range(0, 3) == 0) ? 64'($urandom) : 64'($urandom_range(0, 300));
      s.ctx_len = ($urandom_range(0, 3) == 0) ? 64'($urandom_range(250, 260)) :
          64'($urandom_range(0, 255));
      s.sk_addr = pick_addr(sk_size(s.pset)) & TOP - 1;
      s.sig_addr = pick_addr(sig_size(s.pset)) & TOP - 1;
      s.msg_addr = pick_addr(s.mode == 2 ? 64 : s.msg_len) & TOP - 1;
      s.ctx_addr = pick_addr(s.ctx_len) & TOP - 1;
      s.stream_id = $urandom_range(0, 255);
      s.loop_limit = $urandom_range(MIN_LOOP_LIMIT, 9362);
      run_job(s, 2, $sformatf("random configuration %0d", trial));
    end
    report("config_random", errors_at_start);
  endtask

  // job registers are refused while busy, START is ignored
  task automatic test_busy();
    int errors_at_start = errors;
    setup_t s;
    logic [31:0] previous;
    bit started_now;
    s = default_setup();
    program_job(s);
    start_job("busy job");
    for (int index = 'h0C >> 2; index <= 'h3C >> 2; index++) begin
      read_value(AW'(index * 4), previous);
      expect_write(AW'(index * 4), (index == ('h3C >> 2)) ? 1000 : $urandom, SLVERR,
                   "job register while busy");
      expect_read(AW'(index * 4), OKAY, previous, "job register unchanged while busy");
    end
    // the interrupt enable and status stay writable
    expect_write(DSA_REG_IRQ_ENABLE, 32'h1, OKAY, "IRQ_ENABLE while busy");
    expect_write(DSA_REG_IRQ_STATUS, 32'h1, OKAY, "IRQ_STATUS while busy");
    expect_write(DSA_REG_STATUS, 32'h4, OKAY, "STATUS while busy");
    // START while busy
    write_ctrl(32'h1, started_now);
    checks++;
    if (started_now) fail("START while busy gave a start pulse");
    expect_read(DSA_REG_STATUS, OKAY, status_word(1, 1, 1, 0, last_code, last_detail),
                "START_IGNORED after START while busy");
    // an unrefused write of the W1C bit clears it, other bits are kept
    expect_write(DSA_REG_STATUS, 32'hFFFF_FFFB, OKAY, "STATUS write without bit 2");
    expect_read(DSA_REG_STATUS, OKAY, status_word(1, 1, 1, 0, last_code, last_detail),
                "START_IGNORED kept");
    expect_write(DSA_REG_STATUS, 32'h4, OKAY, "START_IGNORED clear");
    expect_read(DSA_REG_STATUS, OKAY, status_word(1, 1, 0, 0, last_code, last_detail),
                "START_IGNORED cleared");
    checks++;
    if (started != job.job) fail("job changed while busy");
    finish_job(DSA_ST_OK, 0, 3);
    checks++;
    if (!irq) fail("irq low with DONE set and enabled");
    expect_write(DSA_REG_IRQ_ENABLE, 32'h0, OKAY, "IRQ_ENABLE off");
    checks++;
    if (irq) fail("irq high with DONE disabled");
    expect_write(DSA_REG_IRQ_STATUS, 32'h1, OKAY, "IRQ_STATUS clear");
    // writable again once idle
    expect_write(DSA_REG_MSG_LEN, 32'd77, OKAY, "job register after the job");
    report("busy", errors_at_start);
  endtask

  task automatic test_start_before_init();
    int errors_at_start = errors;
    bit started_now;
    @(negedge clk);
    seq_init_done = 1'b0;
    write_ctrl(32'h1, started_now);
    checks++;
    if (started_now) fail("START previous INIT_DONE gave a start pulse");
    expect_read(DSA_REG_STATUS, OKAY, status_word(0, 0, 1, 1, last_code, last_detail),
                "START previous INIT_DONE");
    expect_write(DSA_REG_STATUS, 32'h4, OKAY, "START_IGNORED clear");
    @(negedge clk);
    seq_init_done = 1'b1;
    report("start_before_init", errors_at_start);
  endtask

  task automatic test_start_abort();
    int errors_at_start = errors;
    int aborts_before;
    bit started_now;
    // idle: START and ABORT together start nothing and abort nothing
    aborts_before = aborts;
    write_ctrl(32'h3, started_now);
    checks++;
    if (started_now || aborts != aborts_before) fail("START+ABORT while idle");
    expect_read(DSA_REG_STATUS, OKAY, status_word(0, 1, 1, 1, last_code, last_detail),
                "START+ABORT while idle sets START_IGNORED");
    expect_write(DSA_REG_STATUS, 32'h4, OKAY, "START_IGNORED clear");
    // ABORT alone while idle
    write_ctrl(32'h2, started_now);
    checks++;
    if (started_now || aborts != aborts_before) fail("ABORT while idle");
    // busy: ABORT gives one pulse
    program_job(default_setup());
    start_job("abort job");
    write_ctrl(32'h2, started_now);
    checks++;
    if (started_now || aborts != aborts_before + 1) fail("ABORT while busy");
    // busy: START and ABORT together abort and set START_IGNORED
    write_ctrl(32'h3, started_now);
    checks++;
    if (started_now || aborts != aborts_before + 2) fail("START+ABORT while busy");
    expect_read(DSA_REG_STATUS, OKAY, status_word(1, 1, 1, 0, last_code, last_detail),
                "START+ABORT while busy");
    finish_job(DSA_ST_ABORTED, 0, 1);
    expect_read(DSA_REG_STATUS, OKAY, status_word(0, 1, 1, 1, DSA_ST_ABORTED, 0), "ABORTED status");
    expect_write(DSA_REG_STATUS, 32'h4, OKAY, "START_IGNORED clear");
    expect_write(DSA_REG_IRQ_STATUS, 32'h1, OKAY, "IRQ_STATUS clear");
    report("start_abort", errors_at_start);
  endtask

  // an ABORT reaches the sequencer in the cycle it is carried out, one cycle later in the cycle
  // of the start pulse, and not at all in the cycle of the done pulse
  task automatic test_abort_timing();
    int errors_at_start = errors;
    int previous;
    int write_cycle;
    logic [1:0] resp;
    program_job(default_setup());
    previous = aborts;
    @(negedge clk);
    awaddr  = DSA_REG_CTRL;
    wdata   = 32'h1;
    wstrb   = 4'hF;
    awvalid = 1'b1;
    wvalid  = 1'b1;
    @(posedge clk);
    @(negedge clk);
    wdata  = 32'h2;
    bready = 1'b1;
    @(posedge clk);
    checks++;
    if (!job.start || !awready || !wready) fail("ABORT not carried out in the start pulse's cycle");
    @(negedge clk);
    awvalid = 1'b0;
    wvalid  = 1'b0;
    @(posedge clk);
    @(negedge clk);
    bready = 1'b0;
    checks++;
    if (aborts != previous + 1 || abort_cycle != start_cycle + 1)
      fail($sformatf(
           "ABORT in the start pulse's cycle: %0d pulses, in cycle %0d of start %0d",
           aborts - previous,
           abort_cycle,
           start_cycle
           ));
    finish_job(DSA_ST_ABORTED, 0, 0);
    // one cycle before the done pulse
    start_job("abort before done");
    previous = aborts;
    @(negedge clk);
    awaddr  = DSA_REG_CTRL;
    wdata   = 32'h2;
    awvalid = 1'b1;
    wvalid  = 1'b1;
    @(posedge clk);
    write_cycle = cycle;
    @(negedge clk);
    awvalid = 1'b0;
    wvalid = 1'b0;
    seq_status = DSA_ST_ABORTED;
    seq_detail = 4'h0;
    seq_done = 1'b1;
    last_code = DSA_ST_ABORTED;
    last_detail = 4'h0;
    @(negedge clk);
    seq_done = 1'b0;
    take_b(0, resp);
    checks++;
    if (aborts != previous + 1 || abort_cycle != write_cycle)
      fail("ABORT one cycle before the done pulse did not reach the sequencer in its cycle");
    // in the cycle of the done pulse
    start_job("abort at done");
    previous = aborts;
    @(negedge clk);
    awaddr = DSA_REG_CTRL;
    wdata = 32'h2;
    awvalid = 1'b1;
    wvalid = 1'b1;
    seq_status = DSA_ST_OK;
    seq_detail = 4'h0;
    seq_done = 1'b1;
    last_code = DSA_ST_OK;
    last_detail = 4'h0;
    @(negedge clk);
    awvalid  = 1'b0;
    wvalid   = 1'b0;
    seq_done = 1'b0;
    take_b(0, resp);
    checks++;
    if (aborts != previous || resp !== OKAY) fail("ABORT in the done pulse's cycle was passed on");
    expect_read(DSA_REG_STATUS, OKAY, status_word(0, 1, 0, 1, DSA_ST_OK, 0), "status stands");
    expect_write(DSA_REG_IRQ_STATUS, 32'h1, OKAY, "IRQ_STATUS clear");
    report("abort_timing", errors_at_start);
  endtask

  // a W1C write of IRQ_STATUS taken in the cycle the done pulse sets it
  task automatic test_w1c_meets_set();
    int errors_at_start = errors;
    logic [1:0] resp;
    bit met = 0;
    program_job(default_setup());
    start_job("w1c job");
    @(negedge clk);
    awaddr = DSA_REG_IRQ_STATUS;
    awvalid = 1'b1;
    wdata = 32'h1;
    wstrb = 4'hF;
    wvalid = 1'b1;
    seq_status = DSA_ST_OK;
    seq_detail = 4'h0;
    seq_done = 1'b1;
    last_code = DSA_ST_OK;
    last_detail = 4'h0;
    @(posedge clk);
    met = awready && wready && dut.write_apply;
    @(negedge clk);
    awvalid  = 1'b0;
    wvalid   = 1'b0;
    seq_done = 1'b0;
    take_b(0, resp);
    checks++;
    if (!met || resp !== OKAY) fail("the W1C write did not meet the set");
    expect_read(DSA_REG_IRQ_STATUS, OKAY, 32'h1, "set wins over the W1C clear");
    expect_write(DSA_REG_IRQ_STATUS, 32'h1, OKAY, "IRQ_STATUS clear");
    expect_read(DSA_REG_IRQ_STATUS, OKAY, 32'h0, "IRQ_STATUS cleared afterwards");
    report("w1c_meets_set", errors_at_start);
  endtask

  // a read and a write of one register taken in the same cycle
  task automatic test_same_cycle();
    int errors_at_start = errors;
    logic [1:0] read_resp;
    logic [1:0] write_resp;
    logic [31:0] data;
    bit both;
    expect_write(DSA_REG_MSG_LEN, 32'h1111_1111, OKAY, "MSG_LEN first value");
    @(negedge clk);
    awaddr  = DSA_REG_MSG_LEN;
    awvalid = 1'b1;
    wdata   = 32'h2222_2222;
    wstrb   = 4'hF;
    wvalid  = 1'b1;
    araddr  = DSA_REG_MSG_LEN;
    arvalid = 1'b1;
    @(posedge clk);
    both = awready && wready && arready && dut.write_go && dut.read_go;
    @(negedge clk);
    awvalid = 1'b0;
    wvalid  = 1'b0;
    arvalid = 1'b0;
    fork
      take_b(0, write_resp);
      take_r(0, read_resp, data);
    join
    checks++;
    if (!both) fail("the read and the write were not performed in one cycle");
    checks++;
    if (write_resp !== OKAY || read_resp !== OKAY || data !== 32'h1111_1111)
      fail($sformatf("same-cycle read gave %08h, expected the old value", data));
    expect_read(DSA_REG_MSG_LEN, OKAY, 32'h2222_2222, "same-cycle write landed");
    report("same_cycle", errors_at_start);
  endtask

  // long job: CYCLES over thousands of cycles, ENDED cleared by the next START
  task automatic test_cycles();
    int errors_at_start = errors;
    setup_t s = default_setup();
    run_job(s, 5000, "long job");
    program_job(s);
    start_job("ENDED job");
    expect_read(DSA_REG_STATUS, OKAY, status_word(1, 1, 0, 0, last_code, last_detail),
                "ENDED cleared by START");
    finish_job(DSA_ST_LOOP_LIMIT, 0, 814);
    expect_write(DSA_REG_IRQ_STATUS, 32'h1, OKAY, "IRQ_STATUS clear");
    report("cycles", errors_at_start);
  endtask

  // random accesses with random handshake timing against a model of the registers
  task automatic test_random();
    int errors_at_start = errors;
    logic [31:0] model[REGS];
    logic [1:0] resp;
    logic [31:0] data;
    random_timing = 1;
    for (int index = 0; index < REGS; index++) begin
      if (is_job_register(12'(index * 4)) || index == ('h4C >> 2))
        read_value(AW'(index * 4), model[index]);
    end
    for (int step = 0; step < 1500; step++) begin
      int index = $urandom_range(0, REGS + 2);
      logic [11:0] offset = 12'(index * 4) | 12'($urandom_range(0, 3));
      logic [11:0] word = offset & 12'hFFC;
      logic [31:0] value = $urandom;
      if ($urandom_range(0, 1)) begin
        logic [3:0] strobe = ($urandom_range(0, 4) == 0) ? 4'($urandom) : 4'hF;
        bit ok;
        if (word == DSA_REG_LOOP_LIMIT && $urandom_range(0, 1)) value = $urandom_range(0, 9400);
        if (word == DSA_REG_CTRL) value &= 32'hFFFF_FFFC;
        axil_write(offset, value, strobe, resp);
        ok = strobe == 4'hF && index < REGS && !is_read_only(word);
        if (word == DSA_REG_LOOP_LIMIT && (value < MIN_LOOP_LIMIT || value > 9362)) ok = 0;
        checks++;
        if (resp !== (ok ? OKAY : SLVERR))
          fail($sformatf("random write %03h strobe %h gave %0d", offset, strobe, resp));
        if (ok && (is_job_register(word) || word == DSA_REG_IRQ_ENABLE))
          model[index] = value & rw_mask(word);
      end else begin
        axil_read(offset, resp, data);
        checks++;
        if (index >= REGS) begin
          if (resp !== SLVERR || data !== '0) fail("random unmapped read");
        end else if (is_job_register(word) || word == DSA_REG_IRQ_ENABLE) begin
          if (resp !== OKAY || data !== model[index])
            fail($sformatf("random read %03h gave %08h, model %08h", offset, data, model[index]));
        end else if (resp !== OKAY) begin
          fail("random read refused");
        end
      end
    end
    random_timing = 0;
    expect_write(DSA_REG_IRQ_ENABLE, 32'h0, OKAY, "IRQ_ENABLE off");
    report("random", errors_at_start);
  endtask

  // reset while transfers and a job are half done
  task automatic test_reset_mid_traffic();
    int errors_at_start = errors;
    logic [1:0] resp;
    int starts_before;
    setup_t s = default_setup();
    program_job(s);
    expect_write(DSA_REG_IRQ_ENABLE, 32'h1, OKAY, "IRQ_ENABLE");
    start_job("job cut by reset");
    // a write whose address is taken and whose data is not, and a read not yet answered
    @(negedge clk);
    awaddr  = DSA_REG_STREAM_ID;
    awvalid = 1'b1;
    @(negedge clk);
    awvalid = 1'b0;
    arvalid = 1'b1;
    araddr  = DSA_REG_ID;
    @(negedge clk);
    arvalid = 1'b0;
    rst_n = 1'b0;
    seq_init_done = 1'b0;
    last_code = DSA_ST_OK;
    last_detail = '0;
    @(posedge clk);
    checks++;
    if (awready || wready || arready || bvalid || rvalid || irq) fail("busy in reset");
    @(negedge clk);
    rst_n  = 1'b1;
    // the data beat alone must not complete a write
    wdata  = 32'h99;
    wstrb  = 4'hF;
    wvalid = 1'b1;
    @(posedge clk);
    checks++;
    if (!wready) fail("W not ready in the first cycle after reset");
    @(negedge clk);
    wvalid = 1'b0;
    repeat (5) begin
      @(negedge clk);
      checks++;
      if (bvalid || rvalid) fail("a response survived reset");
    end
    for (int index = 0; index < REGS; index++) begin
      expect_read(AW'(index * 4), OKAY, reset_value(index), "value after reset in a job");
    end
    // the buffered data beat pairs with the next address
    fork
      send_aw(DSA_REG_STREAM_ID, 0);
      take_b(0, resp);
    join
    checks++;
    if (resp !== OKAY) fail("write after reset");
    expect_read(DSA_REG_STREAM_ID, OKAY, 32'h99, "data beat kept");
    // START refused until INIT_DONE, then taken
    starts_before = starts;
    expect_write(DSA_REG_CTRL, 32'h1, OKAY, "START previous INIT_DONE after reset");
    repeat (2) @(negedge clk);
    checks++;
    if (starts != starts_before) fail("START taken previous INIT_DONE after reset");
    seq_init_done = 1'b1;
    start_job("job after reset");
    finish_job(DSA_ST_OK, 0, 1);
    report("reset_mid_traffic", errors_at_start);
  endtask

  initial begin
    idle_inputs();
    clear_seq_side();
    seq_init_done = 1'b0;
    repeat (3) @(negedge clk);
    test_reset_quiet();
    test_reset_values();
    test_access();
    test_loop_limit();
    test_config();
    test_config_random();
    test_busy();
    test_start_before_init();
    test_start_abort();
    test_abort_timing();
    test_w1c_meets_set();
    test_same_cycle();
    test_cycles();
    test_random();
    test_reset_mid_traffic();
    if (errors != 0) $fatal(1, "FAIL: %0d errors", errors);
    $display("PASS: %0d checks, %0d jobs started", checks, starts);
    $finish;
  end

endmodule
