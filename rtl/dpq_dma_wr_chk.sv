`ifndef SYNTHESIS
module dpq_dma_wr_chk
  import dpq_pkg::*;
#(
    parameter int unsigned AXI_DATA_WIDTH = 128,
    parameter int unsigned NUM_QUEUES = 16,
    parameter int unsigned RING_W = 4,
    parameter int unsigned BURST_W = 4
) (
    input logic                                            clk,
    input logic                                            rst_n,
    input logic [         NUM_CTX-1:0]                     cmd_valid,
    input logic [         NUM_CTX-1:0]                     cmd_ready,
    input logic [         NUM_CTX-1:0][        ADDR_W-1:0] cmd_addr,
    input logic [         NUM_CTX-1:0][         LEN_W-1:0] cmd_len,
    input logic [         NUM_CTX-1:0][       QUEUE_W-1:0] cmd_queue,
    input logic [         NUM_CTX-1:0]                     in_valid,
    input logic [         NUM_CTX-1:0]                     in_ready,
    input logic [         NUM_CTX-1:0][STREAM_BYTES_W-1:0] in_nbytes,
    input logic [         NUM_CTX-1:0]                     ctx_abort,
    input logic [         NUM_CTX-1:0]                     ctx_idle,
    input logic [         NUM_CTX-1:0]                     ctx_err,
    input logic [         NUM_CTX-1:0][          RING_W:0] ring_write,
    input logic [         NUM_CTX-1:0][          RING_W:0] ring_read,
    input logic [         NUM_CTX-1:0][          RING_W:0] ring_issued,
    input logic [         NUM_CTX-1:0]                     aw_grant,
    input logic [         NUM_CTX-1:0][       BURST_W-1:0] aw_entries,
    input logic                                            rec_valid,
    input logic                                            rec_ready,
    input logic [          ADDR_W-1:0]                     rec_addr,
    input logic [         QUEUE_W-1:0]                     rec_queue,
    input logic                                            rec_rsp_valid,
    input logic                                            rec_rsp_err,
    input logic [        AXI_ID_W-1:0]                     awid,
    input logic [          ADDR_W-1:0]                     awaddr,
    input logic [                 7:0]                     awlen,
    input logic [                 2:0]                     awsize,
    input logic [                 1:0]                     awburst,
    input logic [                 3:0]                     awcache,
    input logic [                 2:0]                     awprot,
    input logic [      AXI_USER_W-1:0]                     awuser,
    input logic                                            awvalid,
    input logic                                            awready,
    input logic [  AXI_DATA_WIDTH-1:0]                     wdata,
    input logic [AXI_DATA_WIDTH/8-1:0]                     wstrb,
    input logic                                            wlast,
    input logic                                            wvalid,
    input logic                                            wready,
    input logic [        AXI_ID_W-1:0]                     bid,
    input logic [                 1:0]                     bresp,
    input logic                                            bvalid,
    input logic                                            bready
);

  localparam int unsigned BEAT_BYTES = AXI_DATA_WIDTH / 8;
  localparam int unsigned PAGE_BYTES = 4096;
  localparam int unsigned RING = 1 << RING_W;
  localparam int unsigned COUNT_W = 8;
  localparam int unsigned ORDER = 8;
  localparam int unsigned ORDER_W = $clog2(ORDER);
  localparam logic [AXI_ID_W-1:0] CTX_ID[NUM_CTX] = '{AWID_CTX0, AWID_CTX1};

  logic                                  live;
  logic                                  aw_new;
  logic                                  aw_held;
  logic                                  aw_fire;
  logic                                  w_fire;
  logic                                  b_fire;
  logic [(1<<AXI_ID_W)-1:0][COUNT_W-1:0] writes_by_id;
  logic [      COUNT_W-1:0]              records_open;
  logic [        ORDER-1:0][        7:0] order_len;
  logic [      ORDER_W-1:0]              order_head;
  logic [      ORDER_W-1:0]              order_tail;
  logic [        ORDER_W:0]              order_count;
  logic [              7:0]              w_beat;
  logic [              7:0]              w_len;
  logic [      NUM_CTX-1:0]              abort_outstanding;
  logic [      NUM_CTX-1:0]              ring_full;

  assign aw_new  = awvalid && !aw_held;
  assign aw_fire = awvalid && awready;
  assign w_fire  = wvalid && wready;
  assign b_fire  = bvalid && bready;

  always_ff @(posedge clk) live <= rst_n;

  // live is known only from the first clock edge on, also from a random start state
  bit primed = 1'b0;

  initial begin
    @(posedge clk);
    primed <= 1'b1;
  end

  assign w_len = (order_count != '0) ? order_len[order_head] : awlen;

  // bursts by address order, counted from the cycle each address is offered
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_held <= 1'b0;
      order_head <= '0;
      order_tail <= '0;
      order_count <= '0;
      w_beat <= '0;
    end else begin
      aw_held <= awvalid && !awready;
      if (aw_new) begin
        order_len[order_tail] <= awlen;
        order_tail <= order_tail + 1'b1;
      end
      if (w_fire) begin
        w_beat <= wlast ? '0 : w_beat + 1'b1;
        if (wlast) order_head <= order_head + 1'b1;
      end
      order_count <= order_count + (ORDER_W + 1)'(aw_new) - (ORDER_W + 1)'(w_fire && wlast);
    end
  end

  // responses owed by id
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      writes_by_id <= '0;
      records_open <= '0;
    end else begin
      for (int id = 0; id < (1 << AXI_ID_W); id++) begin
        if (aw_fire && awid == AXI_ID_W'(id) && !(b_fire && bid == AXI_ID_W'(id))) begin
          writes_by_id[id] <= writes_by_id[id] + 1'b1;
        end else if (!(aw_fire && awid == AXI_ID_W'(id)) && b_fire && bid == AXI_ID_W'(id)) begin
          writes_by_id[id] <= writes_by_id[id] - 1'b1;
        end
      end
      records_open <= records_open + COUNT_W'(rec_valid && rec_ready) - COUNT_W'(rec_rsp_valid);
    end
  end

  // address channel
  aw_stable :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) awvalid && !awready |=> awvalid && $stable(
      {awid, awaddr, awlen, awsize, awburst, awcache, awprot, awuser}
  ));

  aw_form :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) awvalid |-> awsize == 3'($clog2(
      BEAT_BYTES
  )) && awburst == AXI_BURST_INCR && awcache == AXI_CACHE && awprot == AXI_PROT && awaddr[$clog2(
      BEAT_BYTES
  )-1:0] == '0 && 32'(awuser) < NUM_QUEUES);

  aw_beats :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) awvalid |-> 32'(awlen) < AXI_MAX_BEATS);

  aw_page :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) awvalid |-> 32'(awaddr[11:0]) + (32'(awlen) + 1) * BEAT_BYTES <= PAGE_BYTES);

  aw_id :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) awvalid |-> awid == AWID_CTX0 || awid == AWID_CTX1 || awid == AWID_REC);

  aw_record :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) awvalid && awid == AWID_REC |-> (32'(awlen) + 1) * BEAT_BYTES == REC_BYTES);

  // write data follows address order, never ahead of its address
  w_stable :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) wvalid && !wready |=> wvalid && $stable(
      {wdata, wlast}
  ));

  w_strobes :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) wvalid |-> wstrb == '1);

  w_after_address :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) wvalid |-> order_count != '0 || aw_new);

  w_last :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) w_fire |-> wlast == (w_beat == w_len));

  order_bound :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) 32'(order_count) < ORDER);

  // responses
  b_ready :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) live |-> bready);

  b_expected :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) bvalid |-> writes_by_id[bid] != '0);

  rec_response :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) rec_rsp_valid |-> records_open != '0 && $past(
      b_fire && bid == AWID_REC
  ) && rec_rsp_err == $past(
      bresp != AXI_RESP_OKAY
  ));

  rec_form :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) rec_valid |-> rec_addr[$clog2(
      REC_BYTES
  )-1:0] == '0 && 32'(rec_queue) < NUM_QUEUES);

  rec_stable :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) rec_valid && !rec_ready |=> rec_valid && $stable(
      {rec_addr, rec_queue}
  ));

  reset_quiet :
  assert property (@(posedge clk) primed && !rst_n && !live |-> !awvalid && !wvalid && !bready);

  // coverage
  cover_record_error :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) rec_rsp_valid && rec_rsp_err);
  cover_data_error :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) ctx_err != '0);
  cover_abort_outstanding :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) abort_outstanding != '0);
  cover_ring_full :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) ring_full != '0);
  cover_address_stall :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) awvalid && !awready);
  cover_data_stall :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) wvalid && !wready);
  cover_record_waits :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) rec_valid && !rec_ready);

  for (genvar c = 0; c < NUM_CTX; c++) begin : g_ctx
    assign abort_outstanding[c] = ctx_abort[c] && writes_by_id[CTX_ID[c]] != '0;
    assign ring_full[c] = (RING_W + 1)'(ring_write[c] - ring_read[c]) == (RING_W + 1)'(RING);

    cmd_form :
    assert property (@(posedge clk) disable iff (!$sampled(
        rst_n
    )) cmd_valid[c] |-> cmd_len[c] != '0 && cmd_len[c] <= LEN_W'(PAGE_BYTES) &&
        cmd_len[c][3:0] == '0 && cmd_addr[c][3:0] == '0 && 32'(cmd_queue[c]) < NUM_QUEUES);

    cmd_stable :
    assert property (@(posedge clk) disable iff (!$sampled(
        rst_n
    ) || ctx_abort[c]) cmd_valid[c] && !cmd_ready[c] |=> cmd_valid[c] && $stable(
        {cmd_addr[c], cmd_len[c], cmd_queue[c]}
    ));

    in_full_beats :
    assert property (@(posedge clk) disable iff (!$sampled(
        rst_n
    )) in_valid[c] |-> in_nbytes[c] == STREAM_BYTES_W'(STREAM_W / 8));

    in_closed_in_abort :
    assert property (@(posedge clk) disable iff (!$sampled(rst_n)) ctx_abort[c] |-> !in_ready[c]);

    // a burst is stored whole before its address goes out
    burst_stored :
    assert property (@(posedge clk) disable iff (!$sampled(
        rst_n
    )) aw_grant[c] |-> (RING_W + 1)'(ring_write[c] - ring_issued[c]) >=
        (RING_W + 1)'(aw_entries[c]));

    ring_bound :
    assert property (@(posedge clk) disable iff (!$sampled(
        rst_n
    )) (RING_W + 1)'(ring_write[c] - ring_read[c]) <= (RING_W + 1)'(RING) && (RING_W + 1)
        '(ring_issued[c] - ring_read[c]) <= (RING_W + 1)'(ring_write[c] - ring_read[c]));

    err_from_response :
    assert property (@(posedge clk) disable iff (!$sampled(
        rst_n
    )) ctx_err[c] |-> $past(
        b_fire && bid == CTX_ID[c] && bresp != AXI_RESP_OKAY
    ));

    abort_until_idle :
    assert property (@(posedge clk) disable iff (!$sampled(
        rst_n
    )) $past(
        rst_n
    ) && $fell(
        ctx_abort[c]
    ) |-> $past(
        ctx_idle[c]
    ));

    idle_means_idle :
    assert property (@(posedge clk) disable iff (!$sampled(
        rst_n
    )) ctx_idle[c] |-> writes_by_id[CTX_ID[c]] == '0 && ring_write[c] == ring_read[c]);
  end

endmodule

bind dpq_dma_wr dpq_dma_wr_chk #(
    .AXI_DATA_WIDTH(AXI_DATA_WIDTH),
    .NUM_QUEUES(NUM_QUEUES),
    .RING_W(RING_W),
    .BURST_W(BURST_W)
) u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .cmd_valid(cmd_valid),
    .cmd_ready(cmd_ready),
    .cmd_addr(cmd_addr),
    .cmd_len(cmd_len),
    .cmd_queue(cmd_queue),
    .in_valid(in_valid),
    .in_ready(in_ready),
    .in_nbytes({ctx1_data.nbytes, ctx0_data.nbytes}),
    .ctx_abort(ctx_abort),
    .ctx_idle(ctx_idle),
    .ctx_err(ctx_err),
    .ring_write(ring_write),
    .ring_read(ring_read),
    .ring_issued(ring_issued),
    .aw_grant(aw_grant[NUM_CTX-1:0]),
    .aw_entries(aw_entries[NUM_CTX-1:0]),
    .rec_valid(rec.valid),
    .rec_ready(rec.ready),
    .rec_addr(rec.addr),
    .rec_queue(rec.queue),
    .rec_rsp_valid(rec.rsp_valid),
    .rec_rsp_err(rec.rsp_err),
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
    .bready(m_axi_bready)
);
`endif
