module dpq_dma_rd
  import dpq_pkg::*;
#(
    parameter int unsigned AXI_DATA_WIDTH = 128,
    parameter int unsigned NUM_QUEUES = 16
) (
    input  logic                                  clk,
    input  logic                                  rst_n,
           dpq_dmacmd_if.eng                      fetch_cmd,
           dpq_dmacmd_if.eng                      ctx0_cmd,
           dpq_dmacmd_if.eng                      ctx1_cmd,
           dpq_stream_if.src                      fetch_data,
           dpq_stream_if.src                      ctx0_data,
           dpq_stream_if.src                      ctx1_data,
    output logic                                  fetch_err,
    output logic             [       NUM_CTX-1:0] ctx_err,
    input  logic             [       NUM_CTX-1:0] ctx_abort,
    output logic             [       NUM_CTX-1:0] ctx_idle,
    output logic             [      AXI_ID_W-1:0] m_axi_arid,
    output logic             [        ADDR_W-1:0] m_axi_araddr,
    output logic             [               7:0] m_axi_arlen,
    output logic             [               2:0] m_axi_arsize,
    output logic             [               1:0] m_axi_arburst,
    output logic             [               3:0] m_axi_arcache,
    output logic             [               2:0] m_axi_arprot,
    output logic             [    AXI_USER_W-1:0] m_axi_aruser,
    output logic                                  m_axi_arvalid,
    input  logic                                  m_axi_arready,
    input  logic             [      AXI_ID_W-1:0] m_axi_rid,
    input  logic             [AXI_DATA_WIDTH-1:0] m_axi_rdata,
    input  logic             [               1:0] m_axi_rresp,
    input  logic                                  m_axi_rlast,
    input  logic                                  m_axi_rvalid,
    output logic                                  m_axi_rready
);

  // requesters
  localparam int unsigned REQ = 3;
  localparam int unsigned REQ_W = 2;
  localparam int unsigned REQ_DESC = 0;
  localparam int unsigned REQ_CTX0 = 1;
  localparam int unsigned REQ_CTX1 = 2;

  // beats and buffer entries
  localparam int unsigned ENTRY_W = 128;
  localparam int unsigned ENTRY_BYTES = ENTRY_W / 8;
  localparam int unsigned BEAT_BYTES = AXI_DATA_WIDTH / 8;
  localparam int unsigned BEATS_PER_ENTRY = ENTRY_W / AXI_DATA_WIDTH;
  localparam int unsigned MAX_ENTRIES = AXI_MAX_BEATS / BEATS_PER_ENTRY;
  localparam int unsigned HALVES = ENTRY_W / STREAM_W;
  localparam int unsigned LINE_W = ADDR_W - $clog2(ENTRY_BYTES);
  localparam int unsigned PAGE_LINES = 4096 / ENTRY_BYTES;
  localparam int unsigned PAGE_W = $clog2(PAGE_LINES);
  localparam int unsigned LEN_ENTRIES_W = PAGE_W + 1;
  localparam int unsigned BURST_W = $clog2(MAX_ENTRIES + 1);
  localparam int unsigned QW = (NUM_QUEUES > 1) ? $clog2(NUM_QUEUES) : 1;
  localparam int unsigned CMD_W = LINE_W + LEN_ENTRIES_W + QW;
  localparam int unsigned READS_W = $clog2(AXI_MAX_READS + 1);
  localparam logic [READS_W-1:0] READS_MAX = READS_W'(AXI_MAX_READS);

  // read buffer regions
  localparam int unsigned BUF_DEPTH = 128;
  localparam int unsigned BUF_AW = $clog2(BUF_DEPTH);
  localparam int unsigned USED_W = BUF_AW;
  localparam int unsigned DESC_ENTRIES = 16;
  localparam int unsigned CTX_ENTRIES = 56;
  localparam logic [BUF_AW-1:0] REGION_BASE[REQ] = '{
      BUF_AW'(0),
      BUF_AW'(DESC_ENTRIES),
      BUF_AW'(DESC_ENTRIES + CTX_ENTRIES)
  };
  localparam logic [USED_W-1:0] REGION_SIZE[REQ] = '{
      USED_W'(DESC_ENTRIES),
      USED_W'(CTX_ENTRIES),
      USED_W'(CTX_ENTRIES)
  };
  localparam logic [AXI_ID_W-1:0] REQ_ID[REQ] = '{ARID_DESC, ARID_CTX0, ARID_CTX1};
  localparam int unsigned CMD_DEPTH[REQ] = '{2, 16, 16};

  // output queue per requester
  localparam int unsigned OUT_DEPTH = 2;
  localparam int unsigned OUT_W = ENTRY_W + HALVES + 1;

  typedef logic [REQ_W-1:0] req_t;

  function automatic req_t round_robin(logic [REQ-1:0] request, req_t last);
    logic [(1<<REQ_W)-1:0] padded = (1 << REQ_W)'(request);
    req_t choice = last;
    for (int step = REQ; step >= 1; step--) begin
      int unsigned candidate = int'(last) + step;
      if (candidate >= REQ) candidate -= REQ;
      if (padded[req_t'(candidate)]) choice = req_t'(candidate);
    end
    return choice;
  endfunction

  function automatic logic [BUF_AW-1:0] next_entry(req_t region, logic [BUF_AW-1:0] entry);
    return (entry == REGION_BASE[region] + REGION_SIZE[region] - 1'b1) ? REGION_BASE[region] :
        entry + 1'b1;
  endfunction

  // requester views
  logic [REQ-1:0]               cmd_valid;
  logic [REQ-1:0]               cmd_ready;
  logic [REQ-1:0][  ADDR_W-1:0] cmd_addr;
  logic [REQ-1:0][   LEN_W-1:0] cmd_len;
  logic [REQ-1:0][ QUEUE_W-1:0] cmd_queue;
  logic [REQ-1:0]               out_valid;
  logic [REQ-1:0]               out_ready;
  logic [REQ-1:0][STREAM_W-1:0] out_data;
  logic [REQ-1:0]               out_last;
  logic [REQ-1:0]               out_err;
  logic [REQ-1:0]               req_abort;
  logic [REQ-1:0]               req_idle;

  assign cmd_valid = {ctx1_cmd.valid, ctx0_cmd.valid, fetch_cmd.valid};
  assign cmd_addr = {ctx1_cmd.addr, ctx0_cmd.addr, fetch_cmd.addr};
  assign cmd_len = {ctx1_cmd.len, ctx0_cmd.len, fetch_cmd.len};
  assign cmd_queue = {ctx1_cmd.queue, ctx0_cmd.queue, fetch_cmd.queue};
  assign fetch_cmd.ready = cmd_ready[REQ_DESC];
  assign ctx0_cmd.ready = cmd_ready[REQ_CTX0];
  assign ctx1_cmd.ready = cmd_ready[REQ_CTX1];

  assign out_ready = {ctx1_data.ready, ctx0_data.ready, fetch_data.ready};
  assign fetch_data.valid = out_valid[REQ_DESC];
  assign fetch_data.data = out_data[REQ_DESC];
  assign fetch_data.nbytes = STREAM_BYTES_W'(STREAM_W / 8);
  assign fetch_data.last = out_last[REQ_DESC];
  assign ctx0_data.valid = out_valid[REQ_CTX0];
  assign ctx0_data.data = out_data[REQ_CTX0];
  assign ctx0_data.nbytes = STREAM_BYTES_W'(STREAM_W / 8);
  assign ctx0_data.last = out_last[REQ_CTX0];
  assign ctx1_data.valid = out_valid[REQ_CTX1];
  assign ctx1_data.data = out_data[REQ_CTX1];
  assign ctx1_data.nbytes = STREAM_BYTES_W'(STREAM_W / 8);
  assign ctx1_data.last = out_last[REQ_CTX1];

  assign fetch_err = out_err[REQ_DESC];
  assign ctx_err = {out_err[REQ_CTX1], out_err[REQ_CTX0]};
  assign req_abort = {ctx_abort[1], ctx_abort[0], 1'b0};
  assign ctx_idle = {req_idle[REQ_CTX1], req_idle[REQ_CTX0]};

  // per-requester state
  logic [           REQ-1:0]                    split_busy;
  logic [           REQ-1:0][       LINE_W-1:0] split_line;
  logic [           REQ-1:0][LEN_ENTRIES_W-1:0] split_rem;
  logic [           REQ-1:0][           QW-1:0] split_queue;
  logic [           REQ-1:0][      BURST_W-1:0] burst_entries;
  logic [           REQ-1:0]                    burst_final;
  logic [           REQ-1:0]                    burst_ready;
  logic [           REQ-1:0]                    burst_eligible;
  logic [           REQ-1:0][       USED_W-1:0] used;
  logic [           REQ-1:0][       USED_W-1:0] avail;
  logic [           REQ-1:0][       BUF_AW-1:0] write_entry;
  logic [           REQ-1:0]                    write_half;
  logic [           REQ-1:0][       BUF_AW-1:0] read_entry;
  logic [           REQ-1:0]                    final_head;
  logic [           REQ-1:0]                    final_full;
  logic [           REQ-1:0]                    beat_hit;
  logic [           REQ-1:0]                    entry_done;
  logic [           REQ-1:0]                    read_request;
  logic [           REQ-1:0]                    read_grant;
  logic [           REQ-1:0]                    drain;
  logic [           REQ-1:0]                    ar_grant;
  logic [           REQ-1:0]                    out_push;
  logic [           REQ-1:0]                    out_empty;
  logic [           REQ-1:0][              1:0] out_count;

  // address channel
  logic                                         ar_take;
  req_t                                         ar_choice;
  req_t                                         ar_last_grant;
  logic [       READS_W-1:0]                    reads_out;

  // read data channel
  logic                                         beat_valid;
  logic [      AXI_ID_W-1:0]                    beat_id;
  logic [AXI_DATA_WIDTH-1:0]                    beat_data;
  logic                                         beat_err;
  logic                                         beat_last;
  logic                                         beat_end;

  // buffer ports
  logic                                         buf_rd_en;
  logic [        BUF_AW-1:0]                    buf_rd_addr;
  logic [       ENTRY_W-1:0]                    buf_rd_data;
  logic                                         buf_wr_en;
  logic [        BUF_AW-1:0]                    buf_wr_addr;
  logic [       ENTRY_W-1:0]                    buf_wr_data;
  logic [       ENTRY_W-1:0]                    buf_wr_mask;
  logic [     BUF_DEPTH-1:0][       HALVES-1:0] entry_err;
  logic [     BUF_DEPTH-1:0]                    entry_last;
  req_t                                         read_choice;
  req_t                                         read_last_grant;
  logic                                         fill_valid;
  req_t                                         fill_owner;
  logic [        HALVES-1:0]                    fill_err;
  logic                                         fill_last;
  logic [        BUF_AW-1:0]                    fill_entry;

  for (genvar r = 0; r < REQ; r++) begin : g_req
    logic                              cmd_empty;
    logic                              cmd_full;
    logic                              cmd_pop;
    logic [                 CMD_W-1:0] cmd_head;
    logic [                LINE_W-1:0] head_line;
    logic [         LEN_ENTRIES_W-1:0] head_len;
    logic [                    QW-1:0] head_queue;
    logic [         LEN_ENTRIES_W-1:0] page_left;
    logic [         LEN_ENTRIES_W-1:0] limit;
    logic [               BURST_W-1:0] next_entries;
    logic                              final_empty;
    logic [                 OUT_W-1:0] out_head;
    logic                              out_half;
    logic                              out_take;
    logic [                USED_W-1:0] used_next;
    logic [$clog2(CMD_DEPTH[r]+1)-1:0] cmd_count;
    logic [               READS_W-1:0] final_count;
    logic                              out_full;
    logic                              unused_count;

    // command queue
    assign cmd_ready[r] = rst_n && !cmd_full && !req_abort[r];
    assign cmd_pop = !split_busy[r] && !cmd_empty && !req_abort[r];

    dpq_dma_rd_fifo #(
        .DEPTH(CMD_DEPTH[r]),
        .WIDTH(CMD_W)
    ) cmd_fifo (
        .clk(clk),
        .rst_n(rst_n),
        .flush(req_abort[r]),
        .push(cmd_valid[r] && cmd_ready[r]),
        .push_data({
          cmd_addr[r][ADDR_W-1-:LINE_W],
          cmd_len[r][$clog2(ENTRY_BYTES)+:LEN_ENTRIES_W],
          cmd_queue[r][QW-1:0]
        }),
        .pop(cmd_pop),
        .head(cmd_head),
        .empty(cmd_empty),
        .full(cmd_full),
        .count(cmd_count)
    );

    assign {head_line, head_len, head_queue} = cmd_head;

    // burst split, registered so the address add starts from a flop
    assign page_left = LEN_ENTRIES_W'(PAGE_LINES) - LEN_ENTRIES_W'(split_line[r][PAGE_W-1:0]);
    assign limit = (page_left < split_rem[r]) ? page_left : split_rem[r];
    assign next_entries = (limit < LEN_ENTRIES_W'(MAX_ENTRIES)) ? BURST_W'(limit) :
        BURST_W'(MAX_ENTRIES);

    always_ff @(posedge clk) begin
      burst_entries[r] <= next_entries;
      burst_final[r]   <= (LEN_ENTRIES_W'(next_entries) == split_rem[r]);
    end

    always_ff @(posedge clk) begin
      if (!rst_n || req_abort[r]) begin
        burst_ready[r] <= 1'b0;
      end else begin
        burst_ready[r] <= split_busy[r] && !cmd_pop && !ar_grant[r];
      end
    end

    assign burst_eligible[r] = burst_ready[r] && !req_abort[r] && !final_full[r] &&
        (used[r] + USED_W'(burst_entries[r]) <= REGION_SIZE[r]);

    always_ff @(posedge clk) begin
      if (!rst_n || req_abort[r]) begin
        split_busy[r] <= 1'b0;
      end else if (cmd_pop) begin
        split_busy[r] <= 1'b1;
      end else if (ar_grant[r] && burst_final[r]) begin
        split_busy[r] <= 1'b0;
      end
    end

    always_ff @(posedge clk) begin
      if (cmd_pop) begin
        split_line[r]  <= head_line;
        split_rem[r]   <= head_len;
        split_queue[r] <= head_queue;
      end else if (ar_grant[r]) begin
        split_line[r] <= split_line[r] + LINE_W'(burst_entries[r]);
        split_rem[r]  <= split_rem[r] - LEN_ENTRIES_W'(burst_entries[r]);
      end
    end

    // request end flags of outstanding bursts
    dpq_dma_rd_fifo #(
        .DEPTH(AXI_MAX_READS),
        .WIDTH(1)
    ) final_fifo (
        .clk(clk),
        .rst_n(rst_n),
        .flush(1'b0),
        .push(ar_grant[r]),
        .push_data(burst_final[r]),
        .pop(beat_hit[r] && beat_last),
        .head(final_head[r]),
        .empty(final_empty),
        .full(final_full[r]),
        .count(final_count)
    );

    // buffer write side
    assign beat_hit[r]   = beat_valid && (beat_id == REQ_ID[r]);
    assign entry_done[r] = beat_hit[r] && ((BEATS_PER_ENTRY == 1) || write_half[r]);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        write_entry[r] <= REGION_BASE[r];
        write_half[r]  <= 1'b0;
      end else begin
        if (entry_done[r]) write_entry[r] <= next_entry(req_t'(r), write_entry[r]);
        if (beat_hit[r] && (BEATS_PER_ENTRY > 1)) write_half[r] <= !write_half[r];
      end
    end

    // buffer read side
    assign read_request[r] = (avail[r] != '0) && !req_abort[r] &&
        ({1'b0, out_count[r]} + {2'b0, fill_valid && (fill_owner == req_t'(r))} < 3'(OUT_DEPTH));
    assign drain[r] = req_abort[r] && (avail[r] != '0);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        read_entry[r] <= REGION_BASE[r];
      end else if (read_grant[r] || drain[r]) begin
        read_entry[r] <= next_entry(req_t'(r), read_entry[r]);
      end
    end

    // space accounting
    always_comb begin
      used_next = used[r];
      if (ar_grant[r]) used_next = used_next + USED_W'(burst_entries[r]);
      if (read_grant[r] || drain[r]) used_next = used_next - 1'b1;
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        used[r]  <= '0;
        avail[r] <= '0;
      end else begin
        used[r] <= used_next;
        if (entry_done[r] && !(read_grant[r] || drain[r])) avail[r] <= avail[r] + 1'b1;
        else if (!entry_done[r] && (read_grant[r] || drain[r])) avail[r] <= avail[r] - 1'b1;
      end
    end

    // output stream
    assign out_push[r] = fill_valid && (fill_owner == req_t'(r)) && !req_abort[r];

    dpq_dma_rd_fifo #(
        .DEPTH(OUT_DEPTH),
        .WIDTH(OUT_W)
    ) out_fifo (
        .clk(clk),
        .rst_n(rst_n),
        .flush(req_abort[r]),
        .push(out_push[r]),
        .push_data({fill_last, fill_err, buf_rd_data}),
        .pop(out_take && out_half),
        .head(out_head),
        .empty(out_empty[r]),
        .full(out_full),
        .count(out_count[r])
    );

    assign out_valid[r] = !out_empty[r] && !req_abort[r];
    assign out_take = out_valid[r] && out_ready[r];
    assign out_data[r] = out_head[out_half*STREAM_W+:STREAM_W];
    assign out_last[r] = out_half && out_head[OUT_W-1];
    assign out_err[r] = out_valid[r] && out_head[ENTRY_W+out_half];

    always_ff @(posedge clk) begin
      if (!rst_n || req_abort[r]) begin
        out_half <= 1'b0;
      end else if (out_take) begin
        out_half <= !out_half;
      end
    end

    assign unused_count = ^{cmd_count, final_count, final_empty, out_full};

    assign req_idle[r] = cmd_empty && !split_busy[r] && (used[r] == '0) && out_empty[r] &&
        !(fill_valid && (fill_owner == req_t'(r)));
  end

  // address channel
  assign ar_choice = round_robin(burst_eligible, ar_last_grant);
  assign ar_take = (!m_axi_arvalid || m_axi_arready) && (|burst_eligible) &&
      (reads_out < READS_MAX);
  assign ar_grant = ar_take ? (REQ'(1) << ar_choice) : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      m_axi_arvalid <= 1'b0;
      ar_last_grant <= req_t'(REQ - 1);
    end else if (ar_take) begin
      m_axi_arvalid <= 1'b1;
      ar_last_grant <= ar_choice;
    end else if (m_axi_arready) begin
      m_axi_arvalid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    for (int r = 0; r < REQ; r++) begin
      if (ar_grant[r]) begin
        m_axi_arid   <= REQ_ID[r];
        m_axi_araddr <= {split_line[r], {($clog2(ENTRY_BYTES)) {1'b0}}};
        m_axi_arlen  <= 8'(burst_entries[r] * BEATS_PER_ENTRY - 1);
        m_axi_aruser <= AXI_USER_W'(split_queue[r]);
      end
    end
  end

  assign m_axi_arsize  = 3'($clog2(BEAT_BYTES));
  assign m_axi_arburst = AXI_BURST_INCR;
  assign m_axi_arcache = AXI_CACHE;
  assign m_axi_arprot  = AXI_PROT;

  // bursts outstanding, counted from the address register
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reads_out <= '0;
    end else if (ar_take && !beat_end) begin
      reads_out <= reads_out + 1'b1;
    end else if (!ar_take && beat_end) begin
      reads_out <= reads_out - 1'b1;
    end
  end

  // read data register, never stalled
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      m_axi_rready <= 1'b0;
      beat_valid   <= 1'b0;
    end else begin
      m_axi_rready <= 1'b1;
      beat_valid   <= m_axi_rvalid && m_axi_rready;
    end
  end

  always_ff @(posedge clk) begin
    beat_id   <= m_axi_rid;
    beat_data <= m_axi_rdata;
    beat_err  <= (m_axi_rresp != AXI_RESP_OKAY);
    beat_last <= m_axi_rlast;
  end

  assign beat_end = beat_valid && beat_last;

  // buffer write
  always_comb begin
    buf_wr_en   = |beat_hit;
    buf_wr_addr = '0;
    buf_wr_data = '0;
    buf_wr_mask = '1;
    for (int r = 0; r < REQ; r++) begin
      if (beat_hit[r]) buf_wr_addr = write_entry[r];
    end
    if (BEATS_PER_ENTRY == 1) begin
      buf_wr_data = ENTRY_W'(beat_data);
    end else begin
      buf_wr_data = {BEATS_PER_ENTRY{beat_data}};
      for (int r = 0; r < REQ; r++) begin
        if (beat_hit[r]) begin
          buf_wr_mask = write_half[r] ? {{STREAM_W{1'b1}}, {STREAM_W{1'b0}}} :
              {{STREAM_W{1'b0}}, {STREAM_W{1'b1}}};
        end
      end
    end
  end

  // beat flags
  always_ff @(posedge clk) begin
    for (int r = 0; r < REQ; r++) begin
      if (beat_hit[r]) begin
        if (BEATS_PER_ENTRY == 1) begin
          entry_err[write_entry[r]] <= {HALVES{beat_err}};
        end else begin
          entry_err[write_entry[r]][write_half[r]] <= beat_err;
        end
        if (entry_done[r]) entry_last[write_entry[r]] <= beat_last && final_head[r];
      end
    end
  end

  // buffer read
  assign read_choice = round_robin(read_request, read_last_grant);
  assign buf_rd_en   = |read_request;
  assign read_grant  = buf_rd_en ? (REQ'(1) << read_choice) : '0;

  always_comb begin
    buf_rd_addr = '0;
    for (int r = 0; r < REQ; r++) begin
      if (read_grant[r]) buf_rd_addr = read_entry[r];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fill_valid      <= 1'b0;
      read_last_grant <= req_t'(REQ - 1);
    end else begin
      fill_valid <= buf_rd_en;
      if (buf_rd_en) read_last_grant <= read_choice;
    end
  end

  always_ff @(posedge clk) begin
    if (buf_rd_en) begin
      fill_owner <= read_choice;
      fill_entry <= buf_rd_addr;
    end
  end

  // flags are read a cycle late, before the entry can be written again
  assign fill_err  = entry_err[fill_entry];
  assign fill_last = entry_last[fill_entry];

  dpq_ram_1r1w #(
      .DEPTH(BUF_DEPTH),
      .WIDTH(ENTRY_W)
  ) buffer (
      .clk(clk),
      .rd_en(buf_rd_en),
      .rd_addr(buf_rd_addr),
      .rd_data(buf_rd_data),
      .wr_en(buf_wr_en),
      .wr_addr(buf_wr_addr),
      .wr_data(buf_wr_data),
      .wr_mask(buf_wr_mask)
  );

endmodule
