module dpq_top
  import dpq_pkg::*;
#(
    parameter int unsigned NUM_QUEUES = 16,
    parameter int unsigned NUM_KEY_SLOTS = 64,
    parameter int unsigned AXI_DATA_WIDTH = 128
) (
    input logic clk,
    input logic rst_n,

    // register access
    input  logic [AXIL_ADDR_W-1:0] s_axil_awaddr,
    input  logic [            2:0] s_axil_awprot,
    input  logic                   s_axil_awvalid,
    output logic                   s_axil_awready,
    input  logic [AXIL_DATA_W-1:0] s_axil_wdata,
    input  logic [            3:0] s_axil_wstrb,
    input  logic                   s_axil_wvalid,
    output logic                   s_axil_wready,
    output logic [            1:0] s_axil_bresp,
    output logic                   s_axil_bvalid,
    input  logic                   s_axil_bready,
    input  logic [AXIL_ADDR_W-1:0] s_axil_araddr,
    input  logic [            2:0] s_axil_arprot,
    input  logic                   s_axil_arvalid,
    output logic                   s_axil_arready,
    output logic [AXIL_DATA_W-1:0] s_axil_rdata,
    output logic [            1:0] s_axil_rresp,
    output logic                   s_axil_rvalid,
    input  logic                   s_axil_rready,

    // memory access
    output logic [        AXI_ID_W-1:0] m_axi_awid,
    output logic [          ADDR_W-1:0] m_axi_awaddr,
    output logic [                 7:0] m_axi_awlen,
    output logic [                 2:0] m_axi_awsize,
    output logic [                 1:0] m_axi_awburst,
    output logic [                 3:0] m_axi_awcache,
    output logic [                 2:0] m_axi_awprot,
    output logic [      AXI_USER_W-1:0] m_axi_awuser,
    output logic                        m_axi_awvalid,
    input  logic                        m_axi_awready,
    output logic [  AXI_DATA_WIDTH-1:0] m_axi_wdata,
    output logic [AXI_DATA_WIDTH/8-1:0] m_axi_wstrb,
    output logic                        m_axi_wlast,
    output logic                        m_axi_wvalid,
    input  logic                        m_axi_wready,
    input  logic [        AXI_ID_W-1:0] m_axi_bid,
    input  logic [                 1:0] m_axi_bresp,
    input  logic                        m_axi_bvalid,
    output logic                        m_axi_bready,
    output logic [        AXI_ID_W-1:0] m_axi_arid,
    output logic [          ADDR_W-1:0] m_axi_araddr,
    output logic [                 7:0] m_axi_arlen,
    output logic [                 2:0] m_axi_arsize,
    output logic [                 1:0] m_axi_arburst,
    output logic [                 3:0] m_axi_arcache,
    output logic [                 2:0] m_axi_arprot,
    output logic [      AXI_USER_W-1:0] m_axi_aruser,
    output logic                        m_axi_arvalid,
    input  logic                        m_axi_arready,
    input  logic [        AXI_ID_W-1:0] m_axi_rid,
    input  logic [  AXI_DATA_WIDTH-1:0] m_axi_rdata,
    input  logic [                 1:0] m_axi_rresp,
    input  logic                        m_axi_rlast,
    input  logic                        m_axi_rvalid,
    output logic                        m_axi_rready,

    // randomness
    input  logic              drbg_valid,
    input  logic [DRBG_W-1:0] drbg_data,
    output logic              drbg_ready,

    output logic [NUM_QUEUES-1:0] irq
);

  // unit interfaces
  dpq_qcfg_if #(.NUM_QUEUES(NUM_QUEUES)) qcfg ();
  dpq_cpl_if #(.NUM_QUEUES(NUM_QUEUES)) cpl ();
  dpq_bind_if bind_port ();
  dpq_key_if key_check ();
  dpq_key_if key_job ();
  dpq_job_if job_port ();
  dpq_rec_if rec ();

  dpq_dmacmd_if fetch_cmd ();
  dpq_dmacmd_if rd0_cmd ();
  dpq_dmacmd_if rd1_cmd ();
  dpq_dmacmd_if wr0_cmd ();
  dpq_dmacmd_if wr1_cmd ();
  dpq_stream_if fetch_data ();
  dpq_stream_if rd0_data ();
  dpq_stream_if rd1_data ();
  dpq_stream_if wr0_data ();
  dpq_stream_if wr1_data ();

  dpq_cmd_if kec_cmd ();
  dpq_cmd_if smp_cmd ();
  dpq_cmd_if poly_cmd ();
  dpq_cmd_if cod_cmd ();
  dpq_stream_if kec_absorb ();
  dpq_stream_if kec_squeeze ();
  dpq_stream_if smp_bytes ();
  dpq_stream_if cod_in ();
  dpq_stream_if cod_out ();

  dpq_bank_if bank ();
  dpq_spad_if smp_spad ();
  dpq_spad_if cod_spad ();

  logic               fetch_err;
  logic [NUM_CTX-1:0] rd_err;
  logic [NUM_CTX-1:0] rd_idle;
  logic [NUM_CTX-1:0] wr_idle;
  logic [NUM_CTX-1:0] wr_err;
  logic [NUM_CTX-1:0] dma_abort;
  logic [NUM_CTX-1:0] scrub_req;
  logic [NUM_CTX-1:0] scrub_busy;
  logic               kec_stop;
  logic               smp_stop;
  logic [        1:0] stream_wr_idle;
  logic               engine_arvalid;
  logic               engine_rready;
  logic               engine_awvalid;
  logic               engine_wvalid;
  logic               engine_bready;

  // the engines' handshake registers reset at the first edge, so the ports are held low from the
  // first cycle of reset on
  assign m_axi_arvalid = rst_n && engine_arvalid;
  assign m_axi_rready  = rst_n && engine_rready;
  assign m_axi_awvalid = rst_n && engine_awvalid;
  assign m_axi_wvalid  = rst_n && engine_wvalid;
  assign m_axi_bready  = rst_n && engine_bready;

  // control and periphery
  dpq_regs #(
      .NUM_QUEUES(NUM_QUEUES),
      .NUM_KEY_SLOTS(NUM_KEY_SLOTS),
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
      .qcfg(qcfg.regs),
      .binding(bind_port.regs),
      .irq(irq)
  );

  dpq_sched #(
      .NUM_QUEUES(NUM_QUEUES),
      .NUM_KEY_SLOTS(NUM_KEY_SLOTS)
  ) u_sched (
      .clk(clk),
      .rst_n(rst_n),
      .qcfg(qcfg.sched),
      .fetch_cmd(fetch_cmd.req),
      .fetch_data(fetch_data.snk),
      .fetch_err(fetch_err),
      .key(key_check.client),
      .job(job_port.sched),
      .cpl(cpl.sched)
  );

  dpq_keystore #(
      .NUM_QUEUES(NUM_QUEUES),
      .NUM_KEY_SLOTS(NUM_KEY_SLOTS)
  ) u_keystore (
      .clk(clk),
      .rst_n(rst_n),
      .binding(bind_port.store),
      .check(key_check.store),
      .job(key_job.store)
  );

  dpq_cpl #(
      .NUM_QUEUES(NUM_QUEUES)
  ) u_cpl (
      .clk  (clk),
      .rst_n(rst_n),
      .qcfg (qcfg.cpl),
      .cpl  (cpl.cpl),
      .rec  (rec.cpl)
  );

  // memory access
  dpq_dma_rd #(
      .AXI_DATA_WIDTH(AXI_DATA_WIDTH),
      .NUM_QUEUES(NUM_QUEUES)
  ) u_dma_rd (
      .clk(clk),
      .rst_n(rst_n),
      .fetch_cmd(fetch_cmd.eng),
      .ctx0_cmd(rd0_cmd.eng),
      .ctx1_cmd(rd1_cmd.eng),
      .fetch_data(fetch_data.src),
      .ctx0_data(rd0_data.src),
      .ctx1_data(rd1_data.src),
      .fetch_err(fetch_err),
      .ctx_err(rd_err),
      .ctx_abort(dma_abort),
      .ctx_idle(rd_idle),
      .m_axi_arid(m_axi_arid),
      .m_axi_araddr(m_axi_araddr),
      .m_axi_arlen(m_axi_arlen),
      .m_axi_arsize(m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot(m_axi_arprot),
      .m_axi_aruser(m_axi_aruser),
      .m_axi_arvalid(engine_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rid(m_axi_rid),
      .m_axi_rdata(m_axi_rdata),
      .m_axi_rresp(m_axi_rresp),
      .m_axi_rlast(m_axi_rlast),
      .m_axi_rvalid(m_axi_rvalid),
      .m_axi_rready(engine_rready)
  );

  dpq_dma_wr #(
      .AXI_DATA_WIDTH(AXI_DATA_WIDTH),
      .NUM_QUEUES(NUM_QUEUES)
  ) u_dma_wr (
      .clk(clk),
      .rst_n(rst_n),
      .ctx0_cmd(wr0_cmd.eng),
      .ctx1_cmd(wr1_cmd.eng),
      .ctx0_data(wr0_data.snk),
      .ctx1_data(wr1_data.snk),
      .ctx_abort(dma_abort),
      .ctx_idle(wr_idle),
      .ctx_err(wr_err),
      .rec(rec.eng),
      .m_axi_awid(m_axi_awid),
      .m_axi_awaddr(m_axi_awaddr),
      .m_axi_awlen(m_axi_awlen),
      .m_axi_awsize(m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot(m_axi_awprot),
      .m_axi_awuser(m_axi_awuser),
      .m_axi_awvalid(engine_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata(m_axi_wdata),
      .m_axi_wstrb(m_axi_wstrb),
      .m_axi_wlast(m_axi_wlast),
      .m_axi_wvalid(engine_wvalid),
      .m_axi_wready(m_axi_wready),
      .m_axi_bid(m_axi_bid),
      .m_axi_bresp(m_axi_bresp),
      .m_axi_bvalid(m_axi_bvalid),
      .m_axi_bready(engine_bready)
  );

  // protocol sequencer
  dpq_seq #(
      .NUM_QUEUES(NUM_QUEUES)
  ) u_seq (
      .clk(clk),
      .rst_n(rst_n),
      .job(job_port.seq),
      .kec_cmd(kec_cmd.seq),
      .smp_cmd(smp_cmd.seq),
      .poly_cmd(poly_cmd.seq),
      .cod_cmd(cod_cmd.seq),
      .kec_absorb(kec_absorb.src),
      .kec_squeeze(kec_squeeze.snk),
      .kec_stop(kec_stop),
      .smp_bytes(smp_bytes.src),
      .smp_stop(smp_stop),
      .cod_in(cod_in.src),
      .cod_out(cod_out.snk),
      .rd0_cmd(rd0_cmd.req),
      .rd1_cmd(rd1_cmd.req),
      .wr0_cmd(wr0_cmd.req),
      .wr1_cmd(wr1_cmd.req),
      .rd0_data(rd0_data.snk),
      .rd1_data(rd1_data.snk),
      .rd_err(rd_err),
      .wr0_data(wr0_data.src),
      .wr1_data(wr1_data.src),
      .dma_abort(dma_abort),
      .rd_idle(rd_idle),
      .wr_idle(wr_idle),
      .wr_err(wr_err),
      .key(key_job.client),
      .scrub_req(scrub_req),
      .scrub_busy(scrub_busy),
      .drbg_valid(drbg_valid),
      .drbg_data(drbg_data),
      .drbg_ready(drbg_ready)
  );

  // datapath
  dpq_keccak u_keccak (
      .clk(clk),
      .rst_n(rst_n),
      .cmd(kec_cmd.unit),
      .absorb(kec_absorb.snk),
      .squeeze(kec_squeeze.src),
      .squeeze_stop(kec_stop)
  );

  dpq_sampler u_sampler (
      .clk(clk),
      .rst_n(rst_n),
      .cmd(smp_cmd.unit),
      .bytes(smp_bytes.snk),
      .spad(smp_spad.client),
      .squeeze_stop(smp_stop),
      .spad_wr_idle(stream_wr_idle[0])
  );

  dpq_poly u_poly (
      .clk  (clk),
      .rst_n(rst_n),
      .cmd  (poly_cmd.unit),
      .bank (bank.poly)
  );

  dpq_codec u_codec (
      .clk(clk),
      .rst_n(rst_n),
      .cmd(cod_cmd.unit),
      .in_bytes(cod_in.snk),
      .out_bytes(cod_out.src),
      .spad(cod_spad.client),
      .spad_wr_idle(stream_wr_idle[1])
  );

  dpq_spad u_spad (
      .clk(clk),
      .rst_n(rst_n),
      .poly(bank.spad),
      .sampler(smp_spad.spad),
      .codec(cod_spad.spad),
      .scrub_req(scrub_req),
      .scrub_busy(scrub_busy),
      .stream_wr_idle(stream_wr_idle)
  );

endmodule
