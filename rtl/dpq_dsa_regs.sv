module dpq_dsa_regs
  import dpq_dsa_pkg::*;
#(
    parameter int unsigned MIN_LOOP_LIMIT = DSA_LOOP_LIMIT_FLOOR,
    parameter int unsigned AXI_DATA_WIDTH = 128
) (
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  logic               [DSA_AXIL_ADDR_W-1:0] s_axil_awaddr,
    input  logic               [                2:0] s_axil_awprot,
    input  logic                                     s_axil_awvalid,
    output logic                                     s_axil_awready,
    input  logic               [DSA_AXIL_DATA_W-1:0] s_axil_wdata,
    input  logic               [                3:0] s_axil_wstrb,
    input  logic                                     s_axil_wvalid,
    output logic                                     s_axil_wready,
    output logic               [                1:0] s_axil_bresp,
    output logic                                     s_axil_bvalid,
    input  logic                                     s_axil_bready,
    input  logic               [DSA_AXIL_ADDR_W-1:0] s_axil_araddr,
    input  logic               [                2:0] s_axil_arprot,
    input  logic                                     s_axil_arvalid,
    output logic                                     s_axil_arready,
    output logic               [DSA_AXIL_DATA_W-1:0] s_axil_rdata,
    output logic               [                1:0] s_axil_rresp,
    output logic                                     s_axil_rvalid,
    input  logic                                     s_axil_rready,
           dpq_dsa_job_if.regs                       job,
    output logic                                     irq
);

  localparam int unsigned DATA_W = DSA_AXIL_DATA_W;
  localparam int unsigned WORD_W = DSA_AXIL_ADDR_W - 2;
  localparam int unsigned HI_W = DSA_ADDR_W - DATA_W;
  localparam int unsigned ALIGN_BITS = 4;
  localparam int unsigned END_W = DSA_ADDR_W + 1;
  localparam logic [3:0] FULL_STROBE = 4'hF;
  localparam logic [DATA_W-1:0] LOOP_FLOOR = DATA_W'(MIN_LOOP_LIMIT);
  localparam logic [DATA_W-1:0] LOOP_CAP = DATA_W'(DSA_LOOP_LIMIT_CAP);
  localparam logic [DSA_CYCLE_W-1:0] CYCLES_MAX = '1;

  typedef logic [WORD_W-1:0] word_t;

  function automatic word_t word_of(logic [11:0] offset);
    return word_t'(offset >> 2);
  endfunction

  // end of a buffer above 2^40
  function automatic logic past_top(logic [DSA_ADDR_W-1:0] addr, logic [DSA_MSG_LEN_W-1:0] len);
    logic [END_W-1:0] buffer_end;
    buffer_end = END_W'(addr) + END_W'(len);
    return buffer_end[DSA_ADDR_W] && (buffer_end[DSA_ADDR_W-1:0] != '0);
  endfunction

  // job registers
  dsa_pset_e                        pset_q;
  dsa_mode_e                        mode_q;
  logic                             hedged_q;
  logic        [    DSA_ADDR_W-1:0] sk_addr_q;
  logic        [    DSA_ADDR_W-1:0] msg_addr_q;
  logic        [ DSA_MSG_LEN_W-1:0] msg_len_q;
  logic        [    DSA_ADDR_W-1:0] ctx_addr_q;
  logic        [ DSA_MSG_LEN_W-1:0] ctx_len_q;
  logic        [    DSA_ADDR_W-1:0] sig_addr_q;
  logic        [DSA_AXI_USER_W-1:0] stream_id_q;
  logic        [    DSA_ITER_W-1:0] loop_limit_q;

  // job state and results
  logic                             busy_q;
  logic                             start_ignored_q;
  logic                             ended_q;
  dsa_status_e                      code_q;
  logic        [               3:0] detail_q;
  logic        [    DSA_ITER_W-1:0] iterations_q;
  logic        [   DSA_CYCLE_W-1:0] cycles_q;
  logic        [   DSA_CYCLE_W-1:0] count_q;
  logic                             irq_done_q;
  logic                             irq_enable_q;
  logic                             start_q;
  logic                             abort_pending_q;
  dsa_cfg_e                         cfg_error_q;

  // write channel buffers
  logic                             aw_full_q;
  word_t                            aw_word_q;
  logic                             w_full_q;
  logic        [        DATA_W-1:0] w_data_q;
  logic        [               3:0] w_strb_q;
  logic                             b_valid_q;
  logic        [               1:0] b_resp_q;

  // read channel buffers
  logic                             ar_full_q;
  word_t                            ar_word_q;
  logic                             r_valid_q;
  logic        [               1:0] r_resp_q;
  logic        [        DATA_W-1:0] r_data_q;

  logic                             write_go;
  logic                             read_go;
  logic        [        DATA_W-1:0] wdata;
  dsa_job_t                         job_view;

  assign s_axil_awready = rst_n && !aw_full_q;
  assign s_axil_wready  = rst_n && !w_full_q;
  assign s_axil_arready = rst_n && !ar_full_q;
  assign s_axil_bvalid  = rst_n && b_valid_q;
  assign s_axil_bresp   = b_resp_q;
  assign s_axil_rvalid  = rst_n && r_valid_q;
  assign s_axil_rresp   = r_resp_q;
  assign s_axil_rdata   = r_data_q;

  // byte offset and prot are not decoded
  logic unused_axil;
  assign unused_axil = ^{s_axil_awaddr[1:0], s_axil_awprot, s_axil_araddr[1:0], s_axil_arprot};

  // an access is carried out in the cycle its last half is taken, from the buffer or the bus,
  // unless its response is still held; a half that cannot go on waits in its buffer
  logic aw_fire;
  logic w_fire;
  logic ar_fire;
  word_t aw_word;
  word_t ar_word;
  logic [3:0] wstrb;

  assign aw_fire = s_axil_awvalid && s_axil_awready;
  assign w_fire = s_axil_wvalid && s_axil_wready;
  assign ar_fire = s_axil_arvalid && s_axil_arready;
  assign aw_word = aw_full_q ? aw_word_q : s_axil_awaddr[DSA_AXIL_ADDR_W-1:2];
  assign ar_word = ar_full_q ? ar_word_q : s_axil_araddr[DSA_AXIL_ADDR_W-1:2];
  assign wdata = w_full_q ? w_data_q : s_axil_wdata;
  assign wstrb = w_full_q ? w_strb_q : s_axil_wstrb;
  assign write_go = (aw_full_q || aw_fire) && (w_full_q || w_fire) && (!b_valid_q || s_axil_bready);
  assign read_go = (ar_full_q || ar_fire) && (!r_valid_q || s_axil_rready);

  // write decode
  typedef enum logic [4:0] {
    WR_NONE,
    WR_CTRL,
    WR_STATUS,
    WR_JOB,
    WR_SK_LO,
    WR_SK_HI,
    WR_MSG_LO,
    WR_MSG_HI,
    WR_MSG_LEN,
    WR_CTX_LO,
    WR_CTX_HI,
    WR_CTX_LEN,
    WR_SIG_LO,
    WR_SIG_HI,
    WR_STREAM_ID,
    WR_LOOP_LIMIT,
    WR_IRQ_STATUS,
    WR_IRQ_ENABLE
  } write_e;

  write_e write_kind;
  logic   job_write;
  logic   write_ok;

  always_comb begin
    write_kind = WR_NONE;
    case (aw_word)
      word_of(DSA_REG_CTRL): write_kind = WR_CTRL;
      word_of(DSA_REG_STATUS): write_kind = WR_STATUS;
      word_of(DSA_REG_JOB): write_kind = WR_JOB;
      word_of(DSA_REG_SK_ADDR_LO): write_kind = WR_SK_LO;
      word_of(DSA_REG_SK_ADDR_HI): write_kind = WR_SK_HI;
      word_of(DSA_REG_MSG_ADDR_LO): write_kind = WR_MSG_LO;
      word_of(DSA_REG_MSG_ADDR_HI): write_kind = WR_MSG_HI;
      word_of(DSA_REG_MSG_LEN): write_kind = WR_MSG_LEN;
      word_of(DSA_REG_CTX_ADDR_LO): write_kind = WR_CTX_LO;
      word_of(DSA_REG_CTX_ADDR_HI): write_kind = WR_CTX_HI;
      word_of(DSA_REG_CTX_LEN): write_kind = WR_CTX_LEN;
      word_of(DSA_REG_SIG_ADDR_LO): write_kind = WR_SIG_LO;
      word_of(DSA_REG_SIG_ADDR_HI): write_kind = WR_SIG_HI;
      word_of(DSA_REG_STREAM_ID): write_kind = WR_STREAM_ID;
      word_of(DSA_REG_LOOP_LIMIT): write_kind = WR_LOOP_LIMIT;
      word_of(DSA_REG_IRQ_STATUS): write_kind = WR_IRQ_STATUS;
      word_of(DSA_REG_IRQ_ENABLE): write_kind = WR_IRQ_ENABLE;
      default: ;
    endcase
  end

  // job registers sit in one block of the map, JOB to LOOP_LIMIT
  assign job_write = aw_word >= word_of(DSA_REG_JOB) && aw_word <= word_of(DSA_REG_LOOP_LIMIT);

  // refused: partial strobes, unmapped or read-only words, job registers while busy, bad limits
  logic loop_limit_bad;
  assign loop_limit_bad = write_kind == WR_LOOP_LIMIT && (wdata < LOOP_FLOOR || wdata > LOOP_CAP);
  assign write_ok = wstrb == FULL_STROBE && write_kind != WR_NONE && !(job_write && busy_q)
      && !loop_limit_bad;

  logic write_apply;
  assign write_apply = write_go && write_ok;

  // channel handshakes
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_full_q <= 1'b0;
      aw_word_q <= '0;
      w_full_q  <= 1'b0;
      w_data_q  <= '0;
      w_strb_q  <= '0;
      b_valid_q <= 1'b0;
      b_resp_q  <= DSA_AXI_RESP_OKAY;
    end else begin
      if (write_go) begin
        aw_full_q <= 1'b0;
      end else if (aw_fire) begin
        aw_full_q <= 1'b1;
        aw_word_q <= s_axil_awaddr[DSA_AXIL_ADDR_W-1:2];
      end
      if (write_go) begin
        w_full_q <= 1'b0;
      end else if (w_fire) begin
        w_full_q <= 1'b1;
        w_data_q <= s_axil_wdata;
        w_strb_q <= s_axil_wstrb;
      end
      if (write_go) begin
        b_valid_q <= 1'b1;
        b_resp_q  <= write_ok ? DSA_AXI_RESP_OKAY : DSA_AXI_RESP_SLVERR;
      end else if (s_axil_bready) begin
        b_valid_q <= 1'b0;
      end
    end
  end

  // job registers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pset_q <= DSA_PSET_44;
      mode_q <= DSA_MODE_PURE;
      hedged_q <= 1'b0;
      sk_addr_q <= '0;
      msg_addr_q <= '0;
      msg_len_q <= '0;
      ctx_addr_q <= '0;
      ctx_len_q <= '0;
      sig_addr_q <= '0;
      stream_id_q <= '0;
      loop_limit_q <= DSA_ITER_W'(MIN_LOOP_LIMIT);
      irq_enable_q <= 1'b0;
    end else begin
      if (write_apply) begin
        case (write_kind)
          WR_JOB: begin
            pset_q   <= dsa_pset_e'(wdata[DSA_JOB_PSET_LSB+:2]);
            mode_q   <= dsa_mode_e'(wdata[DSA_JOB_MODE_LSB+:2]);
            hedged_q <= wdata[DSA_JOB_HEDGED_BIT];
          end
          WR_SK_LO: sk_addr_q[DATA_W-1:0] <= wdata;
          WR_SK_HI: sk_addr_q[DSA_ADDR_W-1:DATA_W] <= wdata[HI_W-1:0];
          WR_MSG_LO: msg_addr_q[DATA_W-1:0] <= wdata;
          WR_MSG_HI: msg_addr_q[DSA_ADDR_W-1:DATA_W] <= wdata[HI_W-1:0];
          WR_MSG_LEN: msg_len_q <= wdata;
          WR_CTX_LO: ctx_addr_q[DATA_W-1:0] <= wdata;
          WR_CTX_HI: ctx_addr_q[DSA_ADDR_W-1:DATA_W] <= wdata[HI_W-1:0];
          WR_CTX_LEN: ctx_len_q <= wdata;
          WR_SIG_LO: sig_addr_q[DATA_W-1:0] <= wdata;
          WR_SIG_HI: sig_addr_q[DSA_ADDR_W-1:DATA_W] <= wdata[HI_W-1:0];
          WR_STREAM_ID: stream_id_q <= wdata[DSA_AXI_USER_W-1:0];
          WR_LOOP_LIMIT: loop_limit_q <= wdata[DSA_ITER_W-1:0];
          WR_IRQ_ENABLE: irq_enable_q <= wdata[DSA_IRQ_DONE_BIT];
          default: ;
        endcase
      end
    end
  end

  // configuration check, first failing rule in the order of dsa_cfg_e
  logic     [DSA_MSG_LEN_W-1:0] msg_used_len;
  logic                         msg_used;
  logic                         ctx_used;
  dsa_cfg_e                     cfg_error;

  assign msg_used_len = (mode_q == DSA_MODE_MU) ? DSA_MSG_LEN_W'(DSA_MU_BYTES) : msg_len_q;
  assign msg_used = mode_q != DSA_MODE_BAD;
  assign ctx_used = mode_q == DSA_MODE_PURE;

  always_comb begin
    if (pset_q == DSA_PSET_BAD) begin
      cfg_error = DSA_CFG_PSET;
    end else if (mode_q == DSA_MODE_BAD) begin
      cfg_error = DSA_CFG_MODE;
    end else if (ctx_used && ctx_len_q > DSA_MSG_LEN_W'(255)) begin
      cfg_error = DSA_CFG_CTX_LEN;
    end else if (sk_addr_q[ALIGN_BITS-1:0] != '0) begin
      cfg_error = DSA_CFG_SK_ALIGN;
    end else if (mode_q == DSA_MODE_MU && msg_addr_q[ALIGN_BITS-1:0] != '0) begin
      cfg_error = DSA_CFG_MU_ALIGN;
    end else if (sig_addr_q[ALIGN_BITS-1:0] != '0) begin
      cfg_error = DSA_CFG_SIG_ALIGN;
    end else if (past_top(
            sk_addr_q, DSA_MSG_LEN_W'(dsa_sk_bytes(pset_q))
        ) || past_top(
            sig_addr_q, DSA_MSG_LEN_W'(dsa_sig_bytes(pset_q))
        ) || (msg_used && past_top(
            msg_addr_q, msg_used_len
        )) || (ctx_used && past_top(
            ctx_addr_q, ctx_len_q
        ))) begin
      cfg_error = DSA_CFG_RANGE;
    end else begin
      cfg_error = DSA_CFG_OK;
    end
  end

  // control writes
  logic ctrl_write;
  logic start_bit;
  logic abort_bit;
  logic start_accept;
  logic start_refused;
  logic abort_accept;

  assign ctrl_write = write_apply && write_kind == WR_CTRL;
  assign start_bit = wdata[DSA_CTRL_START_BIT];
  assign abort_bit = wdata[DSA_CTRL_ABORT_BIT];
  assign start_accept = ctrl_write && start_bit && !abort_bit && !busy_q && job.init_done;
  assign start_refused = ctrl_write && start_bit && !start_accept;
  assign abort_accept = ctrl_write && abort_bit && busy_q && !job.done;

  // job state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy_q <= 1'b0;
      start_ignored_q <= 1'b0;
      ended_q <= 1'b0;
      code_q <= DSA_ST_OK;
      detail_q <= '0;
      iterations_q <= '0;
      cycles_q <= '0;
      count_q <= '0;
      start_q <= 1'b0;
      abort_pending_q <= 1'b0;
      cfg_error_q <= DSA_CFG_OK;
    end else begin
      start_q <= start_accept;
      abort_pending_q <= abort_accept && start_q;
      if (start_accept) begin
        busy_q <= 1'b1;
        ended_q <= 1'b0;
        cfg_error_q <= cfg_error;
        count_q <= DSA_CYCLE_W'(1);
      end else if (busy_q && count_q != CYCLES_MAX) begin
        count_q <= count_q + 1'b1;
      end
      if (busy_q && job.done) begin
        busy_q <= 1'b0;
        ended_q <= 1'b1;
        code_q <= job.status;
        detail_q <= job.detail;
        iterations_q <= job.iterations;
        cycles_q <= count_q;
      end
      if (start_refused) begin
        start_ignored_q <= 1'b1;
      end else if (write_apply && write_kind == WR_STATUS &&
                   wdata[DSA_STATUS_START_IGNORED_BIT]) begin
        start_ignored_q <= 1'b0;
      end
    end
  end

  // interrupt status, a set in the cycle of a clear wins
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      irq_done_q <= 1'b0;
    end else if (busy_q && job.done) begin
      irq_done_q <= 1'b1;
    end else if (write_apply && write_kind == WR_IRQ_STATUS && wdata[DSA_IRQ_DONE_BIT]) begin
      irq_done_q <= 1'b0;
    end
  end

  // read decode
  logic [DATA_W-1:0] read_value;
  logic              read_ok;

  always_comb begin
    read_value = '0;
    read_ok = 1'b1;
    case (ar_word)
      word_of(DSA_REG_ID): read_value = DSA_ID_VALUE;
      word_of(DSA_REG_CTRL): read_value = '0;
      word_of(
          DSA_REG_STATUS
      ): begin
        read_value[DSA_STATUS_BUSY_BIT] = busy_q;
        read_value[DSA_STATUS_INIT_DONE_BIT] = job.init_done;
        read_value[DSA_STATUS_START_IGNORED_BIT] = start_ignored_q;
        read_value[DSA_STATUS_ENDED_BIT] = ended_q;
        read_value[DSA_STATUS_CODE_LSB+:8] = code_q;
        read_value[DSA_STATUS_DETAIL_LSB+:4] = detail_q;
      end
      word_of(
          DSA_REG_JOB
      ): begin
        read_value[DSA_JOB_PSET_LSB+:2] = pset_q;
        read_value[DSA_JOB_MODE_LSB+:2] = mode_q;
        read_value[DSA_JOB_HEDGED_BIT]  = hedged_q;
      end
      word_of(DSA_REG_SK_ADDR_LO): read_value = sk_addr_q[DATA_W-1:0];
      word_of(DSA_REG_SK_ADDR_HI): read_value = DATA_W'(sk_addr_q[DSA_ADDR_W-1:DATA_W]);
      word_of(DSA_REG_MSG_ADDR_LO): read_value = msg_addr_q[DATA_W-1:0];
      word_of(DSA_REG_MSG_ADDR_HI): read_value = DATA_W'(msg_addr_q[DSA_ADDR_W-1:DATA_W]);
      word_of(DSA_REG_MSG_LEN): read_value = msg_len_q;
      word_of(DSA_REG_CTX_ADDR_LO): read_value = ctx_addr_q[DATA_W-1:0];
      word_of(DSA_REG_CTX_ADDR_HI): read_value = DATA_W'(ctx_addr_q[DSA_ADDR_W-1:DATA_W]);
      word_of(DSA_REG_CTX_LEN): read_value = ctx_len_q;
      word_of(DSA_REG_SIG_ADDR_LO): read_value = sig_addr_q[DATA_W-1:0];
      word_of(DSA_REG_SIG_ADDR_HI): read_value = DATA_W'(sig_addr_q[DSA_ADDR_W-1:DATA_W]);
      word_of(DSA_REG_STREAM_ID): read_value = DATA_W'(stream_id_q);
      word_of(DSA_REG_LOOP_LIMIT): read_value = DATA_W'(loop_limit_q);
      word_of(DSA_REG_ITERATIONS): read_value = DATA_W'(iterations_q);
      word_of(DSA_REG_CYCLES): read_value = cycles_q;
      word_of(DSA_REG_IRQ_STATUS): read_value[DSA_IRQ_DONE_BIT] = irq_done_q;
      word_of(DSA_REG_IRQ_ENABLE): read_value[DSA_IRQ_DONE_BIT] = irq_enable_q;
      word_of(
          DSA_REG_PARAMS
      ): begin
        read_value[DSA_PARAMS_WIDE_BIT] = AXI_DATA_WIDTH == 128;
        read_value[DSA_PARAMS_MIN_LOOP_LSB+:16] = 16'(MIN_LOOP_LIMIT);
      end
      default: read_ok = 1'b0;
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ar_full_q <= 1'b0;
      ar_word_q <= '0;
      r_valid_q <= 1'b0;
      r_resp_q  <= DSA_AXI_RESP_OKAY;
      r_data_q  <= '0;
    end else begin
      if (read_go) begin
        ar_full_q <= 1'b0;
      end else if (ar_fire) begin
        ar_full_q <= 1'b1;
        ar_word_q <= s_axil_araddr[DSA_AXIL_ADDR_W-1:2];
      end
      if (read_go) begin
        r_valid_q <= 1'b1;
        r_resp_q  <= read_ok ? DSA_AXI_RESP_OKAY : DSA_AXI_RESP_SLVERR;
        r_data_q  <= read_ok ? read_value : '0;
      end else if (s_axil_rready) begin
        r_valid_q <= 1'b0;
      end
    end
  end

  // sequencer side
  assign job.start = start_q;
  // the abort reaches the sequencer in the cycle it is carried out, so that one carried out just
  // before the status still counts; in the start pulse's cycle it waits one cycle for the job to run
  assign job.abort = (abort_accept && !start_q) || abort_pending_q;
  always_comb begin
    job_view = '0;
    job_view.pset = pset_q;
    job_view.mode = mode_q;
    job_view.hedged = hedged_q;
    job_view.sk_addr = sk_addr_q;
    job_view.msg_addr = msg_addr_q;
    job_view.msg_len = msg_len_q;
    job_view.ctx_addr = ctx_addr_q;
    job_view.ctx_len = ctx_len_q[DSA_CTX_LEN_W-1:0];
    job_view.sig_addr = sig_addr_q;
    job_view.stream_id = stream_id_q;
    job_view.loop_limit = loop_limit_q;
    job_view.cfg_error = cfg_error_q;
  end

  // writes to the job registers are refused while busy, so the running job sees them unchanged
  assign job.job = job_view;

  // the register file keeps its own busy flag from the start it took to the done it saw
  logic unused_job;
  assign unused_job = job.busy;

  assign irq = rst_n && irq_done_q && irq_enable_q;

endmodule
