module tb_gate_reset;
  localparam int unsigned NUM_QUEUES = 16;
  localparam int unsigned NUM_KEY_SLOTS = 64;
  localparam int unsigned AXI_DATA_WIDTH = 128;
  localparam int unsigned STRB_W = AXI_DATA_WIDTH / 8;
  localparam int unsigned RESET_CYCLES = 16;
  localparam int unsigned INIT_TIMEOUT = 2000;
  localparam int unsigned RESPONSE_TIMEOUT = 100;
  localparam int unsigned QUIET_CYCLES = 200;
  localparam logic [31:0] INIT_DONE = 32'h1;

  import "DPI-C" function int unsigned dpq_queue_page(input int unsigned number);
  import "DPI-C" function int unsigned dpq_priv_page();
  import "DPI-C" function int unsigned dpq_q_desc_base_lo();
  import "DPI-C" function int unsigned dpq_q_desc_base_hi();
  import "DPI-C" function int unsigned dpq_q_cpl_base_lo();
  import "DPI-C" function int unsigned dpq_q_cpl_base_hi();
  import "DPI-C" function int unsigned dpq_q_ring_log2();
  import "DPI-C" function int unsigned dpq_q_ctrl();
  import "DPI-C" function int unsigned dpq_q_doorbell();
  import "DPI-C" function int unsigned dpq_q_head();
  import "DPI-C" function int unsigned dpq_q_cpl_index();
  import "DPI-C" function int unsigned dpq_q_status();
  import "DPI-C" function int unsigned dpq_q_restart();
  import "DPI-C" function int unsigned dpq_q_irq_status();
  import "DPI-C" function int unsigned dpq_q_irq_enable();
  import "DPI-C" function int unsigned dpq_q_engine_status();
  import "DPI-C" function int unsigned dpq_p_engine_status();
  import "DPI-C" function int unsigned dpq_p_quantum();
  import "DPI-C" function int unsigned dpq_p_force_disable();
  import "DPI-C" function int unsigned dpq_p_slot_cmd();
  import "DPI-C" function int unsigned dpq_p_params();
  import "DPI-C" function int unsigned dpq_p_weight(input int unsigned number);
  import "DPI-C" function int unsigned dpq_p_slot_info(input int unsigned number);
  import "DPI-C" function int unsigned dpq_axil_prot_priv();

  logic clk = 1'b0;
  logic rst_n;
  logic [17:0] s_axil_awaddr;
  logic [2:0] s_axil_awprot;
  logic s_axil_awvalid;
  logic s_axil_awready;
  logic [31:0] s_axil_wdata;
  logic [3:0] s_axil_wstrb;
  logic s_axil_wvalid;
  logic s_axil_wready;
  logic [1:0] s_axil_bresp;
  logic s_axil_bvalid;
  logic s_axil_bready;
  logic [17:0] s_axil_araddr;
  logic [2:0] s_axil_arprot;
  logic s_axil_arvalid;
  logic s_axil_arready;
  logic [31:0] s_axil_rdata;
  logic [1:0] s_axil_rresp;
  logic s_axil_rvalid;
  logic s_axil_rready;
  logic [3:0] m_axi_awid;
  logic [39:0] m_axi_awaddr;
  logic [7:0] m_axi_awlen;
  logic [2:0] m_axi_awsize;
  logic [1:0] m_axi_awburst;
  logic [3:0] m_axi_awcache;
  logic [2:0] m_axi_awprot;
  logic [4:0] m_axi_awuser;
  logic m_axi_awvalid;
  logic m_axi_awready;
  logic [AXI_DATA_WIDTH-1:0] m_axi_wdata;
  logic [STRB_W-1:0] m_axi_wstrb;
  logic m_axi_wlast;
  logic m_axi_wvalid;
  logic m_axi_wready;
  logic [3:0] m_axi_bid;
  logic [1:0] m_axi_bresp;
  logic m_axi_bvalid;
  logic m_axi_bready;
  logic [3:0] m_axi_arid;
  logic [39:0] m_axi_araddr;
  logic [7:0] m_axi_arlen;
  logic [2:0] m_axi_arsize;
  logic [1:0] m_axi_arburst;
  logic [3:0] m_axi_arcache;
  logic [2:0] m_axi_arprot;
  logic [4:0] m_axi_aruser;
  logic m_axi_arvalid;
  logic m_axi_arready;
  logic [3:0] m_axi_rid;
  logic [AXI_DATA_WIDTH-1:0] m_axi_rdata;
  logic [1:0] m_axi_rresp;
  logic m_axi_rlast;
  logic m_axi_rvalid;
  logic m_axi_rready;
  logic drbg_valid;
  logic [63:0] drbg_data;
  logic drbg_ready;
  logic [NUM_QUEUES-1:0] irq;

  bit out_of_reset = 1'b0;
  int unsigned errors = 0;
  int unsigned reads = 0;
  longint unsigned cycle = 0;

  always #1 clk = ~clk;

  dpq_top dut (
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
      .m_axi_rready(m_axi_rready),
      .drbg_valid(drbg_valid),
      .drbg_data(drbg_data),
      .drbg_ready(drbg_ready),
      .irq(irq)
  );

  // control outputs known in every cycle after reset
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (out_of_reset) begin
      if ($isunknown(
              {
                s_axil_awready,
                s_axil_wready,
                s_axil_bvalid,
                s_axil_arready,
                s_axil_rvalid,
                m_axi_awvalid,
                m_axi_wvalid,
                m_axi_bready,
                m_axi_arvalid,
                m_axi_rready,
                drbg_ready,
                irq
              }
          )) begin
        errors++;
        $error(
            "cycle %0d: unknown control output: axil aw %b w %b b %b ar %b r %b, axi aw %b w %b b %b ar %b r %b, drbg %b, irq %b",
            cycle, s_axil_awready, s_axil_wready, s_axil_bvalid, s_axil_arready, s_axil_rvalid,
            m_axi_awvalid, m_axi_wvalid, m_axi_bready, m_axi_arvalid, m_axi_rready, drbg_ready,
            irq);
      end
    end
  end

  // one register read, returning its response
  task automatic read_register(input logic [17:0] address, input logic [2:0] prot,
                               output logic [31:0] data, output logic [1:0] response);
    int unsigned waited;
    s_axil_araddr  <= address;
    s_axil_arprot  <= prot;
    s_axil_arvalid <= 1'b1;
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
    end while (s_axil_arready !== 1'b1 && waited < RESPONSE_TIMEOUT);
    s_axil_arvalid <= 1'b0;
    s_axil_rready  <= 1'b1;
    while (s_axil_rvalid !== 1'b1 && waited < RESPONSE_TIMEOUT) begin
      @(posedge clk);
      waited++;
    end
    data = s_axil_rdata;
    response = s_axil_rresp;
    @(posedge clk);
    s_axil_rready <= 1'b0;
    if (waited >= RESPONSE_TIMEOUT) begin
      errors++;
      $error("read of %h: no response within %0d cycles", address, RESPONSE_TIMEOUT);
    end
  endtask

  task automatic check_register(input logic [17:0] address, input logic [2:0] prot);
    logic [31:0] data;
    logic [ 1:0] response;
    read_register(address, prot, data, response);
    reads++;
    if ($isunknown({data, response})) begin
      errors++;
      $error("read of %h: unknown response %h, resp %b", address, data, response);
    end
  endtask

  initial begin
    logic [31:0] status;
    logic [1:0] response;
    int unsigned waited;
    logic [2:0] priv;

    priv = 3'(dpq_axil_prot_priv());

    // inputs idle, reset held
    rst_n = 1'b0;
    s_axil_awaddr = '0;
    s_axil_awprot = '0;
    s_axil_awvalid = 1'b0;
    s_axil_wdata = '0;
    s_axil_wstrb = '0;
    s_axil_wvalid = 1'b0;
    s_axil_bready = 1'b0;
    s_axil_araddr = '0;
    s_axil_arprot = '0;
    s_axil_arvalid = 1'b0;
    s_axil_rready = 1'b0;
    m_axi_awready = 1'b0;
    m_axi_wready = 1'b0;
    m_axi_bid = '0;
    m_axi_bresp = '0;
    m_axi_bvalid = 1'b0;
    m_axi_arready = 1'b0;
    m_axi_rid = '0;
    m_axi_rdata = '0;
    m_axi_rresp = '0;
    m_axi_rlast = 1'b0;
    m_axi_rvalid = 1'b0;
    drbg_valid = 1'b0;
    drbg_data = '0;
    // a netlist that starts known was not started from x, so the check below would prove nothing
    #0;
    if (!$isunknown(
            {s_axil_awready, s_axil_wready, s_axil_bvalid, s_axil_arready, s_axil_rvalid, irq}
        )) begin
      errors++;
      $error("control outputs known before the first clock edge: the design did not start from x");
    end

    repeat (RESET_CYCLES) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    out_of_reset = 1'b1;

    // wait for the scrub
    waited = 0;
    do begin
      read_register(18'(dpq_priv_page() + dpq_p_engine_status()), priv, status, response);
      waited++;
    end while ((status & INIT_DONE) !== INIT_DONE && waited < INIT_TIMEOUT / 10);
    if ((status & INIT_DONE) !== INIT_DONE) begin
      errors++;
      $error("INIT_DONE not seen, engine status %h", status);
    end

    // every register once
    for (int queue = 0; queue < NUM_QUEUES; queue++) begin
      automatic int unsigned page = dpq_queue_page(queue);
      check_register(18'(page + dpq_q_desc_base_lo()), 3'b000);
      check_register(18'(page + dpq_q_desc_base_hi()), 3'b000);
      check_register(18'(page + dpq_q_cpl_base_lo()), 3'b000);
      check_register(18'(page + dpq_q_cpl_base_hi()), 3'b000);
      check_register(18'(page + dpq_q_ring_log2()), 3'b000);
      check_register(18'(page + dpq_q_ctrl()), 3'b000);
      check_register(18'(page + dpq_q_doorbell()), 3'b000);
      check_register(18'(page + dpq_q_head()), 3'b000);
      check_register(18'(page + dpq_q_cpl_index()), 3'b000);
      check_register(18'(page + dpq_q_status()), 3'b000);
      check_register(18'(page + dpq_q_restart()), 3'b000);
      check_register(18'(page + dpq_q_irq_status()), 3'b000);
      check_register(18'(page + dpq_q_irq_enable()), 3'b000);
      check_register(18'(page + dpq_q_engine_status()), 3'b000);
    end
    check_register(18'(dpq_priv_page() + dpq_p_engine_status()), priv);
    check_register(18'(dpq_priv_page() + dpq_p_quantum()), priv);
    check_register(18'(dpq_priv_page() + dpq_p_force_disable()), priv);
    check_register(18'(dpq_priv_page() + dpq_p_slot_cmd()), priv);
    check_register(18'(dpq_priv_page() + dpq_p_params()), priv);
    for (int queue = 0; queue < NUM_QUEUES; queue++) begin
      check_register(18'(dpq_priv_page() + dpq_p_weight(queue)), priv);
    end
    for (int slot = 0; slot < NUM_KEY_SLOTS; slot++) begin
      check_register(18'(dpq_priv_page() + dpq_p_slot_info(slot)), priv);
    end

    // idle engine stays known
    repeat (QUIET_CYCLES) @(posedge clk);

    if (errors == 0) begin
      $display("PASS: control outputs known for %0d cycles after reset, %0d register reads known",
               cycle, reads);
    end else begin
      $display("FAIL: %0d errors", errors);
    end
    $finish;
  end

endmodule
