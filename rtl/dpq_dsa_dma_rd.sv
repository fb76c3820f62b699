module dpq_dsa_dma_rd
  import dpq_dsa_pkg::*;
#(
    parameter  int unsigned AXI_DATA_WIDTH = 128,
    localparam int unsigned BEAT_BYTES     = AXI_DATA_WIDTH / 8,
    localparam int unsigned BYTE_COUNT_W   = $clog2(BEAT_BYTES) + 1
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          halt,
    input  logic                          bus_error,
    input  logic     [DSA_AXI_USER_W-1:0] stream_id,
    // read segments
    input  logic                          seg_valid,
    output logic                          seg_ready,
    input  logic     [    DSA_ADDR_W-1:0] seg_addr,
    input  logic     [ DSA_MSG_LEN_W-1:0] seg_len,
    input  logic                          seg_prefix,
    input  logic     [              15:0] seg_prefix_data,
    input  logic                          seg_last,
    // aligned pieces for the packer, bytes from bit 0 up
    output logic                          item_valid,
    input  logic                          item_ready,
    output logic     [AXI_DATA_WIDTH-1:0] item_data,
    output logic     [  BYTE_COUNT_W-1:0] item_bytes,
    output logic                          item_last,
    // an error response on the beat in the response register
    output logic                          fault,
    output dsa_bus_e                      fault_code,
    output logic                          idle,
    output logic                          outstanding,
    output logic     [  DSA_AXI_ID_W-1:0] m_axi_arid,
    output logic     [    DSA_ADDR_W-1:0] m_axi_araddr,
    output logic     [               7:0] m_axi_arlen,
    output logic     [               2:0] m_axi_arsize,
    output logic     [               1:0] m_axi_arburst,
    output logic     [               3:0] m_axi_arcache,
    output logic     [               2:0] m_axi_arprot,
    output logic     [DSA_AXI_USER_W-1:0] m_axi_aruser,
    output logic                          m_axi_arvalid,
    input  logic                          m_axi_arready,
    input  logic     [  DSA_AXI_ID_W-1:0] m_axi_rid,
    input  logic     [AXI_DATA_WIDTH-1:0] m_axi_rdata,
    input  logic     [               1:0] m_axi_rresp,
    input  logic                          m_axi_rlast,
    input  logic                          m_axi_rvalid,
    output logic                          m_axi_rready
);

  // beats, bursts and the read buffer
  localparam int unsigned SHIFT = $clog2(BEAT_BYTES);
  localparam int unsigned LINE_W = DSA_ADDR_W - SHIFT;
  localparam int unsigned BURST_BEATS = DSA_AXI_MAX_BYTES / BEAT_BYTES;
  localparam int unsigned BURST_LOW_W = $clog2(BURST_BEATS);
  localparam int unsigned BURST_W = BURST_LOW_W + 1;
  localparam int unsigned BEATS_W = DSA_MSG_LEN_W + 1 - SHIFT;
  localparam int unsigned BUF_BEATS = 128;
  localparam int unsigned BUF_AW = $clog2(BUF_BEATS);
  localparam int unsigned CREDIT_W = BUF_AW + 1;
  localparam int unsigned READS_W = $clog2(DSA_AXI_MAX_READS + 1);
  localparam logic [READS_W-1:0] READS_MAX = READS_W'(DSA_AXI_MAX_READS);
  localparam int unsigned SEG_DEPTH = 2;
  localparam int unsigned SEG_W = DSA_ADDR_W + DSA_MSG_LEN_W + 1 + 16 + 1;
  localparam int unsigned DESC_DEPTH = 4;
  localparam int unsigned DESC_W = SHIFT + SHIFT + BEATS_W + 1 + 16 + 1;
  localparam int unsigned ITEM_DEPTH = 4;
  localparam int unsigned ITEM_W = AXI_DATA_WIDTH + BYTE_COUNT_W + 1;
  localparam int unsigned ITEM_COUNT_W = $clog2(ITEM_DEPTH + 1);
  localparam logic [BYTE_COUNT_W-1:0] FULL_BEAT = BYTE_COUNT_W'(BEAT_BYTES);
  localparam logic [BYTE_COUNT_W-1:0] PREFIX_BYTES = BYTE_COUNT_W'(2);

  // segment queue
  logic                           seg_empty;
  logic                           seg_full;
  logic                           seg_pop;
  logic [              SEG_W-1:0] seg_head;
  logic [         DSA_ADDR_W-1:0] head_addr;
  logic [      DSA_MSG_LEN_W-1:0] head_len;
  logic                           head_prefix;
  logic [                   15:0] head_prefix_data;
  logic                           head_last;
  logic [$clog2(SEG_DEPTH+1)-1:0] seg_count;

  assign seg_ready = rst_n && !seg_full && !halt;

  dpq_dsa_dma_fifo #(
      .DEPTH(SEG_DEPTH),
      .WIDTH(SEG_W)
  ) seg_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .flush(halt),
      .push(seg_valid && seg_ready),
      .push_data({seg_addr, seg_len, seg_prefix, seg_prefix_data, seg_last}),
      .pop(seg_pop),
      .head(seg_head),
      .empty(seg_empty),
      .full(seg_full),
      .count(seg_count)
  );

  assign {head_addr, head_len, head_prefix, head_prefix_data, head_last} = seg_head;

  // beats of the segment on the bus, none for an empty one
  logic [      SHIFT-1:0] head_offset;
  logic [DSA_MSG_LEN_W:0] head_span;
  logic [    BEATS_W-1:0] head_beats;
  logic [      SHIFT-1:0] head_end_offset;

  assign head_offset = head_addr[SHIFT-1:0];
  assign head_span = (DSA_MSG_LEN_W + 1)'(head_len) + (DSA_MSG_LEN_W + 1)'(head_offset) +
      (DSA_MSG_LEN_W + 1)'(BEAT_BYTES - 1);
  assign head_beats = (head_len == '0) ? '0 : BEATS_W'(head_span >> SHIFT);
  assign head_end_offset = head_offset + head_len[SHIFT-1:0];

  // segment descriptors for the packer side
  logic                            desc_empty;
  logic                            desc_full;
  logic                            desc_pop;
  logic [              DESC_W-1:0] desc_head;
  logic [$clog2(DESC_DEPTH+1)-1:0] desc_count;

  // burst split
  logic                            split_busy;
  logic [              LINE_W-1:0] split_line;
  logic [             BEATS_W-1:0] split_rem;
  logic [             BURST_W-1:0] to_boundary;
  logic [             BURST_W-1:0] next_beats;
  logic [             BURST_W-1:0] burst_beats;
  logic                            burst_final;
  logic                            burst_ready;
  logic                            ar_take;
  logic [             READS_W-1:0] reads_out;
  logic [            CREDIT_W-1:0] reserved;
  logic                            credit_ok;
  logic                            beat_end;
  logic                            ar_valid;
  logic                            buffer_read;

  assign seg_pop = !split_busy && !seg_empty && !desc_full && !halt;

  dpq_dsa_dma_fifo #(
      .DEPTH(DESC_DEPTH),
      .WIDTH(DESC_W)
  ) desc_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .flush(halt),
      .push(seg_pop),
      .push_data({
        head_offset, head_end_offset, head_beats, head_prefix, head_prefix_data, head_last
      }),
      .pop(desc_pop),
      .head(desc_head),
      .empty(desc_empty),
      .full(desc_full),
      .count(desc_count)
  );

  // bursts end on 128-byte lines, so none crosses a 4 KB page
  assign to_boundary = BURST_W'(BURST_BEATS) - BURST_W'(split_line[BURST_LOW_W-1:0]);
  assign next_beats  = (BEATS_W'(to_boundary) < split_rem) ? to_boundary : BURST_W'(split_rem);

  // the burst size is registered, so a burst leaves at most every other cycle
  always_ff @(posedge clk) begin
    burst_beats <= next_beats;
    burst_final <= BEATS_W'(next_beats) == split_rem;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || halt) begin
      burst_ready <= 1'b0;
    end else begin
      burst_ready <= split_busy && !seg_pop && !ar_take;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || halt) begin
      split_busy <= 1'b0;
    end else if (seg_pop) begin
      split_busy <= head_beats != '0;
    end else if (ar_take && burst_final) begin
      split_busy <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (seg_pop) begin
      split_line <= head_addr[DSA_ADDR_W-1:SHIFT];
      split_rem  <= head_beats;
    end else if (ar_take) begin
      split_line <= split_line + LINE_W'(burst_beats);
      split_rem  <= split_rem - BEATS_W'(burst_beats);
    end
  end

  // the buffer space of every burst is held from its address to the packer's read
  assign credit_ok = reserved + CREDIT_W'(burst_beats) <= CREDIT_W'(BUF_BEATS);
  assign ar_take = burst_ready && !halt && !bus_error && credit_ok && reads_out < READS_MAX &&
      (!ar_valid || m_axi_arready);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ar_valid <= 1'b0;
    end else if (ar_take) begin
      ar_valid <= 1'b1;
    end else if (m_axi_arready) begin
      ar_valid <= 1'b0;
    end
  end

  assign m_axi_arvalid = rst_n && ar_valid;

  always_ff @(posedge clk) begin
    if (ar_take) begin
      m_axi_araddr <= {split_line, SHIFT'(0)};
      m_axi_arlen  <= 8'(burst_beats - 1'b1);
      m_axi_aruser <= stream_id;
    end
  end

  assign m_axi_arid    = DSA_ARID;
  assign m_axi_arsize  = 3'(SHIFT);
  assign m_axi_arburst = DSA_AXI_BURST_INCR;
  assign m_axi_arcache = DSA_AXI_CACHE;
  assign m_axi_arprot  = DSA_AXI_PROT;

  // bursts outstanding, from the address register to the last beat
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reads_out <= '0;
    end else if (ar_take && !beat_end) begin
      reads_out <= reads_out + 1'b1;
    end else if (!ar_take && beat_end) begin
      reads_out <= reads_out - 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || halt) begin
      reserved <= '0;
    end else begin
      reserved <= reserved + (ar_take ? CREDIT_W'(burst_beats) : '0) - CREDIT_W'(buffer_read);
    end
  end

  // response register, never stalled because every burst has its space
  logic                      beat_valid;
  logic [AXI_DATA_WIDTH-1:0] beat_data;
  logic [               1:0] beat_resp;
  logic                      beat_last;
  logic                      beat_err;
  logic                      unused_rid;

  assign m_axi_rready = rst_n;
  assign unused_rid   = ^m_axi_rid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_valid <= 1'b0;
    end else begin
      beat_valid <= m_axi_rvalid;
    end
  end

  always_ff @(posedge clk) begin
    beat_data <= m_axi_rdata;
    beat_resp <= m_axi_rresp;
    beat_last <= m_axi_rlast;
  end

  assign beat_end = beat_valid && beat_last;
  assign beat_err = beat_resp[1];
  assign fault = beat_valid && beat_err;
  assign fault_code = (beat_resp == DSA_AXI_RESP_DECERR) ? DSA_BUS_READ_DECERR :
      DSA_BUS_READ_SLVERR;

  // a burst becomes readable once its last beat is in, so no byte of a failing burst leaves
  logic                      buf_wr_en;
  logic [        BUF_AW-1:0] buf_wr_addr;
  logic [        BUF_AW-1:0] buf_rd_addr;
  logic [AXI_DATA_WIDTH-1:0] buf_rd_data;
  logic [       BURST_W-1:0] burst_count;
  logic [      CREDIT_W-1:0] avail;
  logic                      burst_done;

  assign buf_wr_en  = beat_valid && !halt;
  assign burst_done = buf_wr_en && beat_last && !beat_err;

  always_ff @(posedge clk) begin
    if (!rst_n || halt) begin
      buf_wr_addr <= '0;
      burst_count <= '0;
      avail <= '0;
    end else begin
      if (buf_wr_en) begin
        buf_wr_addr <= buf_wr_addr + 1'b1;
        burst_count <= beat_last ? '0 : burst_count + 1'b1;
      end
      avail <= avail + (burst_done ? CREDIT_W'(burst_count) + 1'b1 : '0) - CREDIT_W'(buffer_read);
    end
  end

  dpq_ram_1r1w #(
      .DEPTH(BUF_BEATS),
      .WIDTH(AXI_DATA_WIDTH)
  ) buffer (
      .clk(clk),
      .rd_en(buffer_read),
      .rd_addr(buf_rd_addr),
      .rd_data(buf_rd_data),
      .wr_en(buf_wr_en),
      .wr_addr(buf_wr_addr),
      .wr_data(beat_data),
      .wr_mask('1)
  );

  // piece generator: the prefix, then the segment's beats, or an end marker for an empty stream
  logic [       SHIFT-1:0] desc_lo;
  logic [       SHIFT-1:0] desc_hi;
  logic [     BEATS_W-1:0] desc_beats;
  logic                    desc_prefix;
  logic [            15:0] desc_prefix_data;
  logic                    desc_last;
  logic                    gen_loaded;
  logic                    gen_prefix;
  logic                    gen_first;
  logic [     BEATS_W-1:0] gen_left;
  logic                    item_room;
  logic                    emit_prefix;
  logic                    emit_beat;
  logic                    emit_marker;
  logic                    gen_finish;
  logic                    item_push;
  logic                    item_empty;
  logic                    item_full;
  logic [ITEM_COUNT_W-1:0] item_count;
  logic [      ITEM_W-1:0] item_head;

  // aligner stage
  logic                    align_valid;
  logic                    align_beat;
  logic [       SHIFT-1:0] align_lo;
  logic [BYTE_COUNT_W-1:0] align_bytes;
  logic                    align_last;
  logic [            15:0] align_prefix_data;

  assign {desc_lo, desc_hi, desc_beats, desc_prefix, desc_prefix_data, desc_last} = desc_head;

  assign item_room = ITEM_COUNT_W'(item_count) + ITEM_COUNT_W'(align_valid) <
      ITEM_COUNT_W'(ITEM_DEPTH);
  assign emit_prefix = gen_loaded && gen_prefix && item_room && !halt;
  assign emit_beat = gen_loaded && !gen_prefix && gen_left != '0 && avail != '0 && item_room &&
      !halt;
  assign gen_finish = gen_loaded && !gen_prefix && gen_left == '0 && !halt &&
      (item_room || !(desc_last && !desc_prefix && desc_beats == '0));
  assign emit_marker = gen_finish && desc_last && !desc_prefix && desc_beats == '0;
  assign desc_pop = gen_finish;
  assign buffer_read = emit_beat;

  always_ff @(posedge clk) begin
    if (!rst_n || halt) begin
      gen_loaded <= 1'b0;
      gen_prefix <= 1'b0;
      gen_first <= 1'b0;
      gen_left <= '0;
      buf_rd_addr <= '0;
    end else begin
      if (!gen_loaded && !desc_empty) begin
        gen_loaded <= 1'b1;
        gen_prefix <= desc_prefix;
        gen_first  <= 1'b1;
        gen_left   <= desc_beats;
      end else if (gen_finish) begin
        gen_loaded <= 1'b0;
      end
      if (emit_prefix) gen_prefix <= 1'b0;
      if (emit_beat) begin
        gen_first <= 1'b0;
        gen_left <= gen_left - 1'b1;
        buf_rd_addr <= buf_rd_addr + 1'b1;
      end
    end
  end

  // the beat's byte range, its first byte at the segment address and its end at the length
  logic [       SHIFT-1:0] beat_lo;
  logic [BYTE_COUNT_W-1:0] beat_hi;
  logic                    beat_final;

  assign beat_final = gen_left == BEATS_W'(1);
  assign beat_lo = gen_first ? desc_lo : '0;
  assign beat_hi = (beat_final && desc_hi != '0) ? BYTE_COUNT_W'(desc_hi) : FULL_BEAT;

  always_ff @(posedge clk) begin
    if (!rst_n || halt) begin
      align_valid <= 1'b0;
    end else begin
      align_valid <= emit_prefix || emit_beat || emit_marker;
    end
  end

  always_ff @(posedge clk) begin
    align_beat <= emit_beat;
    align_prefix_data <= desc_prefix_data;
    if (emit_beat) begin
      align_lo <= beat_lo;
      align_bytes <= beat_hi - BYTE_COUNT_W'(beat_lo);
      align_last <= desc_last && beat_final;
    end else if (emit_prefix) begin
      align_lo <= '0;
      align_bytes <= PREFIX_BYTES;
      align_last <= desc_last && gen_left == '0;
    end else begin
      align_lo <= '0;
      align_bytes <= '0;
      align_last <= 1'b1;
    end
  end

  // shift the first byte of the range down to byte 0 and clear the bytes past its end
  logic [AXI_DATA_WIDTH-1:0] align_source;
  logic [AXI_DATA_WIDTH-1:0] align_shifted;
  logic [AXI_DATA_WIDTH-1:0] align_data;

  assign align_source  = align_beat ? buf_rd_data : AXI_DATA_WIDTH'(align_prefix_data);
  assign align_shifted = align_source >> {align_lo, 3'b000};

  always_comb begin
    for (int b = 0; b < BEAT_BYTES; b++) begin
      align_data[8*b+:8] = (BYTE_COUNT_W'(b) < align_bytes) ? align_shifted[8*b+:8] : 8'h00;
    end
  end

  assign item_push = align_valid && !halt;

  dpq_dsa_dma_fifo #(
      .DEPTH(ITEM_DEPTH),
      .WIDTH(ITEM_W)
  ) item_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .flush(halt),
      .push(item_push),
      .push_data({align_data, align_bytes, align_last}),
      .pop(item_valid && item_ready),
      .head(item_head),
      .empty(item_empty),
      .full(item_full),
      .count(item_count)
  );

  assign {item_data, item_bytes, item_last} = item_head;
  assign item_valid = !item_empty && !halt;

  assign idle = seg_empty && !split_busy && desc_empty && !gen_loaded && !align_valid &&
      item_empty && reads_out == '0;
  assign outstanding = reads_out != '0;

  logic unused_count;
  assign unused_count = ^{seg_count, desc_count, item_full};

endmodule
