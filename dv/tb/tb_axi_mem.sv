module tb_axi_mem
  import tb_pkg::*;
#(
    parameter int unsigned DATA_W = 128,
    parameter int unsigned USER_W = 5,
    parameter logic [63:0] SEED = 64'h9e37_79b9_7f4a_7c15
) (
    input logic clk,
    input logic rst_n,

    input  logic [       3:0] awid,
    input  logic [      39:0] awaddr,
    input  logic [       7:0] awlen,
    input  logic [USER_W-1:0] awuser,
    input  logic              awvalid,
    output logic              awready,
    input  logic [DATA_W-1:0] wdata,
    input  logic              wlast,
    input  logic              wvalid,
    output logic              wready,
    output logic [       3:0] bid,
    output logic [       1:0] bresp,
    output logic              bvalid,
    input  logic              bready,
    input  logic [       3:0] arid,
    input  logic [      39:0] araddr,
    input  logic [       7:0] arlen,
    input  logic [USER_W-1:0] aruser,
    input  logic              arvalid,
    output logic              arready,
    output logic [       3:0] rid,
    output logic [DATA_W-1:0] rdata,
    output logic [       1:0] rresp,
    output logic              rlast,
    output logic              rvalid,
    input  logic              rready
);

  localparam int unsigned BEAT_BYTES = DATA_W / 8;

  typedef struct {
    logic [3:0]      id;
    longint unsigned addr;
    int unsigned     beats;
    int unsigned     beat;
    int unsigned     user;
    longint unsigned due;
    int unsigned     resp;
    longint unsigned aw_cycle;
  } burst_t;

  typedef struct {
    logic [DATA_W-1:0] data;
    logic              last;
  } beat_t;

  burst_t reads[$];
  burst_t writes[$];
  beat_t wbeats[$];
  burst_t responses[$];
  byte_q_t response_data[$];
  byte_q_t gather;
  int unsigned gather_beat;
  int sending;
  int answering;
  logic [63:0] state;
  logic [63:0] wstate;
  logic [63:0] read_seed;
  logic [63:0] write_seed;

  function automatic longint unsigned beat_addr(burst_t burst);
    return ((burst.addr & ~longint'(BEAT_BYTES - 1)) + burst.beat * BEAT_BYTES) & ADDR_MASK;
  endfunction

  // oldest pending burst of each id whose data is due, chosen at random among ids
  function automatic int choose(ref burst_t list[$], ref logic [63:0] generator);
    int eligible[$];
    bit [15:0] seen;
    seen = '0;
    foreach (list[i]) begin
      if (!seen[list[i].id] && list[i].due <= cycle) eligible.push_back(i);
      seen[list[i].id] = 1'b1;
    end
    if (eligible.size() == 0) return -1;
    return eligible[pick(generator, 0, eligible.size()-1)];
  endfunction

  function automatic logic [DATA_W-1:0] read_beat(burst_t burst);
    logic [DATA_W-1:0] data;
    longint unsigned addr = beat_addr(burst);
    for (int b = 0; b < BEAT_BYTES; b++) begin
      if (burst.resp != 0) data[8*b+:8] = 8'(next_random(state));
      else data[8*b+:8] = mem_read(addr + b);
    end
    return data;
  endfunction

  // read channels
  always @(posedge clk) begin
    if (!rst_n) begin
      state = SEED ^ seed;
      read_seed = seed;
      reads.delete();
      sending = -1;
      arready <= 1'b0;
      rvalid <= 1'b0;
      rlast <= 1'b0;
      rid <= '0;
      rdata <= '0;
      rresp <= '0;
    end else begin
      if (read_seed != seed) begin
        state = SEED ^ seed;
        read_seed = seed;
      end
      if (arvalid && arready) begin
        automatic burst_t burst;
        burst.id = arid;
        burst.addr = araddr;
        burst.beats = arlen + 1;
        burst.beat = 0;
        burst.user = aruser;
        burst.due = cycle + pick(state, rd_latency_min, rd_latency_max) + extra_delay(araddr);
        burst.resp = fault_resp(araddr, burst.beats * BEAT_BYTES, 1);
        trace($sformatf(
              "AR %0d %0d %010h %0d %0d", arid, aruser, araddr, burst.beats * BEAT_BYTES, burst.resp
              ));
        reads.push_back(burst);
      end
      arready <= chance(state, ready_percent[CH_AR]);

      if (rvalid && rready) begin
        if (rlast) trace($sformatf("R %0d", rid));
        reads[sending].beat++;
        if (reads[sending].beat == reads[sending].beats) begin
          reads.delete(sending);
          sending = -1;
        end
      end
      if (!rvalid || rready) begin
        if (sending < 0 || interleave) sending = choose(reads, state);
        if (sending >= 0 && chance(state, ready_percent[CH_R])) begin
          rvalid <= 1'b1;
          rid <= reads[sending].id;
          rdata <= read_beat(reads[sending]);
          rresp <= 2'(reads[sending].resp);
          rlast <= reads[sending].beat == reads[sending].beats - 1;
        end else begin
          rvalid <= 1'b0;
          if (interleave) sending = -1;
        end
      end
    end
  end

  // write channels
  always @(posedge clk) begin
    if (!rst_n) begin
      wstate = ~SEED ^ seed;
      write_seed = seed;
      writes.delete();
      wbeats.delete();
      responses.delete();
      response_data.delete();
      gather.delete();
      gather_beat = 0;
      answering   = -1;
      awready <= 1'b0;
      wready <= 1'b0;
      bvalid <= 1'b0;
      bid <= '0;
      bresp <= '0;
    end else begin
      if (write_seed != seed) begin
        wstate = ~SEED ^ seed;
        write_seed = seed;
      end
      if (awvalid && awready) begin
        automatic burst_t burst;
        burst.id = awid;
        burst.addr = awaddr;
        burst.beats = awlen + 1;
        burst.beat = 0;
        burst.user = awuser;
        burst.aw_cycle = cycle;
        writes.push_back(burst);
      end
      if (wvalid && wready) begin
        automatic beat_t beat;
        beat.data = wdata;
        beat.last = wlast;
        wbeats.push_back(beat);
      end
      awready <= chance(wstate, ready_percent[CH_AW]);
      wready  <= chance(wstate, ready_percent[CH_W]);

      // pair write data with addresses in order
      while (writes.size() > 0 && wbeats.size() > 0) begin
        automatic beat_t beat = wbeats.pop_front();
        automatic bit final_beat = gather_beat == writes[0].beats - 1;
        if (beat.last != final_beat)
          fail($sformatf(
               "WLAST %0d on beat %0d of a %0d-beat burst to %010h",
               beat.last,
               gather_beat,
               writes[0].beats,
               writes[0].addr
               ));
        for (int b = 0; b < BEAT_BYTES; b++) gather.push_back(beat.data[8*b+:8]);
        gather_beat++;
        if (final_beat || beat.last) begin
          automatic burst_t burst = writes.pop_front();
          automatic longint unsigned base = burst.addr & ~longint'(BEAT_BYTES - 1);
          burst.resp = fault_resp(base, gather.size(), 2);
          if (burst.resp == 0) foreach (gather[i]) mem_write(base + i, gather[i]);
          burst.due = cycle + pick(wstate, wr_latency_min, wr_latency_max) + extra_delay(base);
          responses.push_back(burst);
          response_data.push_back(gather);
          gather.delete();
          gather_beat = 0;
        end
      end

      if (bvalid && bready) begin
        automatic byte_q_t data = response_data[answering];
        write_done(responses[answering].id, responses[answering].user, responses[answering].addr,
                   data, responses[answering].resp, responses[answering].aw_cycle);
        responses.delete(answering);
        response_data.delete(answering);
        answering = -1;
      end
      if (!bvalid || bready) begin
        answering = choose(responses, wstate);
        if (answering >= 0 && chance(wstate, ready_percent[CH_B])) begin
          bvalid <= 1'b1;
          bid <= responses[answering].id;
          bresp <= 2'(responses[answering].resp);
        end else begin
          bvalid <= 1'b0;
          answering = -1;
        end
      end
    end
  end

endmodule
