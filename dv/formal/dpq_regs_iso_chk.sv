`ifndef SYNTHESIS
module dpq_regs_iso_chk
  import dpq_pkg::*;
#(
    parameter  int unsigned NUM_QUEUES     = 16,
    parameter  int unsigned NUM_KEY_SLOTS  = 64,
    parameter  int unsigned AXI_DATA_WIDTH = 128,
    localparam int unsigned PAGE_W         = AXIL_ADDR_W - 12,
    localparam int unsigned WORD_W         = 10,
    localparam int unsigned QSEL_W         = $clog2(NUM_QUEUES)
) (
    input logic                                    clk,
    input logic                                    rst_n,
    input logic                                    awvalid,
    input logic                                    awready,
    input logic [AXIL_ADDR_W-1:0]                  awaddr,
    input logic [            2:0]                  awprot,
    input logic                                    arvalid,
    input logic                                    arready,
    input logic [AXIL_ADDR_W-1:0]                  araddr,
    input logic [            2:0]                  arprot,
    input logic                                    rvalid,
    input logic [            1:0]                  rresp,
    input logic [AXIL_DATA_W-1:0]                  rdata,
    input logic                                    write_go,
    input logic                                    read_go,
    input logic                                    aw_full,
    input logic                                    aw_queue_held,
    input logic                                    aw_privpage_held,
    input logic [     QSEL_W-1:0]                  aw_number_held,
    input logic [     WORD_W-1:0]                  aw_word_held,
    input logic                                    aw_priv_held,
    input logic                                    ar_full,
    input logic                                    ar_queue_held,
    input logic                                    ar_privpage_held,
    input logic [     QSEL_W-1:0]                  ar_number_held,
    input logic [     WORD_W-1:0]                  ar_word_held,
    input logic                                    ar_priv_held,
    input logic [ NUM_QUEUES-1:0][     ADDR_W-1:0] desc_base,
    input logic [ NUM_QUEUES-1:0][     ADDR_W-1:0] cpl_base,
    input logic [ NUM_QUEUES-1:0][RING_LOG2_W-1:0] ring_log2,
    input logic [ NUM_QUEUES-1:0]                  enable,
    input logic [ NUM_QUEUES-1:0][      IDX_W-1:0] doorbell,
    input logic [ NUM_QUEUES-1:0][            1:0] irq_status,
    input logic [ NUM_QUEUES-1:0][            1:0] irq_enable,
    input logic [ NUM_QUEUES-1:0]                  force_disable,
    input logic [ NUM_QUEUES-1:0][   WEIGHT_W-1:0] weight,
    input logic [  QUANTUM_W-1:0]                  quantum,
    input logic [ NUM_QUEUES-1:0]                  restart,
    input logic                                    slot_busy,
    input logic [ KEY_SLOT_W-1:0]                  slot,
    input logic [    QUEUE_W-1:0]                  slot_queue,
    input logic                                    slot_attach,
    input logic [ NUM_QUEUES-1:0][      IDX_W-1:0] head,
    input logic [ NUM_QUEUES-1:0]                  busy,
    input logic [ NUM_QUEUES-1:0]                  halted,
    input logic [ NUM_QUEUES-1:0][            3:0] halt_code,
    input logic [ NUM_QUEUES-1:0][      IDX_W-1:0] halt_index,
    input logic [ NUM_QUEUES-1:0][      IDX_W-1:0] cpl_index,
    input logic [ NUM_QUEUES-1:0]                  done_pulse,
    input logic [ NUM_QUEUES-1:0]                  error_pulse,
    input logic                                    init_done,
    input logic [    QUEUE_W-1:0]                  info_owner,
    input logic                                    info_bound,
    input logic                                    info_full,
    input logic [      GEN_W-1:0]                  info_gen
);

  localparam logic [PAGE_W-1:0] PRIV_NUMBER = PRIV_PAGE[AXIL_ADDR_W-1:12];
  localparam int unsigned CONFIG_W = 2 * ADDR_W + RING_LOG2_W + 1 + IDX_W + 2;

  // request targets as seen on the bus
  logic [PAGE_W-1:0] aw_page;
  logic [WORD_W-1:0] aw_word;
  logic aw_priv;
  logic [PAGE_W-1:0] ar_page;
  logic [WORD_W-1:0] ar_word;
  logic ar_priv;
  logic past_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      past_valid <= 1'b0;
    end else begin
      past_valid <= 1'b1;
    end
    if (awvalid && awready) begin
      aw_page <= awaddr[AXIL_ADDR_W-1:12];
      aw_word <= awaddr[11:2];
      aw_priv <= awprot[0];
    end
    if (arvalid && arready) begin
      ar_page <= araddr[AXIL_ADDR_W-1:12];
      ar_word <= araddr[11:2];
      ar_priv <= arprot[0];
    end
  end

  logic aw_tracked;
  logic ar_tracked;
  assign aw_tracked = !aw_full || (aw_queue_held == (int'(aw_page) < NUM_QUEUES)
      && aw_privpage_held == (aw_page == PRIV_NUMBER) && aw_number_held == QSEL_W'(aw_page)
      && aw_word_held == aw_word && aw_priv_held == aw_priv);
  assign ar_tracked = !ar_full || (ar_queue_held == (int'(ar_page) < NUM_QUEUES)
      && ar_privpage_held == (ar_page == PRIV_NUMBER) && ar_number_held == QSEL_W'(ar_page)
      && ar_word_held == ar_word && ar_priv_held == ar_priv);

  // expected read data, from the named queue's registers and status only
  function automatic logic [AXIL_DATA_W:0] queue_read(int unsigned q, logic [WORD_W-1:0] word);
    logic [AXIL_DATA_W-1:0] value;
    logic ok;
    value = '0;
    ok = 1'b1;
    case (word)
      REG_Q_DESC_BASE_LO[11:2]: value = desc_base[q][31:0];
      REG_Q_DESC_BASE_HI[11:2]: value[ADDR_W-33:0] = desc_base[q][ADDR_W-1:32];
      REG_Q_CPL_BASE_LO[11:2]: value = cpl_base[q][31:0];
      REG_Q_CPL_BASE_HI[11:2]: value[ADDR_W-33:0] = cpl_base[q][ADDR_W-1:32];
      REG_Q_RING_LOG2[11:2]: value[RING_LOG2_W-1:0] = ring_log2[q];
      REG_Q_CTRL[11:2]: value[0] = enable[q];
      REG_Q_DOORBELL[11:2]: value[IDX_W-1:0] = doorbell[q];
      REG_Q_HEAD[11:2]: value[IDX_W-1:0] = head[q];
      REG_Q_CPL_INDEX[11:2]: value[IDX_W-1:0] = cpl_index[q];
      REG_Q_STATUS[11:2]: begin
        value[0] = enable[q] && !force_disable[q];
        value[1] = busy[q];
        value[2] = halted[q];
        value[3] = force_disable[q];
        value[7:4] = halt_code[q];
        value[16+:IDX_W] = halt_index[q];
      end
      REG_Q_RESTART[11:2]: value = '0;
      REG_Q_IRQ_STATUS[11:2]: value[1:0] = irq_status[q];
      REG_Q_IRQ_ENABLE[11:2]: value[1:0] = irq_enable[q];
      REG_Q_ENGINE_STATUS[11:2]: value[0] = init_done;
      default: ok = 1'b0;
    endcase
    return {ok, ok ? value : '0};
  endfunction

  function automatic logic [AXIL_DATA_W:0] priv_read(logic [WORD_W-1:0] word);
    logic [AXIL_DATA_W-1:0] value;
    logic ok;
    int unsigned offset;
    value = '0;
    ok = 1'b1;
    case (word)
      REG_P_ENGINE_STATUS[11:2]: value[0] = init_done;
      REG_P_QUANTUM[11:2]: value[QUANTUM_W-1:0] = quantum;
      REG_P_FORCE_DISABLE[11:2]: value[NUM_QUEUES-1:0] = force_disable;
      REG_P_SLOT_CMD[11:2]: begin
        value[KEY_SLOT_W-1:0] = slot;
        value[8+:QUEUE_W] = slot_queue;
        value[16] = slot_attach;
        value[31] = slot_busy;
      end
      REG_P_PARAMS[11:2]: begin
        value[5:0]  = 6'(NUM_QUEUES);
        value[15:8] = 8'(NUM_KEY_SLOTS);
        value[16]   = AXI_DATA_WIDTH == 128;
      end
      default: begin
        offset = int'(word) - int'(REG_P_WEIGHT_BASE[11:2]);
        if (word >= REG_P_WEIGHT_BASE[11:2] && offset < NUM_QUEUES) begin
          value[WEIGHT_W-1:0] = weight[offset];
        end else begin
          offset = int'(word) - int'(REG_P_SLOT_INFO_BASE[11:2]);
          if (word >= REG_P_SLOT_INFO_BASE[11:2] && offset < NUM_KEY_SLOTS) begin
            value[QUEUE_W-1:0] = info_owner;
            value[8] = info_bound;
            value[9] = info_full;
            value[16+:GEN_W] = info_gen;
          end else begin
            ok = 1'b0;
          end
        end
      end
    endcase
    return {ok, ok ? value : '0};
  endfunction

  logic [AXIL_DATA_W:0] expected_now;
  always_comb begin
    expected_now = '0;
    if (int'(ar_page) < NUM_QUEUES) begin
      expected_now = queue_read(int'(ar_page), ar_word);
    end else if (ar_page == PRIV_NUMBER && ar_priv) begin
      expected_now = priv_read(ar_word);
    end
  end

  logic expected_valid;
  logic [AXIL_DATA_W:0] expected;
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      expected_valid <= 1'b0;
    end else if (read_go) begin
      expected_valid <= 1'b1;
      expected <= expected_now;
    end else if (!rvalid) begin
      expected_valid <= 1'b0;
    end
  end

  logic read_matches;
  assign read_matches = (rdata == expected[AXIL_DATA_W-1:0])
      && (rresp == (expected[AXIL_DATA_W] ? AXI_RESP_OKAY : AXI_RESP_SLVERR));

  // each queue's registers change only by a write to its own page
  logic [NUM_QUEUES-1:0][CONFIG_W-1:0] config_now;
  logic [NUM_QUEUES-1:0][CONFIG_W-1:0] config_past;
  logic [NUM_QUEUES-1:0][1:0] irq_past;
  logic [NUM_QUEUES-1:0] own_write_past;
  logic [NUM_QUEUES-1:0] pulse_past;
  logic priv_write_past;
  logic [NUM_QUEUES-1:0][WEIGHT_W-1:0] weight_past;
  logic [NUM_QUEUES-1:0] force_past;
  logic [QUANTUM_W-1:0] quantum_past;
  logic [KEY_SLOT_W+QUEUE_W:0] slot_past;
  logic [NUM_QUEUES-1:0] config_kept;
  logic [NUM_QUEUES-1:0] irq_kept;
  logic [NUM_QUEUES-1:0] restart_own;
  logic priv_kept;

  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_queue
    assign config_now[q] = {
      desc_base[q], cpl_base[q], ring_log2[q], enable[q], doorbell[q], irq_enable[q]
    };
    assign config_kept[q] = (config_now[q] == config_past[q]) || own_write_past[q];
    assign irq_kept[q] = (irq_status[q] == irq_past[q]) || own_write_past[q] || pulse_past[q];
    assign restart_own[q] = !restart[q] || own_write_past[q];
  end

  assign priv_kept = ((weight == weight_past) && (force_disable == force_past)
      && (quantum == quantum_past) && ({slot, slot_queue, slot_attach} == slot_past))
      || priv_write_past;

  always_ff @(posedge clk) begin
    config_past <= config_now;
    irq_past <= irq_status;
    weight_past <= weight;
    force_past <= force_disable;
    quantum_past <= quantum;
    slot_past <= {slot, slot_queue, slot_attach};
    pulse_past <= done_pulse | error_pulse;
    priv_write_past <= write_go && aw_page == PRIV_NUMBER && aw_priv;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      own_write_past[q] <= write_go && aw_page == PAGE_W'(q);
    end
  end

`ifdef FORMAL
  assert_aw_tracked :
  assert property (@(posedge clk) !rst_n || !past_valid || aw_tracked);

  assert_ar_tracked :
  assert property (@(posedge clk) !rst_n || !past_valid || ar_tracked);

  assert_response_pending :
  assert property (@(posedge clk) !rst_n || !past_valid || !rvalid || expected_valid);

  assert_read_own_state :
  assert property (@(posedge clk) !rst_n || !past_valid || !rvalid || read_matches);

  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_formal_queue
    assert_config_own_write :
    assert property (@(posedge clk) !rst_n || !past_valid || config_kept[q]);

    assert_irq_own_write :
    assert property (@(posedge clk) !rst_n || !past_valid || irq_kept[q]);

    assert_restart_own_write :
    assert property (@(posedge clk) !rst_n || !past_valid || restart_own[q]);
  end

  assert_priv_write :
  assert property (@(posedge clk) !rst_n || !past_valid || priv_kept);
