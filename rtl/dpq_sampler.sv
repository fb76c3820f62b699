module dpq_sampler
  import dpq_pkg::*;
(
    input  logic              clk,
    input  logic              rst_n,
           dpq_cmd_if.unit    cmd,
           dpq_stream_if.snk  bytes,
           dpq_spad_if.client spad,
    output logic              squeeze_stop,
    input  logic              spad_wr_idle
);

  localparam int unsigned BEAT_BYTES = STREAM_W / 8;
  localparam int unsigned WINDOW_BYTES = 20;
  localparam int unsigned WINDOW_LOAD_MAX = WINDOW_BYTES - BEAT_BYTES;
  localparam int unsigned COUNT_W = $clog2(WINDOW_BYTES + 1);
  localparam int unsigned NTT_TAKE = 6;
  localparam int unsigned SHAKE128_BLOCK_BYTES = 168;
  localparam int unsigned BLOCK_TAKES = SHAKE128_BLOCK_BYTES / NTT_TAKE;
  localparam int unsigned BLOCK_TAKE_W = $clog2(BLOCK_TAKES);
  localparam int unsigned CBD2_TAKE = 2;
  localparam int unsigned CBD3_TAKE = 3;
  localparam int unsigned BEATS_W = 5;
  localparam int unsigned CBD2_BEATS = 64 * 2 / BEAT_BYTES;
  localparam int unsigned CBD3_BEATS = 64 * 3 / BEAT_BYTES;
  localparam int unsigned INDEX_W = SADDR_W + 1;
  localparam int unsigned ETA_MAX = 3;

  // command registers
  logic                                   busy_q;
  logic                                   ready_q;
  logic                                   ntt_q;
  logic                                   eta3_q;
  logic                                   ctx_q;
  logic [      SLOT_W-1:0]                slot_q;
  logic                                   ended_q;
  logic                                   cut_q;
  logic                                   stop_q;
  logic                                   done_q;
  logic                                   done_wait_q;
  logic                                   done_ctx_q;
  logic [     BEATS_W-1:0]                beats_left_q;
  logic [     INDEX_W-1:0]                index_q;
  logic [BLOCK_TAKE_W-1:0]                block_take_q;

  // byte window
  logic [WINDOW_BYTES-1:0][          7:0] window_q;
  logic [WINDOW_BYTES-1:0][          7:0] window_shifted;
  logic [WINDOW_BYTES-1:0][          7:0] window_beat;
  logic [WINDOW_BYTES-1:0][          7:0] window_next;
  logic [     COUNT_W-1:0]                window_count_q;
  logic [     COUNT_W-1:0]                take_bytes;
  logic [     COUNT_W-1:0]                take_now;
  logic [     COUNT_W-1:0]                insert_at;

  // candidate stage
  logic                                   cand_valid_q;
  logic                                   cand_block_end_q;
  logic [       LANES-1:0]                cand_ok_q;
  logic [       LANES-1:0][   COEF_W-1:0] cand_value_q;
  logic [       LANES-1:0]                cand_ok_next;
  logic [       LANES-1:0][   COEF_W-1:0] cand_value_next;
  logic [       LANES-1:0][2*ETA_MAX-1:0] cbd_bits;
  logic [       LANES-1:0][          1:0] ones_x;
  logic [       LANES-1:0][          1:0] ones_y;

  // write stage
  logic                                   wr_valid_q;
  logic [       LANES-1:0]                wr_en_q;
  logic [       LANES-1:0][  SADDR_W-1:0] wr_addr_q;
  logic [       LANES-1:0][   COEF_W-1:0] wr_data_q;
  logic [       LANES-1:0]                lane_en;
  logic [       LANES-1:0][  SADDR_W-1:0] lane_addr;
  logic [     INDEX_W-1:0]                index_next;

  logic                                   accept_cmd;
  logic                                   beat_in;
  logic                                   wr_free;
  logic                                   cand_free;
  logic                                   run;
  logic                                   take;
  logic                                   load_write;
  logic                                   reach_full;
  logic                                   reach_end;
  logic                                   finish;

  assign accept_cmd = cmd.valid && ready_q;
  assign wr_free = !wr_valid_q || spad.wr_ready;
  assign cand_free = !cand_valid_q || wr_free;
  assign run = busy_q && !ended_q && !cut_q;
  assign take_bytes = ntt_q ? COUNT_W'(NTT_TAKE) : (eta3_q ? COUNT_W'(CBD3_TAKE) : COUNT_W'(CBD2_TAKE));
  assign take = run && cand_free && (window_count_q >= take_bytes);
  assign take_now = take ? take_bytes : '0;
  assign load_write = run && cand_valid_q && wr_free;
  assign finish = busy_q && (ended_q || cut_q) && wr_free;

  // byte stream
  assign bytes.ready = run && !stop_q && (window_count_q <= COUNT_W'(WINDOW_LOAD_MAX)) &&
      (ntt_q || (beats_left_q != '0));
  assign beat_in = bytes.valid && bytes.ready;

  assign insert_at = window_count_q - take_now;
  assign window_shifted = window_q >> (8 * take_now);
  assign window_beat = (WINDOW_BYTES * 8)'(bytes.data) << (8 * insert_at);

  always_comb begin
    for (int unsigned position = 0; position < WINDOW_BYTES; position++) begin
      if (beat_in && (position >= insert_at)) begin
        window_next[position] = window_beat[position];
      end else begin
        window_next[position] = window_shifted[position];
      end
    end
  end

  always_ff @(posedge clk) begin
    window_q <= window_next;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      window_count_q <= '0;
      beats_left_q   <= '0;
    end else if (accept_cmd) begin
      window_count_q <= '0;
      if (cmd.cmd.eta == 2'(ETA_MAX)) begin
        beats_left_q <= BEATS_W'(CBD3_BEATS);
      end else begin
        beats_left_q <= BEATS_W'(CBD2_BEATS);
      end
    end else if (finish) begin
      window_count_q <= '0;
    end else begin
      window_count_q <= window_count_q - take_now + (beat_in ? COUNT_W'(BEAT_BYTES) : '0);
      if (beat_in && !ntt_q) begin
        beats_left_q <= beats_left_q - 1'b1;
      end
    end
  end

  // candidates
  always_comb begin
    cand_ok_next = '1;
    cand_value_next = '0;
    cbd_bits = '0;
    ones_x = '0;
    ones_y = '0;
    if (ntt_q) begin
      for (int unsigned lane = 0; lane < LANES; lane += 2) begin
        cand_value_next[lane]   = {window_q[3*lane/2+1][3:0], window_q[3*lane/2]};
        cand_value_next[lane+1] = {window_q[3*lane/2+2], window_q[3*lane/2+1][7:4]};
      end
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        cand_ok_next[lane] = cand_value_next[lane] < COEF_W'(Q);
      end
    end else begin
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        if (eta3_q) begin
          cbd_bits[lane] = 6'({window_q[2], window_q[1], window_q[0]} >> (2 * ETA_MAX * lane));
          ones_x[lane]   = 2'(cbd_bits[lane][0]) + 2'(cbd_bits[lane][1]) + 2'(cbd_bits[lane][2]);
          ones_y[lane]   = 2'(cbd_bits[lane][3]) + 2'(cbd_bits[lane][4]) + 2'(cbd_bits[lane][5]);
        end else begin
          cbd_bits[lane] = 6'({window_q[1], window_q[0]} >> (4 * lane));
          ones_x[lane]   = 2'(cbd_bits[lane][0]) + 2'(cbd_bits[lane][1]);
          ones_y[lane]   = 2'(cbd_bits[lane][2]) + 2'(cbd_bits[lane][3]);
        end
        if (ones_x[lane] >= ones_y[lane]) begin
          cand_value_next[lane] = COEF_W'(ones_x[lane] - ones_y[lane]);
        end else begin
          cand_value_next[lane] = COEF_W'(Q) - COEF_W'(ones_y[lane] - ones_x[lane]);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      cand_ok_q <= cand_ok_next;
      cand_value_q <= cand_value_next;
    end
  end

  // takes within the current SHAKE128 block
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      block_take_q <= '0;
      cand_block_end_q <= 1'b0;
    end else if (accept_cmd) begin
      block_take_q <= '0;
      cand_block_end_q <= 1'b0;
    end else if (take) begin
      block_take_q <= (block_take_q == BLOCK_TAKE_W'(BLOCK_TAKES - 1)) ? '0 : block_take_q + 1'b1;
      cand_block_end_q <= block_take_q == BLOCK_TAKE_W'(BLOCK_TAKES - 1);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cand_valid_q <= 1'b0;
    end else if (accept_cmd || finish) begin
      cand_valid_q <= 1'b0;
    end else if (take) begin
      cand_valid_q <= 1'b1;
    end else if (load_write || ended_q || cut_q) begin
      cand_valid_q <= 1'b0;
    end
  end

  // coefficient indices and write lanes
  always_comb begin
    logic [INDEX_W-1:0] running;
    running = index_q;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      lane_en[lane] = cand_ok_q[lane] && (running < INDEX_W'(N));
      if (ntt_q) begin
        lane_addr[lane] = ntt_addr(running[SADDR_W-1:0]);
      end else begin
        lane_addr[lane] = running[SADDR_W-1:0];
      end
      running = running + INDEX_W'(cand_ok_q[lane]);
    end
    index_next = running;
  end

  assign reach_full = index_next >= INDEX_W'(N);

  // SampleNTT runs to the end of the block that completes the polynomial, so that its length
  // follows the block count alone and not where the 256th coefficient falls in the block
  assign reach_end  = ntt_q ? (reach_full && cand_block_end_q) : reach_full;

  always_ff @(posedge clk) begin
    if (load_write) begin
      wr_en_q   <= lane_en;
      wr_addr_q <= lane_addr;
      wr_data_q <= cand_value_q;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_valid_q <= 1'b0;
    end else if (load_write) begin
      wr_valid_q <= 1'b1;
    end else if (spad.wr_ready) begin
      wr_valid_q <= 1'b0;
    end
  end

  assign spad.wr_valid = wr_valid_q;
  assign spad.wr_part = ctx_q;
  assign spad.wr_slot = slot_q;
  assign spad.wr_en = wr_en_q;
  assign spad.wr_addr = wr_addr_q;
  assign spad.wr_data = wr_data_q;

  assign spad.rd_valid = 1'b0;
  assign spad.rd_part = 1'b0;
  assign spad.rd_slot = '0;
  assign spad.rd_addr = '0;

  // command control
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ntt_q  <= 1'b0;
      eta3_q <= 1'b0;
      ctx_q  <= 1'b0;
      slot_q <= '0;
    end else if (accept_cmd) begin
      ntt_q  <= cmd.cmd.op == SMP_NTT;
      eta3_q <= cmd.cmd.eta == 2'(ETA_MAX);
      ctx_q  <= cmd.cmd.ctx;
      slot_q <= cmd.cmd.slot_a;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy_q <= 1'b0;
      ready_q <= 1'b0;
      ended_q <= 1'b0;
      cut_q <= 1'b0;
      stop_q <= 1'b0;
      index_q <= '0;
      done_q <= 1'b0;
      done_wait_q <= 1'b0;
      done_ctx_q <= 1'b0;
    end else begin
      // done waits until the scratchpad has put every accepted write into its bank
      done_q <= done_wait_q && spad_wr_idle;
      if (finish) begin
        done_wait_q <= 1'b1;
      end else if (spad_wr_idle) begin
        done_wait_q <= 1'b0;
      end
      if (finish) begin
        done_ctx_q <= ctx_q;
      end

      if (accept_cmd) begin
        busy_q  <= 1'b1;
        ready_q <= 1'b0;
        ended_q <= 1'b0;
        cut_q   <= 1'b0;
        stop_q  <= 1'b0;
        index_q <= '0;
      end else if (finish) begin
        busy_q  <= 1'b0;
        ready_q <= 1'b0;
      end else begin
        ready_q <= !busy_q && !done_wait_q && !done_q;
        if (load_write) begin
          index_q <= reach_full ? INDEX_W'(N) : index_next;
          if (reach_end) begin
            ended_q <= 1'b1;
            stop_q  <= stop_q || ntt_q;
          end
        end
        if (busy_q && !ended_q && cmd.abort[ctx_q]) begin
          cut_q  <= 1'b1;
          stop_q <= stop_q || ntt_q;
        end
      end
    end
  end

  // The stop level is held from the end of the last block (or an abort cut) until the next command
  // is taken, so the keccak sees it however late it samples it.
  assign squeeze_stop = stop_q;
  assign cmd.ready = ready_q;
  assign cmd.done = done_q;
  assign cmd.done_ctx = done_ctx_q;
  assign cmd.done_flag = 1'b0;

endmodule
