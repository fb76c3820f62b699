`ifndef SYNTHESIS
module dpq_dsa_regs_secret_chk
  import dpq_dsa_pkg::*;
#(
    parameter  int unsigned MIN_LOOP_LIMIT = DSA_LOOP_LIMIT_FLOOR,
    parameter  int unsigned AXI_DATA_WIDTH = 128,
    localparam int unsigned ADDR_W         = DSA_AXIL_ADDR_W,
    localparam int unsigned DATA_W         = DSA_AXIL_DATA_W,
    localparam int unsigned PAGE_W         = 350
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic        [    ADDR_W-1:0] awaddr,
    input logic                         awvalid,
    input logic                         awready,
    input logic        [    DATA_W-1:0] wdata,
    input logic        [           3:0] wstrb,
    input logic                         wvalid,
    input logic                         wready,
    input logic        [    ADDR_W-1:0] araddr,
    input logic                         arvalid,
    input logic                         arready,
    input logic        [    DATA_W-1:0] rdata,
    input logic        [           1:0] rresp,
    input logic                         init_done,
    input logic                         done,
    input dsa_status_e                  status,
    input logic        [           3:0] detail,
    input logic        [DSA_ITER_W-1:0] iterations,
    input logic                         write_go,
    input logic                         read_go,
    input logic                         aw_full,
    input logic                         w_full,
    input logic                         ar_full,
    input logic        [    ADDR_W-3:0] aw_word_held,
    input logic        [    DATA_W-1:0] w_data_held,
    input logic        [           3:0] w_strb_held,
    input logic        [    ADDR_W-3:0] ar_word_held,
    input logic        [    PAGE_W-1:0] design_page
);

  localparam int unsigned HI_W = DSA_ADDR_W - DATA_W;
  localparam logic [DSA_CYCLE_W-1:0] CYCLES_MAX = '1;

  typedef logic [ADDR_W-3:0] word_t;

  function automatic word_t word_of(logic [11:0] offset);
    return word_t'(offset >> 2);
  endfunction

  // the register page as the interface specification gives it, kept from the bus and the
  // public fields that the sequencer returns
  typedef struct packed {
    dsa_pset_e                 pset;
    dsa_mode_e                 mode;
    logic                      hedged;
    logic [DSA_ADDR_W-1:0]     sk_addr;
    logic [DSA_ADDR_W-1:0]     msg_addr;
    logic [DATA_W-1:0]         msg_len;
    logic [DSA_ADDR_W-1:0]     ctx_addr;
    logic [DATA_W-1:0]         ctx_len;
    logic [DSA_ADDR_W-1:0]     sig_addr;
    logic [DSA_AXI_USER_W-1:0] stream_id;
    logic [DSA_ITER_W-1:0]     loop_limit;
    logic                      busy;
    logic                      start_ignored;
    logic                      ended;
    dsa_status_e               code;
    logic [3:0]                detail;
    logic [DSA_ITER_W-1:0]     iterations;
    logic [DSA_CYCLE_W-1:0]    cycles;
    logic [DSA_CYCLE_W-1:0]    count;
    logic                      irq_done;
    logic                      irq_enable;
  } page_t;

  page_t page;

  if ($bits(page_t) != PAGE_W) begin : g_page_width
    $error("PAGE_W must be %0d", $bits(page_t));
  end

  // last address and data taken on each channel
  logic [ADDR_W-1:0] aw_last;
  logic [DATA_W-1:0] w_last;
  logic [3:0] strb_last;
  logic [ADDR_W-1:0] ar_last;

  always_ff @(posedge clk) begin
    if (awvalid && awready) aw_last <= awaddr;
    if (wvalid && wready) begin
      w_last <= wdata;
      strb_last <= wstrb;
    end
    if (arvalid && arready) ar_last <= araddr;
  end

  // the write and the read carried out in this cycle
  word_t write_word;
  logic [DATA_W-1:0] write_data;
  logic [3:0] write_strb;
  word_t read_word;

  assign write_word = aw_full ? aw_last[ADDR_W-1:2] : awaddr[ADDR_W-1:2];
  assign write_data = w_full ? w_last : wdata;
  assign write_strb = w_full ? strb_last : wstrb;
  assign read_word  = ar_full ? ar_last[ADDR_W-1:2] : araddr[ADDR_W-1:2];

  logic job_word;
  logic writable;
  logic limit_ok;
  logic write_ok;
  logic applied;

  assign job_word = write_word >= word_of(DSA_REG_JOB) && write_word <= word_of(DSA_REG_LOOP_LIMIT);
  assign writable = job_word || write_word == word_of(
      DSA_REG_CTRL
  ) || write_word == word_of(
      DSA_REG_STATUS
  ) || write_word == word_of(
      DSA_REG_IRQ_STATUS
  ) || write_word == word_of(
      DSA_REG_IRQ_ENABLE
  );
  assign limit_ok = write_word != word_of(
      DSA_REG_LOOP_LIMIT
  ) || (write_data >= DATA_W'(MIN_LOOP_LIMIT) && write_data <= DATA_W'(DSA_LOOP_LIMIT_CAP));
  assign write_ok = write_strb == 4'hF && writable && !(job_word && page.busy) && limit_ok;
  assign applied = write_go && write_ok;

  logic ctrl;
  logic start_taken;
  logic start_refused;
  logic posted;

  assign ctrl = applied && write_word == word_of(DSA_REG_CTRL);
  assign start_taken = ctrl && write_data[DSA_CTRL_START_BIT] && !write_data[DSA_CTRL_ABORT_BIT]
      && !page.busy && init_done;
  assign start_refused = ctrl && write_data[DSA_CTRL_START_BIT] && !start_taken;
  assign posted = page.busy && done;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      page <= '0;
      page.loop_limit <= DSA_ITER_W'(MIN_LOOP_LIMIT);
    end else begin
      if (applied) begin
        case (write_word)
          word_of(
              DSA_REG_JOB
          ): begin
            page.pset   <= dsa_pset_e'(write_data[DSA_JOB_PSET_LSB+:2]);
            page.mode   <= dsa_mode_e'(write_data[DSA_JOB_MODE_LSB+:2]);
            page.hedged <= write_data[DSA_JOB_HEDGED_BIT];
          end
          word_of(DSA_REG_SK_ADDR_LO): page.sk_addr[DATA_W-1:0] <= write_data;
          word_of(DSA_REG_SK_ADDR_HI): page.sk_addr[DSA_ADDR_W-1:DATA_W] <= write_data[HI_W-1:0];
          word_of(DSA_REG_MSG_ADDR_LO): page.msg_addr[DATA_W-1:0] <= write_data;
          word_of(DSA_REG_MSG_ADDR_HI): page.msg_addr[DSA_ADDR_W-1:DATA_W] <= write_data[HI_W-1:0];
          word_of(DSA_REG_MSG_LEN): page.msg_len <= write_data;
          word_of(DSA_REG_CTX_ADDR_LO): page.ctx_addr[DATA_W-1:0] <= write_data;
          word_of(DSA_REG_CTX_ADDR_HI): page.ctx_addr[DSA_ADDR_W-1:DATA_W] <= write_data[HI_W-1:0];
          word_of(DSA_REG_CTX_LEN): page.ctx_len <= write_data;
          word_of(DSA_REG_SIG_ADDR_LO): page.sig_addr[DATA_W-1:0] <= write_data;
          word_of(DSA_REG_SIG_ADDR_HI): page.sig_addr[DSA_ADDR_W-1:DATA_W] <= write_data[HI_W-1:0];
          word_of(DSA_REG_STREAM_ID): page.stream_id <= write_data[DSA_AXI_USER_W-1:0];
          word_of(DSA_REG_LOOP_LIMIT): page.loop_limit <= write_data[DSA_ITER_W-1:0];
          word_of(DSA_REG_IRQ_ENABLE): page.irq_enable <= write_data[DSA_IRQ_DONE_BIT];
          default: ;
        endcase
      end

      // job span, outcome and cycle count
      if (start_taken) begin
        page.busy  <= 1'b1;
        page.ended <= 1'b0;
        page.count <= DSA_CYCLE_W'(1);
      end else if (page.busy && page.count != CYCLES_MAX) begin
        page.count <= page.count + 1'b1;
      end
      if (posted) begin
        page.busy <= 1'b0;
        page.ended <= 1'b1;
        page.code <= status;
        page.detail <= detail;
        page.iterations <= iterations;
        page.cycles <= page.count;
      end

      // sticky bits, where a set beats a clear in the same cycle
      if (start_refused) begin
        page.start_ignored <= 1'b1;
      end else if (applied && write_word == word_of(
              DSA_REG_STATUS
          ) && write_data[DSA_STATUS_START_IGNORED_BIT]) begin
        page.start_ignored <= 1'b0;
      end
      if (posted) begin
        page.irq_done <= 1'b1;
      end else if (applied && write_word == word_of(
              DSA_REG_IRQ_STATUS
          ) && write_data[DSA_IRQ_DONE_BIT]) begin
        page.irq_done <= 1'b0;
      end
    end
  end

  // register map
  logic [DATA_W-1:0] map_value;
  logic map_ok;

  always_comb begin
    map_value = '0;
    map_ok = 1'b1;
    case (read_word)
      word_of(DSA_REG_ID): map_value = DSA_ID_VALUE;
      word_of(DSA_REG_CTRL): map_value = '0;
      word_of(
          DSA_REG_STATUS
      ): begin
        map_value[DSA_STATUS_BUSY_BIT] = page.busy;
        map_value[DSA_STATUS_INIT_DONE_BIT] = init_done;
        map_value[DSA_STATUS_START_IGNORED_BIT] = page.start_ignored;
        map_value[DSA_STATUS_ENDED_BIT] = page.ended;
        map_value[DSA_STATUS_CODE_LSB+:8] = page.code;
        map_value[DSA_STATUS_DETAIL_LSB+:4] = page.detail;
      end
      word_of(
          DSA_REG_JOB
      ): begin
        map_value[DSA_JOB_PSET_LSB+:2] = page.pset;
        map_value[DSA_JOB_MODE_LSB+:2] = page.mode;
        map_value[DSA_JOB_HEDGED_BIT]  = page.hedged;
      end
      word_of(DSA_REG_SK_ADDR_LO): map_value = page.sk_addr[DATA_W-1:0];
      word_of(DSA_REG_SK_ADDR_HI): map_value[HI_W-1:0] = page.sk_addr[DSA_ADDR_W-1:DATA_W];
      word_of(DSA_REG_MSG_ADDR_LO): map_value = page.msg_addr[DATA_W-1:0];
      word_of(DSA_REG_MSG_ADDR_HI): map_value[HI_W-1:0] = page.msg_addr[DSA_ADDR_W-1:DATA_W];
      word_of(DSA_REG_MSG_LEN): map_value = page.msg_len;
      word_of(DSA_REG_CTX_ADDR_LO): map_value = page.ctx_addr[DATA_W-1:0];
      word_of(DSA_REG_CTX_ADDR_HI): map_value[HI_W-1:0] = page.ctx_addr[DSA_ADDR_W-1:DATA_W];
      word_of(DSA_REG_CTX_LEN): map_value = page.ctx_len;
      word_of(DSA_REG_SIG_ADDR_LO): map_value = page.sig_addr[DATA_W-1:0];
      word_of(DSA_REG_SIG_ADDR_HI): map_value[HI_W-1:0] = page.sig_addr[DSA_ADDR_W-1:DATA_W];
      word_of(DSA_REG_STREAM_ID): map_value[DSA_AXI_USER_W-1:0] = page.stream_id;
      word_of(DSA_REG_LOOP_LIMIT): map_value[DSA_ITER_W-1:0] = page.loop_limit;
      word_of(DSA_REG_ITERATIONS): map_value[DSA_ITER_W-1:0] = page.iterations;
      word_of(DSA_REG_CYCLES): map_value = page.cycles;
      word_of(DSA_REG_IRQ_STATUS): map_value[DSA_IRQ_DONE_BIT] = page.irq_done;
      word_of(DSA_REG_IRQ_ENABLE): map_value[DSA_IRQ_DONE_BIT] = page.irq_enable;
      word_of(
          DSA_REG_PARAMS
      ): begin
        map_value[DSA_PARAMS_WIDE_BIT] = AXI_DATA_WIDTH == 128;
        map_value[DSA_PARAMS_MIN_LOOP_LSB+:16] = 16'(MIN_LOOP_LIMIT);
      end
      default: map_ok = 1'b0;
    endcase
  end

  // response of the last read carried out, zero before the first
  logic [DATA_W-1:0] expected_data;
  logic [1:0] expected_resp;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      expected_data <= '0;
      expected_resp <= DSA_AXI_RESP_OKAY;
    end else if (read_go) begin
      expected_data <= map_ok ? map_value : '0;
      expected_resp <= map_ok ? DSA_AXI_RESP_OKAY : DSA_AXI_RESP_SLVERR;
    end
  end

  // helpers that tie the register file's own flops to the page, for the induction
  logic held_match;
  logic page_match;

  assign held_match = (!aw_full || aw_word_held == aw_last[ADDR_W-1:2])
      && (!w_full || (w_data_held == w_last && w_strb_held == strb_last))
      && (!ar_full || ar_word_held == ar_last[ADDR_W-1:2]);
  assign page_match = design_page == page;

`ifdef FORMAL
  assert_read_public :
  assert property (@(posedge clk) !rst_n || (rdata == expected_data && rresp == expected_resp));

  assert_held_match :
  assert property (@(posedge clk) !rst_n || held_match);

  assert_page_match :
  assert property (@(posedge clk) !rst_n || page_match);
