module fv_dsa_regs_secret
  import dpq_dsa_pkg::*;
(
    input logic                              clk,
    input logic                              rst_n,
    input logic        [DSA_AXIL_ADDR_W-1:0] awaddr,
    input logic        [                2:0] awprot,
    input logic                              awvalid,
    input logic        [DSA_AXIL_DATA_W-1:0] wdata,
    input logic        [                3:0] wstrb,
    input logic                              wvalid,
    input logic                              bready,
    input logic        [DSA_AXIL_ADDR_W-1:0] araddr,
    input logic        [                2:0] arprot,
    input logic                              arvalid,
    input logic                              rready,
    input logic                              init_done,
    input logic                              busy,
    input logic                              done,
    input dsa_status_e                       status,
    input logic        [                3:0] detail,
    input logic        [     DSA_ITER_W-1:0] iterations
);

  dpq_dsa_job_if job ();

  logic awready;
  logic wready;
  logic [1:0] bresp;
  logic bvalid;
  logic arready;
  logic [DSA_AXIL_DATA_W-1:0] rdata;
  logic [1:0] rresp;
  logic rvalid;
  logic irq;

  // the sequencer side is cut: every public field it returns is free
  assign job.init_done = init_done;
  assign job.busy = busy;
  assign job.done = done;
  assign job.status = status;
  assign job.detail = detail;
  assign job.iterations = iterations;

  dpq_dsa_regs dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axil_awaddr (awaddr),
      .s_axil_awprot (awprot),
      .s_axil_awvalid(awvalid),
      .s_axil_awready(awready),
      .s_axil_wdata  (wdata),
      .s_axil_wstrb  (wstrb),
      .s_axil_wvalid (wvalid),
      .s_axil_wready (wready),
      .s_axil_bresp  (bresp),
      .s_axil_bvalid (bvalid),
      .s_axil_bready (bready),
      .s_axil_araddr (araddr),
      .s_axil_arprot (arprot),
      .s_axil_arvalid(arvalid),
      .s_axil_arready(arready),
      .s_axil_rdata  (rdata),
      .s_axil_rresp  (rresp),
      .s_axil_rvalid (rvalid),
      .s_axil_rready (rready),
      .job           (job.regs),
      .irq           (irq)
  );

  logic first = 1'b1;
  always_ff @(posedge clk) first <= 1'b0;

  always_comb begin
    if (first) assume (!rst_n);
  end

endmodule
