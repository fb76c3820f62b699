module tb_axi_chk
  import tb_pkg::*;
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
    input logic [         4:0] awuser,
    input logic                awvalid,
    input logic                awready,
    input logic [  DATA_W-1:0] wdata,
    input logic [DATA_W/8-1:0] wstrb,
    input logic                wlast,
    input logic                wvalid,
    input logic                wready,
    input logic [         3:0] bid,
    input logic                bvalid,
    input logic                bready,
    input logic [         3:0] arid,
    input logic [        39:0] araddr,
    input logic [         7:0] arlen,
    input logic [         2:0] arsize,
    input logic [         1:0] arburst,
    input logic [         3:0] arcache,
    input logic [         2:0] arprot,
    input logic [         4:0] aruser,
    input logic                arvalid,
    input logic                arready,
    input logic                rlast,
    input logic                rvalid,
    input logic                rready
);

  localparam int unsigned BEAT_BYTES = DATA_W / 8;
  localparam int unsigned SIZE = $clog2(BEAT_BYTES);
  localparam int unsigned MAX_BEATS = 8;
  localparam int unsigned MAX_READS = 8;
  localparam int unsigned PAGE_BYTES = 4096;
  localparam int unsigned DESC_BYTES = 64;
  localparam int unsigned REC_BYTES = 16;

  int unsigned reads_outstanding;
  int unsigned b_queue[16][$];
  bit record_busy[MAX_QUEUES];
  logic run;

  // outputs are judged once the reset has had a clock edge
  always @(posedge clk) run <= rst_n;

  function automatic void check_request(string channel, logic [3:0] id, logic [39:0] addr,
                                        logic [7:0] len, logic [2:0] size, logic [1:0] burst,
                                        logic [3:0] cache, logic [2:0] prot, logic [4:0] user);
    longint unsigned bytes = (len + 1) * BEAT_BYTES;
    string what = $sformatf("%s id %0d addr %010h len %0d user %0d", channel, id, addr, len, user);
    checks++;
    if (len >= MAX_BEATS) fail({what, ": burst over 8 beats"});
    if (size != SIZE) fail($sformatf("%s: size %0d, expected %0d", what, size, SIZE));
    if (burst != 2'b01) fail($sformatf("%s: burst type %0d, expected INCR", what, burst));
    if (cache != 4'b0010) fail($sformatf("%s: cache %04b, expected 0010", what, cache));
    if (prot != 3'b010) fail($sformatf("%s: prot %03b, expected 010", what, prot));
    if (addr % BEAT_BYTES != 0) fail({what, ": address not aligned to the beat"});
    if ((addr % PAGE_BYTES) + bytes > PAGE_BYTES) fail({what, ": burst crosses a 4 KB boundary"});
    if (user >= num_queues) fail({what, ": user names no queue"});
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      reads_outstanding = 0;
      for (int i = 0; i < 16; i++) b_queue[i].delete();
      for (int q = 0; q < MAX_QUEUES; q++) record_busy[q] = 1'b0;
    end else begin
      // read requests
      if (arvalid && arready) begin
        automatic longint unsigned bytes = (arlen + 1) * BEAT_BYTES;
        automatic
        string
        what = $sformatf(
            "AR id %0d addr %010h len %0d user %0d", arid, araddr, arlen, aruser
        );
        check_request("AR", arid, araddr, arlen, arsize, arburst, arcache, arprot, aruser);
        reads_outstanding++;
        if (reads_outstanding > MAX_READS)
          fail($sformatf("%s: %0d reads outstanding", what, reads_outstanding));
        if (arid == 0) begin
          if (bytes != DESC_BYTES || araddr % DESC_BYTES != 0)
            fail({what, ": descriptor fetch is not one aligned 64-byte read"});
          if (!in_region(araddr, bytes, aruser, REGION_DESC))
            fail({
                 what,
                 ": not in the descriptor ring of its queue, address is in ",
                 region_owner(araddr)
                 });
          fetch_seen(aruser, araddr);
        end else if (arid == 1 || arid == 2) begin
          if (!in_region(araddr, bytes, aruser, REGION_IN))
            fail({
                 what, ": not in an input buffer of its queue, address is in ", region_owner(araddr)
                 });
        end else begin
          fail({what, ": read ID is not 0, 1 or 2"});
        end
      end
      if (rvalid && rready && rlast) begin
        if (reads_outstanding == 0) fail("R burst ends with no read outstanding");
        else reads_outstanding--;
      end

      // write requests
      if (awvalid && awready) begin
        automatic longint unsigned bytes = (awlen + 1) * BEAT_BYTES;
        automatic
        string
        what = $sformatf(
            "AW id %0d addr %010h len %0d user %0d", awid, awaddr, awlen, awuser
        );
        check_request("AW", awid, awaddr, awlen, awsize, awburst, awcache, awprot, awuser);
        if (awid == 3) begin
          if (bytes != REC_BYTES || awaddr % REC_BYTES != 0)
            fail({what, ": record write is not one aligned 16-byte write"});
          if (!in_region(awaddr, bytes, awuser, REGION_CPL))
            fail({
                 what,
                 ": not in the completion ring of its queue, address is in ",
                 region_owner(awaddr)
                 });
          if (awuser < MAX_QUEUES) begin
            if (record_busy[awuser])
              fail({what, ": record write issued before the previous record's response"});
            record_busy[awuser] = 1'b1;
          end
        end else if (awid == 1 || awid == 2) begin
          if (!in_region(awaddr, bytes, awuser, REGION_OUT))
            fail(
                {
                what, ": not in an output buffer of its queue, address is in ", region_owner(awaddr)
                });
        end else begin
          fail({what, ": write ID is not 1, 2 or 3"});
        end
        b_queue[awid].push_back(awuser);
      end
      if (wvalid && wready && wstrb != '1) fail($sformatf("W beat with strobes %0h", wstrb));
      if (bvalid && bready) begin
        if (b_queue[bid].size() == 0) begin
          fail($sformatf("B id %0d with no write outstanding", bid));
        end else begin
          automatic int unsigned queue = b_queue[bid].pop_front();
          if (bid == 3 && queue < MAX_QUEUES) record_busy[queue] = 1'b0;
        end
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

  a_always_ready :
  assert property (@(posedge clk) disable iff (!rst_n) run && rst_n |-> rready && bready)
  else fail("rready or bready low outside reset");

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) run && rst_n |-> !$isunknown(
      {arvalid, awvalid, wvalid, rready, bready}
  ))
  else fail("AXI valid or ready unknown outside reset");

endmodule
