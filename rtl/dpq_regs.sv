module dpq_regs
  import dpq_pkg::*;
#(
    parameter int unsigned NUM_QUEUES = 16,
    parameter int unsigned NUM_KEY_SLOTS = 64,
    parameter int unsigned AXI_DATA_WIDTH = 128
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic            [AXIL_ADDR_W-1:0] s_axil_awaddr,
    input  logic            [            2:0] s_axil_awprot,
    input  logic                              s_axil_awvalid,
    output logic                              s_axil_awready,
    input  logic            [AXIL_DATA_W-1:0] s_axil_wdata,
    input  logic            [            3:0] s_axil_wstrb,
    input  logic                              s_axil_wvalid,
    output logic                              s_axil_wready,
    output logic            [            1:0] s_axil_bresp,
    output logic                              s_axil_bvalid,
    input  logic                              s_axil_bready,
    input  logic            [AXIL_ADDR_W-1:0] s_axil_araddr,
    input  logic            [            2:0] s_axil_arprot,
    input  logic                              s_axil_arvalid,
    output logic                              s_axil_arready,
    output logic            [AXIL_DATA_W-1:0] s_axil_rdata,
    output logic            [            1:0] s_axil_rresp,
    output logic                              s_axil_rvalid,
    input  logic                              s_axil_rready,
           dpq_qcfg_if.regs                   qcfg,
           dpq_bind_if.regs                   binding,
    output logic            [ NUM_QUEUES-1:0] irq
);

  localparam int unsigned QUEUE_SEL_W = $clog2(NUM_QUEUES);
  localparam int unsigned WORD_W = 10;
  localparam int unsigned PAGE_W = AXIL_ADDR_W - 12;
  localparam logic [PAGE_W-1:0] PRIV_PAGE_NUMBER = PRIV_PAGE[AXIL_ADDR_W-1:12];
  localparam int unsigned IRQ_W = 2;
  localparam int unsigned DESC_ALIGN_BITS = 6;
  localparam int unsigned HI_W = ADDR_W - AXIL_DATA_W;
  localparam int unsigned SLOT_FIELD_W = KEY_SLOT_W;
  localparam logic [WORD_W-1:0] WEIGHT_WORD = WORD_W'(REG_P_WEIGHT_BASE >> 2);
  localparam logic [WORD_W-1:0] SLOT_INFO_WORD = WORD_W'(REG_P_SLOT_INFO_BASE >> 2);
  localparam logic [3:0] FULL_STROBE = 4'hF;

  typedef struct packed {
    logic                   queue_page;
    logic                   priv_page;
    logic                   privileged;
    logic [QUEUE_SEL_W-1:0] number;
    logic [WORD_W-1:0]      word;
  } target_t;

  function automatic target_t decode(logic [AXIL_ADDR_W-1:2] addr, logic privileged);
    target_t target;
    logic [PAGE_W-1:0] page;
    page = addr[AXIL_ADDR_W-1:12];
    target.queue_page = 32'(page) < NUM_QUEUES;
    target.priv_page = page == PRIV_PAGE_NUMBER;
    target.privileged = privileged;
    target.number = QUEUE_SEL_W'(page);
    target.word = addr[11:2];
    return target;
  endfunction

  // index arithmetic on n+1 significant bits
  function automatic logic [IDX_W-1:0] index_mask(logic [RING_LOG2_W-1:0] log2);
    return IDX_W'((32'd2 << log2) - 32'd1);
  endfunction

  function automatic logic [IDX_W:0] ring_entries(logic [RING_LOG2_W-1:0] log2);
    return (IDX_W + 1)'(32'd1 << log2);
  endfunction

  // register state
  logic [NUM_QUEUES-1:0][ADDR_W-1:0] desc_base_q;
  logic [NUM_QUEUES-1:0][ADDR_W-1:0] cpl_base_q;
  logic [NUM_QUEUES-1:0][RING_LOG2_W-1:0] ring_log2_q;
  logic [NUM_QUEUES-1:0] enable_q;
  logic [NUM_QUEUES-1:0] force_q;
  logic [NUM_QUEUES-1:0][IDX_W-1:0] doorbell_q;
  logic [NUM_QUEUES-1:0][IRQ_W-1:0] irq_status_q;
  logic [NUM_QUEUES-1:0][IRQ_W-1:0] irq_enable_q;
  logic [NUM_QUEUES-1:0][WEIGHT_W-1:0] weight_q;
  logic [QUANTUM_W-1:0] quantum_q;
  logic [NUM_QUEUES-1:0] restart_q;
  logic [IDX_W-1:0] restart_index_q;
  logic slot_busy_q;
  logic [KEY_SLOT_W-1:0] slot_q;
  logic [QUEUE_W-1:0] slot_queue_q;
  logic slot_attach_q;

  // write channel buffers
  logic aw_full_q;
  target_t aw_target_q;
  logic w_full_q;
  logic [AXIL_DATA_W-1:0] w_data_q;
  logic [3:0] w_strb_q;
  logic b_valid_q;
  logic [1:0] b_resp_q;

  // read channel buffers
  logic ar_full_q;
  target_t ar_target_q;
  logic r_valid_q;
  logic [1:0] r_resp_q;
  logic [AXIL_DATA_W-1:0] r_data_q;

  logic aw_fire;
  logic w_fire;
  logic ar_fire;
  logic write_go;
  logic read_go;

  assign s_axil_awready = rst_n && !aw_full_q;
  assign s_axil_wready = rst_n && !w_full_q;
  assign s_axil_arready = rst_n && !ar_full_q;
  assign s_axil_bvalid = rst_n && b_valid_q;
  assign s_axil_bresp = b_resp_q;
  assign s_axil_rvalid = rst_n && r_valid_q;
  assign s_axil_rresp = r_resp_q;
  assign s_axil_rdata = r_data_q;

  assign aw_fire = s_axil_awvalid && s_axil_awready;
  assign w_fire = s_axil_wvalid && s_axil_wready;
  assign ar_fire = s_axil_arvalid && s_axil_arready;

  // byte offset and the non-privileged prot bits are not decoded
  logic unused_axil;
  assign unused_axil = ^{s_axil_awaddr[1:0], s_axil_awprot[2:1], s_axil_araddr[1:0],
                         s_axil_arprot[2:1]};

  logic init_done;
  assign init_done = qcfg.init_done && binding.init_done;

  // slot info is looked up from the buffered read address, the key store answers at once
  logic slot_info_read;
  logic [WORD_W-1:0] slot_info_offset;
  assign slot_info_offset = ar_target_q.word - SLOT_INFO_WORD;
  assign slot_info_read = ar_target_q.priv_page && ar_target_q.word >= SLOT_INFO_WORD
      && 32'(slot_info_offset) < NUM_KEY_SLOTS;
  assign binding.info_slot = KEY_SLOT_W'(slot_info_offset);

  assign write_go = aw_full_q && w_full_q && (!b_valid_q || s_axil_bready);
  assign read_go = ar_full_q && (!r_valid_q || s_axil_rready);

  // selected queue of the write
  logic [QUEUE_SEL_W-1:0] wq;
  logic [RING_LOG2_W-1:0] w_log2;
  logic [IDX_W-1:0] w_mask;
  logic [IDX_W:0] w_entries;
  logic [IDX_W-1:0] w_doorbell;
  logic [IDX_W-1:0] w_head;
  logic [IDX_W-1:0] w_cpl;
  logic w_busy;
  logic w_configurable;
  logic w_ring_empty;
  logic [IDX_W-1:0] w_value_index;
  logic [IDX_W-1:0] w_new_ahead;
  logic [IDX_W-1:0] w_old_ahead;
  logic [IDX_W-1:0] w_restart_behind;
  logic [AXIL_DATA_W-1:0] wdata;
  logic [WORD_W-1:0] w_weight_offset;

  assign wq = aw_target_q.number;
  assign wdata = w_data_q;
  assign w_log2 = ring_log2_q[wq];
  assign w_mask = index_mask(w_log2);
  assign w_entries = ring_entries(w_log2);
  assign w_doorbell = doorbell_q[wq] & w_mask;
  assign w_head = qcfg.head[wq] & w_mask;
  assign w_cpl = qcfg.cpl_index[wq] & w_mask;
  assign w_busy = qcfg.busy[wq];
  assign w_configurable = !enable_q[wq] && !w_busy;
  assign w_ring_empty = w_doorbell == w_head && w_head == w_cpl;
  assign w_value_index = wdata[IDX_W-1:0] & w_mask;
  assign w_new_ahead = (w_value_index - w_cpl) & w_mask;
  assign w_old_ahead = (w_doorbell - w_cpl) & w_mask;
  assign w_restart_behind = (w_doorbell - w_value_index) & w_mask;
  assign w_weight_offset = aw_target_q.word - WEIGHT_WORD;

  // write decode
  typedef enum logic [3:0] {
    WR_NONE,
    WR_DESC_LO,
    WR_DESC_HI,
    WR_CPL_LO,
    WR_CPL_HI,
    WR_RING_LOG2,
    WR_CTRL,
    WR_DOORBELL,
    WR_RESTART,
    WR_IRQ_STATUS,
    WR_IRQ_ENABLE,
    WR_QUANTUM,
    WR_FORCE,
    WR_SLOT_CMD,
    WR_WEIGHT
  } write_e;

  write_e write_kind;
  logic   write_ok;

  always_comb begin
    write_kind = WR_NONE;
    write_ok   = 1'b0;
    if (w_strb_q == FULL_STROBE && aw_target_q.queue_page) begin
      case (aw_target_q.word)
        REG_Q_DESC_BASE_LO[11:2]: begin
          write_kind = WR_DESC_LO;
          write_ok   = w_configurable;
        end
        REG_Q_DESC_BASE_HI[11:2]: begin
          write_kind = WR_DESC_HI;
          write_ok   = w_configurable;
        end
        REG_Q_CPL_BASE_LO[11:2]: begin
          write_kind = WR_CPL_LO;
          write_ok   = w_configurable;
        end
        REG_Q_CPL_BASE_HI[11:2]: begin
          write_kind = WR_CPL_HI;
          write_ok   = w_configurable;
        end
        REG_Q_RING_LOG2[11:2]: begin
          write_kind = WR_RING_LOG2;
          write_ok = w_configurable && w_ring_empty && wdata >= AXIL_DATA_W'(RING_LOG2_MIN)
              && wdata <= AXIL_DATA_W'(RING_LOG2_MAX);
        end
        REG_Q_CTRL[11:2]: begin
          write_kind = WR_CTRL;
          write_ok   = !wdata[0] || w_log2 != '0;
        end
        REG_Q_DOORBELL[11:2]: begin
          write_kind = WR_DOORBELL;
          write_ok = w_log2 != '0 && (IDX_W + 1)'(w_new_ahead) <= w_entries
              && w_new_ahead >= w_old_ahead;
        end
        REG_Q_RESTART[11:2]: begin
          write_kind = WR_RESTART;
          write_ok   = qcfg.halted[wq] && !w_busy && (IDX_W + 1)'(w_restart_behind) <= w_entries;
        end
        REG_Q_IRQ_STATUS[11:2]: begin
          write_kind = WR_IRQ_STATUS;
          write_ok   = 1'b1;
        end
        REG_Q_IRQ_ENABLE[11:2]: begin
          write_kind = WR_IRQ_ENABLE;
          write_ok   = 1'b1;
        end
        default: ;
      endcase
    end
    if (w_strb_q == FULL_STROBE && aw_target_q.priv_page && aw_target_q.privileged) begin
      case (aw_target_q.word)
        REG_P_QUANTUM[11:2]: begin
          write_kind = WR_QUANTUM;
          write_ok   = wdata != '0 && wdata[AXIL_DATA_W-1:QUANTUM_W] == '0;
        end
        REG_P_FORCE_DISABLE[11:2]: begin
          write_kind = WR_FORCE;
          write_ok   = 1'b1;
        end
        REG_P_SLOT_CMD[11:2]: begin
          write_kind = WR_SLOT_CMD;
          write_ok = !slot_busy_q && 32'(wdata[SLOT_FIELD_W-1:0]) < NUM_KEY_SLOTS
              && (!wdata[SLOT_CMD_BIND_BIT]
                  || 32'(wdata[SLOT_CMD_QUEUE_LSB+:QUEUE_W]) < NUM_QUEUES);
        end
        default: begin
          if (aw_target_q.word >= WEIGHT_WORD && 32'(w_weight_offset) < NUM_QUEUES) begin
            write_kind = WR_WEIGHT;
            write_ok   = wdata != '0 && wdata <= AXIL_DATA_W'(WEIGHT_MAX);
          end
        end
      endcase
    end
  end

  logic [QUEUE_SEL_W-1:0] weight_queue;
  assign weight_queue = QUEUE_SEL_W'(w_weight_offset);

  logic write_apply;
  assign write_apply = write_go && write_ok;

  // channel handshakes
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_full_q <= 1'b0;
      aw_target_q <= '0;
      w_full_q <= 1'b0;
      w_data_q <= '0;
      w_strb_q <= '0;
      b_valid_q <= 1'b0;
      b_resp_q <= AXI_RESP_OKAY;
    end else begin
      if (aw_fire) begin
        aw_full_q   <= 1'b1;
        aw_target_q <= decode(s_axil_awaddr[AXIL_ADDR_W-1:2], s_axil_awprot[0]);
      end else if (write_go) begin
        aw_full_q <= 1'b0;
      end
      if (w_fire) begin
        w_full_q <= 1'b1;
        w_data_q <= s_axil_wdata;
        w_strb_q <= s_axil_wstrb;
      end else if (write_go) begin
        w_full_q <= 1'b0;
      end
      if (write_go) begin
        b_valid_q <= 1'b1;
        b_resp_q  <= write_ok ? AXI_RESP_OKAY : AXI_RESP_SLVERR;
      end else if (s_axil_bready) begin
        b_valid_q <= 1'b0;
      end
    end
  end

  // queue registers
  logic [NUM_QUEUES-1:0][IRQ_W-1:0] irq_set;
  for (genvar queue = 0; queue < NUM_QUEUES; queue++) begin : g_irq_set
    assign irq_set[queue] = {qcfg.error_pulse[queue], qcfg.done_pulse[queue]};
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      desc_base_q <= '0;
      cpl_base_q <= '0;
      ring_log2_q <= '0;
      enable_q <= '0;
      doorbell_q <= '0;
      irq_enable_q <= '0;
      restart_q <= '0;
      restart_index_q <= '0;
    end else begin
      restart_q <= '0;
      if (write_apply) begin
        case (write_kind)
          WR_DESC_LO:
          desc_base_q[wq][AXIL_DATA_W-1:0] <= {
            wdata[AXIL_DATA_W-1:DESC_ALIGN_BITS], DESC_ALIGN_BITS'(0)
          };
          WR_DESC_HI: desc_base_q[wq][ADDR_W-1:AXIL_DATA_W] <= wdata[HI_W-1:0];
          WR_CPL_LO:
          cpl_base_q[wq][AXIL_DATA_W-1:0] <= {
            wdata[AXIL_DATA_W-1:BUF_ALIGN_BITS], BUF_ALIGN_BITS'(0)
          };
          WR_CPL_HI: cpl_base_q[wq][ADDR_W-1:AXIL_DATA_W] <= wdata[HI_W-1:0];
          WR_RING_LOG2: begin
            ring_log2_q[wq] <= wdata[RING_LOG2_W-1:0];
            doorbell_q[wq]  <= doorbell_q[wq] & index_mask(wdata[RING_LOG2_W-1:0]);
          end
          WR_CTRL: enable_q[wq] <= wdata[0];
          WR_DOORBELL: doorbell_q[wq] <= w_value_index;
          WR_RESTART: begin
            restart_q[wq]   <= 1'b1;
            restart_index_q <= w_value_index;
          end
          WR_IRQ_ENABLE: irq_enable_q[wq] <= wdata[IRQ_W-1:0];
          default: ;
        endcase
      end
    end
  end

  // interrupt status, a set in the cycle of a clear wins
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      irq_status_q <= '0;
    end else begin
      for (int queue = 0; queue < NUM_QUEUES; queue++) begin
        if (write_apply && write_kind == WR_IRQ_STATUS && wq == QUEUE_SEL_W'(queue)) begin
          irq_status_q[queue] <= (irq_status_q[queue] & ~wdata[IRQ_W-1:0]) | irq_set[queue];
        end else begin
          irq_status_q[queue] <= irq_status_q[queue] | irq_set[queue];
        end
      end
    end
  end

  // privileged registers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      quantum_q <= QUANTUM_W'(QUANTUM_RESET);
      force_q <= '0;
      weight_q <= '{default: WEIGHT_W'(1)};
      slot_busy_q <= 1'b0;
      slot_q <= '0;
      slot_queue_q <= '0;
      slot_attach_q <= 1'b0;
    end else begin
      if (slot_busy_q && binding.ready) begin
        slot_busy_q <= 1'b0;
      end
      if (write_apply) begin
        case (write_kind)
          WR_QUANTUM: quantum_q <= wdata[QUANTUM_W-1:0];
          WR_FORCE: force_q <= wdata[NUM_QUEUES-1:0];
          WR_WEIGHT: weight_q[weight_queue] <= wdata[WEIGHT_W-1:0];
          WR_SLOT_CMD: begin
            slot_busy_q <= 1'b1;
            slot_q <= wdata[SLOT_FIELD_W-1:0];
            slot_queue_q <= wdata[SLOT_CMD_QUEUE_LSB+:QUEUE_W];
            slot_attach_q <= wdata[SLOT_CMD_BIND_BIT];
          end
          default: ;
        endcase
      end
    end
  end

  // read decode
  logic [QUEUE_SEL_W-1:0] rq;
  logic [WORD_W-1:0] r_weight_offset;
  logic [AXIL_DATA_W-1:0] read_value;
  logic read_ok;
  logic [AXIL_DATA_W-1:0] queue_status;

  assign rq = ar_target_q.number;
  assign r_weight_offset = ar_target_q.word - WEIGHT_WORD;

  always_comb begin
    queue_status = '0;
    queue_status[Q_STATUS_ENABLED_BIT] = enable_q[rq] && !force_q[rq];
    queue_status[Q_STATUS_BUSY_BIT] = qcfg.busy[rq];
    queue_status[Q_STATUS_HALTED_BIT] = qcfg.halted[rq];
    queue_status[Q_STATUS_FORCED_BIT] = force_q[rq];
    queue_status[Q_STATUS_CODE_LSB+:4] = qcfg.halt_code[rq];
    queue_status[Q_STATUS_INDEX_LSB+:IDX_W] = qcfg.halt_index[rq];
  end

  always_comb begin
    read_value = '0;
    read_ok = 1'b0;
    if (ar_target_q.queue_page) begin
      read_ok = 1'b1;
      case (ar_target_q.word)
        REG_Q_DESC_BASE_LO[11:2]: read_value = desc_base_q[rq][AXIL_DATA_W-1:0];
        REG_Q_DESC_BASE_HI[11:2]: read_value = AXIL_DATA_W'(desc_base_q[rq][ADDR_W-1:AXIL_DATA_W]);
        REG_Q_CPL_BASE_LO[11:2]: read_value = cpl_base_q[rq][AXIL_DATA_W-1:0];
        REG_Q_CPL_BASE_HI[11:2]: read_value = AXIL_DATA_W'(cpl_base_q[rq][ADDR_W-1:AXIL_DATA_W]);
        REG_Q_RING_LOG2[11:2]: read_value = AXIL_DATA_W'(ring_log2_q[rq]);
        REG_Q_CTRL[11:2]: read_value = AXIL_DATA_W'(enable_q[rq]);
        REG_Q_DOORBELL[11:2]: read_value = AXIL_DATA_W'(doorbell_q[rq]);
        REG_Q_HEAD[11:2]: read_value = AXIL_DATA_W'(qcfg.head[rq]);
        REG_Q_CPL_INDEX[11:2]: read_value = AXIL_DATA_W'(qcfg.cpl_index[rq]);
        REG_Q_STATUS[11:2]: read_value = queue_status;
        REG_Q_RESTART[11:2]: read_value = '0;
        REG_Q_IRQ_STATUS[11:2]: read_value = AXIL_DATA_W'(irq_status_q[rq]);
        REG_Q_IRQ_ENABLE[11:2]: read_value = AXIL_DATA_W'(irq_enable_q[rq]);
        REG_Q_ENGINE_STATUS[11:2]: read_value = AXIL_DATA_W'(init_done);
        default: read_ok = 1'b0;
      endcase
    end
    if (ar_target_q.priv_page && ar_target_q.privileged) begin
      read_ok = 1'b1;
      case (ar_target_q.word)
        REG_P_ENGINE_STATUS[11:2]: read_value = AXIL_DATA_W'(init_done);
        REG_P_QUANTUM[11:2]: read_value = AXIL_DATA_W'(quantum_q);
        REG_P_FORCE_DISABLE[11:2]: read_value = AXIL_DATA_W'(force_q);
        REG_P_SLOT_CMD[11:2]: begin
          read_value[SLOT_FIELD_W-1:0] = slot_q;
          read_value[SLOT_CMD_QUEUE_LSB+:QUEUE_W] = slot_queue_q;
          read_value[SLOT_CMD_BIND_BIT] = slot_attach_q;
          read_value[SLOT_CMD_BUSY_BIT] = slot_busy_q;
        end
        REG_P_PARAMS[11:2]: begin
          read_value[5:0]  = 6'(NUM_QUEUES);
          read_value[15:8] = 8'(NUM_KEY_SLOTS);
          read_value[16]   = AXI_DATA_WIDTH == 128;
        end
        default: begin
          if (ar_target_q.word >= WEIGHT_WORD && 32'(r_weight_offset) < NUM_QUEUES) begin
            read_value = AXIL_DATA_W'(weight_q[QUEUE_SEL_W'(r_weight_offset)]);
          end else if (slot_info_read) begin
            read_value[QUEUE_W-1:0] = binding.info_owner;
            read_value[SLOT_INFO_BOUND_BIT] = binding.info_bound;
            read_value[SLOT_INFO_FULL_BIT] = binding.info_full;
            read_value[SLOT_INFO_GEN_LSB+:GEN_W] = binding.info_gen;
          end else begin
            read_ok = 1'b0;
          end
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ar_full_q <= 1'b0;
      ar_target_q <= '0;
      r_valid_q <= 1'b0;
      r_resp_q <= AXI_RESP_OKAY;
      r_data_q <= '0;
    end else begin
      if (ar_fire) begin
        ar_full_q   <= 1'b1;
        ar_target_q <= decode(s_axil_araddr[AXIL_ADDR_W-1:2], s_axil_arprot[0]);
      end else if (read_go) begin
        ar_full_q <= 1'b0;
      end
      if (read_go) begin
        r_valid_q <= 1'b1;
        r_resp_q  <= read_ok ? AXI_RESP_OKAY : AXI_RESP_SLVERR;
        r_data_q  <= read_ok ? read_value : '0;
      end else if (s_axil_rready) begin
        r_valid_q <= 1'b0;
      end
    end
  end

  // outputs
  assign qcfg.desc_base = desc_base_q;
  assign qcfg.cpl_base = cpl_base_q;
  assign qcfg.ring_log2 = ring_log2_q;
  assign qcfg.enable = enable_q;
  assign qcfg.force_disable = force_q;
  assign qcfg.weight = weight_q;
  assign qcfg.doorbell = doorbell_q;
  assign qcfg.quantum = quantum_q;
  assign qcfg.restart = restart_q;
  assign qcfg.restart_index = restart_index_q;

  assign binding.valid = slot_busy_q;
  assign binding.slot = slot_q;
  assign binding.queue = slot_queue_q;
  assign binding.attach = slot_attach_q;

  for (genvar queue = 0; queue < NUM_QUEUES; queue++) begin : g_irq
    assign irq[queue] = |(irq_status_q[queue] & irq_enable_q[queue]);
  end

endmodule
