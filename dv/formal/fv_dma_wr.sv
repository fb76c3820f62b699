module fv_dma_wr
  import dpq_pkg::*;
#(
    parameter  int unsigned NUM_QUEUES     = 4,
    parameter  int unsigned AXI_DATA_WIDTH = 128,
    localparam int unsigned IDS            = 4
) (
    input logic                              clk,
    input logic                              rst_n,
    input logic [ NUM_CTX-1:0]               cmd_valid,
    input logic [ NUM_CTX-1:0][  ADDR_W-1:0] cmd_addr,
    input logic [ NUM_CTX-1:0][   LEN_W-1:0] cmd_len,
    input logic [ NUM_CTX-1:0][ QUEUE_W-1:0] cmd_queue,
    input logic [ NUM_CTX-1:0]               in_valid,
    input logic [ NUM_CTX-1:0][STREAM_W-1:0] in_data,
    input logic [ NUM_CTX-1:0]               ctx_abort,
    input logic                              rec_valid,
    input logic [  ADDR_W-1:0]               rec_addr,
    input logic [ QUEUE_W-1:0]               rec_queue,
    input logic [   REC_W-1:0]               rec_data,
    input logic                              awready,
    input logic                              wready,
    input logic [AXI_ID_W-1:0]               bid,
    input logic [         1:0]               bresp,
    input logic                              bvalid
);

  dpq_dmacmd_if cmd[NUM_CTX] ();
  dpq_stream_if data[NUM_CTX] ();
  dpq_rec_if rec ();

  logic [NUM_CTX-1:0] cmd_ready;
  logic [NUM_CTX-1:0] in_ready;
  logic [NUM_CTX-1:0] ctx_idle;
  logic [NUM_CTX-1:0] ctx_err;
  logic [AXI_ID_W-1:0] awid;
  logic [ADDR_W-1:0] awaddr;
  logic [7:0] awlen;
  logic [2:0] awsize;
  logic [1:0] awburst;
  logic [3:0] awcache;
  logic [2:0] awprot;
  logic [AXI_USER_W-1:0] awuser;
  logic awvalid;
  logic [AXI_DATA_WIDTH-1:0] wdata;
  logic [AXI_DATA_WIDTH/8-1:0] wstrb;
  logic wlast;
  logic wvalid;
  logic bready;

  for (genvar c = 0; c < NUM_CTX; c++) begin : g_ctx
    assign cmd[c].valid = cmd_valid[c];
    assign cmd[c].addr = cmd_addr[c];
    assign cmd[c].len = cmd_len[c];
    assign cmd[c].queue = cmd_queue[c];
    assign cmd_ready[c] = cmd[c].ready;
    assign data[c].valid = in_valid[c];
    assign data[c].data = in_data[c];
    assign data[c].nbytes = STREAM_BYTES_W'(8);
    assign data[c].last = 1'b0;
    assign in_ready[c] = data[c].ready;
  end

  assign rec.valid = rec_valid;
  assign rec.addr  = rec_addr;
  assign rec.queue = rec_queue;
  assign rec.data  = rec_data;

  dpq_dma_wr #(
      .AXI_DATA_WIDTH(AXI_DATA_WIDTH),
      .NUM_QUEUES    (NUM_QUEUES)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .ctx0_cmd     (cmd[0].eng),
      .ctx1_cmd     (cmd[1].eng),
      .ctx0_data    (data[0].snk),
      .ctx1_data    (data[1].snk),
      .ctx_abort    (ctx_abort),
      .ctx_idle     (ctx_idle),
      .ctx_err      (ctx_err),
      .rec          (rec.eng),
      .m_axi_awid   (awid),
      .m_axi_awaddr (awaddr),
      .m_axi_awlen  (awlen),
      .m_axi_awsize (awsize),
      .m_axi_awburst(awburst),
      .m_axi_awcache(awcache),
      .m_axi_awprot (awprot),
      .m_axi_awuser (awuser),
      .m_axi_awvalid(awvalid),
      .m_axi_awready(awready),
      .m_axi_wdata  (wdata),
      .m_axi_wstrb  (wstrb),
      .m_axi_wlast  (wlast),
      .m_axi_wvalid (wvalid),
      .m_axi_wready (wready),
      .m_axi_bid    (bid),
      .m_axi_bresp  (bresp),
      .m_axi_bvalid (bvalid),
      .m_axi_bready (bready)
  );

  logic first = 1'b1;
  always_ff @(posedge clk) first <= 1'b0;

  // write responses only for bursts whose address was taken
  logic [IDS-1:0][5:0] open_bursts;
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_bursts <= '0;
    end else begin
      for (int id = 0; id < IDS; id++) begin
        open_bursts[id] <= open_bursts[id] + 6'(awvalid && awready && awid == AXI_ID_W'(id))
            - 6'(bvalid && bready && bid == AXI_ID_W'(id));
      end
    end
  end

  // commands, records and data as the sequencer and the completion unit give them
  always_comb begin
    if (first) assume (!rst_n);
    assume (!bvalid || (int'(bid) < IDS && open_bursts[bid[1:0]] != '0));
    for (int c = 0; c < NUM_CTX; c++) begin
      assume (int'(cmd_queue[c]) < NUM_QUEUES);
      assume (cmd_addr[c][3:0] == '0);
      assume (cmd_len[c][3:0] == '0 && cmd_len[c] != '0 && cmd_len[c] <= LEN_W'(4096));
      assume (!cmd_valid[c] || !cmd_ready[c] || ctx_idle[c]
              || cmd_queue[c] == dut.u_dma_wr_iso_chk.job_queue[c]);
      assume (1'(c) == dut.u_dma_wr_iso_chk.secret_source[0]
              && dut.u_dma_wr_iso_chk.secret_source[1] == 1'b0
              || in_data[c] != dut.u_dma_wr_iso_chk.secret);
    end
    assume (int'(rec_queue) < NUM_QUEUES);
    assume (rec_addr[3:0] == '0);
    for (int word = 0; word < REC_W / STREAM_W; word++) begin
      assume (dut.u_dma_wr_iso_chk.secret_source == 2'd2
              || rec_data[word*STREAM_W+:STREAM_W] != dut.u_dma_wr_iso_chk.secret);
    end
  end

  // the engine's queues, buffers and pointers against the checker's view of the bus

  localparam int unsigned QW = $clog2(NUM_QUEUES);
  localparam int unsigned REC_SOURCE = 2;
  localparam logic [AXI_ID_W-1:0] CTX_ID[NUM_CTX] = '{AWID_CTX0, AWID_CTX1};

  logic [STREAM_W-1:0] secret;
  logic [1:0] secret_source;
  logic [7:0] order_chk_count;
  logic [2:0] order_head;
  logic w_tail;
  logic rec_tail;
  logic aw_new;
  logic aw_new_rec;
  assign secret = dut.u_dma_wr_iso_chk.secret;
  assign secret_source = dut.u_dma_wr_iso_chk.secret_source;
  assign order_head = dut.u_dma_wr_iso_chk.order_head;
  assign w_tail = wvalid && wlast;
  assign aw_new = dut.u_dma_wr_iso_chk.aw_new;
  assign aw_new_rec = aw_new && dut.u_dma_wr_iso_chk.aw_source == 2'(REC_SOURCE);
  assign rec_tail = wvalid && wlast && dut.u_dma_wr_iso_chk.w_source == 2'(REC_SOURCE);

  function automatic logic clean128(logic [127:0] value);
    return value[63:0] != secret && value[127:64] != secret;
  endfunction

  logic after_reset;
  always_ff @(posedge clk) after_reset <= !rst_n;

  always_comb begin
    if (rst_n && !first) begin
      assert (dut.u_dma_wr_iso_chk.past_valid || after_reset);

      // bursts in address order match the engine's own order queue
      assert (dut.aw_last_grant != 2'd3);
      assert (dut.u_dma_wr_iso_chk.order_count + 4'(aw_new) == 4'(dut.order_fifo.count)
              + 4'(w_tail));
      assert (dut.u_dma_wr_iso_chk.order_tail == order_head + 3'(dut.u_dma_wr_iso_chk.order_count));
      assert (dut.order_fifo.count <= 3'd4);
      assert (dut.order_fifo.empty ? dut.w_beat == '0 : dut.w_beat <= dut.order_last_beat);
      assert (!wvalid || wlast || (!dut.order_fifo.empty
              && dut.order_src == dut.u_dma_wr_iso_chk.w_source && dut.w_beat != '0));
      assert (!wvalid || dut.u_dma_wr_iso_chk.w_source != 2'(REC_SOURCE) || wlast);
      for (int i = 0; i < 8; i++) begin
        if (4'(i) < dut.u_dma_wr_iso_chk.order_count) begin
          assert (dut.u_dma_wr_iso_chk.order[order_head+3'(i)] != 2'd3);
        end
      end
      assert (dut.order_fifo.write_ptr == dut.order_fifo.read_ptr + 2'(dut.order_fifo.count));
      for (int i = 0; i < 4; i++) begin
        if (i < int'(dut.order_fifo.count)) begin
          assert (dut.order_fifo.store[dut.order_fifo.read_ptr+2'(i)][4:3] != 2'd3);
          assert (dut.order_fifo.store[dut.order_fifo.read_ptr+2'(i)][4:3] != 2'(REC_SOURCE)
                  || dut.order_fifo.store[dut.order_fifo.read_ptr+2'(i)][2:0] == '0);
          if (4'(w_tail) + 4'(i) < dut.u_dma_wr_iso_chk.order_count) begin
            assert (dut.u_dma_wr_iso_chk.order[order_head+3'(w_tail)+3'(i)]
                    == dut.order_fifo.store[dut.order_fifo.read_ptr+2'(i)][4:3]);
          end else begin
            assert (dut.u_dma_wr_iso_chk.aw_source
                    == dut.order_fifo.store[dut.order_fifo.read_ptr+2'(i)][4:3]);
          end
        end
      end

      for (int c = 0; c < NUM_CTX; c++) begin
        logic [5:0] queued;
        logic [5:0] filled;
        logic [4:0] stored;
        logic [4:0] sent;
        logic [4:0] unsent;
        logic [3:0] offset;
        // ring entries issued and not yet sent belong to the context's bursts in the order queue
        queued = '0;
        for (int i = 0; i < 4; i++) begin
          if (i < int'(dut.order_fifo.count)
              && dut.order_fifo.store[dut.order_fifo.read_ptr+2'(i)][4:3] == 2'(c)) begin
            queued = queued + 6'(dut.order_fifo.store[dut.order_fifo.read_ptr+2'(i)][2:0]) + 1'b1;
          end
        end
        if (!dut.order_fifo.empty && dut.order_src == 2'(c)) queued = queued - 6'(dut.w_beat);
        stored = dut.ring_write[c] - dut.ring_read[c];
        sent   = dut.ring_issued[c] - dut.ring_read[c];
        unsent = dut.ring_write[c] - dut.ring_issued[c];
        assert ({1'b0, sent} == queued);

        // entries written and not issued are in complete bursts or the burst being filled
        filled = 6'(dut.sink_fill[c]);
        for (int i = 0; i < 4; i++) begin
          if (c == 0 && i < int'(dut.g_ctx[0].burst_fifo.count)) begin
            filled = filled
                + 6'(dut.g_ctx[0].burst_fifo.store[dut.g_ctx[0].burst_fifo.read_ptr+2'(i)][QW+:4]);
          end
          if (c == 1 && i < int'(dut.g_ctx[1].burst_fifo.count)) begin
            filled = filled
                + 6'(dut.g_ctx[1].burst_fifo.store[dut.g_ctx[1].burst_fifo.read_ptr+2'(i)][QW+:4]);
          end
        end
        assert ({1'b0, unsent} == filled);
        assert (stored <= 5'd16);
        assert (sent <= stored);

        // the stored entries of a context that never carried the secret
        if (secret_source != 2'(c)) begin
          for (int entry = 0; entry < 16; entry++) begin
            offset = 4'(entry);
            offset = offset - dut.ring_read[c][3:0];
            if ({1'b0, offset} < stored) assert (clean128(dut.ring[c][entry]));
          end
          if (dut.sink_half[c]) begin
            assert (dut.ring[c][4'(dut.ring_write[c])][63:0] != secret);
          end
        end

        // burst sizes of the stream sink
        if (dut.sink_active[c]) begin
          assert (dut.sink_rem[c] != '0 && dut.sink_rem[c] <= 9'd256);
        end
        if (dut.sink_active[c] && (dut.sink_fill[c] != '0 || dut.sink_half[c])) begin
          if (c == 0) begin
            assert (dut.g_ctx[0].burst_entries == dut.g_ctx[0].next_entries);
            assert (dut.g_ctx[0].burst_final == (9'(dut.g_ctx[0].next_entries) == dut.sink_rem[0]));
            assert (dut.sink_fill[0] < dut.g_ctx[0].burst_entries);
          end else begin
            assert (dut.g_ctx[1].burst_entries == dut.g_ctx[1].next_entries);
            assert (dut.g_ctx[1].burst_final == (9'(dut.g_ctx[1].next_entries) == dut.sink_rem[1]));
            assert (dut.sink_fill[1] < dut.g_ctx[1].burst_entries);
          end
        end
        if (!dut.sink_active[c]) begin
          assert (dut.sink_fill[c] == '0 && !dut.sink_half[c]);
        end

        // queue of every stored command and burst of a busy context
        assert (ctx_idle[c] || int'(dut.u_dma_wr_iso_chk.job_queue[c]) < NUM_QUEUES);
        assert (dut.u_dma_wr_iso_chk.one_job[c]);
        assert (7'(dut.ctx_pending[c]) == 7'(open_bursts[CTX_ID[c][1:0]])
                + 7'(awvalid && awid == CTX_ID[c]) + 7'(dut.resp_valid && dut.resp_id == CTX_ID[c]));
        assert (!dut.sink_active[c] || ctx_idle[c] == 1'b0);
        if (!ctx_idle[c]) begin
          if (dut.sink_active[c]) begin
            assert (dut.sink_queue[c] == QW'(dut.u_dma_wr_iso_chk.job_queue[c]));
          end
        end
      end
      for (int i = 0; i < 4; i++) begin
        if (i < int'(dut.g_ctx[0].cmd_fifo.count)) begin
          assert (dut.g_ctx[0].cmd_fifo.store[dut.g_ctx[0].cmd_fifo.read_ptr+2'(i)][QW-1:0]
                  == QW'(dut.u_dma_wr_iso_chk.job_queue[0]));
        end
        if (i < int'(dut.g_ctx[1].cmd_fifo.count)) begin
          assert (dut.g_ctx[1].cmd_fifo.store[dut.g_ctx[1].cmd_fifo.read_ptr+2'(i)][QW-1:0]
                  == QW'(dut.u_dma_wr_iso_chk.job_queue[1]));
        end
        if (i < int'(dut.g_ctx[0].burst_fifo.count)) begin
          assert (dut.g_ctx[0].burst_fifo.store[dut.g_ctx[0].burst_fifo.read_ptr+2'(i)][QW-1:0]
                  == QW'(dut.u_dma_wr_iso_chk.job_queue[0]));
        end
        if (i < int'(dut.g_ctx[1].burst_fifo.count)) begin
          assert (dut.g_ctx[1].burst_fifo.store[dut.g_ctx[1].burst_fifo.read_ptr+2'(i)][QW-1:0]
                  == QW'(dut.u_dma_wr_iso_chk.job_queue[1]));
        end
      end
      for (int i = 0; i < 4; i++) begin
        if (i < int'(dut.g_ctx[0].cmd_fifo.count)) begin
          assert (dut.g_ctx[0].cmd_fifo.store[dut.g_ctx[0].cmd_fifo.read_ptr+2'(i)][QW+:9] != '0
                  && dut.g_ctx[0].cmd_fifo.store[dut.g_ctx[0].cmd_fifo.read_ptr+2'(i)][QW+:9] <= 9'd256);
        end
        if (i < int'(dut.g_ctx[1].cmd_fifo.count)) begin
          assert (dut.g_ctx[1].cmd_fifo.store[dut.g_ctx[1].cmd_fifo.read_ptr+2'(i)][QW+:9] != '0
                  && dut.g_ctx[1].cmd_fifo.store[dut.g_ctx[1].cmd_fifo.read_ptr+2'(i)][QW+:9] <= 9'd256);
        end
        if (i < int'(dut.g_ctx[0].burst_fifo.count)) begin
          assert (dut.g_ctx[0].burst_fifo.store[dut.g_ctx[0].burst_fifo.read_ptr+2'(i)][QW+:4] != '0
                  && dut.g_ctx[0].burst_fifo.store[dut.g_ctx[0].burst_fifo.read_ptr+2'(i)][QW+:4] <= 4'd8);
        end
        if (i < int'(dut.g_ctx[1].burst_fifo.count)) begin
          assert (dut.g_ctx[1].burst_fifo.store[dut.g_ctx[1].burst_fifo.read_ptr+2'(i)][QW+:4] != '0
                  && dut.g_ctx[1].burst_fifo.store[dut.g_ctx[1].burst_fifo.read_ptr+2'(i)][QW+:4] <= 4'd8);
        end
      end
      assert (dut.g_ctx[0].cmd_fifo.count <= 3'd4 && dut.g_ctx[1].cmd_fifo.count <= 3'd4);
      assert (dut.g_ctx[0].burst_fifo.count <= 3'd4 && dut.g_ctx[1].burst_fifo.count <= 3'd4);
      assert (dut.g_ctx[0].cmd_fifo.write_ptr == dut.g_ctx[0].cmd_fifo.read_ptr
              + 2'(dut.g_ctx[0].cmd_fifo.count));
      assert (dut.g_ctx[1].cmd_fifo.write_ptr == dut.g_ctx[1].cmd_fifo.read_ptr
              + 2'(dut.g_ctx[1].cmd_fifo.count));
      assert (dut.g_ctx[0].burst_fifo.write_ptr == dut.g_ctx[0].burst_fifo.read_ptr
              + 2'(dut.g_ctx[0].burst_fifo.count));
      assert (dut.g_ctx[1].burst_fifo.write_ptr == dut.g_ctx[1].burst_fifo.read_ptr
              + 2'(dut.g_ctx[1].burst_fifo.count));

      // records held by the engine match the records handed over
      begin
        logic [2:0] record_bursts;
        record_bursts = '0;
        for (int i = 0; i < 4; i++) begin
          if (i < int'(dut.order_fifo.count)
              && dut.order_fifo.store[dut.order_fifo.read_ptr+2'(i)][4:3] == 2'(REC_SOURCE)) begin
            record_bursts = record_bursts + 1'b1;
          end
        end
        assert (3'(dut.rec_data_fifo.count) == 3'(dut.rec_addr_fifo.count) + record_bursts);
      end
      assert (dut.rec_addr_fifo.count <= 2'd2 && dut.rec_data_fifo.count <= 2'd2);
      assert (dut.rec_addr_fifo.write_ptr == dut.rec_addr_fifo.read_ptr
              + 1'(dut.rec_addr_fifo.count));
      assert (dut.rec_data_fifo.write_ptr == dut.rec_data_fifo.read_ptr
              + 1'(dut.rec_data_fifo.count));
      assert (dut.u_dma_wr_iso_chk.record_addr_count == 3'(dut.rec_addr_fifo.count)
              + 3'(aw_new_rec));
      assert (dut.u_dma_wr_iso_chk.record_data_count == 3'(dut.rec_data_fifo.count) + 3'(rec_tail));
      assert (dut.u_dma_wr_iso_chk.record_tail == dut.u_dma_wr_iso_chk.record_addr_head
              + 2'(dut.u_dma_wr_iso_chk.record_addr_count));
      assert (dut.u_dma_wr_iso_chk.record_tail == dut.u_dma_wr_iso_chk.record_data_head
              + 2'(dut.u_dma_wr_iso_chk.record_data_count));
      assert (dut.u_dma_wr_iso_chk.record_beat == '0);
      for (int i = 0; i < 2; i++) begin
        if (i < int'(dut.rec_addr_fifo.count)) begin
          assert (dut.rec_addr_fifo.store[dut.rec_addr_fifo.read_ptr+1'(i)] == {
                  dut.u_dma_wr_iso_chk.record_addr[dut.u_dma_wr_iso_chk.record_addr_head+2'(aw_new_rec)+2'(i)][ADDR_W-1:4],
                  QW'(dut.u_dma_wr_iso_chk.record_queue[dut.u_dma_wr_iso_chk.record_addr_head+2'(aw_new_rec)+2'(i)])});
        end
        if (i < int'(dut.rec_data_fifo.count)) begin
          assert (dut.rec_data_fifo.store[dut.rec_data_fifo.read_ptr+1'(i)]
                  == dut.u_dma_wr_iso_chk.record_data[dut.u_dma_wr_iso_chk.record_data_head+2'(rec_tail)+2'(i)]);
        end
      end
      for (int i = 0; i < 4; i++) begin
        logic [1:0] record_offset;
        if (3'(i) < dut.u_dma_wr_iso_chk.record_addr_count) begin
          assert (int'(dut.u_dma_wr_iso_chk.record_queue[dut.u_dma_wr_iso_chk.record_addr_head+2'(i)]) < NUM_QUEUES);
        end
        record_offset = 2'(i);
        record_offset = record_offset - dut.u_dma_wr_iso_chk.record_data_head;
        if (secret_source != 2'(REC_SOURCE)
            && {1'b0, record_offset} < dut.u_dma_wr_iso_chk.record_data_count) begin
          assert (clean128(dut.u_dma_wr_iso_chk.record_data[i][127:0]));
        end
      end
    end
  end

endmodule