`else
  assert_read_own_state :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) rvalid |-> expected_valid && read_matches);

  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_sim_queue
    assert_config_own_write :
    assert property (@(posedge clk) disable iff (!$sampled(
        rst_n
    )) past_valid && config_now[q] != config_past[q] |-> own_write_past[q]);

    assert_irq_own_write :
    assert property (@(posedge clk) disable iff (!$sampled(
        rst_n
    )) past_valid && irq_status[q] != irq_past[q] |-> own_write_past[q] || pulse_past[q]);

    assert_restart_own_write :
    assert property (@(posedge clk) disable iff (!$sampled(
        rst_n
    )) restart[q] |-> own_write_past[q]);
  end

  assert_priv_write :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) past_valid |-> priv_kept);
`endif

endmodule

bind dpq_regs dpq_regs_iso_chk #(
    .NUM_QUEUES    (NUM_QUEUES),
    .NUM_KEY_SLOTS (NUM_KEY_SLOTS),
    .AXI_DATA_WIDTH(AXI_DATA_WIDTH)
) u_regs_iso_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .awvalid         (s_axil_awvalid),
    .awready         (s_axil_awready),
    .awaddr          (s_axil_awaddr),
    .awprot          (s_axil_awprot),
    .arvalid         (s_axil_arvalid),
    .arready         (s_axil_arready),
    .araddr          (s_axil_araddr),
    .arprot          (s_axil_arprot),
    .rvalid          (s_axil_rvalid),
    .rresp           (s_axil_rresp),
    .rdata           (s_axil_rdata),
    .write_go        (write_go),
    .read_go         (read_go),
    .aw_full         (aw_full_q),
    .aw_queue_held   (aw_target_q.queue_page),
    .aw_privpage_held(aw_target_q.priv_page),
    .aw_number_held  (aw_target_q.number),
    .aw_word_held    (aw_target_q.word),
    .aw_priv_held    (aw_target_q.privileged),
    .ar_full         (ar_full_q),
    .ar_queue_held   (ar_target_q.queue_page),
    .ar_privpage_held(ar_target_q.priv_page),
    .ar_number_held  (ar_target_q.number),
    .ar_word_held    (ar_target_q.word),
    .ar_priv_held    (ar_target_q.privileged),
    .desc_base       (desc_base_q),
    .cpl_base        (cpl_base_q),
    .ring_log2       (ring_log2_q),
    .enable          (enable_q),
    .doorbell        (doorbell_q),
    .irq_status      (irq_status_q),
    .irq_enable      (irq_enable_q),
    .force_disable   (force_q),
    .weight          (weight_q),
    .quantum         (quantum_q),
    .restart         (restart_q),
    .slot_busy       (slot_busy_q),
    .slot            (slot_q),
    .slot_queue      (slot_queue_q),
    .slot_attach     (slot_attach_q),
    .head            (qcfg.head),
    .busy            (qcfg.busy),
    .halted          (qcfg.halted),
    .halt_code       (qcfg.halt_code),
    .halt_index      (qcfg.halt_index),
    .cpl_index       (qcfg.cpl_index),
    .done_pulse      (qcfg.done_pulse),
    .error_pulse     (qcfg.error_pulse),
    .init_done       (init_done),
    .info_owner      (binding.info_owner),
    .info_bound      (binding.info_bound),
    .info_full       (binding.info_full),
    .info_gen        (binding.info_gen)
);
`endif
