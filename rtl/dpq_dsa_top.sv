module dpq_dsa_top
  import dpq_dsa_pkg::*;
#(
    parameter int unsigned AXI_DATA_WIDTH = 128,
    parameter int unsigned MIN_LOOP_LIMIT = DSA_LOOP_LIMIT_FLOOR
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic [ DSA_AXIL_ADDR_W-1:0] s_axil_awaddr,
    input  logic [                 2:0] s_axil_awprot,
    input  logic                        s_axil_awvalid,
    output logic                        s_axil_awready,
    input  logic [ DSA_AXIL_DATA_W-1:0] s_axil_wdata,
    input  logic [                 3:0] s_axil_wstrb,
    input  logic                        s_axil_wvalid,
    output logic                        s_axil_wready,
    output logic [                 1:0] s_axil_bresp,
    output logic                        s_axil_bvalid,
    input  logic                        s_axil_bready,
    input  logic [ DSA_AXIL_ADDR_W-1:0] s_axil_araddr,
    input  logic [                 2:0] s_axil_arprot,
    input  logic                        s_axil_arvalid,
    output logic                        s_axil_arready,
    output logic [ DSA_AXIL_DATA_W-1:0] s_axil_rdata,
    output logic [                 1:0] s_axil_rresp,
    output logic                        s_axil_rvalid,
    input  logic                        s_axil_rready,
    output logic [    DSA_AXI_ID_W-1:0] m_axi_awid,
    output logic [      DSA_ADDR_W-1:0] m_axi_awaddr,
    output logic [                 7:0] m_axi_awlen,
    output logic [                 2:0] m_axi_awsize,
    output logic [                 1:0] m_axi_awburst,
    output logic [                 3:0] m_axi_awcache,
    output logic [                 2:0] m_axi_awprot,
    output logic [  DSA_AXI_USER_W-1:0] m_axi_awuser,
    output logic                        m_axi_awvalid,
    input  logic                        m_axi_awready,
    output logic [  AXI_DATA_WIDTH-1:0] m_axi_wdata,
    output logic [AXI_DATA_WIDTH/8-1:0] m_axi_wstrb,
    output logic                        m_axi_wlast,
    output logic                        m_axi_wvalid,
    input  logic                        m_axi_wready,
    input  logic [    DSA_AXI_ID_W-1:0] m_axi_bid,
    input  logic [                 1:0] m_axi_bresp,
    input  logic                        m_axi_bvalid,
    output logic                        m_axi_bready,
    output logic [    DSA_AXI_ID_W-1:0] m_axi_arid,
    output logic [      DSA_ADDR_W-1:0] m_axi_araddr,
    output logic [                 7:0] m_axi_arlen,
    output logic [                 2:0] m_axi_arsize,
    output logic [                 1:0] m_axi_arburst,
    output logic [                 3:0] m_axi_arcache,
    output logic [                 2:0] m_axi_arprot,
    output logic [  DSA_AXI_USER_W-1:0] m_axi_aruser,
    output logic                        m_axi_arvalid,
    input  logic                        m_axi_arready,
    input  logic [    DSA_AXI_ID_W-1:0] m_axi_rid,
    input  logic [  AXI_DATA_WIDTH-1:0] m_axi_rdata,
    input  logic [                 1:0] m_axi_rresp,
    input  logic                        m_axi_rlast,
    input  logic                        m_axi_rvalid,
    output logic                        m_axi_rready,
    input  logic                        drbg_valid,
    input  logic [      DSA_DRBG_W-1:0] drbg_data,
    output logic                        drbg_ready,
    output logic                        irq
);

  // register file and sequencer
  dpq_dsa_job_if job ();

  // sequencer and DMA
  dpq_dsa_dma_if dma ();
  dpq_stream_if dma_rd ();
  dpq_stream_if dma_wr ();

  // Keccak unit
  dpq_cmd_if kec_cmd ();
  dpq_stream_if kec_absorb ();
  dpq_stream_if kec_squeeze ();
  logic kec_stop;

  // the Keccak unit reads only the op, ctx and length fields of the shared command word and
  // gives no flag
  logic unused_kec;
  assign unused_kec = ^{kec_cmd.cmd, kec_cmd.done_flag};

  // unit commands
  dpq_dsa_cmd_if poly_cmd ();
  dpq_dsa_cmd_if smp_cmd ();
  dpq_dsa_cmd_if cod_cmd ();

  // sampler and codec streams
  dpq_stream_if smp_bytes ();
  logic smp_stop;
  dpq_stream_if cod_in ();
  dpq_stream_if cod_out ();

  // scratchpad lanes
  dpq_dsa_rd_if poly_rd_a ();
  dpq_dsa_rd_if poly_rd_b ();
  dpq_dsa_rd_if poly_rd_c ();
  dpq_dsa_wr_if poly_wr_a ();
  dpq_dsa_wr_if poly_wr_b ();
  dpq_dsa_rd_if cod_rd_a ();
  dpq_dsa_rd_if cod_rd_b ();
  dpq_dsa_rd_if cod_rd_c ();
  dpq_dsa_wr_if cod_wr ();
  dpq_dsa_wr_if smp_wr ();
  logic scrub_req;
  logic scrub_busy;

  dpq_dsa_regs #(
      .MIN_LOOP_LIMIT(MIN_LOOP_LIMIT),
      .AXI_DATA_WIDTH(AXI_DATA_WIDTH)
  ) u_regs (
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
      .job(job.regs),
      .irq(irq)
  );

  dpq_dsa_seq u_seq (
      .clk(clk),
      .rst_n(rst_n),
      .job(job.seq),
      .dma(dma.seq),
      .dma_rd(dma_rd.snk),
      .dma_wr(dma_wr.src),
      .kec_cmd(kec_cmd.seq),
      .kec_absorb(kec_absorb.src),
      .kec_squeeze(kec_squeeze.snk),
      .kec_stop(kec_stop),
      .poly_cmd(poly_cmd.seq),
      .smp_cmd(smp_cmd.seq),
      .smp_bytes(smp_bytes.src),
      .smp_stop(smp_stop),
      .cod_cmd(cod_cmd.seq),
      .cod_in(cod_in.src),
      .cod_out(cod_out.snk),
      .scrub_req(scrub_req),
      .scrub_busy(scrub_busy),
      .drbg_valid(drbg_valid),
      .drbg_data(drbg_data),
      .drbg_ready(drbg_ready)
  );

  dpq_dsa_dma #(
      .AXI_DATA_WIDTH(AXI_DATA_WIDTH)
  ) u_dma (
      .clk(clk),
      .rst_n(rst_n),
      .dma(dma.dma),
      .rd(dma_rd.src),
      .wr(dma_wr.snk),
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
      .m_axi_rready(m_axi_rready)
  );

  dpq_keccak u_keccak (
      .clk(clk),
      .rst_n(rst_n),
      .cmd(kec_cmd.unit),
      .absorb(kec_absorb.snk),
      .squeeze(kec_squeeze.src),
      .squeeze_stop(kec_stop)
  );

  dpq_dsa_sampler u_sampler (
      .clk(clk),
      .rst_n(rst_n),
      .cmd(smp_cmd.unit),
      .bytes(smp_bytes.snk),
      .squeeze_stop(smp_stop),
      .wr(smp_wr.client)
  );

  dpq_dsa_poly u_poly (
      .clk  (clk),
      .rst_n(rst_n),
      .cmd  (poly_cmd.unit),
      .rd_a (poly_rd_a.client),
      .rd_b (poly_rd_b.client),
      .rd_c (poly_rd_c.client),
      .wr_a (poly_wr_a.client),
      .wr_b (poly_wr_b.client)
  );

  dpq_dsa_codec u_codec (
      .clk(clk),
      .rst_n(rst_n),
      .cmd(cod_cmd.unit),
      .in(cod_in.snk),
      .out(cod_out.src),
      .rd_a(cod_rd_a.client),
      .rd_b(cod_rd_b.client),
      .rd_c(cod_rd_c.client),
      .wr(cod_wr.client)
  );

  dpq_dsa_spad u_spad (
      .clk(clk),
      .rst_n(rst_n),
      .poly_rd_a(poly_rd_a.spad),
      .poly_rd_b(poly_rd_b.spad),
      .poly_rd_c(poly_rd_c.spad),
      .poly_wr_a(poly_wr_a.spad),
      .poly_wr_b(poly_wr_b.spad),
      .cod_rd_a(cod_rd_a.spad),
      .cod_rd_b(cod_rd_b.spad),
      .cod_rd_c(cod_rd_c.spad),
      .cod_wr(cod_wr.spad),
      .smp_wr(smp_wr.spad),
      .scrub_req(scrub_req),
      .scrub_busy(scrub_busy)
  );

endmodule
