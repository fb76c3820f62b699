`ifndef SYNTHESIS
module dpq_dsa_dma_chk
  import dpq_dsa_pkg::*;
  import dpq_pkg::STREAM_W;
  import dpq_pkg::STREAM_BYTES_W;
#(
    parameter int unsigned AXI_DATA_WIDTH = 128
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        halt,
    input logic                        flush,
    input logic [  DSA_AXI_USER_W-1:0] stream_id,
    input logic                        abort,
    input logic                        idle,
    input logic                        err,
    input logic                        seg_ready,
    input logic                        cmd_ready,
    input logic                        ar_take,
    input logic                        aw_take,
    input logic                        rd_valid,
    input logic                        rd_ready,
    input logic [        STREAM_W-1:0] rd_data,
    input logic [  STREAM_BYTES_W-1:0] rd_nbytes,
    input logic                        rd_last,
    input logic                        wr_valid,
    input logic                        wr_ready,
    input logic [  STREAM_BYTES_W-1:0] wr_nbytes,
    input logic                        wr_last,
    input logic                        wr_take,
    input logic                        wr_final,
    input logic [                 3:0] wr_final_bytes,
    input logic [      DSA_ADDR_W-1:0] araddr,
    input logic [                 7:0] arlen,
    input logic [                 2:0] arsize,
    input logic [  DSA_AXI_USER_W-1:0] aruser,
    input logic                        arvalid,
    input logic                        arready,
    input logic                        rvalid,
    input logic                        rready,
    input logic [                 1:0] rresp,
    input logic                        rlast,
    input logic [      DSA_ADDR_W-1:0] awaddr,
    input logic [                 7:0] awlen,
    input logic [                 2:0] awsize,
    input logic [  DSA_AXI_USER_W-1:0] awuser,
    input logic                        awvalid,
    input logic                        awready,
    input logic [  AXI_DATA_WIDTH-1:0] wdata,
    input logic [AXI_DATA_WIDTH/8-1:0] wstrb,
    input logic                        wlast,
    input logic                        wvalid,
    input logic                        wready,
    input logic [                 1:0] bresp,
    input logic                        bvalid,
    input logic                        bready
);

  localparam int unsigned BEAT_BYTES = AXI_DATA_WIDTH / 8;
  localparam int unsigned PAGE_BYTES = 4096;
  localparam int unsigned COUNT_W = 8;

  logic               ar_fire;
  logic               r_end;
  logic               aw_fire;
  logic               w_fire;
  logic               w_end;
  logic               b_fire;
  logic               r_error;
  logic               b_error;
  logic [COUNT_W-1:0] reads_open;
  logic [COUNT_W-1:0] writes_open;
  logic [COUNT_W-1:0] w_lasts_open;
  logic               stopped;
  logic               bus_failed;
  logic               flush_q;

  assign ar_fire = arvalid && arready;
  assign r_end   = rvalid && rready && rlast;
  assign aw_fire = awvalid && awready;
  assign w_fire  = wvalid && wready;
  assign w_end   = w_fire && wlast;
  assign b_fire  = bvalid && bready;
  assign r_error = rvalid && rready && rresp[1];
  assign b_error = b_fire && bresp[1];

  // transactions accepted and not yet ended, write addresses and last data beats apart because
  // a burst's data may go ahead of its address
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reads_open   <= '0;
      writes_open  <= '0;
      w_lasts_open <= '0;
    end else begin
      reads_open   <= reads_open + COUNT_W'(ar_fire) - COUNT_W'(r_end);
      writes_open  <= writes_open + COUNT_W'(aw_fire) - COUNT_W'(b_fire);
      w_lasts_open <= w_lasts_open + COUNT_W'(w_end) - COUNT_W'(b_fire);
    end
  end

  // from an error to the sequencer's abort
  always_ff @(posedge clk) begin
    if (!rst_n || abort) begin
      stopped <= 1'b0;
    end else if (err) begin
      stopped <= 1'b1;
    end
  end

  // from an error response to the end of the abort after it, drain included
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bus_failed <= 1'b0;
      flush_q <= 1'b0;
    end else begin
      flush_q <= flush;
      if (r_error || b_error) begin
        bus_failed <= 1'b1;
      end else if (flush_q && !flush) begin
        bus_failed <= 1'b0;
      end
    end
  end

  // nothing is offered or taken in reset
  a_quiet_in_reset :
  assert property (@(posedge clk) !rst_n |-> !arvalid && !awvalid && !wvalid && !rready && !bready
      && !rd_valid && !wr_ready && !seg_ready && !cmd_ready);

  // address and data hold until taken
  a_ar_hold :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) arvalid && !arready |=> arvalid && $stable(
      araddr
  ) && $stable(
      arlen
  ) && $stable(
      aruser
  ));
  a_aw_hold :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) awvalid && !awready |=> awvalid && $stable(
      awaddr
  ) && $stable(
      awlen
  ) && $stable(
      awuser
  ));
  a_w_hold :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) wvalid && !wready |=> wvalid && $stable(
      wdata
  ) && $stable(
      wstrb
  ) && $stable(
      wlast
  ));

  // at most eight reads outstanding
  a_reads_bounded :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) reads_open <= COUNT_W'(DSA_AXI_MAX_READS));

  // bursts of full beats, at most 128 bytes, within one 4 KB page
  a_ar_shape :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) arvalid |-> arsize == 3'($clog2(
      BEAT_BYTES
  )) && (araddr % DSA_ADDR_W'(BEAT_BYTES)) == '0 && (32'(arlen) + 1) * BEAT_BYTES <=
      DSA_AXI_MAX_BYTES && 32'(araddr[11:0]) + (32'(arlen) + 1) * BEAT_BYTES <= PAGE_BYTES);
  a_aw_shape :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) awvalid |-> awsize == 3'($clog2(
      BEAT_BYTES
  )) && (awaddr % DSA_ADDR_W'(BEAT_BYTES)) == '0 && (32'(awlen) + 1) * BEAT_BYTES <=
      DSA_AXI_MAX_BYTES && 32'(awaddr[11:0]) + (32'(awlen) + 1) * BEAT_BYTES <= PAGE_BYTES);

  // the job's stream id on every request
  a_ar_user :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) ar_fire |-> aruser == stream_id);
  a_aw_user :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) aw_fire |-> awuser == stream_id);

  // a response only after its address and its last data beat, in either order
  a_b_after_w :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) b_fire |-> writes_open != '0 && w_lasts_open != '0);

  // no new request from an error to the abort
  a_no_request_after_error :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) stopped |-> !ar_take && !aw_take);
  a_no_request_in_halt :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) halt |-> !ar_take && !aw_take);

  // no address rises after the cycle of an error response, and one on offer waits for its ready
  a_no_address_after_bus_error :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) bus_failed && $past(
      rst_n
  ) |-> (!arvalid || $past(
      arvalid && !arready
  )) && (!awvalid || $past(
      awvalid && !awready
  )));

  // idle means nothing outstanding on the bus
  a_idle_quiet :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) idle |-> !arvalid && !awvalid && !wvalid && reads_open == '0 && writes_open == '0);

  a_err_pulse :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) err |=> !err);

  // packed beats: full but the last, an offered beat held until taken or aborted, and no new one
  // from an error to the abort
  a_rd_full_beats :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) rd_valid |-> rd_nbytes <= STREAM_BYTES_W'(8) && (rd_last || rd_nbytes == STREAM_BYTES_W'(8)));
  a_rd_hold :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) rd_valid && !rd_ready |=> flush || (rd_valid && $stable(
      rd_data
  ) && $stable(
      rd_nbytes
  ) && $stable(
      rd_last
  )));
  a_rd_flush_quiet :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) flush |-> !rd_valid);
  a_rd_none_after_error :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) $past(
      rst_n
  ) && stopped && rd_valid |-> $past(
      rd_valid && !rd_ready
  ));

  // sigma beats are full but the final one, which carries last and the command's end
  a_wr_last_at_end :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) wr_take |-> wr_last == wr_final);
  a_wr_full_beats :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) wr_take |-> wr_nbytes == (wr_final ? STREAM_BYTES_W'(wr_final_bytes) : STREAM_BYTES_W'(8)));

  c_eight_reads :
  cover property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) reads_open == COUNT_W'(DSA_AXI_MAX_READS));
  c_error :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) err);
  c_partial_strobe :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) w_fire && wstrb != '1);
  c_rd_held_over_error :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) stopped && rd_valid);
  c_wr_valid :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) wr_valid && !wr_ready);

endmodule

bind dpq_dsa_dma dpq_dsa_dma_chk #(
    .AXI_DATA_WIDTH(AXI_DATA_WIDTH)
) u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .halt(halt),
    .flush(dma.abort || draining),
    .stream_id(dma.stream_id),
    .abort(dma.abort),
    .idle(dma.idle),
    .err(dma.err),
    .seg_ready(dma.rd_ready),
    .cmd_ready(dma.wr_ready),
    .ar_take(u_rd.ar_take),
    .aw_take(u_wr.aw_take),
    .rd_valid(rd.valid),
    .rd_ready(rd.ready),
    .rd_data(rd.data),
    .rd_nbytes(rd.nbytes),
    .rd_last(rd.last),
    .wr_valid(wr.valid),
    .wr_ready(wr.ready),
    .wr_nbytes(wr.nbytes),
    .wr_last(wr.last),
    .wr_take(u_wr.take),
    .wr_final(u_wr.burst_push && u_wr.asm_left == 16'(u_wr.asm_bytes)),
    .wr_final_bytes(4'(((u_wr.asm_bytes - 1'b1) & 8'h07) + 1'b1)),
    .araddr(m_axi_araddr),
    .arlen(m_axi_arlen),
    .arsize(m_axi_arsize),
    .aruser(m_axi_aruser),
    .arvalid(m_axi_arvalid),
    .arready(m_axi_arready),
    .rvalid(m_axi_rvalid),
    .rready(m_axi_rready),
    .rresp(m_axi_rresp),
    .rlast(m_axi_rlast),
    .awaddr(m_axi_awaddr),
    .awlen(m_axi_awlen),
    .awsize(m_axi_awsize),
    .awuser(m_axi_awuser),
    .awvalid(m_axi_awvalid),
    .awready(m_axi_awready),
    .wdata(m_axi_wdata),
    .wstrb(m_axi_wstrb),
    .wlast(m_axi_wlast),
    .wvalid(m_axi_wvalid),
    .wready(m_axi_wready),
    .bresp(m_axi_bresp),
    .bvalid(m_axi_bvalid),
    .bready(m_axi_bready)
);
`endif
