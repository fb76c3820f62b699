`ifndef SYNTHESIS
module dpq_dma_rd_chk
  import dpq_pkg::*;
#(
    parameter int unsigned AXI_DATA_WIDTH = 128,
    parameter int unsigned NUM_QUEUES = 16,
    parameter int unsigned REQ = 3,
    parameter int unsigned USED_W = 7
) (
    input logic                                      clk,
    input logic                                      rst_n,
    input logic [       REQ-1:0]                     cmd_valid,
    input logic [       REQ-1:0]                     cmd_ready,
    input logic [       REQ-1:0][        ADDR_W-1:0] cmd_addr,
    input logic [       REQ-1:0][         LEN_W-1:0] cmd_len,
    input logic [       REQ-1:0][       QUEUE_W-1:0] cmd_queue,
    input logic [       REQ-1:0]                     out_valid,
    input logic [       REQ-1:0]                     out_ready,
    input logic [       REQ-1:0][      STREAM_W-1:0] out_data,
    input logic [       REQ-1:0][STREAM_BYTES_W-1:0] out_nbytes,
    input logic [       REQ-1:0]                     out_last,
    input logic [       REQ-1:0]                     req_abort,
    input logic [       REQ-1:0]                     req_idle,
    input logic [       REQ-1:0][        USED_W-1:0] used,
    input logic [       REQ-1:0][        USED_W-1:0] avail,
    input logic [       REQ-1:0][        USED_W-1:0] region_size,
    input logic [  AXI_ID_W-1:0]                     arid,
    input logic [    ADDR_W-1:0]                     araddr,
    input logic [           7:0]                     arlen,
    input logic [           2:0]                     arsize,
    input logic [           1:0]                     arburst,
    input logic [           3:0]                     arcache,
    input logic [           2:0]                     arprot,
    input logic [AXI_USER_W-1:0]                     aruser,
    input logic                                      arvalid,
    input logic                                      arready,
    input logic [  AXI_ID_W-1:0]                     rid,
    input logic [           1:0]                     rresp,
    input logic                                      rlast,
    input logic                                      rvalid,
    input logic                                      rready
);

  localparam int unsigned BEAT_BYTES = AXI_DATA_WIDTH / 8;
  localparam int unsigned PAGE_BYTES = 4096;
  localparam int unsigned COUNT_W = 8;
  localparam logic [AXI_ID_W-1:0] REQ_ID[3] = '{ARID_DESC, ARID_CTX0, ARID_CTX1};

  logic                                  live;
  logic [(1<<AXI_ID_W)-1:0][COUNT_W-1:0] reads_by_id;
  logic [      COUNT_W-1:0]              reads_total;
  logic                                  ar_fire;
  logic                                  r_end;
  logic [          REQ-1:0]              abort_outstanding;
  logic [          REQ-1:0]              buffer_full;
  logic [          REQ-1:0]              out_stall;

  assign ar_fire = arvalid && arready;
  assign r_end   = rvalid && rready && rlast;

  // cycles after the first reset edge
  always_ff @(posedge clk) live <= rst_n;

  // live is known only from the first clock edge on, also from a random start state
  bit primed = 1'b0;

  initial begin
    @(posedge clk);
    primed <= 1'b1;
  end

  // outstanding bursts by id
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reads_by_id <= '0;
      reads_total <= '0;
    end else begin
      for (int id = 0; id < (1 << AXI_ID_W); id++) begin
        if (ar_fire && arid == AXI_ID_W'(id) && !(r_end && rid == AXI_ID_W'(id))) begin
          reads_by_id[id] <= reads_by_id[id] + 1'b1;
        end else if (!(ar_fire && arid == AXI_ID_W'(id)) && r_end && rid == AXI_ID_W'(id)) begin
          reads_by_id[id] <= reads_by_id[id] - 1'b1;
        end
      end
      reads_total <= reads_total + COUNT_W'(ar_fire) - COUNT_W'(r_end);
    end
  end

  // address channel
  ar_stable :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) arvalid && !arready |=> arvalid && $stable(
      {arid, araddr, arlen, arsize, arburst, arcache, arprot, aruser}
  ));

  ar_form :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) arvalid |-> arsize == 3'($clog2(
      BEAT_BYTES
  )) && arburst == AXI_BURST_INCR && arcache == AXI_CACHE && arprot == AXI_PROT && araddr[$clog2(
      BEAT_BYTES
  )-1:0] == '0);

  ar_beats :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) arvalid |-> 32'(arlen) < AXI_MAX_BEATS);

  ar_page :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) arvalid |-> 32'(araddr[11:0]) + (32'(arlen) + 1) * BEAT_BYTES <= PAGE_BYTES);

  ar_id :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) arvalid |-> arid == ARID_DESC || arid == ARID_CTX0 || arid == ARID_CTX1);

  ar_user :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) arvalid |-> 32'(aruser) < NUM_QUEUES);

  reads_limit :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) 32'(reads_total) <= AXI_MAX_READS);

  // read data is always taken, and only for bursts outstanding
  r_ready :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) live |-> rready);

  r_expected :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) rvalid |-> reads_by_id[rid] != '0);

  reset_quiet :
  assert property (@(posedge clk) primed && !rst_n && !live |-> !arvalid && !rready && out_valid == '0);

  // coverage
  cover_reads_at_limit :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) 32'(reads_total) == AXI_MAX_READS);
  cover_address_stall :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) arvalid && !arready);
  cover_read_error :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) rvalid && rresp != AXI_RESP_OKAY);
  cover_abort_outstanding :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) abort_outstanding != '0);
  cover_buffer_full :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) buffer_full != '0);
  cover_output_stall :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) out_stall != '0);

  for (genvar r = 0; r < REQ; r++) begin : g_req
    assign abort_outstanding[r] = req_abort[r] && reads_by_id[REQ_ID[r]] != '0;
    assign buffer_full[r] = cmd_valid[r] && used[r] == region_size[r];
    assign out_stall[r] = out_valid[r] && !out_ready[r];

    // requests the requester may make
    cmd_form :
    assert property (@(posedge clk) disable iff (!$sampled(
        rst_n
    )) cmd_valid[r] |-> cmd_len[r] != '0 && cmd_len[r] <= LEN_W'(PAGE_BYTES) &&
        cmd_len[r][3:0] == '0 && cmd_addr[r][3:0] == '0 && 32'(cmd_queue[r]) < NUM_QUEUES);

    cmd_stable :
    assert property (@(posedge clk) disable iff (!$sampled(
        rst_n
    ) || req_abort[r]) cmd_valid[r] && !cmd_ready[r] |=> cmd_valid[r] && $stable(
        {cmd_addr[r], cmd_len[r], cmd_queue[r]}
    ));

    // buffer space
    space_reserved :
    assert property (@(posedge clk) disable iff (!$sampled(
        rst_n
    )) used[r] <= region_size[r] && avail[r] <= used[r]);

    // output stream, dropped only by an abort
    out_stable :
    assert property (@(posedge clk) disable iff (!$sampled(
        rst_n
    ) || req_abort[r]) out_valid[r] && !out_ready[r] |=> out_valid[r] && $stable(
        {out_data[r], out_nbytes[r], out_last[r]}
    ));

    out_full_beats :
    assert property (@(posedge clk) disable iff (!$sampled(
        rst_n
    )) out_valid[r] |-> out_nbytes[r] == STREAM_BYTES_W'(STREAM_W / 8));

    out_quiet_in_abort :
    assert property (@(posedge clk) disable iff (!$sampled(rst_n)) req_abort[r] |-> !out_valid[r]);

    // data still arriving for an aborted job must not reach the next one
    abort_until_idle :
    assert property (@(posedge clk) disable iff (!$sampled(
        rst_n
    )) $past(
        rst_n
    ) && $fell(
        req_abort[r]
    ) |-> $past(
        req_idle[r]
    ));

    idle_means_idle :
    assert property (@(posedge clk) disable iff (!$sampled(
        rst_n
    )) req_idle[r] |-> reads_by_id[REQ_ID[r]] == '0 && used[r] == '0 && !out_valid[r]);
  end

endmodule

bind dpq_dma_rd dpq_dma_rd_chk #(
    .AXI_DATA_WIDTH(AXI_DATA_WIDTH),
    .NUM_QUEUES(NUM_QUEUES),
    .REQ(REQ),
    .USED_W(USED_W)
) u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .cmd_valid(cmd_valid),
    .cmd_ready(cmd_ready),
    .cmd_addr(cmd_addr),
    .cmd_len(cmd_len),
    .cmd_queue(cmd_queue),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data(out_data),
    .out_nbytes({ctx1_data.nbytes, ctx0_data.nbytes, fetch_data.nbytes}),
    .out_last(out_last),
    .req_abort(req_abort),
    .req_idle(req_idle),
    .used(used),
    .avail(avail),
    .region_size({REGION_SIZE[2], REGION_SIZE[1], REGION_SIZE[0]}),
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
`endif
