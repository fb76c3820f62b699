module tb_dsa_dma_mem
  import dpq_dsa_pkg::*;
  import tb_dsa_dma_pkg::*;
#(
    parameter int unsigned AXI_DATA_WIDTH = 128
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic [    DSA_AXI_ID_W-1:0] arid,
    input  logic [      DSA_ADDR_W-1:0] araddr,
    input  logic [                 7:0] arlen,
    input  logic [                 2:0] arsize,
    input  logic [                 1:0] arburst,
    input  logic [                 3:0] arcache,
    input  logic [                 2:0] arprot,
    input  logic [  DSA_AXI_USER_W-1:0] aruser,
    input  logic                        arvalid,
    output logic                        arready,
    output logic [    DSA_AXI_ID_W-1:0] rid,
    output logic [  AXI_DATA_WIDTH-1:0] rdata,
    output logic [                 1:0] rresp,
    output logic                        rlast,
    output logic                        rvalid,
    input  logic                        rready,
    input  logic [    DSA_AXI_ID_W-1:0] awid,
    input  logic [      DSA_ADDR_W-1:0] awaddr,
    input  logic [                 7:0] awlen,
    input  logic [                 2:0] awsize,
    input  logic [                 1:0] awburst,
    input  logic [                 3:0] awcache,
    input  logic [                 2:0] awprot,
    input  logic [  DSA_AXI_USER_W-1:0] awuser,
    input  logic                        awvalid,
    output logic                        awready,
    input  logic [  AXI_DATA_WIDTH-1:0] wdata,
    input  logic [AXI_DATA_WIDTH/8-1:0] wstrb,
    input  logic                        wlast,
    input  logic                        wvalid,
    output logic                        wready,
    output logic [    DSA_AXI_ID_W-1:0] bid,
    output logic [                 1:0] bresp,
    output logic                        bvalid,
    input  logic                        bready
);

  localparam int unsigned BEAT_BYTES = AXI_DATA_WIDTH / 8;

  typedef struct {
    longint unsigned addr;
    int unsigned     beats;
    int unsigned     beat;
    longint unsigned due;
    logic [1:0]      resp;
    int unsigned     ordinal;
  } burst_t;

  typedef struct {
    logic [AXI_DATA_WIDTH-1:0]   data;
    logic [AXI_DATA_WIDTH/8-1:0] strb;
    logic                        last;
  } beat_t;

  // behaviour, set by the tests
  int unsigned ready_percent = 100;
  int unsigned wready_percent = 100;
  int unsigned valid_percent = 100;
  int unsigned latency = 100;
  // each read and write response comes up to this many cycles later still, in order
  int unsigned latency_spread = 0;
  logic [7:0] expected_user = '0;
  // an error response on the read beat or write burst of this number, counted from zero
  longint read_error_beat = -1;
  logic [1:0] read_error_resp = DSA_AXI_RESP_SLVERR;
  longint write_error_burst = -1;
  // or on the write burst that holds this byte address
  longint write_error_addr = -1;
  logic [1:0] write_error_resp = DSA_AXI_RESP_SLVERR;

  // what was seen
  longint unsigned cycle = 0;
  longint unsigned read_beats = 0;
  longint unsigned write_bursts = 0;
  int unsigned reads_open = 0;
  int unsigned reads_open_max = 0;
  int unsigned writes_open = 0;
  longint unsigned ar_count = 0;
  longint unsigned aw_count = 0;
  longint unsigned ar_log_addr[$];
  int unsigned ar_log_beats[$];
  longint unsigned failed_burst_addr = 0;
  int unsigned failed_burst_ordinal = 0;
  bit read_failed = 0;
  logic [7:0] written[longint unsigned];
  int unsigned rewrites = 0;
  // write bursts whose last beat was taken before their address
  int unsigned data_first_bursts = 0;

  burst_t read_queue[$];
  burst_t write_queue[$];
  beat_t data_queue[$];
  burst_t resp_queue[$];

  function automatic bit coin(int unsigned percent);
    return ($urandom % 100) < percent;
  endfunction

  function automatic longint unsigned due_at();
    if (latency_spread == 0) return cycle + latency;
    return cycle + latency + $urandom_range(0, latency_spread);
  endfunction

  function automatic void check_burst(string kind, logic [DSA_ADDR_W-1:0] addr, logic [7:0] len,
                                      logic [2:0] size, logic [1:0] burst, logic [7:0] user);
    automatic int unsigned bytes = (int'(len) + 1) * BEAT_BYTES;
    if (size != 3'($clog2(BEAT_BYTES))) $fatal(1, "%s burst size %0d", kind, size);
    if (burst != DSA_AXI_BURST_INCR) $fatal(1, "%s burst type %0d", kind, burst);
    if (bytes > 128) $fatal(1, "%s burst of %0d bytes", kind, bytes);
    if (addr % DSA_ADDR_W'(BEAT_BYTES) != 0) $fatal(1, "%s address %h unaligned", kind, addr);
    if (int'(addr[11:0]) + bytes > 4096) $fatal(1, "%s burst at %h crosses 4 KB", kind, addr);
    if (user !== expected_user) $fatal(1, "%s user %h, expected %h", kind, user, expected_user);
  endfunction

  // read address and data
  always @(posedge clk) begin
    if (!rst_n) begin
      read_queue.delete();
      reads_open = 0;
      arready <= 1'b0;
      rvalid  <= 1'b0;
    end else begin
      if (arvalid && arready) begin
        burst_t b;
        check_burst("read", araddr, arlen, arsize, arburst, aruser);
        if (arid !== DSA_ARID || arcache !== DSA_AXI_CACHE || arprot !== DSA_AXI_PROT)
          $fatal(1, "read attributes %h %h %h", arid, arcache, arprot);
        b.addr = araddr;
        b.beats = int'(arlen) + 1;
        b.beat = 0;
        b.due = due_at();
        b.resp = DSA_AXI_RESP_OKAY;
        b.ordinal = int'(ar_count);
        read_queue.push_back(b);
        ar_log_addr.push_back(araddr);
        ar_log_beats.push_back(b.beats);
        ar_count++;
        reads_open++;
        if (reads_open > reads_open_max) reads_open_max = reads_open;
      end
      arready <= coin(ready_percent);

      if (rvalid && rready) begin
        read_queue[0].beat++;
        if (rlast) begin
          void'(read_queue.pop_front());
          reads_open--;
        end
      end
      if (!rvalid || rready) begin
        if (read_queue.size() != 0 && read_queue[0].due <= cycle && coin(valid_percent)) begin
          automatic burst_t b = read_queue[0];
          automatic longint unsigned addr = b.addr + longint'(b.beat) * BEAT_BYTES;
          automatic logic [1:0] resp = DSA_AXI_RESP_OKAY;
          for (int i = 0; i < BEAT_BYTES; i++) rdata[8*i+:8] <= memory_byte(addr + i);
          if (longint'(read_beats) == read_error_beat) begin
            resp = read_error_resp;
            if (!read_failed) begin
              read_failed = 1;
              failed_burst_addr = b.addr;
              failed_burst_ordinal = b.ordinal;
            end
          end
          read_beats++;
          rid <= DSA_ARID;
          rresp <= resp;
          rlast <= b.beat + 1 == b.beats;
          rvalid <= 1'b1;
        end else begin
          rvalid <= 1'b0;
        end
      end
    end
  end

  // write address, data and response
  always @(posedge clk) begin
    if (!rst_n) begin
      write_queue.delete();
      data_queue.delete();
      resp_queue.delete();
      writes_open = 0;
      awready <= 1'b0;
      wready  <= 1'b0;
      bvalid  <= 1'b0;
    end else begin
      if (awvalid && awready) begin
        burst_t b;
        check_burst("write", awaddr, awlen, awsize, awburst, awuser);
        if (awid !== DSA_AWID || awcache !== DSA_AXI_CACHE || awprot !== DSA_AXI_PROT)
          $fatal(1, "write attributes %h %h %h", awid, awcache, awprot);
        b.addr = awaddr;
        b.beats = int'(awlen) + 1;
        b.beat = 0;
        b.due = 0;
        b.resp = DSA_AXI_RESP_OKAY;
        b.ordinal = int'(aw_count);
        write_queue.push_back(b);
        aw_count++;
        writes_open++;
      end
      if (wvalid && wready) begin
        beat_t d;
        d.data = wdata;
        d.strb = wstrb;
        d.last = wlast;
        data_queue.push_back(d);
      end
      awready <= coin(ready_percent);
      wready  <= coin(wready_percent);

      // data pairs with addresses in order, a burst is stored beat by beat
      while (write_queue.size() != 0 && data_queue.size() != 0) begin
        automatic beat_t d = data_queue.pop_front();
        automatic int unsigned done = write_queue[0].beat;
        automatic longint unsigned addr = write_queue[0].addr + longint'(done) * BEAT_BYTES;
        if (d.last != (done + 1 == write_queue[0].beats))
          $fatal(1, "wlast %0d on beat %0d of %0d", d.last, done, write_queue[0].beats);
        for (int i = 0; i < BEAT_BYTES; i++) begin
          if (d.strb[i]) begin
            if (written.exists(addr + i)) rewrites++;
            written[addr+i] = d.data[8*i+:8];
          end
        end
        write_queue[0].beat++;
        if (d.last) begin
          automatic burst_t b = write_queue.pop_front();
          if (longint'(write_bursts) == write_error_burst) b.resp = write_error_resp;
          if (write_error_addr >= 0 && longint'(b.addr) <= write_error_addr &&
              write_error_addr < longint'(b.addr) + longint'(b.beats * BEAT_BYTES))
            b.resp = write_error_resp;
          write_bursts++;
          b.due = due_at();
          resp_queue.push_back(b);
        end
      end
      if (wvalid && wready && wlast && data_queue.size() != 0) data_first_bursts++;

      if (bvalid && bready) begin
        void'(resp_queue.pop_front());
        writes_open--;
      end
      if (!bvalid || bready) begin
        if (resp_queue.size() != 0 && resp_queue[0].due <= cycle && coin(valid_percent)) begin
          bid <= DSA_AWID;
          bresp <= resp_queue[0].resp;
          bvalid <= 1'b1;
        end else begin
          bvalid <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) cycle <= cycle + 1;

  // W beats of every address taken, once nothing is left to send
  function automatic bit writes_complete();
    return write_queue.size() == 0 && data_queue.size() == 0;
  endfunction

  function automatic void clear_log();
    ar_log_addr.delete();
    ar_log_beats.delete();
    read_failed = 0;
    written.delete();
    rewrites = 0;
  endfunction

endmodule
