module dpq_dma_wr
  import dpq_pkg::*;
#(
    parameter int unsigned AXI_DATA_WIDTH = 128,
    parameter int unsigned NUM_QUEUES = 16
) (
    input  logic                                    clk,
    input  logic                                    rst_n,
           dpq_dmacmd_if.eng                        ctx0_cmd,
           dpq_dmacmd_if.eng                        ctx1_cmd,
           dpq_stream_if.snk                        ctx0_data,
           dpq_stream_if.snk                        ctx1_data,
    input  logic             [         NUM_CTX-1:0] ctx_abort,
    output logic             [         NUM_CTX-1:0] ctx_idle,
    output logic             [         NUM_CTX-1:0] ctx_err,
           dpq_rec_if.eng                           rec,
    output logic             [        AXI_ID_W-1:0] m_axi_awid,
    output logic             [          ADDR_W-1:0] m_axi_awaddr,
    output logic             [                 7:0] m_axi_awlen,
    output logic             [                 2:0] m_axi_awsize,
    output logic             [                 1:0] m_axi_awburst,
    output logic             [                 3:0] m_axi_awcache,
    output logic             [                 2:0] m_axi_awprot,
    output logic             [      AXI_USER_W-1:0] m_axi_awuser,
    output logic                                    m_axi_awvalid,
    input  logic                                    m_axi_awready,
    output logic             [  AXI_DATA_WIDTH-1:0] m_axi_wdata,
    output logic             [AXI_DATA_WIDTH/8-1:0] m_axi_wstrb,
    output logic                                    m_axi_wlast,
    output logic                                    m_axi_wvalid,
    input  logic                                    m_axi_wready,
    input  logic             [        AXI_ID_W-1:0] m_axi_bid,
    input  logic             [                 1:0] m_axi_bresp,
    input  logic                                    m_axi_bvalid,
    output logic                                    m_axi_bready
);

  // sources of write bursts
  localparam int unsigned SRC = 3;
  localparam int unsigned SRC_W = 2;
  localparam int unsigned SRC_REC = 2;

  // beats and buffer entries
  localparam int unsigned ENTRY_W = 128;
  localparam int unsigned ENTRY_BYTES = ENTRY_W / 8;
  localparam int unsigned BEAT_BYTES = AXI_DATA_WIDTH / 8;
  localparam int unsigned BEATS_PER_ENTRY = ENTRY_W / AXI_DATA_WIDTH;
  localparam int unsigned MAX_ENTRIES = AXI_MAX_BEATS / BEATS_PER_ENTRY;
  localparam int unsigned LINE_W = ADDR_W - $clog2(ENTRY_BYTES);
  localparam int unsigned PAGE_LINES = 4096 / ENTRY_BYTES;
  localparam int unsigned PAGE_W = $clog2(PAGE_LINES);
  localparam int unsigned LEN_ENTRIES_W = PAGE_W + 1;
  localparam int unsigned BURST_W = $clog2(MAX_ENTRIES + 1);
  localparam int unsigned BEAT_W = $clog2(AXI_MAX_BEATS);
  localparam int unsigned QW = (NUM_QUEUES > 1) ? $clog2(NUM_QUEUES) : 1;

  // queues and buffers
  localparam int unsigned CMD_DEPTH = 4;
  localparam int unsigned CMD_W = LINE_W + LEN_ENTRIES_W + QW;
  localparam int unsigned RING = 16;
  localparam int unsigned RING_W = $clog2(RING);
  localparam int unsigned BURST_DEPTH = 4;
  localparam int unsigned BURST_INFO_W = LINE_W + BURST_W + QW;
  localparam int unsigned REC_DEPTH = 2;
  localparam int unsigned ORDER_DEPTH = 4;
  localparam int unsigned ORDER_W = SRC_W + BEAT_W;
  localparam int unsigned PENDING_W = 5;
  localparam logic [PENDING_W-1:0] PENDING_MAX = '1;
  localparam logic [AXI_ID_W-1:0] SRC_ID[SRC] = '{AWID_CTX0, AWID_CTX1, AWID_REC};

  typedef logic [SRC_W-1:0] src_t;

  function automatic src_t round_robin(logic [SRC-1:0] request, src_t last);
    logic [(1<<SRC_W)-1:0] padded = (1 << SRC_W)'(request);
    src_t choice = last;
    for (int step = SRC; step >= 1; step--) begin
      int unsigned candidate = int'(last) + step;
      if (candidate >= SRC) candidate -= SRC;
      if (padded[src_t'(candidate)]) choice = src_t'(candidate);
    end
    return choice;
  endfunction

  // context views
  logic [NUM_CTX-1:0]               cmd_valid;
  logic [NUM_CTX-1:0]               cmd_ready;
  logic [NUM_CTX-1:0][  ADDR_W-1:0] cmd_addr;
  logic [NUM_CTX-1:0][   LEN_W-1:0] cmd_len;
  logic [NUM_CTX-1:0][ QUEUE_W-1:0] cmd_queue;
  logic [NUM_CTX-1:0]               in_valid;
  logic [NUM_CTX-1:0]               in_ready;
  logic [NUM_CTX-1:0][STREAM_W-1:0] in_data;
  logic                             unused_stream;

  assign cmd_valid = {ctx1_cmd.valid, ctx0_cmd.valid};
  assign cmd_addr = {ctx1_cmd.addr, ctx0_cmd.addr};
  assign cmd_len = {ctx1_cmd.len, ctx0_cmd.len};
  assign cmd_queue = {ctx1_cmd.queue, ctx0_cmd.queue};
  assign ctx0_cmd.ready = cmd_ready[0];
  assign ctx1_cmd.ready = cmd_ready[1];
  assign in_valid = {ctx1_data.valid, ctx0_data.valid};
  assign in_data = {ctx1_data.data, ctx0_data.data};
  assign ctx0_data.ready = in_ready[0];
  assign ctx1_data.ready = in_ready[1];

  // every buffer is a multiple of 16 bytes, so beats are full and ends follow the length
  assign unused_stream = ^{ctx0_data.nbytes, ctx0_data.last, ctx1_data.nbytes, ctx1_data.last};

  // context state
  logic [              NUM_CTX-1:0]                                 sink_active;
  logic [              NUM_CTX-1:0][       LINE_W-1:0]              sink_line;
  logic [              NUM_CTX-1:0][LEN_ENTRIES_W-1:0]              sink_rem;
  logic [              NUM_CTX-1:0][           QW-1:0]              sink_queue;
  logic [              NUM_CTX-1:0][      BURST_W-1:0]              sink_fill;
  logic [              NUM_CTX-1:0]                                 sink_half;
  logic [              NUM_CTX-1:0][         RING_W:0]              ring_write;
  logic [              NUM_CTX-1:0][         RING_W:0]              ring_read;
  logic [              NUM_CTX-1:0][         RING_W:0]              ring_issued;
  logic [              NUM_CTX-1:0][         RING-1:0][ENTRY_W-1:0] ring;
  logic [              NUM_CTX-1:0][ BURST_INFO_W-1:0]              burst_head;
  logic [              NUM_CTX-1:0]                                 burst_empty;
  logic [              NUM_CTX-1:0][    PENDING_W-1:0]              ctx_pending;

  // address channel
  logic [                  SRC-1:0]                                 aw_request;
  logic [                  SRC-1:0]                                 aw_grant;
  logic                                                             aw_take;
  src_t                                                             aw_choice;
  src_t                                                             aw_last_grant;
  logic [                  SRC-1:0][       LINE_W-1:0]              aw_line;
  logic [                  SRC-1:0][      BURST_W-1:0]              aw_entries;
  logic [                  SRC-1:0][           QW-1:0]              aw_queue;
  logic [               BEAT_W-1:0]                                 aw_beats;

  // record path
  logic                                                             rec_addr_empty;
  logic                                                             rec_addr_full;
  logic                                                             rec_data_empty;
  logic                                                             rec_data_full;
  logic [            LINE_W+QW-1:0]                                 rec_addr_head;
  logic [              ENTRY_W-1:0]                                 rec_data_head;
  logic [            PENDING_W-1:0]                                 rec_pending;
  logic                                                             rec_data_pop;
  logic [  $clog2(REC_DEPTH+1)-1:0]                                 rec_addr_count;
  logic [  $clog2(REC_DEPTH+1)-1:0]                                 rec_data_count;

  // write data channel
  logic                                                             order_empty;
  logic                                                             order_full;
  logic [              ORDER_W-1:0]                                 order_head;
  src_t                                                             order_src;
  logic [               BEAT_W-1:0]                                 order_last_beat;
  logic                                                             w_take;
  logic [               BEAT_W-1:0]                                 w_beat;
  logic                                                             w_half;
  logic [       AXI_DATA_WIDTH-1:0]                                 w_data;
  logic                                                             w_entry_done;
  logic                                                             w_burst_done;
  logic [              ENTRY_W-1:0]                                 w_entry;
  logic [$clog2(ORDER_DEPTH+1)-1:0]                                 order_count;
  logic                                                             unused_count;

  // write response channel
  logic                                                             resp_valid;
  logic [             AXI_ID_W-1:0]                                 resp_id;
  logic                                                             resp_err;

  for (genvar c = 0; c < NUM_CTX; c++) begin : g_ctx
    logic                             cmd_empty;
    logic                             cmd_full;
    logic                             cmd_pop;
    logic [                CMD_W-1:0] cmd_head;
    logic [               LINE_W-1:0] head_line;
    logic [        LEN_ENTRIES_W-1:0] head_len;
    logic [                   QW-1:0] head_queue;
    logic [        LEN_ENTRIES_W-1:0] page_left;
    logic [        LEN_ENTRIES_W-1:0] limit;
    logic [              BURST_W-1:0] burst_entries;
    logic [              BURST_W-1:0] next_entries;
    logic                             burst_final;
    logic                             burst_full;
    logic                             burst_push;
    logic                             take;
    logic                             entry_done;
    logic [                 RING_W:0] ring_count;
    logic [  $clog2(CMD_DEPTH+1)-1:0] cmd_count;
    logic [$clog2(BURST_DEPTH+1)-1:0] burst_count;
    logic                             unused_ctx_count;

    // command queue
    assign cmd_ready[c] = rst_n && !cmd_full && !ctx_abort[c];
    assign cmd_pop = !sink_active[c] && !cmd_empty && !ctx_abort[c];

    dpq_dma_rd_fifo #(
        .DEPTH(CMD_DEPTH),
        .WIDTH(CMD_W)
    ) cmd_fifo (
        .clk(clk),
        .rst_n(rst_n),
        .flush(ctx_abort[c]),
        .push(cmd_valid[c] && cmd_ready[c]),
        .push_data({
          cmd_addr[c][ADDR_W-1-:LINE_W],
          cmd_len[c][$clog2(ENTRY_BYTES)+:LEN_ENTRIES_W],
          cmd_queue[c][QW-1:0]
        }),
        .pop(cmd_pop),
        .head(cmd_head),
        .empty(cmd_empty),
        .full(cmd_full),
        .count(cmd_count)
    );

    assign {head_line, head_len, head_queue} = cmd_head;

    // burst split
    assign page_left = LEN_ENTRIES_W'(PAGE_LINES) - LEN_ENTRIES_W'(sink_line[c][PAGE_W-1:0]);
    assign limit = (page_left < sink_rem[c]) ? page_left : sink_rem[c];
    assign next_entries = (limit < LEN_ENTRIES_W'(MAX_ENTRIES)) ? BURST_W'(limit) :
        BURST_W'(MAX_ENTRIES);

    // an entry takes two stream beats, so the registered size is ready when it is needed
    always_ff @(posedge clk) begin
      burst_entries <= next_entries;
      burst_final   <= (LEN_ENTRIES_W'(next_entries) == sink_rem[c]);
    end

    // stream sink
    assign ring_count = ring_write[c] - ring_read[c];
    assign in_ready[c] = sink_active[c] && !ctx_abort[c] && !burst_full &&
        (ring_count != (RING_W + 1)'(RING));
    assign take = in_valid[c] && in_ready[c];
    assign entry_done = take && sink_half[c];
    assign burst_push = entry_done && (sink_fill[c] + 1'b1 == burst_entries);

    always_ff @(posedge clk) begin
      if (!rst_n || ctx_abort[c]) begin
        sink_active[c] <= 1'b0;
        sink_fill[c]   <= '0;
        sink_half[c]   <= 1'b0;
      end else begin
        if (cmd_pop) begin
          sink_active[c] <= 1'b1;
        end else if (burst_push && burst_final) begin
          sink_active[c] <= 1'b0;
        end
        if (take) sink_half[c] <= !sink_half[c];
        if (burst_push) begin
          sink_fill[c] <= '0;
        end else if (entry_done) begin
          sink_fill[c] <= sink_fill[c] + 1'b1;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (cmd_pop) begin
        sink_line[c]  <= head_line;
        sink_rem[c]   <= head_len;
        sink_queue[c] <= head_queue;
      end else if (burst_push) begin
        sink_line[c] <= sink_line[c] + LINE_W'(burst_entries);
        sink_rem[c]  <= sink_rem[c] - LEN_ENTRIES_W'(burst_entries);
      end
    end

    always_ff @(posedge clk) begin
      if (take) ring[c][ring_write[c][RING_W-1:0]][sink_half[c]*STREAM_W+:STREAM_W] <= in_data[c];
    end

    // ring pointers, unissued bursts dropped on abort
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        ring_write[c]  <= '0;
        ring_read[c]   <= '0;
        ring_issued[c] <= '0;
      end else begin
        if (ctx_abort[c]) begin
          ring_write[c] <= ring_issued[c];
        end else if (entry_done) begin
          ring_write[c] <= ring_write[c] + 1'b1;
        end
        if (w_entry_done && (order_src == src_t'(c))) ring_read[c] <= ring_read[c] + 1'b1;
        if (aw_grant[c]) ring_issued[c] <= ring_issued[c] + (RING_W + 1)'(aw_entries[c]);
      end
    end

    // complete bursts
    dpq_dma_rd_fifo #(
        .DEPTH(BURST_DEPTH),
        .WIDTH(BURST_INFO_W)
    ) burst_fifo (
        .clk(clk),
        .rst_n(rst_n),
        .flush(ctx_abort[c]),
        .push(burst_push),
        .push_data({sink_line[c], burst_entries, sink_queue[c]}),
        .pop(aw_grant[c]),
        .head(burst_head[c]),
        .empty(burst_empty[c]),
        .full(burst_full),
        .count(burst_count)
    );

    assign {aw_line[c], aw_entries[c], aw_queue[c]} = burst_head[c];
    assign aw_request[c] = !burst_empty[c] && !ctx_abort[c] && (ctx_pending[c] != PENDING_MAX);

    // write responses
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        ctx_pending[c] <= '0;
      end else begin
        if (aw_grant[c] && !(resp_valid && (resp_id == SRC_ID[c]))) begin
          ctx_pending[c] <= ctx_pending[c] + 1'b1;
        end else if (!aw_grant[c] && resp_valid && (resp_id == SRC_ID[c])) begin
          ctx_pending[c] <= ctx_pending[c] - 1'b1;
        end
      end
    end

    assign ctx_err[c] = resp_valid && (resp_id == SRC_ID[c]) && resp_err;
    assign ctx_idle[c] = !sink_active[c] && cmd_empty && burst_empty[c] && !sink_half[c] &&
        (ring_write[c] == ring_read[c]) && (ctx_pending[c] == '0);
    assign unused_ctx_count = ^{cmd_count, burst_count};
  end

  // record queue
  assign rec.ready = rst_n && !rec_addr_full && !rec_data_full;

  dpq_dma_rd_fifo #(
      .DEPTH(REC_DEPTH),
      .WIDTH(LINE_W + QW)
  ) rec_addr_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .flush(1'b0),
      .push(rec.valid && rec.ready),
      .push_data({rec.addr[ADDR_W-1-:LINE_W], rec.queue[QW-1:0]}),
      .pop(aw_grant[SRC_REC]),
      .head(rec_addr_head),
      .empty(rec_addr_empty),
      .full(rec_addr_full),
      .count(rec_addr_count)
  );

  dpq_dma_rd_fifo #(
      .DEPTH(REC_DEPTH),
      .WIDTH(ENTRY_W)
  ) rec_data_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .flush(1'b0),
      .push(rec.valid && rec.ready),
      .push_data(rec.data),
      .pop(rec_data_pop),
      .head(rec_data_head),
      .empty(rec_data_empty),
      .full(rec_data_full),
      .count(rec_data_count)
  );

  assign {aw_line[SRC_REC], aw_queue[SRC_REC]} = rec_addr_head;
  assign aw_entries[SRC_REC] = BURST_W'(1);
  assign aw_request[SRC_REC] = !rec_addr_empty && (rec_pending != PENDING_MAX);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rec_pending <= '0;
    end else begin
      if (aw_grant[SRC_REC] && !(resp_valid && (resp_id == AWID_REC))) begin
        rec_pending <= rec_pending + 1'b1;
      end else if (!aw_grant[SRC_REC] && resp_valid && (resp_id == AWID_REC)) begin
        rec_pending <= rec_pending - 1'b1;
      end
    end
  end

  assign rec.rsp_valid = resp_valid && (resp_id == AWID_REC);
  assign rec.rsp_err = resp_err;

  // address channel
  assign aw_choice = round_robin(aw_request, aw_last_grant);
  assign aw_take = (!m_axi_awvalid || m_axi_awready) && (|aw_request) && !order_full;
  assign aw_grant = aw_take ? (SRC'(1) << aw_choice) : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      m_axi_awvalid <= 1'b0;
      aw_last_grant <= src_t'(SRC - 1);
    end else if (aw_take) begin
      m_axi_awvalid <= 1'b1;
      aw_last_grant <= aw_choice;
    end else if (m_axi_awready) begin
      m_axi_awvalid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    for (int s = 0; s < SRC; s++) begin
      if (aw_grant[s]) begin
        m_axi_awid   <= SRC_ID[s];
        m_axi_awaddr <= {aw_line[s], {($clog2(ENTRY_BYTES)) {1'b0}}};
        m_axi_awlen  <= 8'(aw_entries[s] * BEATS_PER_ENTRY - 1);
        m_axi_awuser <= AXI_USER_W'(aw_queue[s]);
      end
    end
  end

  always_comb begin
    aw_beats = '0;
    for (int s = 0; s < SRC; s++) begin
      if (aw_grant[s]) aw_beats = BEAT_W'(aw_entries[s] * BEATS_PER_ENTRY - 1);
    end
  end

  assign m_axi_awsize  = 3'($clog2(BEAT_BYTES));
  assign m_axi_awburst = AXI_BURST_INCR;
  assign m_axi_awcache = AXI_CACHE;
  assign m_axi_awprot  = AXI_PROT;

  // bursts in address order
  dpq_dma_rd_fifo #(
      .DEPTH(ORDER_DEPTH),
      .WIDTH(ORDER_W)
  ) order_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .flush(1'b0),
      .push(aw_take),
      .push_data({aw_choice, aw_beats}),
      .pop(w_burst_done),
      .head(order_head),
      .empty(order_empty),
      .full(order_full),
      .count(order_count)
  );

  assign {order_src, order_last_beat} = order_head;
  assign unused_count = ^{rec_addr_count, rec_data_count, order_count, rec_data_empty};

  // write data channel
  assign w_take = (!m_axi_wvalid || m_axi_wready) && !order_empty;
  assign w_entry_done = w_take && ((BEATS_PER_ENTRY == 1) || w_half);
  assign w_burst_done = w_take && (w_beat == order_last_beat);
  assign rec_data_pop = w_burst_done && (order_src == src_t'(SRC_REC));

  always_comb begin
    w_entry = rec_data_head;
    for (int c = 0; c < NUM_CTX; c++) begin
      if (order_src == src_t'(c)) w_entry = ring[c][ring_read[c][RING_W-1:0]];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      m_axi_wvalid <= 1'b0;
      w_beat       <= '0;
      w_half       <= 1'b0;
    end else if (w_take) begin
      m_axi_wvalid <= 1'b1;
      w_beat       <= w_burst_done ? '0 : w_beat + 1'b1;
      if (BEATS_PER_ENTRY > 1) w_half <= !w_half;
    end else if (m_axi_wready) begin
      m_axi_wvalid <= 1'b0;
    end
  end

  if (BEATS_PER_ENTRY > 1) begin : g_narrow
    assign w_data = w_half ? w_entry[ENTRY_W-1-:AXI_DATA_WIDTH] : w_entry[AXI_DATA_WIDTH-1:0];
  end else begin : g_wide
    assign w_data = AXI_DATA_WIDTH'(w_entry);
  end

  always_ff @(posedge clk) begin
    if (w_take) begin
      m_axi_wdata <= w_data;
      m_axi_wlast <= w_burst_done;
    end
  end

  assign m_axi_wstrb = '1;

  // write response register, never stalled
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      m_axi_bready <= 1'b0;
      resp_valid   <= 1'b0;
    end else begin
      m_axi_bready <= 1'b1;
      resp_valid   <= m_axi_bvalid && m_axi_bready;
    end
  end

  always_ff @(posedge clk) begin
    resp_id  <= m_axi_bid;
    resp_err <= (m_axi_bresp != AXI_RESP_OKAY);
  end

endmodule
