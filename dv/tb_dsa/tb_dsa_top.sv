module tb_dsa_top
  import tb_pkg::*;
  import tb_dsa_pkg::*;
#(
    parameter int unsigned AXI_DATA_WIDTH = 128,
    parameter int unsigned MIN_LOOP_LIMIT = 814
);

  localparam int unsigned STRB_W = AXI_DATA_WIDTH / 8;
  localparam int unsigned RESET_CYCLES = 8;
  localparam longint unsigned WATCHDOG_CYCLES = 3_000_000;
  localparam int unsigned BUFFER_BYTES = 1 << 17;
  localparam int unsigned DRBG_WORDS = 1024;
  localparam int unsigned LITE_LEAD = 4;
  localparam int unsigned MAX_ERRORS = 50;

  // register offsets
  localparam logic [11:0] REG_ID = 12'h000;
  localparam logic [11:0] REG_CTRL = 12'h004;
  localparam logic [11:0] REG_STATUS = 12'h008;
  localparam logic [11:0] REG_ITERATIONS = 12'h040;
  localparam logic [11:0] REG_CYCLES = 12'h044;
  localparam logic [11:0] REG_IRQ_STATUS = 12'h048;
  localparam logic [31:0] ID_VALUE = 32'h4453_0100;
  localparam int unsigned CODE_ABORTED = 5;
  localparam int unsigned CODE_BUS_ERROR = 4;
  localparam int unsigned CODE_OK = 0;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic rst_n_next;
  int unsigned reset_count = 0;
  int unsigned reset_length = RESET_CYCLES;
  int unsigned reset_asks = 1;
  int unsigned reset_taken = 0;

  logic [11:0] s_axil_awaddr;
  logic [2:0] s_axil_awprot;
  logic s_axil_awvalid;
  logic s_axil_awready;
  logic [31:0] s_axil_wdata;
  logic [3:0] s_axil_wstrb;
  logic s_axil_wvalid;
  logic s_axil_wready;
  logic [1:0] s_axil_bresp;
  logic s_axil_bvalid;
  logic s_axil_bready;
  logic [11:0] s_axil_araddr;
  logic [2:0] s_axil_arprot;
  logic s_axil_arvalid;
  logic s_axil_arready;
  logic [31:0] s_axil_rdata;
  logic [1:0] s_axil_rresp;
  logic s_axil_rvalid;
  logic s_axil_rready;

  logic [3:0] m_axi_awid;
  logic [39:0] m_axi_awaddr;
  logic [7:0] m_axi_awlen;
  logic [2:0] m_axi_awsize;
  logic [1:0] m_axi_awburst;
  logic [3:0] m_axi_awcache;
  logic [2:0] m_axi_awprot;
  logic [7:0] m_axi_awuser;
  logic m_axi_awvalid;
  logic m_axi_awready;
  logic [AXI_DATA_WIDTH-1:0] m_axi_wdata;
  logic [STRB_W-1:0] m_axi_wstrb;
  logic m_axi_wlast;
  logic m_axi_wvalid;
  logic m_axi_wready;
  logic [3:0] m_axi_bid;
  logic [1:0] m_axi_bresp;
  logic m_axi_bvalid;
  logic m_axi_bready;
  logic [3:0] m_axi_arid;
  logic [39:0] m_axi_araddr;
  logic [7:0] m_axi_arlen;
  logic [2:0] m_axi_arsize;
  logic [1:0] m_axi_arburst;
  logic [3:0] m_axi_arcache;
  logic [2:0] m_axi_arprot;
  logic [7:0] m_axi_aruser;
  logic m_axi_arvalid;
  logic m_axi_arready;
  logic [3:0] m_axi_rid;
  logic [AXI_DATA_WIDTH-1:0] m_axi_rdata;
  logic [1:0] m_axi_rresp;
  logic m_axi_rlast;
  logic m_axi_rvalid;
  logic m_axi_rready;

  logic drbg_valid;
  logic [63:0] drbg_data;
  logic drbg_ready;
  logic irq;

  dpq_dsa_top #(
      .AXI_DATA_WIDTH(AXI_DATA_WIDTH),
      .MIN_LOOP_LIMIT(MIN_LOOP_LIMIT)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .s_axil_awaddr(s_axil_awaddr),
      .s_axil_awprot(s_axil_awprot),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_wdata(s_axil_wdata),
      .s_axil_wstrb(s_axil_wstrb),
      .s_axil_wvalid(s_axil_wvalid),
      .s_axil_wready(s_axil_wready),
      .s_axil_bresp(s_axil_bresp),
      .s_axil_bvalid(s_axil_bvalid),
      .s_axil_bready(s_axil_bready),
      .s_axil_araddr(s_axil_araddr),
      .s_axil_arprot(s_axil_arprot),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_rdata(s_axil_rdata),
      .s_axil_rresp(s_axil_rresp),
      .s_axil_rvalid(s_axil_rvalid),
      .s_axil_rready(s_axil_rready),
      .m_axi_awid(m_axi_awid),
      .m_axi_awaddr(m_axi_awaddr),
      .m_axi_awlen(m_axi_awlen),
      .m_axi_awsize(m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot(m_axi_awprot),
      .m_axi_awuser(m_axi_awuser),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata(m_axi_wdata),
      .m_axi_wstrb(m_axi_wstrb),
      .m_axi_wlast(m_axi_wlast),
      .m_axi_wvalid(m_axi_wvalid),
      .m_axi_wready(m_axi_wready),
      .m_axi_bid(m_axi_bid),
      .m_axi_bresp(m_axi_bresp),
      .m_axi_bvalid(m_axi_bvalid),
      .m_axi_bready(m_axi_bready),
      .m_axi_arid(m_axi_arid),
      .m_axi_araddr(m_axi_araddr),
      .m_axi_arlen(m_axi_arlen),
      .m_axi_arsize(m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot(m_axi_arprot),
      .m_axi_aruser(m_axi_aruser),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rid(m_axi_rid),
      .m_axi_rdata(m_axi_rdata),
      .m_axi_rresp(m_axi_rresp),
      .m_axi_rlast(m_axi_rlast),
      .m_axi_rvalid(m_axi_rvalid),
      .m_axi_rready(m_axi_rready),
      .drbg_valid(drbg_valid),
      .drbg_data(drbg_data),
      .drbg_ready(drbg_ready),
      .irq(irq)
  );

  tb_axi_mem #(
      .DATA_W(AXI_DATA_WIDTH),
      .USER_W(8)
  ) memory_model (
      .clk(clk),
      .rst_n(rst_n),
      .awid(m_axi_awid),
      .awaddr(m_axi_awaddr),
      .awlen(m_axi_awlen),
      .awuser(m_axi_awuser),
      .awvalid(m_axi_awvalid),
      .awready(m_axi_awready),
      .wdata(m_axi_wdata),
      .wlast(m_axi_wlast),
      .wvalid(m_axi_wvalid),
      .wready(m_axi_wready),
      .bid(m_axi_bid),
      .bresp(m_axi_bresp),
      .bvalid(m_axi_bvalid),
      .bready(m_axi_bready),
      .arid(m_axi_arid),
      .araddr(m_axi_araddr),
      .arlen(m_axi_arlen),
      .aruser(m_axi_aruser),
      .arvalid(m_axi_arvalid),
      .arready(m_axi_arready),
      .rid(m_axi_rid),
      .rdata(m_axi_rdata),
      .rresp(m_axi_rresp),
      .rlast(m_axi_rlast),
      .rvalid(m_axi_rvalid),
      .rready(m_axi_rready)
  );

  tb_dsa_axi_chk #(
      .DATA_W(AXI_DATA_WIDTH)
  ) protocol_checker (
      .clk(clk),
      .rst_n(rst_n),
      .awid(m_axi_awid),
      .awaddr(m_axi_awaddr),
      .awlen(m_axi_awlen),
      .awsize(m_axi_awsize),
      .awburst(m_axi_awburst),
      .awcache(m_axi_awcache),
      .awprot(m_axi_awprot),
      .awuser(m_axi_awuser),
      .awvalid(m_axi_awvalid),
      .awready(m_axi_awready),
      .wdata(m_axi_wdata),
      .wstrb(m_axi_wstrb),
      .wlast(m_axi_wlast),
      .wvalid(m_axi_wvalid),
      .wready(m_axi_wready),
      .bid(m_axi_bid),
      .bresp(m_axi_bresp),
      .bvalid(m_axi_bvalid),
      .bready(m_axi_bready),
      .arid(m_axi_arid),
      .araddr(m_axi_araddr),
      .arlen(m_axi_arlen),
      .arsize(m_axi_arsize),
      .arburst(m_axi_arburst),
      .arcache(m_axi_arcache),
      .arprot(m_axi_arprot),
      .aruser(m_axi_aruser),
      .arvalid(m_axi_arvalid),
      .arready(m_axi_arready),
      .rid(m_axi_rid),
      .rresp(m_axi_rresp),
      .rlast(m_axi_rlast),
      .rvalid(m_axi_rvalid),
      .rready(m_axi_rready)
  );

  tb_dsa_lite register_driver (
      .clk(clk),
      .rst_n(rst_n),
      .rst_n_next(rst_n_next),
      .awaddr(s_axil_awaddr),
      .awprot(s_axil_awprot),
      .awvalid(s_axil_awvalid),
      .awready(s_axil_awready),
      .wdata(s_axil_wdata),
      .wstrb(s_axil_wstrb),
      .wvalid(s_axil_wvalid),
      .wready(s_axil_wready),
      .bresp(s_axil_bresp),
      .bvalid(s_axil_bvalid),
      .bready(s_axil_bready),
      .araddr(s_axil_araddr),
      .arprot(s_axil_arprot),
      .arvalid(s_axil_arvalid),
      .arready(s_axil_arready),
      .rdata(s_axil_rdata),
      .rresp(s_axil_rresp),
      .rvalid(s_axil_rvalid),
      .rready(s_axil_rready)
  );

  tb_drbg drbg_model (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(drbg_valid),
      .data (drbg_data),
      .ready(drbg_ready)
  );

  // clock, reset and cycle count
  always #1 clk = ~clk;

  assign rst_n_next = reset_asks == reset_taken && reset_count == 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (reset_asks != reset_taken) begin
      reset_taken <= reset_asks;
      reset_count <= reset_length - 1;
      rst_n <= 1'b0;
    end else if (reset_count > 0) begin
      rst_n <= 1'b0;
      reset_count <= reset_count - 1;
    end else begin
      rst_n <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n && rst_n_next) release_cycle <= cycle + 1;
  end

  // ports in reset, once the reset has seen a clock edge
  logic reset_settled = 1'b0;
  always @(posedge clk) begin
    reset_settled <= !rst_n;
    if (!rst_n && reset_settled) begin
      if (s_axil_awready || s_axil_wready || s_axil_bvalid || s_axil_arready || s_axil_rvalid)
        fail("register port offers or accepts a transfer in reset");
      if (m_axi_awvalid || m_axi_wvalid || m_axi_arvalid || m_axi_rready || m_axi_bready)
        fail("memory port offers or accepts a transfer in reset");
      if (drbg_ready) fail("drbg_ready high in reset");
      if (irq) fail("irq high in reset");
    end
  end

  a_lite_b_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(
      s_axil_bresp
  ))
  else fail("register write response changed before bready");
  a_lite_r_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(
      {s_axil_rdata, s_axil_rresp}
  ))
  else fail("register read data changed before rready");
  a_outputs_known :
  assert property (@(posedge clk) disable iff (!rst_n) !reset_settled |-> !$isunknown(
      {s_axil_awready, s_axil_wready, s_axil_bvalid, s_axil_arready, s_axil_rvalid, irq, drbg_ready}
  ))
  else fail("register port handshake, irq or drbg_ready unknown outside reset");

  // job start and abort as register writes are carried out
  bit start_expected;
  bit start_hedged;
  bit lite_aw_taken;
  bit lite_w_taken;
  logic [11:0] lite_write_addr;
  logic [31:0] lite_write_data;
  longint unsigned start_landed;

  always @(posedge clk) begin
    if (!rst_n) begin
      lite_aw_taken = 1'b0;
      lite_w_taken  = 1'b0;
      job.active    = 1'b0;
    end else begin
      if (s_axil_awvalid && s_axil_awready) begin
        lite_aw_taken   = 1'b1;
        lite_write_addr = s_axil_awaddr;
      end
      if (s_axil_wvalid && s_axil_wready) begin
        lite_w_taken = 1'b1;
        lite_write_data = s_axil_wdata;
      end
      if (lite_aw_taken && lite_w_taken) begin
        lite_aw_taken = 1'b0;
        lite_w_taken  = 1'b0;
        if (lite_write_addr[11:2] == REG_CTRL[11:2]) begin
          if (lite_write_data[1:0] == 2'b01 && start_expected) begin
            start_expected = 1'b0;
            start_landed   = cycle;
            clear_job(start_hedged);
          end else if (lite_write_data[1] && job.active && job.abort_cycle == 0) begin
            job.abort_cycle = cycle;
          end
        end
      end
    end
  end

  // a status is posted in the cycle before irq rises
  logic irq_seen;
  job_t last_job;
  int unsigned outstanding_at_done;

  always @(posedge clk) begin
    if (!rst_n) begin
      irq_seen = 1'b0;
    end else begin
      if (irq && !irq_seen) begin
        // irq may also rise on an IRQ_ENABLE write with DONE set
        if (job.active) begin
          job.done_cycle = cycle - 1;
          job.active = 1'b0;
          outstanding_at_done = reads_outstanding + writes_outstanding;
          if (outstanding_at_done != 0 || w_beats_owed != 0)
            fail($sformatf(
                 "status posted with %0d AXI transactions outstanding and %0d write beats owed",
                 outstanding_at_done,
                 w_beats_owed
                 ));
          last_job = job;
        end
      end
      irq_seen = irq;
    end
  end

  // drbg_ready only while a hedged job still needs words
  always @(posedge clk) begin
    if (rst_n && !reset_settled) begin
      if (drbg_ready) begin
        if (!job.active || !job.hedged) fail("drbg_ready high outside a hedged job");
        else if (job.drbg_words >= HEDGED_WORDS)
          fail($sformatf("drbg_ready high after the job took %0d words", job.drbg_words));
        else if (job.abort_cycle != 0 && cycle > job.abort_cycle + ABORT_ISSUE_CYCLES)
          fail($sformatf("drbg_ready high %0d cycles after the abort", cycle - job.abort_cycle));
      end
      if (drbg_valid && drbg_ready) job.drbg_words++;
    end
  end

  // watchdog
  longint unsigned watchdog_limit = WATCHDOG_CYCLES;
  always @(posedge clk) begin
    if (cycle > watchdog_limit) begin
      fail($sformatf("watchdog: the test ran past cycle %0d", watchdog_limit));
      $fatal(1, "watchdog");
    end
    if (errors >= MAX_ERRORS) $fatal(1, "stopped after %0d errors", errors);
  end

  // script interpreter

  string test_name;
  string case_dir;
  int script;
  int line_number;
  bit finished;
  logic [7:0] buffer[BUFFER_BYTES];
  logic [63:0] word_buffer[DRBG_WORDS];

  // measurements of finished jobs: iterations, CYCLES, and the port cycles of start, first
  // sigma write address and status
  typedef struct {
    int unsigned     code;
    longint unsigned iterations;
    longint unsigned cycles;
    longint unsigned start;
    longint unsigned first_aw;
    longint unsigned done;
  } kept_t;

  typedef struct {
    longint unsigned fixed;
    longint unsigned step;
  } line_t;

  kept_t kept[string];
  line_t lines[string];
  kept_t current;
  bit cycles_offset_known;
  longint unsigned cycles_offset;

  task automatic wait_cycles(longint unsigned count);
    repeat (count) @(posedge clk);
  endtask

  task automatic reg_access(bit write, logic [11:0] addr, logic [31:0] data, logic [3:0] strb,
                            longint unsigned due, output reg_result_t result);
    reg_req_t req;
    req.id = reg_next_id++;
    req.write = write;
    req.addr = addr;
    req.data = data;
    req.strb = strb;
    req.due = due;
    if (write) reg_writes.push_back(req);
    else reg_reads.push_back(req);
    while (!reg_results.exists(req.id)) @(posedge clk);
    result = reg_results[req.id];
    reg_results.delete(req.id);
    if (result.lost)
      fail($sformatf("line %0d: register access to %03h lost in a reset", line_number, addr));
  endtask

  task automatic reg_write(logic [11:0] addr, logic [31:0] data, int unsigned resp);
    reg_result_t result;
    reg_access(1'b1, addr, data, 4'hF, 0, result);
    checks++;
    if (!result.lost && result.resp != resp)
      fail($sformatf(
           "line %0d: write %03h = %08h: response %0d, expected %0d",
           line_number,
           addr,
           data,
           result.resp,
           resp
           ));
  endtask

  task automatic reg_read(logic [11:0] addr, output logic [31:0] data);
    reg_result_t result;
    reg_access(1'b0, addr, '0, '0, 0, result);
    checks++;
    if (!result.lost && result.resp != 0)
      fail($sformatf("line %0d: read %03h: response %0d", line_number, addr, result.resp));
    data = result.data;
  endtask

  function automatic string case_file(string name);
    return {case_dir, "/", name};
  endfunction

  function automatic bit load_buffer(string name, int unsigned length);
    int fd;
    if (length > BUFFER_BYTES) begin
      fail($sformatf("%s: %0d bytes exceed the testbench buffer", name, length));
      return 1'b0;
    end
    fd = $fopen(case_file(name), "r");
    if (fd == 0) begin
      fail({"cannot open case file ", case_file(name)});
      return 1'b0;
    end
    $fclose(fd);
    for (int i = 0; i < length; i++) buffer[i] = 'x;
    if (length > 0) $readmemh(case_file(name), buffer, 0, length - 1);
    for (int i = 0; i < length; i++) begin
      if ($isunknown(buffer[i])) begin
        fail($sformatf("case file %s has fewer than %0d bytes", name, length));
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function automatic void compare_buffer(longint unsigned addr, int unsigned length, string label);
    int unsigned differ = 0;
    checks++;
    for (int i = 0; i < length; i++) begin
      logic [7:0] seen = mem_read(addr + i);
      if (seen !== buffer[i]) begin
        if (differ == 0)
          fail($sformatf(
               "%s at %010h: byte %0d is %02h, expected %02h", label, addr, i, seen, buffer[i]));
        differ++;
      end
    end
    if (differ != 0) note($sformatf("%s: %0d of %0d bytes differ", label, differ, length));
  endfunction

  function automatic longint unsigned hex(string word);
    longint unsigned value;
    if ($sscanf(word, "%h", value) != 1) fail({"script: bad hex number ", word});
    return value;
  endfunction

  function automatic longint unsigned dec(string word);
    longint unsigned value;
    if ($sscanf(word, "%d", value) != 1) fail({"script: bad number ", word});
    return value;
  endfunction

  function automatic longint signed signed_dec(string word);
    longint signed value;
    if ($sscanf(word, "%d", value) != 1) fail({"script: bad number ", word});
    return value;
  endfunction

  function automatic void expect_words(const ref string words[$], input int unsigned count);
    if (words.size() != count)
      fail($sformatf(
           "script line %0d: %s takes %0d words, got %0d",
           line_number,
           words[0],
           count - 1,
           words.size() - 1
           ));
  endfunction

  task automatic finish_test();
    finished = 1'b1;
    if (errors == 0 && checks > 0) begin
      $display("PASS %s (%0d checks, %0d cycles)", test_name, checks, cycle);
      $finish;
      return;
    end
    $display("FAIL %s: %0d errors, %0d checks", test_name, errors, checks);
    $fatal(1, "test failed");
  endtask

  // every bus word of every input read exactly once, or at most once
  function automatic void check_reads(string rule);
    int unsigned words_read = 0;
    checks++;
    if (rule == "none") begin
      if (last_job.ars != 0) fail($sformatf("%0d read bursts issued, expected none", last_job.ars));
      return;
    end
    foreach (buffers[i]) begin
      longint unsigned lo;
      longint unsigned hi;
      string name = buffers[i].name;
      if (buffers[i].write || buffers[i].len == 0) continue;
      lo = round_down(buffers[i].lo, STRB_W) / STRB_W;
      hi = round_up(buffers[i].lo + buffers[i].len, STRB_W) / STRB_W;
      for (longint unsigned w = lo; w < hi; w++) begin
        int unsigned count = 0;
        if (word_reads.exists(name) && word_reads[name].exists(w)) count = word_reads[name][w];
        if (count > 1 || (rule == "exact" && buffers[i].required && count == 0)) begin
          fail($sformatf(
               "%s: bus word at %010h read %0d times, expected %s",
               name,
               w * STRB_W,
               count,
               rule == "exact" && buffers[i].required ? "once" : "at most once"
               ));
          return;
        end
        words_read += count;
      end
    end
    note($sformatf("%0d bus words read in %0d bursts", words_read, last_job.ars));
  endfunction

  function automatic void check_writes(string rule);
    checks++;
    if (rule == "none") begin
      if (last_job.aws != 0)
        fail($sformatf("%0d write bursts issued, expected none", last_job.aws));
      return;
    end
    foreach (buffers[i]) begin
      if (!buffers[i].write) continue;
      for (longint unsigned b = 0; b < buffers[i].len; b++) begin
        int unsigned count = byte_writes.exists(b) ? byte_writes[b] : 0;
        if (count > 1 || (rule == "exact" && count == 0)) begin
          fail($sformatf(
               "sigma byte %0d written %0d times, expected %s",
               b,
               count,
               rule == "exact" ? "once" : "at most once"
               ));
          return;
        end
      end
    end
  endfunction

  // check_job CODE DETAIL ITER_MIN ITER_MAX READS WRITES DRBG_MIN DRBG_MAX
  task automatic check_job(const ref string words[$]);
    logic [31:0] status;
    logic [31:0] iterations;
    logic [31:0] cycles;
    longint unsigned span;
    int unsigned code = dec(words[1]);
    expect_words(words, 9);
    reg_read(REG_STATUS, status);
    reg_read(REG_ITERATIONS, iterations);
    reg_read(REG_CYCLES, cycles);
    checks++;
    if (status[0] || !status[1] || !status[3] || status[15:8] != code || status[19:16] != dec(
            words[2]
        ))
      fail($sformatf(
           "line %0d: STATUS %08h, expected BUSY 0, INIT_DONE 1, ENDED 1, CODE %0d, DETAIL %0d",
           line_number,
           status,
           code,
           dec(
               words[2]
           )
           ));
    if (iterations < dec(words[3]) || iterations > dec(words[4]))
      fail($sformatf(
           "line %0d: ITERATIONS %0d, expected %0d to %0d",
           line_number,
           iterations,
           dec(
               words[3]
           ),
           dec(
               words[4]
           )
           ));

    // CYCLES against the port cycles of the START write and of the status
    span = last_job.done_cycle - last_job.start_cycle;
    if (!cycles_offset_known && (cycles == span || cycles == span + 1)) begin
      cycles_offset_known = 1'b1;
      cycles_offset = cycles - span;
      note($sformatf("CYCLES is the span from the START write to the status plus %0d", cycles_offset
           ));
    end
    if (!cycles_offset_known || cycles != span + cycles_offset)
      fail($sformatf(
           "line %0d: CYCLES %0d, but the status came %0d cycles after the START write",
           line_number,
           cycles,
           span
           ));

    check_reads(words[5]);
    check_writes(words[6]);
    if (last_job.drbg_words < dec(words[7]) || last_job.drbg_words > dec(words[8]))
      fail($sformatf(
           "line %0d: %0d DRBG words taken, expected %0d to %0d",
           line_number,
           last_job.drbg_words,
           dec(
               words[7]
           ),
           dec(
               words[8]
           )
           ));
    if (code == CODE_OK && last_job.last_response_cycle > last_job.done_cycle)
      fail("status posted before the last write response");
    if (code == CODE_BUS_ERROR && last_job.error_cycle == 0)
      fail("BUS_ERROR with no error response seen");
    if (code != CODE_BUS_ERROR && last_job.error_cycle != 0)
      fail($sformatf(
           "an error response at cycle %0d, but the outcome is %0d", last_job.error_cycle, code));
    if (code == CODE_ABORTED) begin
      longint unsigned quiet = last_job.abort_cycle;
      if (last_job.last_response_cycle > quiet) quiet = last_job.last_response_cycle;
      if (last_job.abort_cycle == 0) fail("ABORTED with no ABORT write during the job");
      else if (last_job.done_cycle > quiet + ABORT_STATUS_CYCLES)
        fail($sformatf(
             "status posted %0d cycles after the abort and the last response",
             last_job.done_cycle - quiet
             ));
      else
        note($sformatf(
             "status %0d cycles after the abort", last_job.done_cycle - last_job.abort_cycle));
    end
    current.code = code;
    current.iterations = iterations;
    current.cycles = cycles;
    current.start = last_job.start_cycle;
    current.first_aw = last_job.first_aw_cycle;
    current.done = last_job.done_cycle;
    note($sformatf(
         "job: STATUS %08h, ITERATIONS %0d, CYCLES %0d, first sigma write %0d cycles after START",
         status,
         iterations,
         cycles,
         last_job.aws == 0 ? 0 : last_job.first_aw_cycle - last_job.start_cycle
         ));
  endtask

  // ct_line NAME LABEL...: the jobs' CYCLES lie on fixed + ITERATIONS x step
  task automatic ct_line(const ref string words[$]);
    kept_t first;
    kept_t other;
    bit have_other = 1'b0;
    line_t fit;
    checks++;
    if (words.size() < 4) begin
      fail($sformatf("script line %0d: ct_line needs a name and two jobs", line_number));
      return;
    end
    for (int i = 2; i < words.size(); i++)
      if (!kept.exists(words[i])) begin
        fail({"ct_line: no job kept as ", words[i]});
        return;
      end
    first = kept[words[2]];
    for (int i = 3; i < words.size(); i++)
      if (kept[words[i]].iterations != first.iterations && !have_other) begin
        other = kept[words[i]];
        have_other = 1'b1;
      end
    if (!have_other) begin
      fail("ct_line: every job has the same iteration count, so no step can be measured");
      return;
    end
    if (other.iterations < first.iterations) begin
      kept_t swap = first;
      first = other;
      other = swap;
    end
    if ((other.cycles - first.cycles) % (other.iterations - first.iterations) != 0) begin
      fail($sformatf(
           "ct_line %s: CYCLES %0d at %0d iterations and %0d at %0d give no whole step",
           words[1],
           first.cycles,
           first.iterations,
           other.cycles,
           other.iterations
           ));
      return;
    end
    fit.step  = (other.cycles - first.cycles) / (other.iterations - first.iterations);
    fit.fixed = first.cycles - first.iterations * fit.step;
    for (int i = 2; i < words.size(); i++) begin
      kept_t entry = kept[words[i]];
      checks++;
      if (entry.cycles != fit.fixed + entry.iterations * fit.step)
        fail($sformatf(
             "ct_line %s: job %s took %0d cycles in %0d iterations, expected %0d + %0d x %0d",
             words[1],
             words[i],
             entry.cycles,
             entry.iterations,
             fit.fixed,
             entry.iterations,
             fit.step
             ));
    end
    lines[words[1]] = fit;
    note($sformatf(
         "ct_line %s: CYCLES = %0d + ITERATIONS x %0d over %0d jobs",
         words[1],
         fit.fixed,
         fit.step,
         words.size() - 2
         ));
  endtask

  // budget ITERATION_LIMIT SETUP_LIMIT LINE LABEL: the step of the line, and the setup of the
  // job LABEL as its first sigma write less its iterations
  task automatic budget(const ref string words[$]);
    line_t fit;
    kept_t entry;
    longint unsigned setup;
    expect_words(words, 5);
    checks++;
    if (!lines.exists(words[3]) || !kept.exists(words[4])) begin
      fail("budget: unknown line or job");
      return;
    end
    fit   = lines[words[3]];
    entry = kept[words[4]];
    if (entry.first_aw == 0 || entry.first_aw - entry.start < entry.iterations * fit.step) begin
      fail("budget: the job wrote no sigma, or wrote it before its iterations could end");
      return;
    end
    setup = entry.first_aw - entry.start - entry.iterations * fit.step;
    $display("budget: iteration %0d cycles (budget %0d), setup %0d cycles (budget %0d)", fit.step,
             dec(words[1]), setup, dec(words[2]));
    if (fit.step > dec(words[1]))
      fail($sformatf("iteration takes %0d cycles, over the budget of %0d", fit.step, dec(words[1])
           ));
    if (setup > dec(words[2]))
      fail($sformatf("setup takes %0d cycles, over the budget of %0d", setup, dec(words[2])));
  endtask

  // one once every byte of sigma has been written and every write response has returned
  function automatic int unsigned sigma_written();
    foreach (buffers[i])
    if (buffers[i].write && byte_writes.size() == buffers[i].len && job.aws > 0 && job.bs == job.aws)
      return 1;
    return 0;
  endfunction

  // wait_event EVENT COUNT TIMEOUT: until the running job has made COUNT read or write addresses,
  // responses or DRBG words, or COUNT cycles have passed since its START
  task automatic wait_event(const ref string words[$]);
    longint unsigned start = cycle;
    longint unsigned count;
    expect_words(words, 4);
    count = dec(words[2]);
    forever begin
      longint unsigned seen;
      case (words[1])
        "ar": seen = job.ars;
        "aw": seen = job.aws;
        "b": seen = job.bs;
        "r": seen = job.r_beats;
        "drbg": seen = job.drbg_words;
        "cycle": seen = cycle - job.start_cycle;
        "sigma": seen = sigma_written();
        default: begin
          fail({"wait_event: unknown event ", words[1]});
          return;
        end
      endcase
      if (seen >= count) return;
      if (!job.active) begin
        fail($sformatf("line %0d: the job ended before %0d %s events", line_number, count, words[1]
             ));
        return;
      end
      if (cycle - start > dec(words[3])) begin
        fail($sformatf(
             "line %0d: no %0d %s events within %0d cycles",
             line_number,
             count,
             words[1],
             dec(
                 words[3]
             )
             ));
        return;
      end
      @(posedge clk);
    end
  endtask

  // same_cycle WOFF WVALUE WRESP ROFF RVALUE RMASK RRESP: a write and a read completing in one
  // cycle
  task automatic same_cycle(const ref string words[$]);
    reg_req_t write_req;
    reg_req_t read_req;
    reg_result_t write_result;
    reg_result_t read_result;
    longint unsigned due = cycle + LITE_LEAD;
    expect_words(words, 8);
    write_req = '{reg_next_id++, 1'b1, 12'(hex(words[1])), 32'(hex(words[2])), 4'hF, due};
    read_req  = '{reg_next_id++, 1'b0, 12'(hex(words[4])), '0, '0, due};
    reg_writes.push_back(write_req);
    reg_reads.push_back(read_req);
    while (!reg_results.exists(write_req.id) || !reg_results.exists(read_req.id)) @(posedge clk);
    write_result = reg_results[write_req.id];
    read_result  = reg_results[read_req.id];
    checks++;
    if (write_result.landed != due || read_result.landed != due)
      fail($sformatf(
           "line %0d: write landed in cycle %0d and read in %0d, both offered for %0d",
           line_number,
           write_result.landed,
           read_result.landed,
           due
           ));
    if (write_result.resp != dec(words[3]))
      fail($sformatf(
           "line %0d: write response %0d, expected %0d",
           line_number,
           write_result.resp,
           dec(
               words[3]
           )
           ));
    if (read_result.resp != dec(
            words[7]
        ) || ((read_result.data ^ hex(
            words[5]
        )) & hex(
            words[6]
        )) != 0)
      fail($sformatf(
           "line %0d: read %03h gave %08h response %0d, expected %08h under %08h response %0d",
           line_number,
           hex(
               words[4]
           ),
           read_result.data,
           read_result.resp,
           hex(
               words[5]
           ),
           hex(
               words[6]
           ),
           dec(
               words[7]
           )
           ));
  endtask

  // w1c_meet LABEL OFFSET: start the kept job again and clear IRQ_STATUS.DONE OFFSET cycles from
  // its status; the bit must end set unless the clear came after the status
  task automatic w1c_meet(const ref string words[$]);
    reg_req_t start_req;
    reg_req_t clear_req;
    reg_result_t clear_result;
    logic [31:0] value;
    longint unsigned predicted;
    longint signed offset;
    longint unsigned due;
    expect_words(words, 3);
    if (!kept.exists(words[1])) begin
      fail({"w1c_meet: no job kept as ", words[1]});
      return;
    end
    reg_write(REG_IRQ_STATUS, 32'h1, 0);
    due = cycle + LITE_LEAD;
    offset = signed_dec(words[2]);
    predicted = due + kept[words[1]].done - kept[words[1]].start;
    start_expected = 1'b1;
    start_hedged = 1'b0;
    start_req = '{reg_next_id++, 1'b1, REG_CTRL, 32'h1, 4'hF, due};
    clear_req = '{reg_next_id++, 1'b1, REG_IRQ_STATUS, 32'h1, 4'hF, longint'(predicted) + offset};
    reg_writes.push_back(start_req);
    reg_writes.push_back(clear_req);
    while (!reg_results.exists(clear_req.id)) @(posedge clk);
    clear_result = reg_results[clear_req.id];
    wait_cycles(8);
    checks++;
    if (start_landed != due)
      fail($sformatf("START landed in cycle %0d, offered for %0d", start_landed, due));
    if (clear_result.landed != clear_req.due)
      fail($sformatf(
           "IRQ_STATUS write landed in cycle %0d, offered for %0d",
           clear_result.landed,
           clear_req.due
           ));
    if (job.active) begin
      job.active = 1'b0;
      fail($sformatf(
           "irq never rose for a status due in cycle %0d, with IRQ_STATUS cleared in cycle %0d",
           predicted,
           clear_result.landed
           ));
      return;
    end
    if (last_job.done_cycle != predicted)
      fail($sformatf(
           "status posted in cycle %0d, %0d cycles off the kept job",
           last_job.done_cycle,
           longint'(last_job.done_cycle) - longint'(predicted)
           ));
    reg_read(REG_IRQ_STATUS, value);
    if (value[0] != (clear_result.landed <= last_job.done_cycle))
      fail($sformatf(
           "IRQ_STATUS.DONE is %0d with the status in cycle %0d and its clear in cycle %0d",
           value[0],
           last_job.done_cycle,
           clear_result.landed
           ));
    else
      note($sformatf(
           "IRQ_STATUS.DONE %0d with its clear %0d cycles from the status",
           value[0],
           longint'(clear_result.landed) - longint'(last_job.done_cycle)
           ));
  endtask

  // abort_meet LABEL OFFSET: start the kept job again and abort it OFFSET cycles from its status;
  // an abort before the status ends the job with ABORTED, one in the status cycle or later does
  // nothing
  task automatic abort_meet(const ref string words[$]);
    reg_req_t start_req;
    reg_req_t abort_req;
    reg_result_t abort_result;
    logic [31:0] status;
    longint unsigned predicted;
    longint unsigned due;
    int unsigned code;
    expect_words(words, 3);
    if (!kept.exists(words[1])) begin
      fail({"abort_meet: no job kept as ", words[1]});
      return;
    end
    reg_write(REG_IRQ_STATUS, 32'h1, 0);
    due = cycle + LITE_LEAD;
    predicted = due + kept[words[1]].done - kept[words[1]].start;
    start_expected = 1'b1;
    start_hedged = 1'b0;
    start_req = '{reg_next_id++, 1'b1, REG_CTRL, 32'h1, 4'hF, due};
    abort_req = '{
        reg_next_id++,
        1'b1,
        REG_CTRL,
        32'h2,
        4'hF,
        longint'(predicted) + signed_dec(words[2])
    };
    reg_writes.push_back(start_req);
    reg_writes.push_back(abort_req);
    while (!reg_results.exists(abort_req.id)) @(posedge clk);
    abort_result = reg_results[abort_req.id];
    while (job.active && cycle < predicted + 2 * ABORT_STATUS_CYCLES) @(posedge clk);
    checks++;
    if (start_landed != due || abort_result.landed != abort_req.due)
      fail($sformatf(
           "START landed in cycle %0d and ABORT in %0d, offered for %0d and %0d",
           start_landed,
           abort_result.landed,
           due,
           abort_req.due
           ));
    if (job.active) begin
      job.active = 1'b0;
      fail("no status after the abort");
      return;
    end
    reg_read(REG_STATUS, status);
    code = abort_result.landed < predicted ? CODE_ABORTED : kept[words[1]].code;
    if (status[15:8] != code)
      fail($sformatf(
           "status code %0d with the abort %0d cycles from the status due in cycle %0d, expected %0d",
           status[15:8],
           longint'(abort_result.landed) - longint'(predicted),
           predicted,
           code
           ));
    else
      note($sformatf(
           "status code %0d with the abort %0d cycles from the status",
           code,
           longint'(abort_result.landed) - longint'(predicted)
           ));
    if (code != CODE_ABORTED && last_job.done_cycle != predicted)
      fail($sformatf("status posted in cycle %0d, expected %0d", last_job.done_cycle, predicted));
  endtask

  // start_meet LABEL OFFSET: start the kept job again and write START once more OFFSET cycles
  // from its status; a START up to the status cycle is ignored, a later one starts a job
  task automatic start_meet(const ref string words[$]);
    reg_req_t first_req;
    reg_req_t second_req;
    reg_result_t second_result;
    logic [31:0] status;
    longint unsigned predicted;
    longint unsigned due;
    bit accepted;
    expect_words(words, 3);
    if (!kept.exists(words[1])) begin
      fail({"start_meet: no job kept as ", words[1]});
      return;
    end
    reg_write(REG_IRQ_STATUS, 32'h1, 0);
    reg_write(REG_STATUS, 32'h4, 0);
    due = cycle + LITE_LEAD;
    predicted = due + kept[words[1]].done - kept[words[1]].start;
    start_expected = 1'b1;
    start_hedged = 1'b0;
    first_req = '{reg_next_id++, 1'b1, REG_CTRL, 32'h1, 4'hF, due};
    second_req = '{
        reg_next_id++,
        1'b1,
        REG_CTRL,
        32'h1,
        4'hF,
        longint'(predicted) + signed_dec(words[2])
    };
    reg_writes.push_back(first_req);
    reg_writes.push_back(second_req);
    while (!reg_results.exists(second_req.id)) @(posedge clk);
    second_result = reg_results[second_req.id];
    while (cycle < predicted + 10) @(posedge clk);
    checks++;
    if (start_landed != due || second_result.landed != second_req.due)
      fail($sformatf(
           "START writes landed in cycles %0d and %0d, offered for %0d and %0d",
           start_landed,
           second_result.landed,
           due,
           second_req.due
           ));
    if (job.active) begin
      job.active = 1'b0;
      fail("no status for the first job");
      return;
    end
    if (last_job.done_cycle != predicted)
      fail($sformatf("status posted in cycle %0d, expected %0d", last_job.done_cycle, predicted));
    accepted = second_result.landed > last_job.done_cycle;
    reg_read(REG_STATUS, status);
    if (status[0] != accepted || status[2] == accepted || status[3] == accepted)
      fail($sformatf(
           "STATUS %08h with a START %0d cycles from the status, expected %s",
           status,
           longint'(second_result.landed) - longint'(last_job.done_cycle),
           accepted ? "BUSY, not ENDED, no START_IGNORED" : "ENDED and START_IGNORED, not BUSY"
           ));
    else
      note($sformatf(
           "START %0d cycles from the status %s",
           longint'(second_result.landed) - longint'(last_job.done_cycle),
           accepted ? "started a job" : "was ignored"
           ));
    // let a job that the second START began run out
    while (status[0] && cycle < predicted + 3 * ABORT_STATUS_CYCLES) reg_read(REG_STATUS, status);
    if (status[0]) fail("the second job did not end");
    reg_write(REG_STATUS, 32'h4, 0);
  endtask

  task automatic execute(const ref string words[$]);
    string op = words[0];
    logic [31:0] value;
    reg_result_t result;
    case (op)
      "seed": begin
        expect_words(words, 2);
        seed = dec(words[1]);
      end
      "watchdog": begin
        expect_words(words, 2);
        watchdog_limit = cycle + dec(words[1]);
      end
      "timing": begin
        expect_words(words, 10);
        rd_latency_min = dec(words[1]);
        rd_latency_max = dec(words[2]);
        wr_latency_min = dec(words[3]);
        wr_latency_max = dec(words[4]);
        for (int i = 0; i < 5; i++) ready_percent[i] = dec(words[5+i]);
      end
      "lite_ready": begin
        expect_words(words, 2);
        reg_ready_percent = dec(words[1]);
      end
      "fault": begin
        // fault LO HI RESP RW COUNT: RW 1 reads, 2 writes; COUNT bursts, 0 for ever
        fault_t entry;
        expect_words(words, 6);
        entry.lo = hex(words[1]);
        entry.hi = hex(words[2]);
        entry.resp = dec(words[3]);
        entry.rw = dec(words[4]);
        entry.remaining = dec(words[5]);
        faults.push_back(entry);
      end
      "fault_clear": begin
        faults.delete();
      end
      "reset": begin
        expect_words(words, 2);
        reset_length <= dec(words[1]);
        reset_asks   <= reset_asks + 1;
        @(posedge clk);
        @(posedge clk);
      end
      "wait": begin
        expect_words(words, 2);
        wait_cycles(dec(words[1]));
      end
      "reset_access": begin
        // a read of ID and a START, both landing in the first cycle after the reset
        reg_req_t read_req;
        reg_req_t start_req;
        reg_result_t read_result;
        reg_result_t start_result;
        expect_words(words, 1);
        if (rst_n) fail($sformatf("line %0d: reset_access outside a reset", line_number));
        read_req  = '{reg_next_id++, 1'b0, REG_ID, '0, '0, 0};
        start_req = '{reg_next_id++, 1'b1, REG_CTRL, 32'h1, 4'hF, 0};
        reg_reads.push_back(read_req);
        reg_writes.push_back(start_req);
        while (!reg_results.exists(
            read_req.id
        ) || !reg_results.exists(
            start_req.id
        ))
        @(posedge clk);
        read_result  = reg_results[read_req.id];
        start_result = reg_results[start_req.id];
        checks++;
        if (read_result.landed != release_cycle || start_result.landed != release_cycle)
          fail($sformatf(
               "first accesses after the reset landed in cycles %0d and %0d, reset ended in %0d",
               read_result.landed,
               start_result.landed,
               release_cycle
               ));
        if (read_result.resp != 0 || read_result.data != ID_VALUE)
          fail($sformatf(
               "ID read in the first cycle gave %08h response %0d",
               read_result.data,
               read_result.resp
               ));
        if (start_result.resp != 0)
          fail($sformatf("START in the first cycle got response %0d", start_result.resp));
      end
      "wait_init": begin
        // INIT_DONE within LIMIT cycles of the end of the reset
        longint unsigned issued;
        expect_words(words, 2);
        checks++;
        forever begin
          issued = cycle;
          reg_read(REG_STATUS, value);
          if (value[1]) break;
          if (issued > release_cycle + dec(words[1])) begin
            fail($sformatf("INIT_DONE still low %0d cycles after the reset", issued - release_cycle
                 ));
            break;
          end
        end
        note($sformatf("INIT_DONE seen %0d cycles after the reset", cycle - release_cycle));
      end
      "wr": begin
        // wr OFFSET VALUE RESP STRB
        expect_words(words, 5);
        reg_access(1'b1, 12'(hex(words[1])), 32'(hex(words[2])), 4'(hex(words[4])), 0, result);
        checks++;
        if (!result.lost && result.resp != dec(words[3]))
          fail($sformatf(
               "line %0d: write %03h = %08h: response %0d, expected %0d",
               line_number,
               hex(
                   words[1]
               ),
               hex(
                   words[2]
               ),
               result.resp,
               dec(
                   words[3]
               )
               ));
      end
      "rd": begin
        // rd OFFSET VALUE MASK RESP
        expect_words(words, 5);
        reg_access(1'b0, 12'(hex(words[1])), '0, '0, 0, result);
        checks++;
        if (!result.lost && (result.resp != dec(
                words[4]
            ) || ((result.data ^ hex(
                words[2]
            )) & hex(
                words[3]
            )) != 0))
          fail($sformatf(
               "line %0d: read %03h gave %08h response %0d, expected %08h under %08h response %0d",
               line_number,
               hex(
                   words[1]
               ),
               result.data,
               result.resp,
               hex(
                   words[2]
               ),
               hex(
                   words[3]
               ),
               dec(
                   words[4]
               )
               ));
      end
      "poll": begin
        // poll OFFSET VALUE MASK TIMEOUT
        longint unsigned start = cycle;
        expect_words(words, 5);
        forever begin
          reg_read(12'(hex(words[1])), value);
          if (((value ^ hex(words[2])) & hex(words[3])) == 0) break;
          if (cycle - start > dec(words[4])) begin
            fail($sformatf(
                 "line %0d: %03h stayed %08h, waiting for %08h under mask %08h",
                 line_number,
                 hex(
                     words[1]
                 ),
                 value,
                 hex(
                     words[2]
                 ),
                 hex(
                     words[3]
                 )
                 ));
            finish_test();
            return;
          end
        end
      end
      "stream": begin
        expect_words(words, 2);
        stream_id = 8'(hex(words[1]));
      end
      "buffer": begin
        // buffer NAME r|w ADDR LEN REQUIRED: an input that must be read whole, or may be read
        buffer_t entry;
        expect_words(words, 6);
        entry.name = words[1];
        entry.write = words[2] == "w";
        entry.lo = hex(words[3]);
        entry.len = hex(words[4]);
        entry.required = dec(words[5]) != 0;
        buffers.push_back(entry);
      end
      "buffers_clear": begin
        buffers.delete();
      end
      "start": begin
        // start HEDGED: clear IRQ_STATUS, then START
        expect_words(words, 2);
        reg_write(REG_IRQ_STATUS, 32'h1, 0);
        checks++;
        if (irq) fail($sformatf("line %0d: irq high before START", line_number));
        start_expected = 1'b1;
        start_hedged   = dec(words[1]) != 0;
        reg_write(REG_CTRL, 32'h1, 0);
        if (start_expected) begin
          fail("START write not seen at the register port");
          start_expected = 1'b0;
        end
      end
      "abort": begin
        expect_words(words, 1);
        reg_write(REG_CTRL, 32'h2, 0);
      end
      "wait_done": begin
        longint unsigned start = cycle;
        expect_words(words, 2);
        while (job.active && cycle - start <= dec(words[1])) @(posedge clk);
        if (job.active) begin
          fail($sformatf("line %0d: no status within %0d cycles", line_number, dec(words[1])));
          finish_test();
          return;
        end
      end
      "check_job": begin
        check_job(words);
      end
      "keep": begin
        expect_words(words, 2);
        kept[words[1]] = current;
      end
      "ct_equal": begin
        // ct_equal LABEL...: equal CYCLES
        checks++;
        for (int i = 2; i < words.size(); i++) begin
          if (!kept.exists(words[1]) || !kept.exists(words[i])) fail("ct_equal: unknown job");
          else if (kept[words[i]].cycles != kept[words[1]].cycles)
            fail($sformatf(
                 "ct_equal: job %s took %0d cycles, job %s %0d",
                 words[i],
                 kept[words[i]].cycles,
                 words[1],
                 kept[words[1]].cycles
                 ));
        end
        if (kept.exists(words[1]))
          note($sformatf("ct_equal: %0d jobs of %0d cycles", words.size() - 1, kept[words[1]].cycles
               ));
      end
      "ct_line": begin
        ct_line(words);
      end
      "ct_same_fixed": begin
        // ct_same_fixed LINE...: lines of different keys share their fixed part
        checks++;
        for (int i = 2; i < words.size(); i++) begin
          if (!lines.exists(words[1]) || !lines.exists(words[i]))
            fail("ct_same_fixed: unknown line");
          else if (lines[words[i]].fixed != lines[words[1]].fixed)
            fail($sformatf(
                 "ct_same_fixed: line %s has fixed part %0d, line %s %0d",
                 words[i],
                 lines[words[i]].fixed,
                 words[1],
                 lines[words[1]].fixed
                 ));
        end
      end
      "budget": begin
        budget(words);
      end
      "rate": begin
        // rate NAME: bytes of an input a cycle, from its first read address to its last beat
        longint unsigned span;
        expect_words(words, 2);
        checks++;
        if (!buffer_first_ar.exists(words[1]) || !buffer_last_r.exists(words[1])) begin
          fail({"rate: input not read: ", words[1]});
        end else begin
          foreach (buffers[i]) begin
            if (buffers[i].name == words[1]) begin
              span = buffer_last_r[words[1]] - buffer_first_ar[words[1]] + 1;
              $display("rate: %s of %0d bytes read in %0d cycles, %0.2f bytes a cycle", words[1],
                       buffers[i].len, span, real'(buffers[i].len) / real'(span));
            end
          end
        end
      end
      "wait_event": begin
        wait_event(words);
      end
      "same_cycle": begin
        same_cycle(words);
      end
      "w1c_meet": begin
        w1c_meet(words);
      end
      "irq_follow": begin
        // irq_follow OFFSET VALUE BEFORE AFTER: irq in the cycle a write is carried out and in
        // the next
        reg_req_t req;
        logic level_before;
        logic level_after;
        longint unsigned due = cycle + LITE_LEAD;
        expect_words(words, 5);
        req = '{reg_next_id++, 1'b1, 12'(hex(words[1])), 32'(hex(words[2])), 4'hF, due};
        reg_writes.push_back(req);
        forever begin
          @(posedge clk);
          if (cycle == due) level_before = irq;
          if (cycle == due + 1) begin
            level_after = irq;
            break;
          end
        end
        while (!reg_results.exists(req.id)) @(posedge clk);
        checks++;
        if (reg_results[req.id].landed != due)
          fail($sformatf(
               "line %0d: write landed in cycle %0d, offered for %0d",
               line_number,
               reg_results[req.id].landed,
               due
               ));
        else if (level_before != dec(words[3]) || level_after != dec(words[4]))
          fail($sformatf(
               "line %0d: irq %0d in the cycle of the write to %03h and %0d in the next, expected %0d and %0d",
               line_number,
               level_before,
               hex(
                   words[1]
               ),
               level_after,
               dec(
                   words[3]
               ),
               dec(
                   words[4]
               )
               ));
        reg_results.delete(req.id);
      end
      "abort_meet": begin
        abort_meet(words);
      end
      "start_meet": begin
        start_meet(words);
      end
      "wait_kept": begin
        // wait_kept LABEL NUM DEN: until NUM/DEN of the kept job's time to its first sigma write
        // has passed since the running job's START
        longint unsigned span;
        expect_words(words, 4);
        if (!kept.exists(words[1]) || kept[words[1]].first_aw == 0) begin
          fail({"wait_kept: no job with a sigma write kept as ", words[1]});
        end else begin
          span = (kept[words[1]].first_aw - kept[words[1]].start) * dec(words[2]) / dec(words[3]);
          while (job.active && cycle < job.start_cycle + span) @(posedge clk);
          if (!job.active) fail($sformatf("line %0d: the job ended before the wait", line_number));
        end
      end
      "verify": begin
        // verify NAME ADDR LEN: write sigma from memory and verify it with the model
        int fd;
        int status;
        expect_words(words, 4);
        checks++;
        fd = $fopen(case_file({words[1], ".sig"}), "w");
        if (fd == 0) begin
          fail({"cannot write ", case_file({words[1], ".sig"})});
        end else begin
          for (longint unsigned i = 0; i < hex(words[3]); i++)
          $fwrite(fd, "%02h", mem_read(hex(words[2]) + i));
          $fwrite(fd, "\n");
          $fclose(fd);
          status = $system({"python3 dv/tb_dsa/cases.py --verify ", case_file(words[1])});
          if (status != 0) fail($sformatf("sigma %s does not verify (%0d)", words[1], status));
        end
      end
      "drbg_clear": begin
        // a word on offer cannot be withdrawn, and would shift the next job's rnd
        checks++;
        if (drbg_valid) fail($sformatf("line %0d: a DRBG word is still on offer", line_number));
        drbg_words.delete();
      end
      "load": begin
        longint unsigned addr;
        int unsigned length;
        expect_words(words, 4);
        addr   = hex(words[1]);
        length = hex(words[2]);
        if (load_buffer(words[3], length))
          for (int i = 0; i < length; i++) mem_write(addr + i, buffer[i]);
      end
      "fill": begin
        longint unsigned addr;
        longint unsigned length;
        expect_words(words, 4);
        addr   = hex(words[1]);
        length = hex(words[2]);
        for (longint unsigned i = 0; i < length; i++) mem_write(addr + i, 8'(hex(words[3])));
      end
      "check_mem": begin
        expect_words(words, 4);
        if (load_buffer(words[3], hex(words[2])))
          compare_buffer(hex(words[1]), hex(words[2]), words[3]);
      end
      "check_fill": begin
        expect_words(words, 4);
        for (int i = 0; i < hex(words[2]); i++) buffer[i] = 8'(hex(words[3]));
        compare_buffer(hex(words[1]), hex(words[2]), $sformatf("fill %s", words[3]));
      end
      "drbg_load": begin
        // drbg_load COUNT FILE, appended to the words waiting
        int fd;
        int unsigned count;
        expect_words(words, 3);
        count = dec(words[1]);
        fd = $fopen(case_file(words[2]), "r");
        if (fd == 0) fail({"cannot open case file ", case_file(words[2])});
        else if (count > DRBG_WORDS)
          fail($sformatf("%0d DRBG words exceed the testbench buffer", count));
        else begin
          $fclose(fd);
          for (int i = 0; i < count; i++) word_buffer[i] = 'x;
          $readmemh(case_file(words[2]), word_buffer, 0, count - 1);
          for (int i = 0; i < count; i++) begin
            if ($isunknown(word_buffer[i])) fail({"short DRBG file ", words[2]});
            drbg_words.push_back(word_buffer[i]);
          end
        end
      end
      "drbg_stall": begin
        expect_words(words, 4);
        drbg_mode = dec(words[1]);
        drbg_gap_first = dec(words[2]);
        drbg_gap_next = dec(words[3]);
        drbg_epoch++;
      end
      "note": begin
        string text = words[0];
        for (int i = 1; i < words.size(); i++) text = {text, " ", words[i]};
        note(text);
      end
      "end": begin
        finish_test();
      end
      default: fail($sformatf("script line %0d: unknown command %s", line_number, op));
    endcase
  endtask

  task automatic run_script();
    string text;
    while (!finished && $fgets(
        text, script
    ) > 0) begin
      string words [$];
      string token;
      line_number++;
      token = "";
      for (int i = 0; i < text.len(); i++) begin
        byte character = text[i];
        if (character inside {8'd9, 8'd10, 8'd13, 8'd32}) begin
          if (token.len() > 0) words.push_back(token);
          token = "";
        end else begin
          token = {token, string'(character)};
        end
      end
      if (token.len() > 0) words.push_back(token);
      if (words.size() == 0 || words[0][0] == "#") continue;
      execute(words);
    end
    if (!finished) fail("script ended without an end command");
  endtask

  task automatic run_test();
    // a power-up reset of exactly this many edges, in place of the first asked reset
    if ($value$plusargs("power_up_reset=%d", reset_length)) begin
      if (reset_length == 0) begin
        fail("+power_up_reset must be at least 1");
        finish_test();
        return;
      end
      reset_taken = reset_asks;
      reset_count = reset_length - 1;
      note($sformatf("power-up reset length %0d", reset_length));
    end
    if (!$value$plusargs("test=%s", test_name)) test_name = "unnamed";
    if (!$value$plusargs("casedir=%s", case_dir)) begin
      fail("no +casedir given");
      finish_test();
      return;
    end
    script = $fopen(case_file("script.txt"), "r");
    if (script == 0) begin
      fail({"cannot open ", case_file("script.txt")});
      finish_test();
      return;
    end
    $display("test %s from %s", test_name, case_dir);
    #0;
    if ($test$plusargs("random_init")) begin
      checks++;
      if ($isunknown(dut.random_init_probe.value))
        fail("random initial state asked for, but the design started unknown");
      else note($sformatf("design started from random state %h", dut.random_init_probe.value));
    end
    while (!rst_n) @(posedge clk);
    run_script();
    if (!finished) finish_test();
  endtask

  initial run_test();

endmodule

module tb_dsa_init_probe;
  logic [63:0] value;
endmodule

bind dpq_dsa_top tb_dsa_init_probe random_init_probe ();
