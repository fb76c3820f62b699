module dpq_dsa_sampler
  import dpq_pkg::STREAM_W;
  import dpq_dsa_pkg::*;
(
    input  logic                clk,
    input  logic                rst_n,
           dpq_dsa_cmd_if.unit  cmd,
           dpq_stream_if.snk    bytes,
    output logic                squeeze_stop,
           dpq_dsa_wr_if.client wr
);

  localparam int unsigned BEAT_BYTES = STREAM_W / 8;
  localparam int unsigned WINDOW_BYTES = 16;
  localparam int unsigned WINDOW_LOAD_MAX = WINDOW_BYTES - BEAT_BYTES;
  localparam int unsigned COUNT_W = $clog2(WINDOW_BYTES + 1);
  localparam int unsigned LANES = DSA_QUAD_COEFS;
  localparam int unsigned REJ_LANES = 3;
  localparam int unsigned CANDIDATE_BYTES = 3;
  localparam int unsigned MERGE_SLOTS = 8;
  localparam int unsigned MERGE_W = $clog2(MERGE_SLOTS);
  localparam int unsigned HELD_MAX = LANES - 1;
  localparam int unsigned HELD_W = $clog2(HELD_MAX + 1);
  localparam int unsigned MASK_BYTES_18 = 9;
  localparam int unsigned MASK_BYTES_20 = 10;
  localparam int unsigned MASK_FIELD_18 = 18;
  localparam int unsigned MASK_FIELD_20 = 20;
  localparam int unsigned MASK_WINDOW_W = 8 * MASK_BYTES_20;
  localparam int unsigned MASK_SUM_W = DSA_COEF_W + 1;
  localparam int unsigned GAMMA1_17 = 1 << 17;
  localparam int unsigned GAMMA1_19 = 1 << 19;
  localparam int unsigned SIGN_BYTES = 8;
  localparam int unsigned BALL_BYTES = DSA_BALL_BLOCKS * DSA_SHAKE256_RATE;
  localparam int unsigned BALL_BEATS = BALL_BYTES / BEAT_BYTES;
  localparam int unsigned BALL_POSITIONS = BALL_BYTES - SIGN_BYTES;
  localparam int unsigned POSITIONS_W = $clog2(BALL_POSITIONS + 1);
  localparam int unsigned BEAT_SHIFT = $clog2(BEAT_BYTES);
  localparam int unsigned BEATS_W = 7;
  localparam int unsigned QUAD_COUNT_W = DSA_QUAD_IDX_W + 1;
  localparam int unsigned FIFO_DEPTH = 4;
  localparam int unsigned FIFO_PTR_W = $clog2(FIFO_DEPTH);
  localparam int unsigned FIFO_COUNT_W = FIFO_PTR_W + 1;
  localparam logic [QUAD_COUNT_W-1:0] LAST_QUAD = QUAD_COUNT_W'(DSA_QUADS - 1);

  typedef enum logic [1:0] {
    STATE_IDLE,
    STATE_SAMPLE,
    STATE_SPILL,
    STATE_DRAIN
  } state_e;

  typedef logic [7:0] byte_t;

  // command registers
  state_e                         state_q;
  logic                           rej_q;
  logic                           mask_q;
  logic                           ball_q;
  logic                           gamma19_q;
  logic      [    DSA_SLOT_W-1:0] slot_q;
  logic      [       BEATS_W-1:0] beats_left_q;
  logic      [   POSITIONS_W-1:0] positions_left_q;
  logic                           signs_loaded_q;
  logic      [  QUAD_COUNT_W-1:0] push_count_q;
  logic      [DSA_QUAD_IDX_W-1:0] pop_count_q;
  logic                           stop_q;
  logic                           done_q;
  logic                           flag_q;

  // byte window
  byte_t     [  WINDOW_BYTES-1:0] window_q;
  byte_t     [  WINDOW_BYTES-1:0] window_shifted;
  byte_t     [  WINDOW_BYTES-1:0] window_beat;
  logic      [       COUNT_W-1:0] window_count_q;
  logic      [       COUNT_W-1:0] take_bytes;
  logic      [       COUNT_W-1:0] insert_at;
  logic      [ MASK_WINDOW_W-1:0] mask_bits;

  // candidate stage
  logic                           cand_valid_q;
  logic      [         LANES-1:0] cand_ok_q;
  dsa_quad_t                      cand_value_q;
  logic      [         LANES-1:0] cand_ok_next;
  dsa_quad_t                      cand_value_next;

  // merge stage, coefficients held back until a quad is full
  logic      [        HELD_W-1:0] held_count_q;
  dsa_coef_t [      HELD_MAX-1:0] held_value_q;
  dsa_coef_t [   MERGE_SLOTS-1:0] merged;
  logic      [       MERGE_W-1:0] merged_count;

  // write queue
  dsa_quad_t [    FIFO_DEPTH-1:0] fifo_q;
  logic      [    FIFO_PTR_W-1:0] fifo_head_q;
  logic      [    FIFO_PTR_W-1:0] fifo_tail_q;
  logic      [  FIFO_COUNT_W-1:0] fifo_count_q;
  dsa_quad_t                      push_data;
  dsa_quad_t                      spill_data;

  logic                           accept;
  logic                           abort_hit;
  logic                           sampling;
  logic                           queue_room;
  logic                           take;
  logic      [               2:0] rej_lanes;
  logic                           beats_open;
  logic                           beat;
  logic                           sample_push;
  logic                           spill_push;
  logic                           push;
  logic                           pop;
  logic                           last_push;
  logic                           sign_take;
  logic                           position_take;
  logic                           last_position;
  logic                           drained;
  logic                           ball_full;

  function automatic dsa_coef_t mask_coefficient(logic [MASK_FIELD_20-1:0] value, logic gamma19);
    logic [MASK_SUM_W-1:0] gamma1;
    logic [MASK_SUM_W-1:0] direct;
    dsa_coef_t wrapped;
    gamma1  = gamma19 ? MASK_SUM_W'(GAMMA1_19) : MASK_SUM_W'(GAMMA1_17);
    direct  = gamma1 - MASK_SUM_W'(value);
    wrapped = dsa_coef_t'(gamma1 + MASK_SUM_W'(DSA_Q) - MASK_SUM_W'(value));
    return direct[MASK_SUM_W-1] ? wrapped : direct[DSA_COEF_W-1:0];
  endfunction

  // command handshake
  assign accept = cmd.valid && cmd.ready;
  assign abort_hit = state_q != STATE_IDLE && cmd.abort;
  assign sampling = state_q == STATE_SAMPLE && !cmd.abort;
  assign cmd.ready = rst_n && state_q == STATE_IDLE && !cmd.abort;
  assign cmd.done = done_q;
  assign cmd.flag = flag_q;
  assign squeeze_stop = stop_q;

  // A take is allowed only while the queue can hold the quad it may complete a cycle later and
  // the one already in the candidate stage. Pops are left out so that wr.ready never reaches the
  // byte side.
  assign queue_room = FIFO_COUNT_W'(fifo_count_q + FIFO_COUNT_W'(cand_valid_q)) <
      FIFO_COUNT_W'(FIFO_DEPTH);

  always_comb begin
    if (window_count_q >= COUNT_W'(3 * CANDIDATE_BYTES)) begin
      rej_lanes = 3'd3;
    end else if (window_count_q >= COUNT_W'(2 * CANDIDATE_BYTES)) begin
      rej_lanes = 3'd2;
    end else if (window_count_q >= COUNT_W'(CANDIDATE_BYTES)) begin
      rej_lanes = 3'd1;
    end else begin
      rej_lanes = 3'd0;
    end
  end

  // bytes taken from the window this cycle
  assign sign_take = ball_q && !signs_loaded_q && window_count_q >= COUNT_W'(SIGN_BYTES);
  assign position_take = ball_q && signs_loaded_q && positions_left_q != '0 && window_count_q != '0;

  always_comb begin
    take_bytes = '0;
    if (rej_q && queue_room) begin
      case (rej_lanes)
        3'd3: take_bytes = COUNT_W'(3 * CANDIDATE_BYTES);
        3'd2: take_bytes = COUNT_W'(2 * CANDIDATE_BYTES);
        3'd1: take_bytes = COUNT_W'(CANDIDATE_BYTES);
        default: take_bytes = '0;
      endcase
    end else if (mask_q && queue_room) begin
      if (gamma19_q && window_count_q >= COUNT_W'(MASK_BYTES_20)) begin
        take_bytes = COUNT_W'(MASK_BYTES_20);
      end else if (!gamma19_q && window_count_q >= COUNT_W'(MASK_BYTES_18)) begin
        take_bytes = COUNT_W'(MASK_BYTES_18);
      end
    end else if (sign_take) begin
      take_bytes = COUNT_W'(SIGN_BYTES);
    end else if (position_take) begin
      take_bytes = COUNT_W'(1);
    end
    if (!sampling) begin
      take_bytes = '0;
    end
  end

  assign take = take_bytes != '0;

  // byte stream, a beat lands above what is left after the take
  assign insert_at = window_count_q - take_bytes;
  assign beats_open = rej_q || beats_left_q != '0;
  assign bytes.ready = rst_n && sampling && beats_open && insert_at <= COUNT_W'(WINDOW_LOAD_MAX);
  assign beat = bytes.valid && bytes.ready;

  assign window_shifted = window_q >> (8 * take_bytes);
  assign window_beat = (8 * WINDOW_BYTES)'(bytes.data) << (8 * insert_at);

  always_ff @(posedge clk) begin
    for (int unsigned position = 0; position < WINDOW_BYTES; position++) begin
      if (beat && COUNT_W'(position) >= insert_at) begin
        window_q[position] <= window_beat[position];
      end else begin
        window_q[position] <= window_shifted[position];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      window_count_q <= '0;
    end else if (accept || abort_hit || state_q != STATE_SAMPLE) begin
      window_count_q <= '0;
    end else begin
      window_count_q <= insert_at + (beat ? COUNT_W'(BEAT_BYTES) : '0);
    end
  end

  // candidates: three-byte values below q, or the four ExpandMask fields of nine or ten bytes
  assign mask_bits = window_q[MASK_BYTES_20-1:0];

  always_comb begin
    cand_ok_next = '0;
    cand_value_next = '0;
    if (mask_q) begin
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        if (gamma19_q) begin
          cand_value_next[lane] =
              mask_coefficient(mask_bits[MASK_FIELD_20*lane+:MASK_FIELD_20], 1'b1);
        end else begin
          cand_value_next[lane] =
              mask_coefficient(MASK_FIELD_20'(mask_bits[MASK_FIELD_18*lane+:MASK_FIELD_18]), 1'b0);
        end
        cand_ok_next[lane] = 1'b1;
      end
    end else begin
      for (int unsigned lane = 0; lane < REJ_LANES; lane++) begin
        cand_value_next[lane] = {
          window_q[CANDIDATE_BYTES*lane+2][6:0],
          window_q[CANDIDATE_BYTES*lane+1],
          window_q[CANDIDATE_BYTES*lane]
        };
        cand_ok_next[lane] = 3'(lane) < rej_lanes && cand_value_next[lane] < dsa_coef_t'(DSA_Q);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      cand_ok_q <= cand_ok_next;
      cand_value_q <= cand_value_next;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cand_valid_q <= 1'b0;
    end else if (accept || abort_hit || state_q != STATE_SAMPLE || last_push) begin
      cand_valid_q <= 1'b0;
    end else begin
      cand_valid_q <= take && !ball_q;
    end
  end

  // merge held coefficients with the accepted candidates, in stream order
  always_comb begin
    merged = '0;
    for (int unsigned slot = 0; slot < HELD_MAX; slot++) begin
      merged[slot] = held_value_q[slot];
    end
    merged_count = MERGE_W'(held_count_q);
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      if (cand_ok_q[lane]) begin
        merged[merged_count] = cand_value_q[lane];
        merged_count = merged_count + 1'b1;
      end
    end
  end

  assign sample_push = state_q == STATE_SAMPLE && cand_valid_q && merged_count >= MERGE_W'(LANES);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_count_q <= '0;
    end else if (accept || abort_hit || state_q != STATE_SAMPLE || last_push) begin
      held_count_q <= '0;
    end else if (cand_valid_q) begin
      held_count_q <= sample_push ? HELD_W'(merged_count - MERGE_W'(LANES)) : HELD_W'(merged_count);
    end
  end

  always_ff @(posedge clk) begin
    if (cand_valid_q) begin
      for (int unsigned slot = 0; slot < HELD_MAX; slot++) begin
        held_value_q[slot] <= sample_push ? merged[LANES+slot] : merged[slot];
      end
    end
  end

  // SampleInBall shuffle
  assign last_position = position_take && sampling && positions_left_q == POSITIONS_W'(1);

  dpq_dsa_sampler_ball u_ball (
      .clk(clk),
      .rst_n(rst_n),
      .start(accept),
      .pset(cmd.cmd.pset),
      .sign_load(sign_take && sampling),
      .sign_bits(window_q[SIGN_BYTES-1:0]),
      .position_valid(position_take && sampling),
      .position(window_q[0]),
      .spill_quad(push_count_q[DSA_QUAD_IDX_W-1:0]),
      .spill_data(spill_data),
      .full(ball_full)
  );

  // write queue, quads leave in order so the pop count is the quad index
  assign spill_push = state_q == STATE_SPILL && !cmd.abort &&
      fifo_count_q < FIFO_COUNT_W'(FIFO_DEPTH);
  assign push = sample_push || spill_push;
  assign push_data = spill_push ? spill_data : merged[LANES-1:0];
  assign last_push = push && push_count_q == LAST_QUAD;

  assign wr.valid = rst_n && fifo_count_q != '0 && !cmd.abort;
  assign wr.slot = slot_q;
  assign wr.quad = pop_count_q;
  assign wr.data = fifo_q[fifo_head_q];
  assign pop = wr.valid && wr.ready;

  always_ff @(posedge clk) begin
    if (push) begin
      fifo_q[fifo_tail_q] <= push_data;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fifo_head_q  <= '0;
      fifo_tail_q  <= '0;
      fifo_count_q <= '0;
      push_count_q <= '0;
      pop_count_q  <= '0;
    end else if (accept || abort_hit) begin
      fifo_head_q  <= '0;
      fifo_tail_q  <= '0;
      fifo_count_q <= '0;
      push_count_q <= '0;
      pop_count_q  <= '0;
    end else begin
      if (push) begin
        fifo_tail_q  <= fifo_tail_q + 1'b1;
        push_count_q <= push_count_q + 1'b1;
      end
      if (pop) begin
        fifo_head_q <= fifo_head_q + 1'b1;
        pop_count_q <= pop_count_q + 1'b1;
      end
      fifo_count_q <= fifo_count_q + FIFO_COUNT_W'(push) - FIFO_COUNT_W'(pop);
    end
  end

  assign drained = fifo_count_q == '0 || (fifo_count_q == FIFO_COUNT_W'(1) && pop);

  // command state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rej_q <= 1'b0;
      mask_q <= 1'b0;
      ball_q <= 1'b0;
      gamma19_q <= 1'b0;
      slot_q <= '0;
    end else if (accept) begin
      rej_q <= cmd.cmd.op == DSA_SMP_REJ_NTT;
      mask_q <= cmd.cmd.op == DSA_SMP_MASK;
      ball_q <= cmd.cmd.op == DSA_SMP_BALL;
      gamma19_q <= dsa_gamma1_19(cmd.cmd.pset);
      slot_q <= cmd.cmd.slot_c;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beats_left_q <= '0;
      positions_left_q <= '0;
      signs_loaded_q <= 1'b0;
    end else if (accept) begin
      if (cmd.cmd.op == DSA_SMP_MASK) begin
        beats_left_q <= BEATS_W'(dsa_z_poly_bytes(cmd.cmd.pset) >> BEAT_SHIFT);
      end else if (cmd.cmd.op == DSA_SMP_BALL) begin
        beats_left_q <= BEATS_W'(BALL_BEATS);
      end else begin
        beats_left_q <= '0;
      end
      positions_left_q <= POSITIONS_W'(BALL_POSITIONS);
      signs_loaded_q   <= 1'b0;
    end else begin
      if (beat && !rej_q) begin
        beats_left_q <= beats_left_q - 1'b1;
      end
      if (position_take && sampling) begin
        positions_left_q <= positions_left_q - 1'b1;
      end
      if (sign_take && sampling) begin
        signs_loaded_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= STATE_IDLE;
      stop_q  <= 1'b0;
      done_q  <= 1'b0;
      flag_q  <= 1'b0;
    end else begin
      // one stop cycle ends the squeeze, and dropping it at once keeps it off the next one
      stop_q <= rej_q && state_q == STATE_SAMPLE && (last_push || cmd.abort);
      done_q <= abort_hit || (state_q == STATE_DRAIN && drained);
      flag_q <= !abort_hit && state_q == STATE_DRAIN && drained && ball_q && !ball_full;

      if (accept) begin
        state_q <= STATE_SAMPLE;
      end else if (abort_hit) begin
        state_q <= STATE_IDLE;
      end else begin
        case (state_q)
          STATE_SAMPLE: begin
            if (last_push) begin
              state_q <= STATE_DRAIN;
            end else if (last_position) begin
              state_q <= STATE_SPILL;
            end
          end
          STATE_SPILL: begin
            if (last_push) begin
              state_q <= STATE_DRAIN;
            end
          end
          STATE_DRAIN: begin
            if (drained) begin
              state_q <= STATE_IDLE;
            end
          end
          default: begin
            state_q <= STATE_IDLE;
          end
        endcase
      end
    end
  end

endmodule
