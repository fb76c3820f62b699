module dpq_dsa_dma
  import dpq_dsa_pkg::*;
#(
    parameter int unsigned AXI_DATA_WIDTH = 128
) (
    input  logic                                     clk,
    input  logic                                     rst_n,
           dpq_dsa_dma_if.dma                        dma,
           dpq_stream_if.src                         rd,
           dpq_stream_if.snk                         wr,
    output logic              [    DSA_AXI_ID_W-1:0] m_axi_awid,
    output logic              [      DSA_ADDR_W-1:0] m_axi_awaddr,
    output logic              [                 7:0] m_axi_awlen,
    output logic              [                 2:0] m_axi_awsize,
    output logic              [                 1:0] m_axi_awburst,
    output logic              [                 3:0] m_axi_awcache,
    output logic              [                 2:0] m_axi_awprot,
    output logic              [  DSA_AXI_USER_W-1:0] m_axi_awuser,
    output logic                                     m_axi_awvalid,
    input  logic                                     m_axi_awready,
    output logic              [  AXI_DATA_WIDTH-1:0] m_axi_wdata,
    output logic              [AXI_DATA_WIDTH/8-1:0] m_axi_wstrb,
    output logic                                     m_axi_wlast,
    output logic                                     m_axi_wvalid,
    input  logic                                     m_axi_wready,
    input  logic              [    DSA_AXI_ID_W-1:0] m_axi_bid,
    input  logic              [                 1:0] m_axi_bresp,
    input  logic                                     m_axi_bvalid,
    output logic                                     m_axi_bready,
    output logic              [    DSA_AXI_ID_W-1:0] m_axi_arid,
    output logic              [      DSA_ADDR_W-1:0] m_axi_araddr,
    output logic              [                 7:0] m_axi_arlen,
    output logic              [                 2:0] m_axi_arsize,
    output logic              [                 1:0] m_axi_arburst,
    output logic              [                 3:0] m_axi_arcache,
    output logic              [                 2:0] m_axi_arprot,
    output logic              [  DSA_AXI_USER_W-1:0] m_axi_aruser,
    output logic                                     m_axi_arvalid,
    input  logic                                     m_axi_arready,
    input  logic              [    DSA_AXI_ID_W-1:0] m_axi_rid,
    input  logic              [  AXI_DATA_WIDTH-1:0] m_axi_rdata,
    input  logic              [                 1:0] m_axi_rresp,
    input  logic                                     m_axi_rlast,
    input  logic                                     m_axi_rvalid,
    output logic                                     m_axi_rready
);

  localparam int unsigned BYTE_COUNT_W = $clog2(AXI_DATA_WIDTH / 8) + 1;

  logic                          halt;
  logic                          bus_error;
  logic                          fault_latched;
  logic                          draining;
  logic                          fault_now;
  logic                          rd_fault;
  dsa_bus_e                      rd_fault_code;
  logic                          rd_idle;
  logic                          rd_outstanding;
  logic                          wr_fault;
  dsa_bus_e                      wr_fault_code;
  logic                          wr_idle;
  logic                          wr_outstanding;
  logic                          pack_idle;
  logic                          item_valid;
  logic                          item_ready;
  logic     [AXI_DATA_WIDTH-1:0] item_data;
  logic     [  BYTE_COUNT_W-1:0] item_bytes;
  logic                          item_last;
  logic                          err_q;
  dsa_bus_e                      err_code_q;

  // an error stops the engine until the sequencer's abort, and an abort until nothing is
  // outstanding, so that late responses never meet a new job
  assign fault_now = rd_fault || wr_fault;
  assign halt = dma.abort || fault_latched || draining || fault_now;

  // the error response holds back both address channels in its own cycle, because fault rises
  // only a cycle later, from the response registers
  assign bus_error = (m_axi_rvalid && m_axi_rready && m_axi_rresp[1]) ||
      (m_axi_bvalid && m_axi_bready && m_axi_bresp[1]);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fault_latched <= 1'b0;
      draining <= 1'b0;
      err_q <= 1'b0;
      err_code_q <= DSA_BUS_NONE;
    end else begin
      err_q <= fault_now && !dma.abort && !fault_latched && !draining;
      if (fault_now && !dma.abort && !fault_latched && !draining) begin
        err_code_q <= rd_fault ? rd_fault_code : wr_fault_code;
      end
      if (dma.abort) begin
        fault_latched <= 1'b0;
      end else if (fault_now && !draining) begin
        fault_latched <= 1'b1;
      end
      if (dma.abort) begin
        draining <= 1'b1;
      end else if (!rd_outstanding && !wr_outstanding) begin
        draining <= 1'b0;
      end
    end
  end

  assign dma.err = err_q;
  assign dma.err_code = err_code_q;
  assign dma.idle = rd_idle && pack_idle && wr_idle;

  dpq_dsa_dma_rd #(
      .AXI_DATA_WIDTH(AXI_DATA_WIDTH)
  ) u_rd (
      .clk(clk),
      .rst_n(rst_n),
      .halt(halt),
      .bus_error(bus_error),
      .stream_id(dma.stream_id),
      .seg_valid(dma.rd_valid),
      .seg_ready(dma.rd_ready),
      .seg_addr(dma.rd_addr),
      .seg_len(dma.rd_len),
      .seg_prefix(dma.rd_prefix),
      .seg_prefix_data(dma.rd_prefix_data),
      .seg_last(dma.rd_last),
      .item_valid(item_valid),
      .item_ready(item_ready),
      .item_data(item_data),
      .item_bytes(item_bytes),
      .item_last(item_last),
      .fault(rd_fault),
      .fault_code(rd_fault_code),
      .idle(rd_idle),
      .outstanding(rd_outstanding),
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
      .m_axi_rready(m_axi_rready)
  );

  dpq_dsa_dma_pack #(
      .AXI_DATA_WIDTH(AXI_DATA_WIDTH)
  ) u_pack (
      .clk(clk),
      .rst_n(rst_n),
      .flush(dma.abort || draining),
      .stop(fault_latched || fault_now),
      .item_valid(item_valid),
      .item_ready(item_ready),
      .item_data(item_data),
      .item_bytes(item_bytes),
      .item_last(item_last),
      .out_valid(rd.valid),
      .out_ready(rd.ready),
      .out_data(rd.data),
      .out_nbytes(rd.nbytes),
      .out_last(rd.last),
      .idle(pack_idle)
  );

  // sigma beats are full but the last, whose end the command length already gives
  logic unused_wr;
  assign unused_wr = ^{wr.nbytes, wr.last};

  dpq_dsa_dma_wr #(
      .AXI_DATA_WIDTH(AXI_DATA_WIDTH)
  ) u_wr (
      .clk(clk),
      .rst_n(rst_n),
      .halt(halt),
      .bus_error(bus_error),
      .stream_id(dma.stream_id),
      .cmd_valid(dma.wr_valid),
      .cmd_ready(dma.wr_ready),
      .cmd_addr(dma.wr_addr),
      .cmd_len(dma.wr_len),
      .done(dma.wr_done),
      .in_valid(wr.valid),
      .in_ready(wr.ready),
      .in_data(wr.data),
      .fault(wr_fault),
      .fault_code(wr_fault_code),
      .idle(wr_idle),
      .outstanding(wr_outstanding),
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
      .m_axi_bready(m_axi_bready)
  );

endmodule
