module tb_top
  import tb_pkg::*;
#(
    parameter int unsigned NUM_QUEUES = 16,
    parameter int unsigned NUM_KEY_SLOTS = 64,
    parameter int unsigned AXI_DATA_WIDTH = 128
);

  localparam int unsigned STRB_W = AXI_DATA_WIDTH / 8;
  localparam int unsigned RESET_CYCLES = 8;
  localparam longint unsigned WATCHDOG_CYCLES = 2_000_000;
  localparam int unsigned BUFFER_BYTES = 16384;
  localparam int unsigned DRBG_WORDS = 1024;

  // register offsets, taken from the register header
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
  logic rst_n = 1'b0;
  logic rst_n_next;
  int unsigned reset_count = 0;
  int unsigned reset_length = RESET_CYCLES;
  int unsigned reset_asks = 1;
  int unsigned reset_taken = 0;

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

  dpq_top #(
      .NUM_QUEUES(NUM_QUEUES),
      .NUM_KEY_SLOTS(NUM_KEY_SLOTS),
      .AXI_DATA_WIDTH(AXI_DATA_WIDTH)
  ) dut (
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

  tb_axi_mem #(
      .DATA_W(AXI_DATA_WIDTH)
  ) memory_model (
      .clk(clk),
      .rst_n(rst_n),
      .awid(m_axi_awid),
      .awaddr(m_axi_awaddr),
      .awlen(m_axi_awlen),
      .awuser(m_axi_awuser),
      .awvalid(m_axi_awvalid),
      .awready(m_axi_awready),
      .wdata(m_axi_wdata),
      .wlast(m_axi_wlast),
      .wvalid(m_axi_wvalid),
      .wready(m_axi_wready),
      .bid(m_axi_bid),
      .bresp(m_axi_bresp),
      .bvalid(m_axi_bvalid),
      .bready(m_axi_bready),
      .arid(m_axi_arid),
      .araddr(m_axi_araddr),
      .arlen(m_axi_arlen),
      .aruser(m_axi_aruser),
      .arvalid(m_axi_arvalid),
      .arready(m_axi_arready),
      .rid(m_axi_rid),
      .rdata(m_axi_rdata),
      .rresp(m_axi_rresp),
      .rlast(m_axi_rlast),
      .rvalid(m_axi_rvalid),
      .rready(m_axi_rready)
  );

  tb_axi_chk #(
      .DATA_W(AXI_DATA_WIDTH)
  ) protocol_checker (
      .clk(clk),
      .rst_n(rst_n),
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
      .bvalid(m_axi_bvalid),
      .bready(m_axi_bready),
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
      .rlast(m_axi_rlast),
      .rvalid(m_axi_rvalid),
      .rready(m_axi_rready)
  );

  tb_axil_drv register_driver (
      .clk(clk),
      .rst_n(rst_n),
      .rst_n_next(rst_n_next),
      .awaddr(s_axil_awaddr),
      .awprot(s_axil_awprot),
      .awvalid(s_axil_awvalid),
      .awready(s_axil_awready),
      .wdata(s_axil_wdata),
      .wstrb(s_axil_wstrb),
      .wvalid(s_axil_wvalid),
      .wready(s_axil_wready),
      .bresp(s_axil_bresp),
      .bvalid(s_axil_bvalid),
      .bready(s_axil_bready),
      .araddr(s_axil_araddr),
      .arprot(s_axil_arprot),
      .arvalid(s_axil_arvalid),
      .arready(s_axil_arready),
      .rdata(s_axil_rdata),
      .rresp(s_axil_rresp),
      .rvalid(s_axil_rvalid),
      .rready(s_axil_rready)
  );

  tb_drbg drbg_model (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(drbg_valid),
      .data (drbg_data),
      .ready(drbg_ready)
  );

  // clock, reset and cycle count
  always #1 clk = ~clk;

  assign rst_n_next = reset_asks == reset_taken && reset_count == 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (reset_asks != reset_taken) begin
      reset_taken <= reset_asks;
      reset_count <= reset_length - 1;
      rst_n <= 1'b0;
    end else if (reset_count > 0) begin
      rst_n <= 1'b0;
      reset_count <= reset_count - 1;
    end else begin
      rst_n <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n && rst_n_next) begin
      release_cycle <= cycle + 1;
      first_fetch_cycle <= 0;
    end
  end

  // reads of the job contexts (IDs 1 and 2)
  always @(posedge clk) begin
    if (rst_n && m_axi_arvalid && m_axi_arready && (m_axi_arid == 4'd1 || m_axi_arid == 4'd2)) begin
      read_t entry;
      entry.cycle = cycle;
      entry.queue = m_axi_aruser;
      entry.addr  = m_axi_araddr;
      job_reads.push_back(entry);
    end
  end

  // irq lines for the trace checker, at every change and when the trace opens
  logic [NUM_QUEUES-1:0] irq_traced;
  bit irq_tracing = 1'b0;
  always @(posedge clk) begin
    if (trace_fd == 0) begin
      irq_tracing <= 1'b0;
    end else if (!irq_tracing || irq !== irq_traced) begin
      trace($sformatf("IRQ %h", irq));
      irq_traced  <= irq;
      irq_tracing <= 1'b1;
    end
  end

  // reset edges for the trace checker
  logic rst_n_traced = 1'b0;
  always @(posedge clk) begin
    if (rst_n !== rst_n_traced) trace($sformatf("RESET %0d", !rst_n));
    rst_n_traced <= rst_n;
  end

  // last cycle a job context of each queue issued a read or a write
  longint unsigned last_active[MAX_QUEUES];
  always @(posedge clk) begin
    if (rst_n && m_axi_arvalid && m_axi_arready && m_axi_arid inside {4'd1, 4'd2})
      last_active[m_axi_aruser] <= cycle;
    if (rst_n && m_axi_awvalid && m_axi_awready && m_axi_awid inside {4'd1, 4'd2})
      last_active[m_axi_awuser] <= cycle;
  end

  // record writes of each queue: the cycle of the address and of its response, matched in ID order
  longint unsigned cpl_aw_cycle[MAX_QUEUES];
  int unsigned cpl_aw_count[MAX_QUEUES];
  longint unsigned cpl_b_cycle[MAX_QUEUES];
  int unsigned cpl_b_resp[MAX_QUEUES];
  int unsigned cpl_b_count[MAX_QUEUES];
  int unsigned cpl_order[$];
  int unsigned cpl_queue;
  always @(posedge clk) begin
    if (!rst_n) begin
      cpl_order.delete();
    end else begin
      if (m_axi_bvalid && m_axi_bready && m_axi_bid == 4'd3 && cpl_order.size() > 0) begin
        cpl_queue = cpl_order.pop_front();
        cpl_b_cycle[cpl_queue] = cycle;
        cpl_b_resp[cpl_queue] = m_axi_bresp;
        cpl_b_count[cpl_queue]++;
      end
      if (m_axi_awvalid && m_axi_awready && m_axi_awid == 4'd3 && m_axi_awuser < MAX_QUEUES) begin
        cpl_order.push_back(m_axi_awuser);
        cpl_aw_cycle[m_axi_awuser] = cycle;
        cpl_aw_count[m_axi_awuser]++;
      end
    end
  end

  // irq edges of each queue, as the level sampled at each clock edge
  typedef struct {
    longint unsigned cycle;
    bit              level;
  } irq_edge_t;
  irq_edge_t irq_edges[MAX_QUEUES][$];
  logic [NUM_QUEUES-1:0] irq_sampled = '0;
  always @(posedge clk) begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      if (irq[q] !== irq_sampled[q]) irq_edges[q].push_back('{cycle, irq[q] === 1'b1});
    end
    irq_sampled <= irq;
  end

  // bursts of the job contexts while a script watches them
  typedef struct {
    bit              write;
    int unsigned     queue;
    longint unsigned addr;
    longint unsigned bytes;
  } job_burst_t;
  job_burst_t job_bursts[$];
  bit burst_watch = 1'b0;
  always @(posedge clk) begin
    if (rst_n && burst_watch) begin
      if (m_axi_arvalid && m_axi_arready && m_axi_arid inside {4'd1, 4'd2})
        job_bursts.push_back('{1'b0, m_axi_aruser, m_axi_araddr, (m_axi_arlen + 1) * STRB_W});
      if (m_axi_awvalid && m_axi_awready && m_axi_awid inside {4'd1, 4'd2})
        job_bursts.push_back('{1'b1, m_axi_awuser, m_axi_awaddr, (m_axi_awlen + 1) * STRB_W});
    end
  end

  // ports in reset, once the reset has seen a clock edge
  logic reset_settled = 1'b0;
  always @(posedge clk) begin
    reset_settled <= !rst_n;
    if (!rst_n && reset_settled) begin
      if (s_axil_awready || s_axil_wready || s_axil_bvalid || s_axil_arready || s_axil_rvalid)
        fail("register port offers or accepts a transfer in reset");
      if (m_axi_awvalid || m_axi_wvalid || m_axi_arvalid || m_axi_rready || m_axi_bready)
        fail("memory port offers or accepts a transfer in reset");
      if (drbg_ready) fail("drbg_ready high in reset");
      if (irq != '0) fail("irq high in reset");
    end
  end

  a_lite_b_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(
      s_axil_bresp
  ))
  else fail("register write response changed before bready");
  a_lite_r_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(
      {s_axil_rdata, s_axil_rresp}
  ))
  else fail("register read data changed before rready");
  a_outputs_known :
  assert property (@(posedge clk) disable iff (!rst_n) !reset_settled |-> !$isunknown(
      {s_axil_awready, s_axil_wready, s_axil_bvalid, s_axil_arready, s_axil_rvalid, irq}
  ))
  else fail("register port handshake or irq unknown outside reset");

  // watchdog
  longint unsigned watchdog_limit = WATCHDOG_CYCLES;
  always @(posedge clk) begin
    if (cycle > watchdog_limit) begin
      fail($sformatf("watchdog: the test ran past %0d cycles", watchdog_limit));
      $fatal(1, "watchdog");
    end
  end

  // register addresses

  function automatic int unsigned queue_offset(string name);
    case (name)
      "Q_DESC_BASE_LO": return dpq_q_desc_base_lo();
      "Q_DESC_BASE_HI": return dpq_q_desc_base_hi();
      "Q_CPL_BASE_LO": return dpq_q_cpl_base_lo();
      "Q_CPL_BASE_HI": return dpq_q_cpl_base_hi();
      "Q_RING_LOG2": return dpq_q_ring_log2();
      "Q_CTRL": return dpq_q_ctrl();
      "Q_DOORBELL": return dpq_q_doorbell();
      "Q_HEAD": return dpq_q_head();
      "Q_CPL_INDEX": return dpq_q_cpl_index();
      "Q_STATUS": return dpq_q_status();
      "Q_RESTART": return dpq_q_restart();
      "Q_IRQ_STATUS": return dpq_q_irq_status();
      "Q_IRQ_ENABLE": return dpq_q_irq_enable();
      "Q_ENGINE_STATUS": return dpq_q_engine_status();
      default: begin
        fail({"script names an unknown queue register ", name});
        return 0;
      end
    endcase
  endfunction

  function automatic int unsigned priv_offset(string name, int unsigned arg);
    case (name)
      "P_ENGINE_STATUS": return dpq_p_engine_status();
      "P_QUANTUM": return dpq_p_quantum();
      "P_FORCE_DISABLE": return dpq_p_force_disable();
      "P_SLOT_CMD": return dpq_p_slot_cmd();
      "P_PARAMS": return dpq_p_params();
      "P_WEIGHT": return dpq_p_weight(arg);
      "P_SLOT_INFO": return dpq_p_slot_info(arg);
      default: begin
        fail({"script names an unknown privileged register ", name});
        return 0;
      end
    endcase
  endfunction

  // page is "q" (queue page, index page), "p" (privileged page) or "raw" (arg is the address)
  function automatic logic [17:0] reg_address(string page, int unsigned index, string name,
                                              int unsigned arg);
    case (page)
      "q":   return 18'(dpq_queue_page(index) + queue_offset(name));
      "p":   return 18'(dpq_priv_page() + priv_offset(name, arg));
      "raw": return 18'(arg);
      default: begin
        fail({"script names an unknown page ", page});
        return '0;
      end
    endcase
  endfunction

  function automatic logic [2:0] prot_value(string prot);
    case (prot)
      "priv": return 3'(dpq_axil_prot_priv());
      "user": return 3'b000;
      default: begin
        fail({"script names an unknown protection ", prot});
        return 3'b000;
      end
    endcase
  endfunction

  // script interpreter

  string test_name;
  string case_dir;
  string line;
  string command;
  int script;
  int line_number;
  bit finished;
  bit random_init;
  logic [7:0] buffer[BUFFER_BYTES];
  logic [63:0] word_buffer[DRBG_WORDS];
  longint unsigned ct_spans[string][$];
  longint unsigned target_cycle;

  // delays from a record's address to its response, from the response to the irq line, and from
  // a clear of IRQ_STATUS to the line, as measured; and the next record's predicted cycles
  longint unsigned record_delay;
  longint unsigned set_delay;
  longint unsigned clear_delay;
  bit set_measured;
  bit clear_measured;
  longint unsigned predicted_response;
  longint unsigned predicted_edge;
  longint unsigned ct_cycles[string][$];

  task automatic wait_cycles(longint unsigned count);
    repeat (count) @(posedge clk);
  endtask

  // flags: 1 post only, 2 must be taken in the first cycle offered, 4 strobe 0x1 only, 8 must be
  // taken in the target cycle
  task automatic lite_access(bit write, logic [17:0] addr, logic [31:0] data, logic [2:0] prot,
                             logic [31:0] expect_data, logic [31:0] mask, int unsigned resp,
                             bit check_data, int unsigned flags, string label,
                             output lite_result_t result);
    lite_t req;
    req.id = lite_next_id++;
    req.write = write;
    req.addr = addr;
    req.data = data;
    req.strb = (flags & 4) != 0 ? 4'h1 : 4'hF;
    req.prot = prot;
    req.expect_data = expect_data;
    req.mask = mask;
    req.expect_resp = resp;
    req.check_data = check_data;
    req.first_cycle = (flags & 10) != 0;
    req.label = label;
    req.at_cycle = (flags & 8) != 0 ? target_cycle : 0;
    if (write) lite_writes.push_back(req);
    else lite_reads.push_back(req);
    result.lost = 1'b0;
    result.data = '0;
    result.resp = 0;
    if ((flags & 1) != 0) return;
    while (!lite_results.exists(req.id)) @(posedge clk);
    result = lite_results[req.id];
    if (result.lost) fail($sformatf("%s: access to %05h lost in a reset", label, addr));
  endtask

  // irq level of a queue sampled at the clock edge of a cycle
  function automatic bit irq_level(int unsigned queue, longint unsigned at);
    bit level = 1'b0;
    for (int i = 0; i < irq_edges[queue].size(); i++) begin
      if (irq_edges[queue][i].cycle > at) break;
      level = irq_edges[queue][i].level;
    end
    return level;
  endfunction

  // first cycle from a given one in which the queue's irq changed to a level, zero when none
  function automatic longint unsigned irq_change(int unsigned queue, longint unsigned from,
                                                 bit level);
    for (int i = 0; i < irq_edges[queue].size(); i++) begin
      if (irq_edges[queue][i].cycle >= from && irq_edges[queue][i].level == level)
        return irq_edges[queue][i].cycle;
    end
    return 0;
  endfunction

  function automatic longint signed signed_dec(string word);
    longint signed value;
    if ($sscanf(word, "%d", value) != 1) fail({"script: bad number ", word});
    return value;
  endfunction

  // record_calibrate QUEUE TIMEOUT: the queue's next record, from its address to its response
  // and on to the rise of the irq line, which must be low and enabled for DONE
  task automatic record_calibrate(const ref string words[$]);
    int unsigned queue;
    int unsigned aw_seen;
    int unsigned b_seen;
    longint unsigned start = cycle;
    longint unsigned limit;
    longint unsigned address_cycle;
    longint unsigned response_cycle;
    longint unsigned rise;
    expect_words(words, 3);
    queue   = dec(words[1]);
    limit   = dec(words[2]);
    aw_seen = cpl_aw_count[queue];
    checks++;
    while (cpl_aw_count[queue] == aw_seen && cycle - start <= limit) @(posedge clk);
    if (cpl_aw_count[queue] == aw_seen) begin
      fail($sformatf("record_calibrate: queue %0d wrote no record in %0d cycles", queue, limit));
      return;
    end
    address_cycle = cpl_aw_cycle[queue];
    b_seen = cpl_b_count[queue];
    while (cpl_b_count[queue] == b_seen && cycle - start <= limit) @(posedge clk);
    if (cpl_b_count[queue] == b_seen || cpl_b_resp[queue] != 0) begin
      fail($sformatf("record_calibrate: queue %0d record got no OKAY response", queue));
      return;
    end
    response_cycle = cpl_b_cycle[queue];
    wait_cycles(64);
    rise = irq_change(queue, response_cycle, 1'b1);
    if (irq_level(queue, response_cycle) || rise == 0 || rise > response_cycle + 32) begin
      fail($sformatf(
           "record_calibrate: queue %0d irq was not low at the record response in cycle %0d and high within 32 cycles",
           queue,
           response_cycle
           ));
      return;
    end
    record_delay = response_cycle - address_cycle;
    set_delay = rise - response_cycle;
    set_measured = 1'b1;
    note($sformatf(
         "queue %0d record address in cycle %0d, response %0d cycles later, irq up %0d cycles after that",
         queue,
         address_cycle,
         record_delay,
         set_delay
         ));
  endtask

  // clear_calibrate QUEUE TIMEOUT: the fall of the irq line after a clear of IRQ_STATUS that was
  // posted for the target cycle while the line was high
  task automatic clear_calibrate(const ref string words[$]);
    int unsigned queue;
    longint unsigned fall;
    expect_words(words, 3);
    queue = dec(words[1]);
    checks++;
    while (cycle <= target_cycle + dec(words[2])) @(posedge clk);
    fall = irq_change(queue, target_cycle, 1'b0);
    if (!irq_level(queue, target_cycle) || fall == 0) begin
      fail($sformatf(
           "clear_calibrate: queue %0d irq was not high in the clear's cycle %0d and low within %0d cycles",
           queue,
           target_cycle,
           dec(
               words[2]
           )
           ));
      return;
    end
    clear_delay = fall - target_cycle;
    clear_measured = 1'b1;
    note($sformatf("queue %0d irq down %0d cycles after its clear", queue, clear_delay));
  endtask

  // target_record QUEUE OFFSET TIMEOUT: once the queue's next record address is seen, aim the
  // target cycle at a clear whose effect on the irq line falls OFFSET cycles after the record's
  task automatic target_record(const ref string words[$]);
    int unsigned queue;
    int unsigned aw_seen;
    longint unsigned start = cycle;
    longint signed aim;
    expect_words(words, 4);
    queue = dec(words[1]);
    checks++;
    if (!set_measured || !clear_measured) begin
      fail("target_record: the record and clear delays have not been measured");
      return;
    end
    aw_seen = cpl_aw_count[queue];
    while (cpl_aw_count[queue] == aw_seen && cycle - start <= dec(words[3])) @(posedge clk);
    if (cpl_aw_count[queue] == aw_seen) begin
      fail($sformatf("target_record: queue %0d wrote no record in %0d cycles", queue, dec(words[3])
           ));
      return;
    end
    predicted_response = cpl_aw_cycle[queue] + record_delay;
    predicted_edge = predicted_response + set_delay;
    aim = longint'(predicted_edge) - longint'(clear_delay) + signed_dec(words[2]);
    if (aim <= longint'(cycle) + 1) begin
      fail($sformatf("target_record: cycle %0d has passed", aim));
      return;
    end
    target_cycle = aim;
    note($sformatf(
         "queue %0d record response due in cycle %0d, irq set in %0d, clear aimed at cycle %0d",
         queue,
         predicted_response,
         predicted_edge,
         target_cycle
         ));
  endtask

  // irq_pattern QUEUE FROM PATTERN: the record response came in its predicted cycle, and the irq
  // levels from FROM cycles after the predicted set onwards are PATTERN
  task automatic irq_pattern(const ref string words[$]);
    int unsigned queue;
    longint signed from;
    string pattern;
    string seen = "";
    expect_words(words, 4);
    queue = dec(words[1]);
    from = signed_dec(words[2]);
    pattern = words[3];
    while (longint'(cycle) <= longint'(predicted_edge) + from + pattern.len() + 1) @(posedge clk);
    checks++;
    if (cpl_b_cycle[queue] != predicted_response || cpl_b_resp[queue] != 0)
      fail($sformatf(
           "irq_pattern: queue %0d record response %0d in cycle %0d, predicted OKAY in %0d",
           queue,
           cpl_b_resp[queue],
           cpl_b_cycle[queue],
           predicted_response
           ));
    for (int i = 0; i < pattern.len(); i++)
      seen = {seen, irq_level(queue, longint'(predicted_edge) + from + i) ? "1" : "0"};
    checks++;
    if (seen != pattern)
      fail($sformatf(
           "queue %0d irq from cycle %0d: %s, expected %s",
           queue,
           longint'(predicted_edge) + from,
           seen,
           pattern
           ));
    else
      note($sformatf(
           "queue %0d irq from cycle %0d: %s", queue, longint'(predicted_edge) + from, seen));
  endtask

  // bursts_check QUEUE ADDR LEN DIR ONCE: the watched bursts of the queue's jobs in direction DIR
  // (in or out) cover the buffer, exactly once when ONCE is 1, and none runs past the top of the
  // address space; a buffer that wraps has one burst ending at the top and one starting at zero
  task automatic bursts_check(const ref string words[$]);
    int unsigned queue;
    longint unsigned lo;
    longint unsigned length;
    bit write;
    bit once;
    bit ends_at_top = 1'b0;
    bit starts_at_zero = 1'b0;
    int unsigned touched = 0;
    int unsigned missing = 0;
    int unsigned repeated = 0;
    int unsigned transfers[];
    expect_words(words, 6);
    queue = dec(words[1]);
    lo = hex(words[2]) & ADDR_MASK;
    length = hex(words[3]);
    write = words[4] == "out";
    once = dec(words[5]) != 0;
    transfers = new[length];
    checks++;
    foreach (job_bursts[i]) begin
      job_burst_t burst = job_bursts[i];
      longint unsigned offset = (burst.addr - lo) & ADDR_MASK;
      if (burst.write != write || burst.queue != queue || offset >= length) continue;
      touched++;
      if (burst.addr + burst.bytes > ADDR_MASK + 1)
        fail($sformatf(
             "%s burst at %010h of %0d bytes runs past the top of the address space",
             words[4],
             burst.addr,
             burst.bytes
             ));
      if (offset + burst.bytes > length)
        fail($sformatf(
             "%s burst at %010h of %0d bytes runs past the end of the buffer at %010h",
             words[4],
             burst.addr,
             burst.bytes,
             lo
             ));
      for (longint unsigned k = offset; k < offset + burst.bytes && k < length; k++) transfers[k]++;
      if (burst.addr + burst.bytes == ADDR_MASK + 1) begin
        ends_at_top = 1'b1;
        note($sformatf(
             "%s burst at %010h of %0d bytes ends at the top", words[4], burst.addr, burst.bytes));
      end
      if (burst.addr == 0) begin
        starts_at_zero = 1'b1;
        note($sformatf(
             "%s burst at %010h of %0d bytes starts at zero", words[4], burst.addr, burst.bytes));
      end
    end
    foreach (transfers[k]) begin
      if (transfers[k] == 0) missing++;
      else if (transfers[k] > 1) repeated++;
    end
    if (missing != 0 || (once && repeated != 0))
      fail($sformatf(
           "%s buffer at %010h of %0d bytes: %0d bytes not transferred, %0d more than once, in %0d bursts",
           words[4],
           lo,
           length,
           missing,
           repeated,
           touched
           ));
    if (lo + length > ADDR_MASK + 1 && !(ends_at_top && starts_at_zero))
      fail($sformatf(
           "%s buffer at %010h wraps, but no burst ends at the top (%0d) or none starts at zero (%0d)",
           words[4],
           lo,
           ends_at_top,
           starts_at_zero
           ));
    note($sformatf("%s buffer at %010h of %0d bytes in %0d bursts", words[4], lo, length, touched));
  endtask

  task automatic lite_sync(longint unsigned timeout);
    longint unsigned start = cycle;
    while (lite_results.size() < lite_next_id) begin
      if (cycle - start > timeout) begin
        fail("register accesses did not complete");
        return;
      end
      @(posedge clk);
    end
  endtask

  function automatic string case_file(string name);
    return {case_dir, "/", name};
  endfunction

  function automatic bit load_buffer(string name, int unsigned length);
    int fd;
    if (length > BUFFER_BYTES) begin
      fail($sformatf("%s: %0d bytes exceed the testbench buffer", name, length));
      return 1'b0;
    end
    fd = $fopen(case_file(name), "r");
    if (fd == 0) begin
      fail({"cannot open case file ", case_file(name)});
      return 1'b0;
    end
    $fclose(fd);
    for (int i = 0; i < length; i++) buffer[i] = 'x;
    $readmemh(case_file(name), buffer, 0, length - 1);
    for (int i = 0; i < length; i++) begin
      if ($isunknown(buffer[i])) begin
        fail($sformatf("case file %s has fewer than %0d bytes", name, length));
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // count of bytes in memory that differ from the buffer, with the first one reported
  function automatic int unsigned compare_buffer(longint unsigned addr, int unsigned length,
                                                 string label, bit report);
    int unsigned differ = 0;
    for (int i = 0; i < length; i++) begin
      logic [7:0] seen = mem_read(addr + i);
      if (seen !== buffer[i]) begin
        if (differ == 0 && report)
          fail($sformatf(
               "%s at %010h: byte %0d is %02h, expected %02h", label, addr, i, seen, buffer[i]));
        differ++;
      end
    end
    if (differ != 0 && report)
      note($sformatf("%s: %0d of %0d bytes differ", label, differ, length));
    return differ;
  endfunction

  // every job's outputs match one drbg run start, and the runs tile the words taken
  task automatic check_jobs();
    int unsigned chosen[int unsigned];
    int unsigned taken = drbg_taken - drbg_base;
    int unsigned covered[$];
    int unsigned uncovered = 0;
    int unsigned sums[$];
    bit explained = 1'b0;
    foreach (job_words[job]) begin
      int unsigned offsets[$];
      int unsigned first_offset;
      bit have_first = 1'b0;
      foreach (candidates[i]) begin
        if (candidates[i].job == job) begin
          bit found = 1'b0;
          foreach (offsets[k]) if (offsets[k] == candidates[i].offset) found = 1'b1;
          if (!found) offsets.push_back(candidates[i].offset);
          if (!have_first) begin
            first_offset = candidates[i].offset;
            have_first   = 1'b1;
          end
        end
      end
      foreach (offsets[k]) begin
        bit match = 1'b1;
        foreach (candidates[i]) begin
          if (candidates[i].job == job && candidates[i].offset == offsets[k]) begin
            if (!load_buffer(candidates[i].file, candidates[i].len)) match = 1'b0;
            else if (compare_buffer(candidates[i].addr, candidates[i].len, "", 1'b0) != 0)
              match = 1'b0;
          end
        end
        if (match && !chosen.exists(job)) chosen[job] = offsets[k];
      end
      checks++;
      if (!chosen.exists(job)) begin
        fail(
            $sformatf(
            "job %0d outputs match no DRBG run start; against a run at word %0d:", job, first_offset
            ));
        foreach (candidates[i]) begin
          if (candidates[i].job == job && candidates[i].offset == first_offset) begin
            if (load_buffer(candidates[i].file, candidates[i].len))
              void'(compare_buffer(
                  candidates[i].addr,
                  candidates[i].len,
                  $sformatf(
                      "job %0d %s", job, candidates[i].file
                  ),
                  1'b1
              ));
          end
        end
      end else begin
        note($sformatf("job %0d outputs match its DRBG run at word %0d", job, chosen[job]));
      end
    end
    if (chosen.size() != job_words.size()) return;
    for (int w = 0; w < taken; w++) covered.push_back(0);
    foreach (chosen[job]) begin
      for (int w = chosen[job]; w < chosen[job] + job_words[job]; w++) begin
        if (w >= taken)
          fail($sformatf("job %0d used DRBG word %0d, but only %0d were taken", job, w, taken));
        else covered[w]++;
      end
    end
    foreach (covered[w]) begin
      if (covered[w] > 1)
        fail($sformatf("DRBG word %0d was used by %0d jobs, expected exactly one", w, covered[w]));
      else if (covered[w] == 0) uncovered++;
    end
    // words no checked job used must be runs of jobs that may have taken theirs before failing
    sums.push_back(0);
    foreach (optional_words[job]) begin
      int unsigned count = sums.size();
      for (int i = 0; i < count; i++) sums.push_back(sums[i] + optional_words[job]);
    end
    foreach (sums[i]) if (sums[i] == uncovered) explained = 1'b1;
    checks++;
    if (!explained) fail($sformatf("%0d DRBG words were taken by no checked job", uncovered));
  endtask

  // fairness RECORDS WINDOW LIMIT_PPM QUEUE:WEIGHT:LAST...: the window error of the specification's
  // Scheduling section over the first RECORDS records, for queues backlogged from before the first
  // record to after the last one (none of them has had its LAST descriptor fetched yet)
  task automatic fairness(const ref string words[$]);
    int unsigned total;
    int unsigned window;
    real limit;
    int unsigned weight[MAX_QUEUES];
    bit member[MAX_QUEUES];
    int unsigned weight_sum = 0;
    longint unsigned sums[MAX_QUEUES];
    longint unsigned sum_all;
    real worst[int unsigned];
    int unsigned worst_queue[int unsigned];
    int unsigned worst_start[int unsigned];
    if (words.size() < 5) begin
      fail($sformatf(
           "script line %0d: fairness needs records, window, limit and queues", line_number));
      return;
    end
    total  = dec(words[1]);
    window = dec(words[2]);
    limit  = real'(dec(words[3])) / 1.0e6;
    for (int q = 0; q < MAX_QUEUES; q++) begin
      member[q] = 1'b0;
      sums[q]   = 0;
    end
    checks++;
    if (record_log.size() < total || total < window) begin
      fail($sformatf(
           "fairness: %0d records, %0d asked for, window %0d", record_log.size(), total, window));
      return;
    end
    for (int i = 4; i < words.size(); i++) begin
      int unsigned queue;
      int unsigned queue_weight;
      int unsigned last;
      int unsigned slot;
      if ($sscanf(
              words[i], "%d:%d:%d", queue, queue_weight, last
          ) != 3 || queue >= MAX_QUEUES) begin
        fail({"fairness: cannot read ", words[i]});
        return;
      end
      weight[queue] = queue_weight;
      member[queue] = 1'b1;
      weight_sum += queue_weight;
      slot = last & ((1 << rings[queue].log2) - 1);
      if (fetch_cycle[queue].exists(slot) && fetch_cycle[queue][slot] <= record_log[total-1].cycle)
        fail($sformatf(
             "fairness: queue %0d fetched its last descriptor %0d at cycle %0d, before record %0d, so it may not have stayed backlogged",
             queue,
             last,
             fetch_cycle[queue][slot],
             total
             ));
    end
    for (int i = 0; i < total; i++) begin
      if (!member[record_log[i].queue]) begin
        fail($sformatf(
             "fairness: record %0d is of queue %0d, which is not measured", i, record_log[i].queue
             ));
        return;
      end
    end

    // slide the window one record at a time
    for (int i = 0; i < window; i++) sums[record_log[i].queue] += record_log[i].cycles;
    for (int start = 0; start + window <= total; start++) begin
      if (start > 0) begin
        sums[record_log[start-1].queue] -= record_log[start-1].cycles;
        sums[record_log[start+window-1].queue] += record_log[start+window-1].cycles;
      end
      sum_all = 0;
      for (int q = 0; q < MAX_QUEUES; q++) if (member[q]) sum_all += sums[q];
      for (int q = 0; q < MAX_QUEUES; q++) begin
        real share;
        real weighted;
        real error;
        if (!member[q]) continue;
        share = real'(sums[q]) / real'(sum_all);
        weighted = real'(weight[q]) / real'(weight_sum);
        error = (share > weighted ? share - weighted : weighted - share) / weighted;
        if (!worst.exists(weight[q]) || error > worst[weight[q]]) begin
          worst[weight[q]] = error;
          worst_queue[weight[q]] = q;
          worst_start[weight[q]] = start;
        end
      end
    end
    $display("fairness: %0d records, %0d windows of %0d, limit %0.1f%%", total, total - window + 1,
             window, 100.0 * limit);
    foreach (worst[w]) begin
      checks++;
      $display("fairness weight %0d: worst error %0.2f%% (queue %0d, window from record %0d)", w,
               100.0 * worst[w], worst_queue[w], worst_start[w]);
      if (worst[w] > limit)
        fail($sformatf(
             "fairness weight %0d: worst error %0.2f%% is above %0.1f%%",
             w,
             100.0 * worst[w],
             100.0 * limit
             ));
    end
  endtask

  task automatic run_script();
    string text;
    while (!finished && $fgets(
        text, script
    ) > 0) begin
      string words[$];
      string token;
      int position;
      line_number++;
      line  = text;
      // split into words
      token = "";
      for (int i = 0; i < text.len(); i++) begin
        byte character = text[i];
        if (character inside {8'd9, 8'd10, 8'd13, 8'd32}) begin
          if (token.len() > 0) words.push_back(token);
          token = "";
        end else begin
          token = {token, string'(character)};
        end
      end
      if (token.len() > 0) words.push_back(token);
      if (words.size() == 0 || words[0][0] == "#") continue;
      execute(words);
    end
    if (!finished) fail("script ended without an end command");
  endtask

  function automatic longint unsigned hex(string word);
    longint unsigned value;
    if ($sscanf(word, "%h", value) != 1) fail({"script: bad hex number ", word});
    return value;
  endfunction

  function automatic longint unsigned dec(string word);
    longint unsigned value;
    if ($sscanf(word, "%d", value) != 1) fail({"script: bad number ", word});
    return value;
  endfunction

  task automatic expect_words(const ref string words[$], input int unsigned count);
    if (words.size() != count)
      fail($sformatf(
           "script line %0d: %s takes %0d words, got %0d",
           line_number,
           words[0],
           count - 1,
           words.size() - 1
           ));
  endtask

  task automatic finish_test();
    finished = 1'b1;
    if (errors == 0 && checks > 0) begin
      $display("PASS %s (%0d checks, %0d cycles)", test_name, checks, cycle);
      $finish;
      return;
    end
    $display("FAIL %s: %0d errors, %0d checks", test_name, errors, checks);
    $fatal(1, "test failed");
  endtask

  task automatic execute(const ref string words[$]);
    string op = words[0];
    lite_result_t result;
    case (op)
      "seed": begin
        expect_words(words, 2);
        seed = dec(words[1]);
      end
      "watchdog": begin
        expect_words(words, 2);
        watchdog_limit = cycle + dec(words[1]);
      end
      "timing": begin
        expect_words(words, 10);
        rd_latency_min = dec(words[1]);
        rd_latency_max = dec(words[2]);
        wr_latency_min = dec(words[3]);
        wr_latency_max = dec(words[4]);
        for (int i = 0; i < 5; i++) ready_percent[i] = dec(words[5+i]);
      end
      "interleave": begin
        expect_words(words, 2);
        interleave = dec(words[1]) != 0;
      end
      "fault": begin
        fault_t entry;
        expect_words(words, 5);
        entry.lo   = hex(words[1]);
        entry.hi   = hex(words[2]);
        entry.resp = dec(words[3]);
        entry.rw   = dec(words[4]);
        faults.push_back(entry);
      end
      "fault_clear": begin
        faults.delete();
      end
      "drop_records": begin
        expect_words(words, 2);
        expected[dec(words[1])].delete();
      end
      "delay": begin
        delay_t entry;
        expect_words(words, 4);
        entry.lo = hex(words[1]);
        entry.hi = hex(words[2]);
        entry.cycles = dec(words[3]);
        delays.push_back(entry);
      end
      "reset": begin
        expect_words(words, 2);
        reset_length <= dec(words[1]);
        reset_asks   <= reset_asks + 1;
        @(posedge clk);
      end
      "wait": begin
        expect_words(words, 2);
        wait_cycles(dec(words[1]));
      end
      "wait_reset": begin
        while (!rst_n) @(posedge clk);
      end
      "wr": begin
        // wr PAGE INDEX NAME ARG VALUE PROT RESP FLAGS
        expect_words(words, 9);
        lite_access(1'b1, reg_address(words[1], dec(words[2]), words[3], hex(words[4])), hex(
                    words[5]), prot_value(words[6]), '0, '0, dec(words[7]), 1'b0, dec(words[8]),
                    $sformatf("line %0d %s", line_number, words[3]), result);
      end
      "rd": begin
        // rd PAGE INDEX NAME ARG VALUE MASK PROT RESP FLAGS
        expect_words(words, 10);
        lite_access(1'b0, reg_address(words[1], dec(words[2]), words[3], hex(words[4])), '0,
                    prot_value(words[7]), hex(words[5]), hex(words[6]), dec(words[8]), 1'b1, dec(
                    words[9]), $sformatf("line %0d %s", line_number, words[3]), result);
      end
      "poll": begin
        // poll PAGE INDEX NAME ARG VALUE MASK PROT TIMEOUT
        logic [17:0] addr;
        longint unsigned start = cycle;
        logic [31:0] want;
        logic [31:0] mask;
        expect_words(words, 9);
        addr = reg_address(words[1], dec(words[2]), words[3], hex(words[4]));
        want = hex(words[5]);
        mask = hex(words[6]);
        forever begin
          lite_access(1'b0, addr, '0, prot_value(words[7]), '0, '0, 0, 1'b0, 0, $sformatf(
                      "line %0d %s", line_number, words[3]), result);
          if (result.resp == 0 && ((result.data ^ want) & mask) == 0) break;
          if (cycle - start > dec(words[8])) begin
            fail($sformatf(
                 "line %0d: %s stayed %08h, waiting for %08h under mask %08h",
                 line_number,
                 words[3],
                 result.data,
                 want,
                 mask
                 ));
            finish_test();
            return;
          end
        end
      end
      "wait_init": begin
        // INIT_DONE rises within LIMIT cycles of the reset, and no descriptor is fetched before
        logic [17:0] addr;
        longint unsigned issued;
        longint unsigned low_seen = 0;
        expect_words(words, 2);
        addr = reg_address("p", 0, "P_ENGINE_STATUS", 0);
        checks++;
        forever begin
          issued = cycle;
          lite_access(1'b0, addr, '0, prot_value("priv"), '0, '0, 0, 1'b0, 0, $sformatf(
                      "line %0d P_ENGINE_STATUS", line_number), result);
          if (result.data[0]) break;
          low_seen = issued + 1;
          if (low_seen > release_cycle + dec(words[1])) begin
            fail($sformatf(
                 "INIT_DONE still low %0d cycles after the reset", low_seen - release_cycle));
            break;
          end
        end
        note($sformatf("INIT_DONE seen %0d cycles after the reset", cycle - release_cycle));
        if (first_fetch_cycle != 0 && first_fetch_cycle < low_seen)
          fail($sformatf(
               "descriptor fetched at cycle %0d while INIT_DONE was low at cycle %0d",
               first_fetch_cycle,
               low_seen
               ));
      end
      "sync": begin
        expect_words(words, 2);
        lite_sync(dec(words[1]));
      end
      "ring": begin
        expect_words(words, 6);
        set_ring(dec(words[1]), hex(words[2]), hex(words[3]), dec(words[4]), dec(words[5]));
      end
      "region": begin
        // region QUEUE ADDR LEN KIND (in, out)
        expect_words(words, 5);
        add_region(dec(words[1]), hex(words[2]), hex(words[3]),
                   words[4] == "in" ? REGION_IN : REGION_OUT);
      end
      "load": begin
        longint unsigned addr;
        int unsigned length;
        expect_words(words, 4);
        addr   = hex(words[1]);
        length = hex(words[2]);
        if (load_buffer(words[3], length))
          for (int i = 0; i < length; i++) mem_write(addr + i, buffer[i]);
      end
      "fill": begin
        longint unsigned addr;
        longint unsigned length;
        expect_words(words, 4);
        addr   = hex(words[1]);
        length = hex(words[2]);
        for (longint unsigned i = 0; i < length; i++) mem_write(addr + i, 8'(hex(words[3])));
      end
      "record": begin
        record_t entry;
        expect_words(words, 7);
        entry.index = dec(words[2]);
        entry.tag = hex(words[3]);
        entry.status = dec(words[4]);
        entry.phase = dec(words[5]);
        entry.dispatched = dec(words[6]) != 0;
        expected[dec(words[1])].push_back(entry);
      end
      "wait_records": begin
        int unsigned queue;
        longint unsigned start = cycle;
        expect_words(words, 4);
        queue = dec(words[1]);
        while (records_seen[queue] < dec(
            words[2]
        )) begin
          if (cycle - start > dec(words[3])) begin
            fail($sformatf(
                 "line %0d: queue %0d has %0d records after %0d cycles, expected %0d",
                 line_number,
                 queue,
                 records_seen[queue],
                 cycle - start,
                 dec(
                     words[2]
                 )
                 ));
            finish_test();
            return;
          end
          @(posedge clk);
        end
      end
      "check_mem": begin
        expect_words(words, 4);
        checks++;
        if (load_buffer(words[3], hex(words[2])))
          void'(compare_buffer(hex(words[1]), hex(words[2]), words[3], 1'b1));
      end
      "check_fill": begin
        expect_words(words, 4);
        checks++;
        for (int i = 0; i < hex(words[2]); i++) buffer[i] = 8'(hex(words[3]));
        void'(compare_buffer(
            hex(words[1]), hex(words[2]), $sformatf("fill pattern %s", words[3]), 1'b1
        ));
      end
      "drbg_load": begin
        // drbg_load COUNT FILE, appended; run offsets count from here
        int fd;
        int unsigned count;
        expect_words(words, 3);
        count = dec(words[1]);
        drbg_base = drbg_taken + drbg_words.size();
        fd = $fopen(case_file(words[2]), "r");
        if (fd == 0) fail({"cannot open case file ", case_file(words[2])});
        else if (count > DRBG_WORDS)
          fail($sformatf("%0d DRBG words exceed the testbench buffer", count));
        else begin
          $fclose(fd);
          for (int i = 0; i < count; i++) word_buffer[i] = 'x;
          $readmemh(case_file(words[2]), word_buffer, 0, count - 1);
          for (int i = 0; i < count; i++) begin
            if ($isunknown(word_buffer[i])) fail({"short DRBG file ", words[2]});
            drbg_words.push_back(word_buffer[i]);
          end
        end
      end
      "drbg_stall": begin
        expect_words(words, 4);
        drbg_mode = dec(words[1]);
        drbg_gap_first = dec(words[2]);
        drbg_gap_next = dec(words[3]);
        drbg_epoch++;
      end
      "drbg_taken": begin
        expect_words(words, 3);
        checks++;
        if (drbg_taken - drbg_base < dec(words[1]) || drbg_taken - drbg_base > dec(words[2]))
          fail($sformatf(
               "%0d DRBG words taken, expected %0d to %0d",
               drbg_taken - drbg_base,
               dec(
                   words[1]
               ),
               dec(
                   words[2]
               )
               ));
      end
      "job": begin
        expect_words(words, 3);
        job_words[dec(words[1])] = dec(words[2]);
      end
      "job_optional": begin
        expect_words(words, 3);
        optional_words[dec(words[1])] = dec(words[2]);
      end
      "clear_jobs": begin
        job_words.delete();
        optional_words.delete();
        candidates.delete();
      end
      "cand": begin
        candidate_t entry;
        expect_words(words, 6);
        entry.job = dec(words[1]);
        entry.offset = dec(words[2]);
        entry.addr = hex(words[3]);
        entry.len = hex(words[4]);
        entry.file = words[5];
        candidates.push_back(entry);
      end
      "check_jobs": begin
        check_jobs();
      end
      "latency": begin
        // latency LABEL QUEUE INDEX TARGET
        int unsigned queue;
        int unsigned index;
        longint unsigned span;
        expect_words(words, 5);
        queue = dec(words[2]);
        index = dec(words[3]);
        checks++;
        if (!record_b_cycle[queue].exists(index) || record_fetch_cycle[queue][index] == 0) begin
          fail(
              $sformatf(
              "latency %s: no fetch and record seen for queue %0d index %0d", words[1], queue, index
              ));
        end else begin
          span = record_b_cycle[queue][index] - record_fetch_cycle[queue][index];
          $display("latency %s %0d cycles (target %0d)", words[1], span, dec(words[4]));
          if (span > dec(words[4]))
            fail($sformatf(
                 "latency %s %0d cycles is above the target %0d", words[1], span, dec(words[4])));
        end
      end
      "throughput": begin
        // throughput LABEL SKIP TARGET: mean record spacing after the first SKIP records
        longint unsigned ends[$];
        longint unsigned spacing;
        int unsigned skip;
        expect_words(words, 4);
        skip = dec(words[2]);
        for (int q = 0; q < MAX_QUEUES; q++)
        foreach (record_b_cycle[q][i]) ends.push_back(record_b_cycle[q][i]);
        ends.sort();
        checks++;
        if (ends.size() < skip + 2) begin
          fail($sformatf("throughput %s: %0d records, too few to measure", words[1], ends.size()));
        end else begin
          spacing = (ends[ends.size()-1] - ends[skip]) / (ends.size() - 1 - skip);
          $display("throughput %s %0d cycles per job over %0d jobs (target %0d)", words[1],
                   spacing, ends.size() - 1 - skip, dec(words[3]));
          if (spacing > dec(words[3]))
            fail($sformatf(
                 "throughput %s %0d cycles per job is above the target %0d",
                 words[1],
                 spacing,
                 dec(
                     words[3]
                 )
                 ));
        end
      end
      "mark": begin
        mark_cycle = cycle;
      end
      "blob": begin
        // blob NAME LEN FILE: expected data for output checks at record time
        byte_q_t data;
        expect_words(words, 4);
        if (load_buffer(words[3], hex(words[2]))) begin
          for (int i = 0; i < hex(words[2]); i++) data.push_back(buffer[i]);
          blobs[words[1]] = data;
        end
      end
      "out": begin
        // out QUEUE INDEX ADDR BLOB REFILL
        output_check_t entry;
        expect_words(words, 6);
        entry.addr   = hex(words[3]);
        entry.blob   = words[4];
        entry.refill = 8'(hex(words[5]));
        output_checks[dec(words[1])][dec(words[2])].push_back(entry);
      end
      "wait_total": begin
        // wait_total COUNT TIMEOUT: records of all queues
        longint unsigned start = cycle;
        expect_words(words, 3);
        while (record_log.size() < dec(
            words[1]
        )) begin
          if (cycle - start > dec(words[2])) begin
            fail($sformatf(
                 "line %0d: %0d records after %0d cycles, expected %0d",
                 line_number,
                 record_log.size(),
                 cycle - start,
                 dec(
                     words[1]
                 )
                 ));
            finish_test();
            return;
          end
          @(posedge clk);
        end
      end
      "wait_fetch": begin
        // wait_fetch QUEUE INDEX TIMEOUT REQUIRED: a fetch of the descriptor after the mark
        int unsigned queue;
        int unsigned slot;
        longint unsigned start = cycle;
        expect_words(words, 5);
        queue = dec(words[1]);
        slot  = dec(words[2]) & ((1 << rings[queue].log2) - 1);
        while (!(fetch_cycle[queue].exists(
            slot
        ) && fetch_cycle[queue][slot] >= mark_cycle) && cycle - start <= dec(
            words[3]
        ))
        @(posedge clk);
        if (fetch_cycle[queue].exists(slot) && fetch_cycle[queue][slot] >= mark_cycle) begin
          note($sformatf(
               "queue %0d descriptor %0d fetched at cycle %0d",
               queue,
               dec(
                   words[2]
               ),
               fetch_cycle[queue][slot]
               ));
        end else if (dec(words[4]) != 0) begin
          fail($sformatf(
               "line %0d: queue %0d descriptor %0d not fetched within %0d cycles",
               line_number,
               queue,
               dec(
                   words[2]
               ),
               dec(
                   words[3]
               )
               ));
        end else begin
          note($sformatf(
               "queue %0d descriptor %0d not fetched within %0d cycles",
               queue,
               dec(
                   words[2]
               ),
               dec(
                   words[3]
               )
               ));
        end
      end
      "ct_count": begin
        // ct_count GROUP LABEL QUEUE INDEX: fetch-to-record count and CYCLES of one job
        int unsigned queue;
        int unsigned index;
        longint unsigned span;
        longint unsigned job_cycles = 0;
        bit found = 1'b0;
        expect_words(words, 5);
        queue = dec(words[3]);
        index = dec(words[4]);
        checks++;
        foreach (record_log[i]) begin
          if (record_log[i].queue == queue && record_log[i].index == index) begin
            job_cycles = record_log[i].cycles;
            found = 1'b1;
          end
        end
        if (!found || !record_b_cycle[queue].exists(
                index
            ) || record_fetch_cycle[queue][index] == 0) begin
          fail($sformatf(
               "ct_count %s %s: no fetch and record seen for queue %0d index %0d",
               words[1],
               words[2],
               queue,
               index
               ));
        end else begin
          span = record_b_cycle[queue][index] - record_fetch_cycle[queue][index];
          $display("constant time %s %s: %0d cycles from fetch to record, CYCLES %0d", words[1],
                   words[2], span, job_cycles);
          ct_spans[words[1]].push_back(span);
          ct_cycles[words[1]].push_back(job_cycles);
        end
      end
      "ct_check": begin
        // every group's counts are equal
        foreach (ct_spans[group]) begin
          longint unsigned low_span = ct_spans[group].min() [0];
          longint unsigned high_span = ct_spans[group].max() [0];
          longint unsigned low_cycles = ct_cycles[group].min() [0];
          longint unsigned high_cycles = ct_cycles[group].max() [0];
          checks++;
          if (low_span != high_span || low_cycles != high_cycles)
            fail($sformatf(
                 "constant time %s: %0d jobs differ, %0d to %0d cycles from fetch to record, CYCLES %0d to %0d",
                 group,
                 ct_spans[group].size(),
                 low_span,
                 high_span,
                 low_cycles,
                 high_cycles
                 ));
          else
            $display(
                "constant time %s: %0d jobs, all %0d cycles from fetch to record, CYCLES %0d",
                group,
                ct_spans[group].size(),
                low_span,
                low_cycles
            );
        end
      end
      "fairness": begin
        fairness(words);
      end
      "in_debt": begin
        // in_debt QUEUE 0|1: whether the queue's deficit is below zero, so a test knows its case
        expect_words(words, 3);
        checks++;
`ifdef GATE_LEVEL
        fail("in_debt reads the scheduler's internals, which the netlist does not keep");
`else
        if (dut.u_sched.in_debt[dec(words[1])] != (dec(words[2]) != 0))
          fail($sformatf(
               "line %0d: queue %0d in debt %0d, expected %0d",
               line_number,
               dec(
                   words[1]
               ),
               dut.u_sched.in_debt[dec(
                   words[1]
               )],
               dec(
                   words[2]
               )
               ));
`endif
      end
      "start_bound": begin
        // start_bound QUEUE LIMIT BUSY...: jobs each other queue started between the mark and
        // the first read of QUEUE's job, at most LIMIT; a job start is a read at the start of an
        // input buffer. Every BUSY queue must start a job after QUEUE's too, which shows that it
        // stayed backlogged.
        int unsigned queue;
        int unsigned limit;
        int unsigned most = 0;
        int unsigned scanned = 0;
        int unsigned waiting;
        longint unsigned started = 0;
        longint unsigned wait_start;
        bit found = 1'b0;
        int unsigned earlier[MAX_QUEUES];
        int unsigned later[MAX_QUEUES];
        string counts = "";
        if (words.size() < 3)
          fail($sformatf("script line %0d: start_bound needs a queue and a limit", line_number));
        queue = dec(words[1]);
        limit = dec(words[2]);
        for (int q = 0; q < MAX_QUEUES; q++) begin
          earlier[q] = 0;
          later[q]   = 0;
        end
        foreach (job_reads[i]) begin
          if (!found && job_reads[i].cycle >= mark_cycle && job_reads[i].queue == queue) begin
            found   = 1'b1;
            started = job_reads[i].cycle;
          end
        end
        checks++;
        if (!found) begin
          fail($sformatf("start_bound: queue %0d read nothing after the mark", queue));
        end else begin
          wait_start = cycle;
          do begin
            while (scanned < job_reads.size()) begin
              read_t entry = job_reads[scanned];
              scanned++;
              if (entry.queue == queue || entry.queue >= MAX_QUEUES || !input_start(
                      entry.addr, entry.queue
                  ))
                continue;
              if (entry.cycle >= mark_cycle && entry.cycle < started) earlier[entry.queue]++;
              else if (entry.cycle > started) later[entry.queue]++;
            end
            waiting = 0;
            for (int i = 3; i < words.size(); i++) if (later[dec(words[i])] == 0) waiting++;
            if (waiting != 0) @(posedge clk);
          end while (waiting != 0 && cycle - wait_start < 200000);
          for (int q = 0; q < MAX_QUEUES; q++) begin
            if (earlier[q] == 0) continue;
            counts = {counts, $sformatf(" q%0d:%0d", q, earlier[q])};
            if (earlier[q] > most) most = earlier[q];
          end
          $display(
              "start bound: queue %0d started %0d cycles after its doorbell, after jobs of%s (most %0d, limit %0d)",
              queue, started - mark_cycle, counts.len() > 0 ? counts : " no other queue", most,
              limit);
          if (most > limit)
            fail($sformatf(
                 "start bound: another queue started %0d jobs before queue %0d, limit %0d",
                 most,
                 queue,
                 limit
                 ));
          for (int i = 3; i < words.size(); i++) begin
            checks++;
            if (later[dec(words[i])] == 0)
              fail($sformatf(
                   "start bound: queue %0d started no job after queue %0d, so it did not stay backlogged",
                   dec(
                       words[i]
                   ),
                   queue
                   ));
          end
        end
      end
      "irq": begin
        expect_words(words, 3);
        checks++;
        if (((irq ^ hex(words[2])) & hex(words[1])) != 0)
          fail($sformatf(
               "line %0d: irq %h, expected %h under mask %h",
               line_number,
               irq,
               hex(
                   words[2]
               ),
               hex(
                   words[1]
               )
               ));
      end
      "clear": begin
        clear_state();
      end
      "trace": begin
        // trace FILE: log the ports for a checker that runs after the test, and leave records
        // unchecked here
        expect_words(words, 2);
        trace_fd = $fopen(case_file(words[1]), "w");
        if (trace_fd == 0) fail({"cannot open ", case_file(words[1])});
      end
      "fault_once": begin
        fault_t entry;
        expect_words(words, 5);
        entry.lo = hex(words[1]);
        entry.hi = hex(words[2]);
        entry.resp = dec(words[3]);
        entry.rw = dec(words[4]);
        entry.remaining = 1;
        faults.push_back(entry);
      end
      "peek": begin
        // peek PAGE INDEX NAME ARG PROT: a read that only the trace checker judges
        expect_words(words, 6);
        lite_access(1'b0, reg_address(words[1], dec(words[2]), words[3], hex(words[4])), '0,
                    prot_value(words[5]), '0, '0, 0, 1'b0, 0, $sformatf(
                    "line %0d %s", line_number, words[3]), result);
      end
      "wait_ok": begin
        // wait_ok QUEUE COUNT TIMEOUT: records of the queue written with OKAY
        int unsigned queue;
        longint unsigned start = cycle;
        expect_words(words, 4);
        queue = dec(words[1]);
        while (records_ok[queue] < dec(
            words[2]
        )) begin
          if (cycle - start > dec(words[3])) begin
            fail($sformatf(
                 "line %0d: queue %0d has %0d records after %0d cycles, expected %0d",
                 line_number,
                 queue,
                 records_ok[queue],
                 cycle - start,
                 dec(
                     words[2]
                 )
                 ));
            finish_test();
            return;
          end
          @(posedge clk);
        end
      end
      "restart": begin
        // restart QUEUE TIMEOUT: once the queue is halted and idle, restart it from its
        // completion index and clear its error interrupt
        int unsigned queue;
        longint unsigned start = cycle;
        logic [31:0] index;
        expect_words(words, 3);
        queue = dec(words[1]);
        forever begin
          lite_access(1'b0, reg_address("q", queue, "Q_STATUS", 0), '0, prot_value("user"), '0, '0,
                      0, 1'b0, 0, $sformatf("line %0d Q_STATUS", line_number), result);
          if (result.data[2] && !result.data[1]) break;
          // a fault on a fetch that returns after its queue stopped halts nothing, so a traced
          // run leaves the missing halt to the trace checker, which knows whether one was due
          if (cycle - start > dec(words[2]) && trace_fd != 0) begin
            note($sformatf(
                 "line %0d: queue %0d did not halt within %0d cycles, left to the trace checker",
                 line_number,
                 queue,
                 dec(
                     words[2]
                 )
                 ));
            return;
          end
          if (cycle - start > dec(words[2])) begin
            fail($sformatf(
                 "line %0d: queue %0d did not halt within %0d cycles",
                 line_number,
                 queue,
                 dec(
                     words[2]
                 )
                 ));
            finish_test();
            return;
          end
          wait_cycles(16);
        end
        lite_access(1'b0, reg_address("q", queue, "Q_CPL_INDEX", 0), '0, prot_value("user"), '0, '0,
                    0, 1'b0, 0, $sformatf("line %0d Q_CPL_INDEX", line_number), result);
        index = result.data;
        lite_access(1'b1, reg_address("q", queue, "Q_RESTART", 0), index, prot_value("user"), '0,
                    '0, 0, 1'b0, 0, $sformatf("line %0d Q_RESTART", line_number), result);
        lite_access(1'b1, reg_address("q", queue, "Q_IRQ_STATUS", 0), 32'h2, prot_value("user"), '0,
                    '0, 0, 1'b0, 0, $sformatf("line %0d Q_IRQ_STATUS", line_number), result);
      end
      "wait_active": begin
        // wait_active QUEUE TIMEOUT: until a job of the queue issues a read or a write, so that
        // the next command lands while it runs; a queue with no job left only delays the script
        longint unsigned start = cycle;
        expect_words(words, 3);
        while (last_active[dec(words[1])] < start && cycle - start < dec(words[2])) @(posedge clk);
        if (last_active[dec(words[1])] < start)
          note($sformatf("queue %0d had no job running", dec(words[1])));
      end
      "check_trace": begin
        // check_trace COMMAND: close the trace and run the checker on the case folder
        int status;
        string text = "";
        for (int i = 1; i < words.size(); i++) text = {text, words[i], " "};
        $fclose(trace_fd);
        trace_fd = 0;
        status   = $system({text, case_dir});
        checks++;
        if (status != 0) fail($sformatf("trace checker exited with %0d", status));
      end
      "target": begin
        // target LEAD: accesses with flag 8 are taken LEAD cycles from now
        expect_words(words, 2);
        target_cycle = cycle + dec(words[1]);
      end
      "record_calibrate": begin
        record_calibrate(words);
      end
      "clear_calibrate": begin
        clear_calibrate(words);
      end
      "target_record": begin
        target_record(words);
      end
      "irq_pattern": begin
        irq_pattern(words);
      end
      "bursts_watch": begin
        expect_words(words, 2);
        burst_watch = dec(words[1]) != 0;
        job_bursts.delete();
      end
      "bursts_check": begin
        bursts_check(words);
      end
      "note": begin
        string text = words[0];
        for (int i = 1; i < words.size(); i++) text = {text, " ", words[i]};
        note(text);
      end
      "end": begin
        finish_test();
      end
      default: fail($sformatf("script line %0d: unknown command %s", line_number, op));
    endcase
  endtask

  task automatic run_test();
    num_queues = NUM_QUEUES;
    // a power-up reset of exactly this many edges, in place of the first asked reset
    if ($value$plusargs("power_up_reset=%d", reset_length)) begin
      if (reset_length == 0) begin
        fail("+power_up_reset must be at least 1");
        finish_test();
        return;
      end
      reset_taken = reset_asks;
      reset_count = reset_length - 1;
      note($sformatf("power-up reset length %0d", reset_length));
    end
    if (!$value$plusargs("test=%s", test_name)) test_name = "unnamed";
    if (!$value$plusargs("casedir=%s", case_dir)) begin
      fail("no +casedir given");
      finish_test();
      return;
    end
    random_init = $test$plusargs("random_init");
    script = $fopen(case_file("script.txt"), "r");
    if (script == 0) begin
      fail({"cannot open ", case_file("script.txt")});
      finish_test();
      return;
    end
    $display("test %s from %s", test_name, case_dir);
    #0;
    if (random_init) begin
      checks++;
      if ($isunknown(dut.random_init_probe.value))
        fail("random initial state asked for, but the design started unknown");
      else note($sformatf("design started from random state %h", dut.random_init_probe.value));
    end
    while (!rst_n) @(posedge clk);
    run_script();
    if (!finished) finish_test();
  endtask

  initial run_test();

endmodule

module tb_init_probe;
  logic [63:0] value;
endmodule

bind dpq_top tb_init_probe random_init_probe ();
