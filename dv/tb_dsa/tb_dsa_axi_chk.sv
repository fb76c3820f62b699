module tb_dsa_axi_chk
  import tb_pkg::*;
  import tb_dsa_pkg::*;
#(
    parameter int unsigned DATA_W = 128
) (
    input logic clk,
    input logic rst_n,

    input logic [         3:0] awid,
    input logic [        39:0] awaddr,
    input logic [         7:0] awlen,
    input logic [         2:0] awsize,
    input logic [         1:0] awburst,
    input logic [         3:0] awcache,
    input logic [         2:0] awprot,
    input logic [         7:0] awuser,
    input logic                awvalid,
    input logic                awready,
    input logic [  DATA_W-1:0] wdata,
    input logic [DATA_W/8-1:0] wstrb,
    input logic                wlast,
    input logic                wvalid,
    input logic                wready,
    input logic [         3:0] bid,
    input logic [         1:0] bresp,
    input logic                bvalid,
    input logic                bready,
    input logic [         3:0] arid,
    input logic [        39:0] araddr,
    input logic [         7:0] arlen,
    input logic [         2:0] arsize,
    input logic [         1:0] arburst,
    input logic [         3:0] arcache,
    input logic [         2:0] arprot,
    input logic [         7:0] aruser,
    input logic                arvalid,
    input logic                arready,
    input logic [         3:0] rid,
    input logic [         1:0] rresp,
    input logic                rlast,
    input logic                rvalid,
    input logic                rready
);

  localparam int unsigned WORD_BYTES = DATA_W / 8;
  localparam int unsigned SIZE = $clog2(WORD_BYTES);
  localparam longint unsigned PAGE_BYTES = 4096;

  typedef struct {
    longint unsigned addr;
    int unsigned     beats;
    int              buffer;
  } burst_t;

  typedef struct {
    logic [DATA_W/8-1:0] strb;
    logic                last;
  } beat_t;

  burst_t read_bursts[$];
  beat_t write_beats[$];
  burst_t write_bursts[$];
  int unsigned write_beat;
  bit ar_waiting;
  bit aw_waiting;
  logic run;

  // outputs are judged once the reset has had a clock edge
  always @(posedge clk) run <= rst_n;

  function automatic string describe(string channel, logic [39:0] addr, logic [7:0] len,
                                     logic [7:0] user);
    return $sformatf("%s addr %010h len %0d user %02h", channel, addr, len, user);
  endfunction

  function automatic void check_request(string channel, logic [3:0] id, logic [39:0] addr,
                                        logic [7:0] len, logic [2:0] size, logic [1:0] burst,
                                        logic [3:0] cache, logic [2:0] prot, logic [7:0] user);
    longint unsigned bytes = (longint'(len) + 1) * WORD_BYTES;
    string what = describe(channel, addr, len, user);
    checks++;
    if (!job.active) fail({what, ": issued while no job runs"});
    if (id != 0) fail($sformatf("%s: id %0d, expected 0", what, id));
    if (bytes > MAX_BURST_BYTES) fail({what, ": burst over 128 bytes"});
    if (size != SIZE) fail($sformatf("%s: size %0d, expected %0d", what, size, SIZE));
    if (burst != 2'b01) fail($sformatf("%s: burst type %0d, expected INCR", what, burst));
    if (cache != 4'b0010) fail($sformatf("%s: cache %04b, expected 0010", what, cache));
    if (prot != 3'b010) fail($sformatf("%s: prot %03b, expected 010", what, prot));
    if (user != job.stream_id)
      fail($sformatf("%s: user is not STREAM_ID %02h", what, job.stream_id));
    if (addr % WORD_BYTES != 0) fail({what, ": address not aligned to the bus word"});
    if ((addr % PAGE_BYTES) + bytes > PAGE_BYTES) fail({what, ": burst crosses a 4 KB boundary"});
    if (job.abort_cycle != 0 && cycle > job.abort_cycle + ABORT_ISSUE_CYCLES)
      fail($sformatf("%s: issued %0d cycles after the abort", what, cycle - job.abort_cycle));
    // an address first offered in the cycle of the error response is allowed, one offered in any
    // later cycle is not
    if (job.error_cycle != 0 && cycle > job.error_cycle)
      fail($sformatf(
           "%s: first offered in cycle %0d, %0d cycles after the error response in cycle %0d",
           what,
           cycle,
           cycle - job.error_cycle,
           job.error_cycle
           ));
  endfunction

  // pair write data with addresses in order
  function automatic void take_beat(beat_t beat);
    longint unsigned base = write_bursts[0].addr + write_beat * WORD_BYTES;
    int buffer = write_bursts[0].buffer;
    for (int b = 0; b < WORD_BYTES; b++) begin
      longint unsigned addr = base + b;
      bit inside_sigma = buffer >= 0 && addr >= buffers[buffer].lo
          && addr < buffers[buffer].lo + buffers[buffer].len;
      if (beat.strb[b] && !inside_sigma)
        fail($sformatf("W strobe set for byte %010h outside sigma", addr));
      else if (!beat.strb[b] && inside_sigma)
        fail($sformatf("W strobe clear for sigma byte %010h", addr));
      if (beat.strb[b] && inside_sigma) byte_writes[addr-buffers[buffer].lo]++;
    end
    write_beat++;
    if ((write_beat == write_bursts[0].beats) != beat.last)
      fail($sformatf(
           "W beat %0d of the burst at %010h has WLAST %0d",
           write_beat - 1,
           write_bursts[0].addr,
           beat.last
           ));
    if (write_beat == write_bursts[0].beats || beat.last) begin
      void'(write_bursts.pop_front());
      write_beat = 0;
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      read_bursts.delete();
      write_bursts.delete();
      write_beats.delete();
      write_beat = 0;
      reads_outstanding = 0;
      writes_outstanding = 0;
      w_beats_owed = 0;
      ar_waiting = 1'b0;
      aw_waiting = 1'b0;
    end else begin
      // a request is judged when it is first offered, and counted when it is taken
      if (arvalid && !ar_waiting)
        check_request("AR", arid, araddr, arlen, arsize, arburst, arcache, arprot, aruser);
      if (awvalid && !aw_waiting)
        check_request("AW", awid, awaddr, awlen, awsize, awburst, awcache, awprot, awuser);
      ar_waiting = arvalid && !arready;
      aw_waiting = awvalid && !awready;

      // reads
      if (arvalid && arready) begin
        automatic burst_t burst;
        automatic longint unsigned bytes = (longint'(arlen) + 1) * WORD_BYTES;
        burst.addr   = araddr;
        burst.beats  = arlen + 1;
        burst.buffer = find_buffer(araddr, bytes, 1'b0, WORD_BYTES);
        job.ars++;
        reads_outstanding++;
        if (reads_outstanding > MAX_READS)
          fail($sformatf(
               "%s: %0d reads outstanding", describe("AR", araddr, arlen, aruser), reads_outstanding
               ));
        if (burst.buffer < 0) begin
          fail({describe("AR", araddr, arlen, aruser), ": outside the bus words of every input"});
        end else begin
          automatic string name = buffers[burst.buffer].name;
          for (int i = 0; i < burst.beats; i++) word_reads[name][araddr/WORD_BYTES+i]++;
          if (!buffer_first_ar.exists(name)) buffer_first_ar[name] = cycle;
        end
        read_bursts.push_back(burst);
      end
      if (rvalid && rready) begin
        job.r_beats++;
        job.last_response_cycle = cycle;
        if (rresp != 0 && job.error_cycle == 0) job.error_cycle = cycle;
        if (read_bursts.size() == 0) begin
          fail("R beat with no read outstanding");
        end else begin
          if (read_bursts[0].buffer >= 0)
            buffer_last_r[buffers[read_bursts[0].buffer].name] = cycle;
          read_bursts[0].beats--;
          if ((read_bursts[0].beats == 0) != rlast)
            fail($sformatf("R beat of the burst at %010h has RLAST %0d", read_bursts[0].addr, rlast
                 ));
          if (rlast || read_bursts[0].beats == 0) begin
            void'(read_bursts.pop_front());
            reads_outstanding--;
          end
        end
      end

      // writes: strobes must cover exactly the bytes of sigma
      if (w_beats_owed > 0 && !wvalid)
        fail($sformatf("write data waits with %0d beats owed to issued addresses", w_beats_owed));
      if (awvalid && awready) begin
        automatic burst_t burst;
        automatic longint unsigned bytes = (longint'(awlen) + 1) * WORD_BYTES;
        burst.addr   = awaddr;
        burst.beats  = awlen + 1;
        burst.buffer = find_buffer(awaddr, bytes, 1'b1, WORD_BYTES);
        if (burst.buffer < 0)
          fail({describe("AW", awaddr, awlen, awuser), ": outside the bus words of sigma"});
        if (job.aws == 0) job.first_aw_cycle = cycle;
        job.aws++;
        writes_outstanding++;
        w_beats_owed += burst.beats;
        write_bursts.push_back(burst);
      end
      if (wvalid && wready) begin
        automatic beat_t beat;
        beat.strb = wstrb;
        beat.last = wlast;
        w_beats_owed--;
        write_beats.push_back(beat);
      end
      while (write_bursts.size() > 0 && write_beats.size() > 0) take_beat(write_beats.pop_front());
      if (bvalid && bready) begin
        job.bs++;
        job.last_response_cycle = cycle;
        if (bresp != 0 && job.error_cycle == 0) job.error_cycle = cycle;
        if (writes_outstanding == 0) fail("B response with no write outstanding");
        else writes_outstanding--;
      end
    end
  end

  // handshake rules
  property hold(logic valid, logic ready, logic [511:0] payload);
    @(posedge clk) disable iff (!rst_n) rst_n && valid && !ready |=> !rst_n || valid && $stable(
        payload
    );
  endproperty

  a_ar_hold :
  assert property (hold(
      arvalid, arready, 512'({arid, araddr, arlen, arsize, arburst, arcache, arprot, aruser})
  ))
  else fail("AR payload or valid changed before ready");
  a_aw_hold :
  assert property (hold(
      awvalid, awready, 512'({awid, awaddr, awlen, awsize, awburst, awcache, awprot, awuser})
  ))
  else fail("AW payload or valid changed before ready");
  a_w_hold :
  assert property (hold(wvalid, wready, 512'({wdata, wstrb, wlast})))
  else fail("W payload or valid changed before ready");

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) run && rst_n |-> !$isunknown(
      {arvalid, awvalid, wvalid, rready, bready}
  ))
  else fail("AXI valid or ready unknown outside reset");

endmodule