`else
  assert_read_public :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) rdata == expected_data && rresp == expected_resp)
  else $error("read data %h is not the register page's value %h", rdata, expected_data);

  assert_page_match :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) page_match)
  else $error("register flops differ from the register page");
`endif

endmodule

bind dpq_dsa_regs dpq_dsa_regs_secret_chk #(
    .MIN_LOOP_LIMIT(MIN_LOOP_LIMIT),
    .AXI_DATA_WIDTH(AXI_DATA_WIDTH)
) u_regs_secret_chk (
    .clk(clk),
    .rst_n(rst_n),
    .awaddr(s_axil_awaddr),
    .awvalid(s_axil_awvalid),
    .awready(s_axil_awready),
    .wdata(s_axil_wdata),
    .wstrb(s_axil_wstrb),
    .wvalid(s_axil_wvalid),
    .wready(s_axil_wready),
    .araddr(s_axil_araddr),
    .arvalid(s_axil_arvalid),
    .arready(s_axil_arready),
    .rdata(s_axil_rdata),
    .rresp(s_axil_rresp),
    .init_done(job.init_done),
    .done(job.done),
    .status(job.status),
    .detail(job.detail),
    .iterations(job.iterations),
    .write_go(write_go),
    .read_go(read_go),
    .aw_full(aw_full_q),
    .w_full(w_full_q),
    .ar_full(ar_full_q),
    .aw_word_held(aw_word_q),
    .w_data_held(w_data_q),
    .w_strb_held(w_strb_q),
    .ar_word_held(ar_word_q),
    .design_page({
      pset_q,
      mode_q,
      hedged_q,
      sk_addr_q,
      msg_addr_q,
      msg_len_q,
      ctx_addr_q,
      ctx_len_q,
      sig_addr_q,
      stream_id_q,
      loop_limit_q,
      busy_q,
      start_ignored_q,
      ended_q,
      code_q,
      detail_q,
      iterations_q,
      cycles_q,
      count_q,
      irq_done_q,
      irq_enable_q
    })
);
`endif
