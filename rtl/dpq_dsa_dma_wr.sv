module dpq_dsa_dma_wr
  import dpq_dsa_pkg::*;
  import dpq_pkg::STREAM_W;
#(
    parameter int unsigned AXI_DATA_WIDTH = 128
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            halt,
    input  logic                            bus_error,
    input  logic     [  DSA_AXI_USER_W-1:0] stream_id,
    // sigma command
    input  logic                            cmd_valid,
    output logic                            cmd_ready,
    input  logic     [      DSA_ADDR_W-1:0] cmd_addr,
    input  logic     [                15:0] cmd_len,
    output logic                            done,
    // sigma bytes, eight a beat
    input  logic                            in_valid,
    output logic                            in_ready,
    input  logic     [        STREAM_W-1:0] in_data,
    // an error response in the response register
    output logic                            fault,
    output dsa_bus_e                        fault_code,
    output logic                            idle,
    output logic                            outstanding,
    output logic     [    DSA_AXI_ID_W-1:0] m_axi_awid,
    output logic     [      DSA_ADDR_W-1:0] m_axi_awaddr,
    output logic     [                 7:0] m_axi_awlen,
    output logic     [                 2:0] m_axi_awsize,
    output logic     [                 1:0] m_axi_awburst,
    output logic     [                 3:0] m_axi_awcache,
    output logic     [                 2:0] m_axi_awprot,
    output logic     [  DSA_AXI_USER_W-1:0] m_axi_awuser,
    output logic                            m_axi_awvalid,
    input  logic                            m_axi_awready,
    output logic     [  AXI_DATA_WIDTH-1:0] m_axi_wdata,
    output logic     [AXI_DATA_WIDTH/8-1:0] m_axi_wstrb,
    output logic                            m_axi_wlast,
    output logic                            m_axi_wvalid,
    input  logic                            m_axi_wready,
    input  logic     [    DSA_AXI_ID_W-1:0] m_axi_bid,
    input  logic     [                 1:0] m_axi_bresp,
    input  logic                            m_axi_bvalid,
    output logic                            m_axi_bready
);

  // beats, bursts and the data ring
  localparam int unsigned BEAT_BYTES = AXI_DATA_WIDTH / 8;
  localparam int unsigned SHIFT = $clog2(BEAT_BYTES);
  localparam int unsigned ENTRY_BYTES = STREAM_W / 8;
  localparam int unsigned ENTRIES_PER_BEAT = BEAT_BYTES / ENTRY_BYTES;
  localparam int unsigned LINE_BYTES = DSA_AXI_MAX_BYTES;
  localparam int unsigned LINE_LOW_W = $clog2(LINE_BYTES);
  localparam int unsigned BYTES_W = LINE_LOW_W + 1;
  localparam int unsigned ENTRY_COUNT_W = $clog2(LINE_BYTES / ENTRY_BYTES + 1);
  localparam int unsigned BEAT_COUNT_W = $clog2(LINE_BYTES / BEAT_BYTES + 1);
  localparam int unsigned BEAT_BYTES_W = SHIFT + 1;
  localparam int unsigned RING = 2 * LINE_BYTES / ENTRY_BYTES;
  localparam int unsigned RING_W = $clog2(RING);
  localparam int unsigned BURST_DEPTH = 4;
  localparam int unsigned BURST_INFO_W = DSA_ADDR_W + BYTES_W + ENTRY_COUNT_W;
  localparam int unsigned ORDER_DEPTH = 4;
  localparam int unsigned ORDER_W = BEAT_COUNT_W + BEAT_BYTES_W + ENTRY_COUNT_W;
  localparam int unsigned WRITES_W = 4;
  localparam logic [WRITES_W-1:0] WRITES_MAX = WRITES_W'(8);
  localparam int unsigned LEN_W = 16;

  // command and burst assembly
  logic                             active;
  logic [           DSA_ADDR_W-1:0] asm_addr;
  logic [                LEN_W-1:0] asm_left;
  logic [        ENTRY_COUNT_W-1:0] asm_have;
  logic [              BYTES_W-1:0] to_line;
  logic [                LEN_W-1:0] next_left;
  logic [              BYTES_W-1:0] first_bytes;
  logic [              BYTES_W-1:0] next_bytes;
  logic [              BYTES_W-1:0] asm_bytes;
  logic [        ENTRY_COUNT_W-1:0] asm_need;
  logic                             take;
  logic                             burst_push;
  logic                             finish;
  logic [             WRITES_W-1:0] writes_out;

  // data ring
  logic [             STREAM_W-1:0] ring         [RING];
  logic [                 RING_W:0] ring_write;
  logic [                 RING_W:0] ring_read;
  logic [                 RING_W:0] ring_issued;
  logic [                 RING_W:0] ring_count;
  logic                             ring_full;

  // data channel state
  logic                             aw_valid;
  logic                             w_valid;
  logic                             w_take;
  logic                             w_final;
  logic [         BEAT_COUNT_W-1:0] w_beat;
  logic [        ENTRY_COUNT_W-1:0] w_entries;
  logic [        ENTRY_COUNT_W-1:0] w_sent;

  // complete bursts waiting for their address
  logic                             burst_empty;
  logic                             burst_full;
  logic [         BURST_INFO_W-1:0] burst_head;
  logic [           DSA_ADDR_W-1:0] head_addr;
  logic [              BYTES_W-1:0] head_bytes;
  logic [        ENTRY_COUNT_W-1:0] head_entries;
  logic                             aw_take;
  logic [$clog2(BURST_DEPTH+1)-1:0] burst_count;

  assign cmd_ready = rst_n && !active && !halt;

  // bursts end on 128-byte lines, so none crosses a 4 KB page; the size of the next burst is
  // registered, from the command for the first and from the bytes left for the others
  function automatic logic [BYTES_W-1:0] burst_size(logic [LEN_W-1:0] left,
                                                    logic [BYTES_W-1:0] room);
    return (LEN_W'(room) < left) ? room : BYTES_W'(left);
  endfunction

  function automatic logic [ENTRY_COUNT_W-1:0] entries_of(logic [BYTES_W-1:0] bytes);
    return ENTRY_COUNT_W'((bytes + BYTES_W'(ENTRY_BYTES - 1)) >> $clog2(ENTRY_BYTES));
  endfunction

  assign to_line = BYTES_W'(LINE_BYTES) - BYTES_W'(cmd_addr[LINE_LOW_W-1:0]);
  assign next_left = asm_left - LEN_W'(asm_bytes);
  assign first_bytes = burst_size(cmd_len, to_line);
  assign next_bytes = burst_size(next_left, BYTES_W'(LINE_BYTES));

  // bytes offered while halted are taken and dropped
  assign ring_count = ring_write - ring_read;
  assign ring_full = ring_count == (RING_W + 1)'(RING);
  assign in_ready = rst_n && (halt || (active && asm_left != '0 && !ring_full && !burst_full));
  assign take = in_valid && in_ready && !halt;
  assign burst_push = take && asm_have + 1'b1 == asm_need;
  assign finish = active && !halt && asm_left == '0 && burst_empty && writes_out == '0;

  always_ff @(posedge clk) begin
    if (!rst_n || halt) begin
      active   <= 1'b0;
      asm_left <= '0;
      asm_have <= '0;
      done     <= 1'b0;
    end else begin
      done <= finish;
      if (cmd_valid && cmd_ready) begin
        active   <= 1'b1;
        asm_left <= cmd_len;
        asm_have <= '0;
      end else if (finish) begin
        active <= 1'b0;
      end
      if (burst_push) begin
        asm_left <= next_left;
        asm_have <= '0;
      end else if (take) begin
        asm_have <= asm_have + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (cmd_valid && cmd_ready) begin
      asm_addr  <= cmd_addr;
      asm_bytes <= first_bytes;
      asm_need  <= entries_of(first_bytes);
    end else if (burst_push) begin
      asm_addr  <= asm_addr + DSA_ADDR_W'(asm_bytes);
      asm_bytes <= next_bytes;
      asm_need  <= entries_of(next_bytes);
    end
  end

  always_ff @(posedge clk) begin
    if (take) ring[ring_write[RING_W-1:0]] <= in_data;
  end

  dpq_dsa_dma_fifo #(
      .DEPTH(BURST_DEPTH),
      .WIDTH(BURST_INFO_W)
  ) burst_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .flush(halt),
      .push(burst_push),
      .push_data({asm_addr, asm_bytes, asm_need}),
      .pop(aw_take),
      .head(burst_head),
      .empty(burst_empty),
      .full(burst_full),
      .count(burst_count)
  );

  assign {head_addr, head_bytes, head_entries} = burst_head;

  // address channel, a burst leaves only with all of its data in the ring
  logic                    order_empty;
  logic                    order_full;
  logic [BEAT_COUNT_W-1:0] head_beats;
  logic [BEAT_BYTES_W-1:0] head_last_bytes;
  logic [     BYTES_W-1:0] head_span;

  assign head_span = head_bytes + BYTES_W'(BEAT_BYTES - 1);
  assign head_beats = BEAT_COUNT_W'(head_span >> SHIFT);
  assign head_last_bytes = BEAT_BYTES_W'(head_bytes - BYTES_W'({head_beats - 1'b1, SHIFT'(0)}));
  assign aw_take = !burst_empty && !halt && !bus_error && !order_full &&
      writes_out < WRITES_MAX && (!aw_valid || m_axi_awready);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_valid <= 1'b0;
    end else if (aw_take) begin
      aw_valid <= 1'b1;
    end else if (m_axi_awready) begin
      aw_valid <= 1'b0;
    end
  end

  assign m_axi_awvalid = rst_n && aw_valid;

  always_ff @(posedge clk) begin
    if (aw_take) begin
      m_axi_awaddr <= head_addr;
      m_axi_awlen  <= 8'(head_beats - 1'b1);
      m_axi_awuser <= stream_id;
    end
  end

  assign m_axi_awid    = DSA_AWID;
  assign m_axi_awsize  = 3'(SHIFT);
  assign m_axi_awburst = DSA_AXI_BURST_INCR;
  assign m_axi_awcache = DSA_AXI_CACHE;
  assign m_axi_awprot  = DSA_AXI_PROT;

  // the ring's unissued entries are dropped on a halt, issued ones still go out on W
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ring_write  <= '0;
      ring_read   <= '0;
      ring_issued <= '0;
    end else begin
      if (halt) begin
        ring_write <= ring_issued;
      end else if (take) begin
        ring_write <= ring_write + 1'b1;
      end
      if (aw_take) ring_issued <= ring_issued + (RING_W + 1)'(head_entries);
      if (w_take) ring_read <= ring_read + (RING_W + 1)'(w_entries);
    end
  end

  // bursts in address order for the data channel
  logic [ORDER_W-1:0] order_head;
  logic [BEAT_COUNT_W-1:0] order_beats;
  logic [BEAT_BYTES_W-1:0] order_last_bytes;
  logic [ENTRY_COUNT_W-1:0] order_entries;
  logic [$clog2(ORDER_DEPTH+1)-1:0] order_count;

  dpq_dsa_dma_fifo #(
      .DEPTH(ORDER_DEPTH),
      .WIDTH(ORDER_W)
  ) order_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .flush(1'b0),
      .push(aw_take),
      .push_data({head_beats, head_last_bytes, head_entries}),
      .pop(w_take && w_final),
      .head(order_head),
      .empty(order_empty),
      .full(order_full),
      .count(order_count)
  );

  assign {order_beats, order_last_bytes, order_entries} = order_head;

  // data channel
  logic [  AXI_DATA_WIDTH-1:0] w_data;
  logic [AXI_DATA_WIDTH/8-1:0] w_strb;

  assign w_take  = !order_empty && (!w_valid || m_axi_wready);
  assign w_final = w_beat == order_beats - 1'b1;

  // the final beat of a burst may take one ring entry where a wide beat holds two
  always_comb begin
    w_entries = ENTRY_COUNT_W'(ENTRIES_PER_BEAT);
    if (w_final) w_entries = order_entries - w_sent;
  end

  always_comb begin
    for (int b = 0; b < BEAT_BYTES; b++) begin
      w_strb[b] = !w_final || BEAT_BYTES_W'(b) < order_last_bytes;
    end
    for (int e = 0; e < ENTRIES_PER_BEAT; e++) begin
      logic [RING_W-1:0] index;
      index = ring_read[RING_W-1:0] + RING_W'(e);
      w_data[e*STREAM_W+:STREAM_W] = ring[index];
    end
    for (int b = 0; b < BEAT_BYTES; b++) begin
      if (!w_strb[b]) w_data[8*b+:8] = 8'h00;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      w_valid <= 1'b0;
      w_beat  <= '0;
      w_sent  <= '0;
    end else if (w_take) begin
      w_valid <= 1'b1;
      w_beat  <= w_final ? '0 : w_beat + 1'b1;
      w_sent  <= w_final ? '0 : w_sent + ENTRY_COUNT_W'(ENTRIES_PER_BEAT);
    end else if (m_axi_wready) begin
      w_valid <= 1'b0;
    end
  end

  assign m_axi_wvalid = rst_n && w_valid;

  always_ff @(posedge clk) begin
    if (w_take) begin
      m_axi_wdata <= w_data;
      m_axi_wstrb <= w_strb;
      m_axi_wlast <= w_final;
    end
  end

  // response register, never stalled
  logic       resp_valid;
  logic [1:0] resp;
  logic       unused_bid;

  assign m_axi_bready = rst_n;
  assign unused_bid   = ^{m_axi_bid, burst_count, order_count};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      resp_valid <= 1'b0;
    end else begin
      resp_valid <= m_axi_bvalid;
    end
  end

  always_ff @(posedge clk) begin
    resp <= m_axi_bresp;
  end

  assign fault = resp_valid && resp[1];
  assign fault_code = (resp == DSA_AXI_RESP_DECERR) ? DSA_BUS_WRITE_DECERR : DSA_BUS_WRITE_SLVERR;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      writes_out <= '0;
    end else if (aw_take && !resp_valid) begin
      writes_out <= writes_out + 1'b1;
    end else if (!aw_take && resp_valid) begin
      writes_out <= writes_out - 1'b1;
    end
  end

  assign idle = !active && burst_empty && writes_out == '0 && ring_write == ring_read;
  assign outstanding = writes_out != '0;

endmodule
