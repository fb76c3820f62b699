module tb_dsa_dma_bench
  import dpq_dsa_pkg::*;
  import tb_dsa_dma_pkg::*;
#(
    parameter int unsigned AXI_DATA_WIDTH = 128
) (
    output logic            done,
    output longint unsigned cycles
);

  localparam int unsigned BEAT_BYTES = AXI_DATA_WIDTH / 8;
  localparam int unsigned WAIT_LIMIT = 300000;
  localparam longint unsigned TOP = 64'h100_0000_0000;
  localparam real KECCAK_RATE = 5.4;

  string name;

  logic  clk = 1'b0;
  logic  rst_n = 1'b0;
  always #5 clk = !clk;

  dpq_dsa_dma_if dma ();
  dpq_stream_if rd ();
  dpq_stream_if wr ();

  logic [DSA_AXI_ID_W-1:0] awid;
  logic [DSA_ADDR_W-1:0] awaddr;
  logic [7:0] awlen;
  logic [2:0] awsize;
  logic [1:0] awburst;
  logic [3:0] awcache;
  logic [2:0] awprot;
  logic [DSA_AXI_USER_W-1:0] awuser;
  logic awvalid;
  logic awready;
  logic [AXI_DATA_WIDTH-1:0] wdata;
  logic [AXI_DATA_WIDTH/8-1:0] wstrb;
  logic wlast;
  logic wvalid;
  logic wready;
  logic [DSA_AXI_ID_W-1:0] bid;
  logic [1:0] bresp;
  logic bvalid;
  logic bready;
  logic [DSA_AXI_ID_W-1:0] arid;
  logic [DSA_ADDR_W-1:0] araddr;
  logic [7:0] arlen;
  logic [2:0] arsize;
  logic [1:0] arburst;
  logic [3:0] arcache;
  logic [2:0] arprot;
  logic [DSA_AXI_USER_W-1:0] aruser;
  logic arvalid;
  logic arready;
  logic [DSA_AXI_ID_W-1:0] rid;
  logic [AXI_DATA_WIDTH-1:0] rdata;
  logic [1:0] rresp;
  logic rlast;
  logic rvalid;
  logic rready;

  dpq_dsa_dma #(
      .AXI_DATA_WIDTH(AXI_DATA_WIDTH)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .dma(dma.dma),
      .rd(rd.src),
      .wr(wr.snk),
      .m_axi_awid(awid),
      .m_axi_awaddr(awaddr),
      .m_axi_awlen(awlen),
      .m_axi_awsize(awsize),
      .m_axi_awburst(awburst),
      .m_axi_awcache(awcache),
      .m_axi_awprot(awprot),
      .m_axi_awuser(awuser),
      .m_axi_awvalid(awvalid),
      .m_axi_awready(awready),
      .m_axi_wdata(wdata),
      .m_axi_wstrb(wstrb),
      .m_axi_wlast(wlast),
      .m_axi_wvalid(wvalid),
      .m_axi_wready(wready),
      .m_axi_bid(bid),
      .m_axi_bresp(bresp),
      .m_axi_bvalid(bvalid),
      .m_axi_bready(bready),
      .m_axi_arid(arid),
      .m_axi_araddr(araddr),
      .m_axi_arlen(arlen),
      .m_axi_arsize(arsize),
      .m_axi_arburst(arburst),
      .m_axi_arcache(arcache),
      .m_axi_arprot(arprot),
      .m_axi_aruser(aruser),
      .m_axi_arvalid(arvalid),
      .m_axi_arready(arready),
      .m_axi_rid(rid),
      .m_axi_rdata(rdata),
      .m_axi_rresp(rresp),
      .m_axi_rlast(rlast),
      .m_axi_rvalid(rvalid),
      .m_axi_rready(rready)
  );

  tb_dsa_dma_mem #(
      .AXI_DATA_WIDTH(AXI_DATA_WIDTH)
  ) mem (
      .clk(clk),
      .rst_n(rst_n),
      .arid(arid),
      .araddr(araddr),
      .arlen(arlen),
      .arsize(arsize),
      .arburst(arburst),
      .arcache(arcache),
      .arprot(arprot),
      .aruser(aruser),
      .arvalid(arvalid),
      .arready(arready),
      .rid(rid),
      .rdata(rdata),
      .rresp(rresp),
      .rlast(rlast),
      .rvalid(rvalid),
      .rready(rready),
      .awid(awid),
      .awaddr(awaddr),
      .awlen(awlen),
      .awsize(awsize),
      .awburst(awburst),
      .awcache(awcache),
      .awprot(awprot),
      .awuser(awuser),
      .awvalid(awvalid),
      .awready(awready),
      .wdata(wdata),
      .wstrb(wstrb),
      .wlast(wlast),
      .wvalid(wvalid),
      .wready(wready),
      .bid(bid),
      .bresp(bresp),
      .bvalid(bvalid),
      .bready(bready)
  );

  longint unsigned cycle_count = 0;
  always @(posedge clk) cycle_count <= cycle_count + 1;
  assign cycles = cycle_count;

  int errors = 0;
  int checks = 0;

  task automatic fail(input string what);
    errors++;
    $error("%s w%0d: %s", name, AXI_DATA_WIDTH, what);
  endtask

  function automatic bit coin(int unsigned percent);
    return ($urandom % 100) < percent;
  endfunction

  // sequencer-side knobs
  int unsigned sink_percent = 100;
  int unsigned source_percent = 100;
  int unsigned segment_gap = 0;
  bit abandon = 0;
  int senders = 0;

  always @(negedge clk) rd.ready <= coin(sink_percent);

  // expected packed stream
  typedef struct {
    longint unsigned addr;
    longint unsigned len;
    bit prefix;
    longint unsigned data_start;
  } segment_t;

  logic [7:0] expected[$];
  longint unsigned stream_ends[$];
  longint unsigned stream_bytes = 0;
  longint unsigned stream_got = 0;
  longint unsigned expected_total = 0;
  longint unsigned received_total = 0;
  segment_t segments[$];
  int unsigned beats_seen = 0;
  longint unsigned first_beat_cycle = 0;
  longint unsigned last_beat_cycle = 0;

  // errors and completions as the sequencer sees them
  int err_pulses = 0;
  dsa_bus_e err_seen = DSA_BUS_NONE;
  int wr_done_pulses = 0;
  bit stopped = 0;
  bit rd_pending = 0;
  int held_over_error = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      if (arvalid || awvalid || wvalid || rready || bready || rd.valid || wr.ready ||
          dma.rd_ready || dma.wr_ready)
        fail("a valid or ready is high in reset");
    end else begin
      if (dma.err) begin
        err_pulses <= err_pulses + 1;
        err_seen <= dma.err_code;
        stopped <= 1;
      end
      if (dma.abort) stopped <= 0;
      if (dma.wr_done) wr_done_pulses <= wr_done_pulses + 1;
      if (rd.valid && dma.abort) fail("packed beat offered during an abort");
      if (rd.valid && stopped && !rd_pending) fail("packed beat offered after an error");
      if (rd.valid && rd.ready && stopped) held_over_error <= held_over_error + 1;
      rd_pending <= rd.valid && !rd.ready;
      if (rd.valid && rd.ready) check_beat();
    end
  end

  // no address may rise after the cycle of an error response until the abort that follows ends;
  // one still waiting for ready stays up until taken
  bit              bus_failed = 0;
  bit              ar_waiting = 0;
  bit              aw_waiting = 0;
  bit              abort_q = 0;
  longint unsigned failed_cycle = 0;
  int              error_responses = 0;
  longint unsigned ar_beats_taken = 0;
  longint unsigned aw_beats_taken = 0;
  bit              error_ar_free = 0;
  bit              error_aw_free = 0;
  longint unsigned error_ar_beats = 0;
  longint unsigned error_aw_beats = 0;

  task automatic check_beat();
    int unsigned count = int'(rd.nbytes);
    checks++;
    if (beats_seen == 0) first_beat_cycle = cycle_count;
    last_beat_cycle = cycle_count;
    beats_seen++;
    if (count > 8) fail($sformatf("beat of %0d bytes", count));
    if (!rd.last) begin
      if (count != 8) fail($sformatf("beat of %0d bytes without last", count));
      if (stream_ends.size() != 0 && stream_got + 8 >= stream_ends[0])
        fail("full beat at the end of a stream without last");
    end else begin
      if (stream_ends.size() == 0) begin
        fail("last beat with no stream ended");
      end else begin
        if (stream_got + count != stream_ends[0])
          fail($sformatf("stream of %0d bytes ended after %0d", stream_ends[0], stream_got + count
               ));
        if (count == 0 && stream_ends[0] != 0) fail("empty last beat of a stream with bytes");
        void'(stream_ends.pop_front());
      end
    end
    for (int i = 0; i < count; i++) begin
      if (expected.size() == 0) begin
        fail("byte beyond the expected stream");
        break;
      end else begin
        logic [7:0] want = expected.pop_front();
        if (rd.data[8*i+:8] !== want)
          fail(
              $sformatf(
              "byte %0d of the stream is %02h, expected %02h", received_total, rd.data[8*i+:8], want
              ));
        received_total++;
      end
    end
    stream_got = rd.last ? 0 : stream_got + count;
  endtask

  task automatic clear_expectations();
    expected.delete();
    stream_ends.delete();
    segments.delete();
    stream_bytes = 0;
    stream_got = 0;
    expected_total = 0;
    received_total = 0;
  endtask

  task automatic idle_inputs();
    dma.rd_valid = 1'b0;
    dma.rd_addr = '0;
    dma.rd_len = '0;
    dma.rd_prefix = 1'b0;
    dma.rd_prefix_data = '0;
    dma.rd_last = 1'b0;
    dma.wr_valid = 1'b0;
    dma.wr_addr = '0;
    dma.wr_len = '0;
    dma.abort = 1'b0;
    wr.valid = 1'b0;
    wr.data = '0;
    wr.nbytes = '0;
    wr.last = 1'b0;
    dma.stream_id = 8'($urandom);
    mem.expected_user = dma.stream_id;
  endtask

  // one read segment: its expected bytes, then the handshake
  task automatic send_segment(input longint unsigned addr, input longint unsigned len,
                              input bit prefix, input logic [15:0] prefix_data, input bit last);
    segment_t segment;
    senders++;
    if (prefix) begin
      expected.push_back(prefix_data[7:0]);
      expected.push_back(prefix_data[15:8]);
      stream_bytes += 2;
      expected_total += 2;
    end
    segment.addr = addr;
    segment.len = len;
    segment.prefix = prefix;
    segment.data_start = expected_total;
    segments.push_back(segment);
    for (longint unsigned i = 0; i < len; i++) expected.push_back(memory_byte(addr + i));
    stream_bytes += len;
    expected_total += len;
    if (last) begin
      stream_ends.push_back(stream_bytes);
      stream_bytes = 0;
    end
    repeat ($urandom_range(0, segment_gap)) @(negedge clk);
    dma.rd_valid = 1'b1;
    dma.rd_addr = addr[DSA_ADDR_W-1:0];
    dma.rd_len = len[DSA_MSG_LEN_W-1:0];
    dma.rd_prefix = prefix;
    dma.rd_prefix_data = prefix_data;
    dma.rd_last = last;
    do @(posedge clk); while (!dma.rd_ready && !abandon);
    @(negedge clk);
    dma.rd_valid = 1'b0;
    senders--;
  endtask

  // every expected byte arrived and the engine is idle
  task automatic wait_drained(input string what);
    int waited = 0;
    do begin
      @(posedge clk);
      waited++;
    end while (!(expected.size() == 0 && stream_ends.size() == 0 && stream_bytes == 0 &&
                 dma.idle) && waited < WAIT_LIMIT);
    checks++;
    if (waited >= WAIT_LIMIT)
      fail($sformatf(
           "%s: not drained, %0d bytes and %0d stream ends still expected",
           what,
           expected.size(),
           stream_ends.size()
           ));
    @(negedge clk);
  endtask

  task automatic wait_idle(input string what);
    int waited = 0;
    do begin
      @(posedge clk);
      waited++;
    end while (!dma.idle && waited < WAIT_LIMIT);
    checks++;
    if (waited >= WAIT_LIMIT) fail($sformatf("%s: engine not idle", what));
    @(negedge clk);
  endtask

  // the next err pulse after err_before, or the watchdog's limit
  task automatic wait_err_pulse(input int err_before);
    int waited = 0;
    while (err_pulses == err_before && waited < WAIT_LIMIT) begin
      @(negedge clk);
      waited++;
    end
  endtask

  // sigma: the command and its bytes, eight a beat, junk past the end of the last beat
  task automatic send_sigma(input longint unsigned addr, input int unsigned len,
                            input int unsigned tag);
    senders++;
    fork
      begin
        dma.wr_valid = 1'b1;
        dma.wr_addr  = addr[DSA_ADDR_W-1:0];
        dma.wr_len   = 16'(len);
        do @(posedge clk); while (!dma.wr_ready && !abandon);
        @(negedge clk);
        dma.wr_valid = 1'b0;
      end
      begin
        int unsigned beats = (len + 7) / 8;
        for (int unsigned beat = 0; beat < beats; beat++) begin
          int unsigned count = (beat + 1 == beats) ? len - 8 * beat : 8;
          while (!coin(source_percent)) @(negedge clk);
          wr.valid = 1'b1;
          for (int i = 0; i < 8; i++) begin
            wr.data[8*i+:8] = (i < count) ? sigma_byte(tag, 8 * beat + i) : 8'($urandom);
          end
          wr.nbytes = 4'(count);
          wr.last   = beat + 1 == beats;
          do @(posedge clk); while (!wr.ready && !abandon);
          @(negedge clk);
          wr.valid = 1'b0;
          if (abandon) break;
        end
      end
    join
    senders--;
  endtask

  task automatic check_sigma(input longint unsigned addr, input int unsigned len,
                             input int unsigned tag, input string what);
    int wrong = 0;
    checks++;
    if (mem.written.num() != len)
      fail($sformatf("%s: %0d bytes written for a sigma of %0d", what, mem.written.num(), len));
    if (mem.rewrites != 0) fail($sformatf("%s: %0d bytes written twice", what, mem.rewrites));
    for (int unsigned i = 0; i < len; i++) begin
      if (!mem.written.exists(addr + i)) wrong++;
      else if (mem.written[addr+i] !== sigma_byte(tag, i)) wrong++;
    end
    if (wrong != 0) fail($sformatf("%s: %0d sigma bytes wrong or missing", what, wrong));
  endtask

  task automatic write_and_check(input longint unsigned addr, input int unsigned len,
                                 input int unsigned tag, input string what);
    int done_before = wr_done_pulses;
    int waited = 0;
    mem.clear_log();
    send_sigma(addr, len, tag);
    while (wr_done_pulses == done_before && waited < WAIT_LIMIT) begin
      @(negedge clk);
      waited++;
    end
    checks++;
    if (wr_done_pulses != done_before + 1) fail($sformatf("%s: no wr_done", what));
    wait_idle(what);
    repeat (3) @(negedge clk);
    checks++;
    if (wr_done_pulses != done_before + 1) fail($sformatf("%s: more than one wr_done", what));
    check_sigma(addr, len, tag, what);
  endtask

  task automatic set_timing(input int unsigned ready, input int unsigned valid,
                            input int unsigned sink, input int unsigned source,
                            input int unsigned gap);
    mem.ready_percent = ready;
    mem.wready_percent = ready;
    mem.valid_percent = valid;
    sink_percent = sink;
    source_percent = source;
    segment_gap = gap;
  endtask

  task automatic report(input int errors_before);
    if (errors != errors_before)
      $fatal(1, "FAIL: %s w%0d (%0d errors)", name, AXI_DATA_WIDTH, errors - errors_before);
    $display("test %s w%0d ok (%0d checks so far, cycle %0d)", name, AXI_DATA_WIDTH, checks,
             cycle_count);
  endtask

  task automatic pulse_reset(input int length);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (length) @(negedge clk);
    rst_n = 1'b1;
  endtask

  // bus beats a segment reads
  function automatic int unsigned segment_beats(input segment_t s);
    if (s.len == 0) return 0;
    return int'((s.addr + s.len + BEAT_BYTES - 1) / BEAT_BYTES - s.addr / BEAT_BYTES);
  endfunction

  // stream position of the first segment byte of the failing burst
  function automatic longint unsigned failing_position(input int unsigned ar_base);
    int unsigned ar_index = 0;
    int unsigned target = mem.failed_burst_ordinal - ar_base;
    foreach (segments[s]) begin
      int unsigned need = segment_beats(segments[s]);
      int unsigned covered = 0;
      while (covered < need) begin
        if (ar_index == target) begin
          longint unsigned first = mem.ar_log_addr[ar_index];
          if (first < segments[s].addr) first = segments[s].addr;
          return segments[s].data_start + (first - segments[s].addr);
        end
        covered += mem.ar_log_beats[ar_index];
        ar_index++;
      end
    end
    return 0;
  endfunction

  // the sequencer's side of an error or abort: abort, wait for idle, release
  task automatic abort_and_drain(input string what);
    int waited = 0;
    @(negedge clk);
    dma.abort = 1'b1;
    abandon   = 1;
    while (senders != 0 && waited < WAIT_LIMIT) begin
      @(negedge clk);
      waited++;
    end
    wait_idle(what);
    checks++;
    if (mem.reads_open != 0 || mem.writes_open != 0 || !mem.writes_complete())
      fail($sformatf(
           "%s: idle with %0d reads and %0d writes open", what, mem.reads_open, mem.writes_open));
    repeat ($urandom_range(0, 3)) @(negedge clk);
    dma.abort = 1'b0;
    abandon   = 0;
    clear_expectations();
    @(negedge clk);
  endtask

  // a segment offered in the first cycle after reset is taken at that edge
  task automatic first_after_reset(input longint unsigned addr, input longint unsigned len);
    longint unsigned started = cycle_count;
    int unsigned gap = segment_gap;
    segment_gap = 0;
    send_segment(addr, len, 1, 16'hA55A, 1);
    segment_gap = gap;
    checks++;
    if (cycle_count - started != 1) fail("segment not taken in the first cycle after reset");
  endtask

  // tests

  task automatic test_reset_quiet();
    int errors_at_start = errors;
    name = "reset_quiet";
    @(negedge clk);
    rst_n = 1'b0;
    dma.rd_valid = 1'b1;
    dma.wr_valid = 1'b1;
    wr.valid = 1'b1;
    repeat (4) @(negedge clk);
    idle_inputs();
    rst_n = 1'b1;
    first_after_reset(40'h12_3456_7801, 300);
    wait_drained(name);
    report(errors_at_start);
  endtask

  // every byte offset in a bus word against the listed lengths, one stream each
  task automatic test_offsets();
    int errors_at_start = errors;
    longint unsigned lengths[9] = '{0, 1, 7, 8, 9, 127, 128, 129, 4099};
    name = "offsets";
    for (int offset = 0; offset < BEAT_BYTES; offset++) begin
      foreach (lengths[l]) begin
        longint unsigned base = 64'h3_0000_0000 + 64'(offset * 8192 + l * 16384);
        send_segment(base + offset, lengths[l], (offset + l) % 3 == 0, 16'(offset * 31 + l), 1);
      end
    end
    wait_drained(name);
    report(errors_at_start);
  endtask

  // segments that overlap 4 KB pages and one ending exactly at 2^40
  task automatic test_pages();
    int errors_at_start = errors;
    longint unsigned lengths[6] = '{1, 9, 129, 4097, 8200, 300};
    name = "pages";
    for (int overlap = 1; overlap < 300; overlap += 37) begin
      send_segment(64'h7_0000_1000 * 4 - overlap, overlap + 1 + (overlap % 150), 0, 0, 1);
    end
    send_segment(64'h5_0000_0FF3, 4096 + 13, 1, 16'h0102, 0);
    send_segment(64'h5_0010_1FFF, 2, 0, 0, 1);
    foreach (lengths[l]) begin
      send_segment(TOP - lengths[l], lengths[l], l % 2 == 1, 16'hBEEF, 1);
    end
    // a segment ending at 2^40 followed by more of its stream
    foreach (lengths[l]) begin
      send_segment(TOP - lengths[l], lengths[l], 1, 16'h1500, 0);
      send_segment(64'h3A_0000_E000 + 64'(l), 45, 0, 0, 1);
    end
    wait_drained(name);
    report(errors_at_start);
  endtask

  // streams of several segments with prefix bytes, empty segments and empty streams
  task automatic test_streams();
    int errors_at_start = errors;
    name = "streams";
    // ctx with its two header bytes, then the message
    send_segment(64'h9_0000_0013, 0, 1, 16'h0000, 0);
    send_segment(64'h9_0000_1005, 77, 0, 0, 1);
    send_segment(64'h9_0000_2003, 255, 1, 16'hFF00, 0);
    send_segment(64'h9_0000_3007, 0, 0, 0, 1);
    send_segment(64'h9_0000_4001, 1, 1, 16'h0100, 0);
    send_segment(64'h9_0000_5009, 65, 0, 0, 1);
    // a stream of no byte at all
    send_segment(64'h9_0000_6000, 0, 0, 0, 1);
    send_segment(64'h9_0000_6100, 0, 0, 0, 0);
    send_segment(64'h9_0000_6200, 0, 0, 0, 1);
    // prefix alone
    send_segment(64'h9_0000_7000, 0, 1, 16'h1234, 1);
    // streams whose length is a multiple of the beat
    send_segment(64'h9_0000_8003, 6, 1, 16'h5678, 1);
    send_segment(64'h9_0000_9003, 14, 1, 16'h9ABC, 0);
    send_segment(64'h9_0000_A00D, 0, 0, 0, 1);
    send_segment(64'h9_0000_B000, 64, 0, 0, 1);
    for (int i = 0; i < 40; i++) begin
      int parts = $urandom_range(1, 4);
      for (int part = 0; part < parts; part++) begin
        send_segment(64'hA_0000_0000 + 64'($urandom_range(0, 1 << 20)), $urandom_range(0, 70),
                     $urandom_range(0, 1), 16'($urandom), part + 1 == parts);
      end
    end
    wait_drained(name);
    report(errors_at_start);
  endtask

  task automatic test_random_streams();
    int errors_at_start = errors;
    name = "random_streams";
    set_timing(70, 80, 60, 70, 3);
    for (int i = 0; i < 120; i++) begin
      int parts = $urandom_range(1, 3);
      for (int part = 0; part < parts; part++) begin
        longint unsigned len = coin(10) ? $urandom_range(0, 2500) : $urandom_range(0, 300);
        longint unsigned addr = {$urandom, $urandom} % (TOP - len + 1);
        send_segment(addr, len, coin(30), 16'($urandom), part + 1 == parts);
      end
    end
    wait_drained(name);
    set_timing(100, 100, 100, 100, 0);
    report(errors_at_start);
  endtask

  task automatic test_sigma();
    int errors_at_start = errors;
    int unsigned sizes[3] = '{2420, 3309, 4627};
    longint unsigned places[5] = '{
        64'h2_0000_0000,
        64'h2_0000_1010,
        64'h2_0000_2070,
        64'h2_0000_3FF0,
        64'h2_0000_4F80
    };
    name = "sigma";
    foreach (sizes[s]) begin
      foreach (places[p]) begin
        write_and_check(places[p], sizes[s], 100 * s + p, $sformatf(
                        "sigma %0d at %h", sizes[s], places[p]));
      end
      write_and_check((TOP - sizes[s]) & ~64'hF, sizes[s], 99 + s, "sigma ending below 2^40");
    end
    set_timing(60, 70, 100, 50, 0);
    foreach (sizes[s]) begin
      write_and_check(64'h2_0000_5040 + 64'(s * 8192), sizes[s], 200 + s, "sigma with stalls");
    end
    set_timing(100, 100, 100, 100, 0);
    report(errors_at_start);
  endtask

  // reads and the sigma write at once
  task automatic test_read_and_write();
    int errors_at_start = errors;
    name = "read_and_write";
    set_timing(80, 80, 70, 80, 2);
    fork
      write_and_check(64'h2_1000_0030, 4627, 300, name);
      begin
        for (int i = 0; i < 6; i++) begin
          send_segment(64'hB_0000_0003 + 64'(i * 3000), 2000 + i, i % 2 == 0, 16'(i), 1);
        end
        wait_drained(name);
      end
    join
    set_timing(100, 100, 100, 100, 0);
    report(errors_at_start);
  endtask

  // a read error at a chosen beat: err once, nothing of the failing burst on rd, every read ends
  task automatic read_error_case(input int unsigned beat, input logic [1:0] resp,
                                 input bit with_write, input string what);
    int errors_at_start = errors;
    int err_before = err_pulses;
    int unsigned ar_base;
    longint unsigned limit;
    longint unsigned ar_at_err;
    longint unsigned aw_at_err;
    name = what;
    mem.clear_log();
    clear_expectations();
    ar_base = int'(mem.ar_count);
    mem.read_error_beat = longint'(mem.read_beats + beat);
    mem.read_error_resp = resp;
    // a slow sink leaves a beat on offer when the error comes
    sink_percent = coin(50) ? 100 : 20;
    fork
      begin
        send_segment(64'hC_0000_0005, 37, 1, 16'h2525, 0);
        send_segment(64'hC_0001_0003, 3000, 0, 0, 1);
        send_segment(64'hC_0002_0009, 500, 0, 0, 1);
      end
      if (with_write) send_sigma(64'h2_2000_0000, 4627, 7);
    join_none
    wait_err_pulse(err_before);
    ar_at_err = mem.ar_count;
    aw_at_err = mem.aw_count;
    // the sequencer takes a few cycles to abort, a beat offered before the error may leave
    repeat ($urandom_range(1, 30)) @(negedge clk);
    checks++;
    if (err_pulses != err_before + 1) begin
      fail("no err pulse");
    end else begin
      if (err_seen != ((resp == DSA_AXI_RESP_DECERR) ? DSA_BUS_READ_DECERR : DSA_BUS_READ_SLVERR))
        fail($sformatf("err_code %0d", err_seen));
      limit = failing_position(ar_base);
      if (received_total > limit)
        fail($sformatf(
             "%0d bytes reached rd, the failing burst starts at byte %0d", received_total, limit));
    end
    abort_and_drain(what);
    sink_percent = 100;
    checks++;
    if (mem.ar_count > ar_at_err + 1) fail("read requests after the error");
    if (mem.aw_count > aw_at_err + 1) fail("write requests after the error");
    if (err_pulses != err_before + 1) fail("more than one err pulse");
    mem.read_error_beat = -1;
    // the engine works again
    send_segment(64'hD_0000_0001, 333, 1, 16'h7777, 1);
    wait_drained({what, " recovery"});
    report(errors_at_start);
  endtask

  task automatic test_read_errors();
    int beats_first = 37 / BEAT_BYTES + 1;
    read_error_case(0, DSA_AXI_RESP_SLVERR, 0, "read_error_first_beat");
    read_error_case(beats_first - 1, DSA_AXI_RESP_DECERR, 0, "read_error_first_segment_end");
    read_error_case(beats_first, DSA_AXI_RESP_SLVERR, 0, "read_error_second_segment");
    read_error_case(beats_first + 2, DSA_AXI_RESP_DECERR, 0, "read_error_mid_burst");
    read_error_case(beats_first + 128 / BEAT_BYTES - 1, DSA_AXI_RESP_SLVERR, 0,
                    "read_error_burst_end");
    read_error_case(beats_first + 3000 / BEAT_BYTES, DSA_AXI_RESP_DECERR, 0,
                    "read_error_segment_end");
    read_error_case(beats_first + 3000 / BEAT_BYTES + 3, DSA_AXI_RESP_SLVERR, 0,
                    "read_error_third_segment");
    read_error_case(beats_first + 100, DSA_AXI_RESP_SLVERR, 1, "read_error_during_write");
    for (int i = 0; i < 4; i++) begin
      // the three segments hold more beats than this at either width
      read_error_case($urandom_range(0, 3500 / BEAT_BYTES), coin(50
                      ) ? DSA_AXI_RESP_SLVERR : DSA_AXI_RESP_DECERR, coin(50), $sformatf(
                      "read_error_random_%0d", i));
    end
    // a beat on offer at the error still left in some case
    checks++;
    if (held_over_error == 0) fail("no case left a beat on offer over an error");
    $display("w%0d: %0d beats taken after an error was reported", AXI_DATA_WIDTH, held_over_error);
  endtask

  // a write error: err once, the W beats of issued bursts still go, no wr_done
  // burst -1 is the one holding the last sigma byte
  task automatic write_error_case(input int burst, input logic [1:0] resp, input bit with_read,
                                  input string what);
    int errors_at_start = errors;
    int err_before = err_pulses;
    int done_before = wr_done_pulses;
    longint unsigned ar_at_err;
    longint unsigned aw_at_err;
    name = what;
    mem.clear_log();
    if (burst < 0) mem.write_error_addr = 64'h2_3000_0040 + 4627 - 1;
    else mem.write_error_burst = longint'(mem.write_bursts) + burst;
    mem.write_error_resp = resp;
    fork
      send_sigma(64'h2_3000_0040, 4627, 11);
      if (with_read) begin
        send_segment(64'hE_0000_0007, 5000, 1, 16'h0101, 1);
      end
    join_none
    wait_err_pulse(err_before);
    ar_at_err = mem.ar_count;
    aw_at_err = mem.aw_count;
    checks++;
    if (err_pulses != err_before + 1) fail("no err pulse");
    else if (err_seen != ((resp == DSA_AXI_RESP_DECERR) ? DSA_BUS_WRITE_DECERR :
                          DSA_BUS_WRITE_SLVERR))
      fail($sformatf("err_code %0d", err_seen));
    repeat ($urandom_range(1, 30)) @(negedge clk);
    abort_and_drain(what);
    checks++;
    if (wr_done_pulses != done_before) fail("wr_done after a write error");
    if (mem.ar_count > ar_at_err + 1) fail("read requests after the error");
    if (mem.aw_count > aw_at_err + 1) fail("write requests after the error");
    if (err_pulses != err_before + 1) fail("more than one err pulse");
    mem.write_error_burst = -1;
    mem.write_error_addr  = -1;
    write_and_check(64'h2_4000_0000, 2420, 12, {what, " recovery"});
    report(errors_at_start);
  endtask

  task automatic test_write_errors();
    write_error_case(0, DSA_AXI_RESP_SLVERR, 0, "write_error_first_burst");
    write_error_case(17, DSA_AXI_RESP_DECERR, 0, "write_error_mid_burst");
    write_error_case(-1, DSA_AXI_RESP_SLVERR, 0, "write_error_last_burst");
    write_error_case(5, DSA_AXI_RESP_DECERR, 1, "write_error_during_read");
  endtask

  // an error that comes while the engine drains an abort gives no err
  task automatic test_error_in_abort();
    int errors_at_start = errors;
    int err_before = err_pulses;
    name = "error_in_abort";
    mem.clear_log();
    mem.latency = 300;
    mem.read_error_beat = longint'(mem.read_beats + 5);
    send_segment(64'hF_0000_0000, 3000, 0, 0, 1);
    repeat (20) @(negedge clk);
    abort_and_drain(name);
    checks++;
    if (err_pulses != err_before) fail("err pulse for an error met during an abort");
    if (!mem.read_failed) fail("the error was not injected");
    mem.latency = 100;
    mem.read_error_beat = -1;
    send_segment(64'hF_0001_0003, 100, 0, 0, 1);
    wait_drained(name);
    report(errors_at_start);
  endtask

  // a read error and a write error: one err pulse, the first error's code
  task automatic test_two_errors();
    int errors_at_start = errors;
    int err_before = err_pulses;
    name = "two_errors";
    mem.clear_log();
    mem.read_error_beat   = longint'(mem.read_beats + 40);
    mem.write_error_burst = longint'(mem.write_bursts + 1);
    fork
      send_sigma(64'h2_5000_0000, 4627, 21);
      send_segment(64'hF_1000_0000, 6000, 0, 0, 1);
    join
    wait_idle(name);
    repeat (10) @(negedge clk);
    checks++;
    if (err_pulses != err_before + 1) fail($sformatf("%0d err pulses", err_pulses - err_before));
    abort_and_drain(name);
    mem.read_error_beat   = -1;
    mem.write_error_burst = -1;
    write_and_check(64'h2_5100_0000, 3309, 22, {name, " recovery"});
    report(errors_at_start);
  endtask

  // abort in the middle of a long read and of a sigma write
  task automatic test_abort();
    int errors_at_start = errors;
    int done_before;
    longint unsigned ar_at_abort;
    name = "abort_read";
    set_timing(90, 90, 80, 100, 0);
    for (int round = 0; round < 3; round++) begin
      send_segment(64'h1_1000_0003 + 64'(round * 70000), 65536, 1, 16'h4242, 1);
      repeat ($urandom_range(50, 2000)) @(negedge clk);
      ar_at_abort = mem.ar_count;
      abort_and_drain(name);
      checks++;
      if (mem.ar_count > ar_at_abort + 1) fail("read requests after the abort");
    end
    send_segment(64'h1_2000_0005, 1000, 0, 0, 1);
    wait_drained(name);
    name = "abort_write";
    done_before = wr_done_pulses;
    fork
      send_sigma(64'h2_6000_0000, 4627, 31);
      begin
        repeat (200) @(negedge clk);
        abort_and_drain(name);
      end
    join
    checks++;
    if (wr_done_pulses != done_before) fail("wr_done after an abort");
    write_and_check(64'h2_6100_0000, 4627, 32, {name, " recovery"});
    set_timing(100, 100, 100, 100, 0);
    report(errors_at_start);
  endtask

  // an abort of one cycle: the engine takes nothing new until the aborted reads have ended
  task automatic test_abort_pulse();
    int errors_at_start = errors;
    name = "abort_pulse";
    for (int round = 0; round < 3; round++) begin
      send_segment(64'h1_4000_0007 + 64'(round * 30000), 20000, 0, 0, 1);
      repeat ($urandom_range(150, 600)) @(negedge clk);
      dma.abort = 1'b1;
      @(negedge clk);
      dma.abort = 1'b0;
      clear_expectations();
      checks++;
      if (dma.rd_ready) fail("segment taken while aborted reads are outstanding");
      send_segment(64'h1_5000_0003 + 64'(round * 4096), 3000, 1, 16'h3C3C, 1);
      wait_drained(name);
      checks++;
      if (mem.reads_open != 0) fail("reads open at idle");
    end
    report(errors_at_start);
  endtask

  // reset with reads and writes in flight, then a segment in the first cycle after it
  task automatic test_reset_mid_traffic();
    int errors_at_start = errors;
    name = "reset_mid_traffic";
    for (int length = 1; length <= 3; length += 2) begin
      fork
        send_sigma(64'h2_7000_0000, 4627, 41);
        send_segment(64'h1_3000_0001, 20000, 1, 16'h1111, 1);
        begin
          repeat (300) @(negedge clk);
          abandon = 1;
          rst_n   = 1'b0;
          repeat (length) @(negedge clk);
        end
      join
      idle_inputs();
      clear_expectations();
      abandon = 0;
      senders = 0;
      rst_n   = 1'b1;
      first_after_reset(64'h1_3100_0003, 500);
      wait_drained(name);
      write_and_check(64'h2_7100_0000, 3309, 42, {name, " write after reset"});
    end
    report(errors_at_start);
  endtask

  // packed bytes a cycle for one long segment
  task automatic measure_rate(input int unsigned latency, output real rate);
    longint unsigned started;
    mem.latency = latency;
    set_timing(100, 100, 100, 100, 0);
    beats_seen = 0;
    started = cycle_count;
    send_segment(64'h4_0000_0000, 65536, 0, 0, 1);
    wait_drained(name);
    rate = 65536.0 / real'(last_beat_cycle - started + 1);
    mem.latency = 100;
  endtask

  task automatic test_rate();
    int  errors_at_start = errors;
    real rate;
    name = "rate";
    measure_rate(100, rate);
    $display("read rate w%0d: %0.2f bytes a cycle for a 65536-byte segment, 100-cycle memory",
             AXI_DATA_WIDTH, rate);
    checks++;
    if (rate < KECCAK_RATE) fail($sformatf("rate %0.2f below the absorb rate", rate));
    checks++;
    if (mem.reads_open_max != DSA_AXI_MAX_READS)
      fail($sformatf("at most %0d reads were outstanding", mem.reads_open_max));
    measure_rate(1, rate);
    $display("read rate w%0d: %0.2f bytes a cycle for a 65536-byte segment, 1-cycle memory",
             AXI_DATA_WIDTH, rate);
    checks++;
    if (rate < 7.9) fail($sformatf("rate %0.2f below a beat a cycle", rate));
    report(errors_at_start);
  endtask

  // error cases in which an address channel was free and had requests left in the error's cycle
  int exposed_read_ar = 0;
  int exposed_read_aw = 0;
  int exposed_write_aw = 0;
  int exposed_write_ar = 0;

  function automatic longint unsigned bus_beats(input longint unsigned addr,
                                                input longint unsigned len);
    segment_t s;
    s.addr = addr;
    s.len  = len;
    return longint'(segment_beats(s));
  endfunction

  // one err pulse with its code, and an error response seen on the bus
  task automatic check_one_error(input int err_before, input int responses_before,
                                 input dsa_bus_e code);
    checks++;
    if (err_pulses != err_before + 1) fail("no err pulse");
    else if (err_seen != code) fail($sformatf("err_code %0d", err_seen));
    if (error_responses == responses_before) fail("no error response on the bus");
  endtask

  // a read error under a slow, uneven memory, with a sigma write alongside in some cases
  task automatic read_error_timing_case(input int unsigned beat, input bit with_write,
                                        input int unsigned index, input string what);
    int errors_at_start = errors;
    int err_before = err_pulses;
    int responses_before = error_responses;
    longint unsigned ar_base = ar_beats_taken;
    longint unsigned aw_base = aw_beats_taken;
    longint unsigned sk_addr = 64'h6_0000_0000 + 64'(index) * 64'h1_0000;
    longint unsigned msg_addr = sk_addr + 64'h8003;
    longint unsigned sig_addr = 64'h2_8000_0000 + 64'(index) * 64'h1_0000;
    longint unsigned read_needed = bus_beats(sk_addr, 2560) + bus_beats(msg_addr, 1000);
    longint unsigned write_needed = bus_beats(sig_addr, 2420);
    name = what;
    mem.clear_log();
    clear_expectations();
    mem.read_error_beat = longint'(mem.read_beats + beat);
    mem.read_error_resp = DSA_AXI_RESP_SLVERR;
    fork
      begin
        send_segment(sk_addr, 2560, 0, 0, 1);
        send_segment(msg_addr, 1000, 1, 16'h0300, 1);
      end
      if (with_write) send_sigma(sig_addr, 2420, 400 + index);
    join_none
    wait_err_pulse(err_before);
    repeat ($urandom_range(1, 20)) @(negedge clk);
    check_one_error(err_before, responses_before, DSA_BUS_READ_SLVERR);
    if (error_ar_free && error_ar_beats - ar_base < read_needed) exposed_read_ar++;
    if (with_write && error_aw_free && error_aw_beats - aw_base < write_needed) exposed_read_aw++;
    abort_and_drain(what);
    mem.read_error_beat = -1;
    report(errors_at_start);
  endtask

  task automatic test_read_error_timing();
    int unsigned sk_beats = 2560 / BEAT_BYTES;
    int unsigned points[8] = '{0, 1, 2, 7, 8, 15, 16, 31};
    name = "read_error_timing";
    set_timing(50, 100, 100, 100, 0);
    mem.latency = 1;
    mem.latency_spread = 299;
    for (int i = 0; i < 40; i++) begin
      int unsigned beat = (i < 8) ? points[i] : $urandom_range(0, sk_beats - 1);
      read_error_timing_case(beat, i % 3 == 2, i, $sformatf("read_error_timing_%0d", i));
    end
    mem.latency = 100;
    mem.latency_spread = 0;
    set_timing(100, 100, 100, 100, 0);
    $display("w%0d: read errors with a free address channel and requests left: AR %0d, AW %0d",
             AXI_DATA_WIDTH, exposed_read_ar, exposed_read_aw);
    checks++;
    if (exposed_read_ar == 0) fail("no read error came with AR free and bursts left");
    if (exposed_read_aw == 0) fail("no read error came with AW free and bursts left");
  endtask

  // a write error in one of sigma's first bursts, with reads alongside in some cases
  task automatic write_error_timing_case(input int unsigned burst, input bit with_read,
                                         input int unsigned index, input string what);
    int errors_at_start = errors;
    int err_before = err_pulses;
    int done_before = wr_done_pulses;
    int responses_before = error_responses;
    longint unsigned ar_base = ar_beats_taken;
    longint unsigned aw_base = aw_beats_taken;
    longint unsigned sig_addr = 64'h2_9000_0000 + 64'(index) * 64'h1_0000;
    longint unsigned sk_addr = 64'h6_8000_0000 + 64'(index) * 64'h1_0000;
    longint unsigned read_needed = bus_beats(sk_addr, 4032);
    longint unsigned write_needed = bus_beats(sig_addr, 2420);
    name = what;
    mem.clear_log();
    clear_expectations();
    mem.ready_percent = $urandom_range(50, 100);
    mem.write_error_burst = longint'(mem.write_bursts) + burst;
    mem.write_error_resp = DSA_AXI_RESP_SLVERR;
    fork
      send_sigma(sig_addr, 2420, 500 + index);
      if (with_read) send_segment(sk_addr, 4032, 0, 0, 1);
    join_none
    wait_err_pulse(err_before);
    repeat ($urandom_range(1, 20)) @(negedge clk);
    check_one_error(err_before, responses_before, DSA_BUS_WRITE_SLVERR);
    if (error_aw_free && error_aw_beats - aw_base < write_needed) exposed_write_aw++;
    if (with_read && error_ar_free && error_ar_beats - ar_base < read_needed) exposed_write_ar++;
    abort_and_drain(what);
    checks++;
    if (wr_done_pulses != done_before) fail("wr_done after a write error");
    mem.write_error_burst = -1;
    report(errors_at_start);
  endtask

  task automatic test_write_error_timing();
    name = "write_error_timing";
    set_timing(100, 100, 100, 100, 0);
    mem.latency = 1;
    mem.latency_spread = 11;
    for (int i = 0; i < 40; i++) begin
      write_error_timing_case($urandom_range(0, 3), i % 2 == 1, i, $sformatf(
                              "write_error_timing_%0d", i));
    end
    mem.latency = 100;
    mem.latency_spread = 0;
    set_timing(100, 100, 100, 100, 0);
    $display("w%0d: write errors with a free address channel and requests left: AW %0d, AR %0d",
             AXI_DATA_WIDTH, exposed_write_aw, exposed_write_ar);
    checks++;
    if (exposed_write_aw == 0) fail("no write error came with AW free and bursts left");
    if (exposed_write_ar == 0) fail("no write error came with AR free and bursts left");
  endtask

  // sigma's beats, WLAST among them, go while their address waits for a rare AWREADY
  task automatic test_data_before_address();
    int errors_at_start = errors;
    int unsigned first = mem.data_first_bursts;
    name = "data_before_address";
    set_timing(2, 100, 100, 100, 0);
    mem.wready_percent = 100;
    write_and_check(64'h2_A000_0000, 2420, 600, name);
    write_and_check(64'h2_A001_1010, 4627, 601, name);
    set_timing(100, 100, 100, 100, 0);
    $display("w%0d: %0d bursts ended their data before their address", AXI_DATA_WIDTH,
             mem.data_first_bursts - first);
    checks++;
    if (mem.data_first_bursts == first) fail("no burst ended its data before its address");
    report(errors_at_start);
  endtask

  initial begin
    done = 1'b0;
    idle_inputs();
    repeat (3) @(negedge clk);
    test_reset_quiet();
    test_rate();
    test_offsets();
    test_pages();
    test_streams();
    test_sigma();
    test_read_and_write();
    test_random_streams();
    test_read_errors();
    test_write_errors();
    test_error_in_abort();
    test_two_errors();
    test_abort();
    test_abort_pulse();
    test_reset_mid_traffic();
    test_read_error_timing();
    test_write_error_timing();
    test_data_before_address();
    if (errors != 0) $fatal(1, "FAIL: w%0d %0d errors", AXI_DATA_WIDTH, errors);
    $display("w%0d: %0d checks", AXI_DATA_WIDTH, checks);
    done = 1'b1;
  end

  // the monitor comes after the initial block so that the tests above keep their random draws
  always @(posedge clk) begin
    if (!rst_n) begin
      bus_failed <= 0;
      ar_waiting <= 0;
      aw_waiting <= 0;
      abort_q <= 0;
    end else begin
      if (bus_failed && arvalid && !ar_waiting)
        fail($sformatf(
             "ARVALID rose in cycle %0d after the error response of cycle %0d",
             cycle_count,
             failed_cycle
             ));
      if (bus_failed && awvalid && !aw_waiting)
        fail($sformatf(
             "AWVALID rose in cycle %0d after the error response of cycle %0d",
             cycle_count,
             failed_cycle
             ));
      ar_waiting <= arvalid && !arready;
      aw_waiting <= awvalid && !awready;
      abort_q <= dma.abort;
      if (arvalid && arready) ar_beats_taken <= ar_beats_taken + arlen + 1;
      if (awvalid && awready) aw_beats_taken <= aw_beats_taken + awlen + 1;
      if ((rvalid && rready && rresp[1]) || (bvalid && bready && bresp[1])) begin
        error_responses <= error_responses + 1;
        if (!bus_failed) begin
          // whether either channel could have taken a new address in this cycle
          failed_cycle   <= cycle_count;
          error_ar_free  <= !arvalid || arready;
          error_aw_free  <= !awvalid || awready;
          error_ar_beats <= ar_beats_taken + ((arvalid && arready) ? arlen + 1 : 0);
          error_aw_beats <= aw_beats_taken + ((awvalid && awready) ? awlen + 1 : 0);
        end
        bus_failed <= 1;
      end else if (abort_q && !dma.abort) begin
        bus_failed <= 0;
      end
    end
  end

endmodule
