module fv_regs_store
  import dpq_pkg::*;
#(
    parameter  int unsigned NUM_QUEUES    = 4,
    parameter  int unsigned NUM_KEY_SLOTS = 16,
    localparam int unsigned PORTS         = 2
) (
    input  logic                                      clk,
    input  logic                                      rst_n,
    input  logic    [AXIL_ADDR_W-1:0]                 awaddr,
    input  logic    [            2:0]                 awprot,
    input  logic                                      awvalid,
    input  logic    [AXIL_DATA_W-1:0]                 wdata,
    input  logic    [            3:0]                 wstrb,
    input  logic                                      wvalid,
    input  logic                                      bready,
    input  logic    [AXIL_ADDR_W-1:0]                 araddr,
    input  logic    [            2:0]                 arprot,
    input  logic                                      arvalid,
    input  logic                                      rready,
    input  logic    [      PORTS-1:0]                 req_valid,
    input  key_op_e [      PORTS-1:0]                 req_op,
    input  logic    [      PORTS-1:0][KEY_SLOT_W-1:0] req_slot,
    input  logic    [      PORTS-1:0][   QUEUE_W-1:0] req_queue,
    input  logic    [      PORTS-1:0][     GEN_W-1:0] req_gen,
    input  logic    [      PORTS-1:0]                 req_need_full,
    input  logic    [      PORTS-1:0][     KEY_W-1:0] req_data,
    output logic    [AXIL_DATA_W-1:0]                 rdata,
    output logic    [      PORTS-1:0][     KEY_W-1:0] rsp_data
);

  dpq_qcfg_if #(.NUM_QUEUES(NUM_QUEUES)) qcfg ();
  dpq_bind_if binding ();
  dpq_key_if key[PORTS] ();

  logic awready;
  logic wready;
  logic [1:0] bresp;
  logic bvalid;
  logic arready;
  logic [1:0] rresp;
  logic rvalid;
  logic [NUM_QUEUES-1:0] irq;

  // the scheduler side is tied off, only the key store's path is looked at
  assign qcfg.head = '0;
  assign qcfg.busy = '0;
  assign qcfg.halted = '0;
  assign qcfg.halt_code = '0;
  assign qcfg.halt_index = '0;
  assign qcfg.cpl_index = '0;
  assign qcfg.done_pulse = '0;
  assign qcfg.error_pulse = '0;
  assign qcfg.init_done = 1'b1;

  for (genvar port = 0; port < PORTS; port++) begin : g_port
    assign key[port].req_valid = req_valid[port];
    assign key[port].req_op = req_op[port];
    assign key[port].req_slot = req_slot[port];
    assign key[port].req_queue = req_queue[port];
    assign key[port].req_gen = req_gen[port];
    assign key[port].req_need_full = req_need_full[port];
    assign key[port].req_data = req_data[port];
    assign rsp_data[port] = key[port].rsp_data;
  end

  dpq_regs #(
      .NUM_QUEUES   (NUM_QUEUES),
      .NUM_KEY_SLOTS(NUM_KEY_SLOTS)
  ) u_regs (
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
      .qcfg          (qcfg.regs),
      .binding       (binding.regs),
      .irq           (irq)
  );

  dpq_keystore #(
      .NUM_QUEUES   (NUM_QUEUES),
      .NUM_KEY_SLOTS(NUM_KEY_SLOTS)
  ) u_keystore (
      .clk    (clk),
      .rst_n  (rst_n),
      .binding(binding.store),
      .check  (key[0].store),
      .job    (key[1].store)
  );

endmodule
