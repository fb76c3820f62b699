module dpq_dsa_codec
  import dpq_dsa_pkg::*;
(
    input logic                clk,
    input logic                rst_n,
          dpq_dsa_cmd_if.unit  cmd,
          dpq_stream_if.snk    in,
          dpq_stream_if.src    out,
          dpq_dsa_rd_if.client rd_a,
          dpq_dsa_rd_if.client rd_b,
          dpq_dsa_rd_if.client rd_c,
          dpq_dsa_wr_if.client wr
);

  localparam int unsigned STAGES = 6;
  localparam int unsigned QUAD_COUNT_W = DSA_QUAD_IDX_W + 1;
  localparam int unsigned READ_DEPTH = 8;
  localparam int unsigned BEAT_W = dpq_pkg::STREAM_W;
  localparam int unsigned NBYTES_W = dpq_pkg::STREAM_BYTES_W;
  localparam int unsigned BEAT_BYTES = BEAT_W / 8;
  localparam int unsigned BEAT_COUNT_W = 7;
  localparam int unsigned IN_BEATS_W = 6;
  localparam int unsigned UNPACK_WIDTH_W = 4;
  localparam int unsigned WIDTH_W = 5;
  localparam int unsigned GROUP_W = 80;
  localparam int unsigned HIGH_W = 6;
  localparam int unsigned BOUND_W = 18;
  localparam int unsigned LIMIT_W = 4;
  localparam int unsigned RAW_W = 13;
  localparam int unsigned HINT_COUNT_W = 12;
  localparam int unsigned HINT_BEATS_W = 4;
  localparam int unsigned ROW_W = 3;
  localparam int unsigned OMEGA_W = 7;
  localparam int unsigned OUT_W = 1 + NBYTES_W + BEAT_W;
  localparam int unsigned WRITE_W = DSA_QUAD_IDX_W + DSA_QUAD_W;

  // field widths and polynomial sizes in beats
  localparam int unsigned ETA2_BITS = 3;
  localparam int unsigned ETA4_BITS = 4;
  localparam int unsigned T0_BITS = 13;
  localparam int unsigned W1_32_BITS = 4;
  localparam int unsigned W1_88_BITS = 6;
  localparam int unsigned Z_17_BITS = 18;
  localparam int unsigned Z_19_BITS = 20;
  localparam int unsigned ETA2_BEATS = 12;
  localparam int unsigned ETA4_BEATS = 16;
  localparam int unsigned T0_BEATS = 52;
  localparam int unsigned W1_32_BEATS = 16;
  localparam int unsigned W1_88_BEATS = 24;
  localparam int unsigned Z_17_BEATS = 72;
  localparam int unsigned Z_19_BEATS = 80;
  localparam int unsigned T0_OFFSET = 1 << (DSA_D - 1);
  localparam int unsigned GAMMA1_17 = 1 << 17;
  localparam int unsigned GAMMA1_19 = 1 << 19;

  // command
  logic                                         accept;
  logic                                         run;
  logic                                         busy_q;
  logic                                         cut_q;
  logic                                         ready_q;
  logic                                         done_q;
  logic                                         done_flag_q;
  logic                                         flag_q;
  logic                                         op_eta_q;
  logic                                         op_t0_q;
  logic                                         op_w1_q;
  logic                                         op_z_q;
  logic                                         op_hint_q;
  logic                                         op_pack_z_q;
  logic                                         op_pack_hint_q;
  logic                                         op_none_q;
  dsa_pset_e                                    pset_q;
  logic                                         gamma2_32_q;
  logic                                         gamma1_19_q;
  logic        [    DSA_SLOT_W-1:0]             slot_a_q;
  logic        [    DSA_SLOT_W-1:0]             slot_b_q;
  logic        [    DSA_SLOT_W-1:0]             slot_c_q;
  logic        [         ROW_W-1:0]             row_q;
  logic                                         last_q;
  logic        [       WIDTH_W-1:0]             width_q;
  logic        [  BEAT_COUNT_W-1:0]             beats_q;
  logic        [      NBYTES_W-1:0]             tail_q;
  dsa_coef_t                                    base_q;
  dsa_coef_t                                    norm_low_q;
  dsa_coef_t                                    norm_high_q;
  logic        [       BOUND_W-1:0]             low_bound_q;
  logic        [       LIMIT_W-1:0]             range_limit_q;
  logic        [       OMEGA_W-1:0]             omega_q;

  // decoded command
  dsa_cod_op_e                                  cmd_op;
  dsa_pset_e                                    cmd_pset;
  logic        [       WIDTH_W-1:0]             cmd_width;
  logic        [  BEAT_COUNT_W-1:0]             cmd_beats;
  logic        [      NBYTES_W-1:0]             cmd_tail;
  dsa_coef_t                                    cmd_base;
  dsa_coef_t                                    cmd_norm_low;
  logic        [       BOUND_W-1:0]             cmd_low_bound;
  logic        [  BEAT_COUNT_W-1:0]             cmd_hint_bytes;
  logic                                         cmd_known;

  // op groups
  logic                                         unpacks;
  logic                                         packs;
  logic                                         reads_a;
  logic                                         pipelined;
  logic                                         flagged;

  // reads
  dsa_quad_t                                    head_a;
  dsa_quad_t                                    head_b;
  dsa_quad_t                                    head_c;
  logic                                         available_a;
  logic                                         available_b;
  logic                                         available_c;
  logic                                         idle_a;
  logic                                         idle_b;
  logic                                         idle_c;
  logic                                         pop_a;
  logic                                         pop_bc;

  // input
  logic                                         unpack_available;
  logic        [DSA_QUAD_COEFS-1:0][ RAW_W-1:0] raw;

  // pipeline
  logic        [        STAGES-1:0]             valid_q;
  logic        [  QUAD_COUNT_W-1:0]             loaded_q;
  logic        [  QUAD_COUNT_W-1:0]             sunk_q;
  logic                                         source_ready;
  logic                                         sink_ready;
  logic                                         advance;
  logic                                         load;
  logic                                         sink;
  dsa_quad_t                                    lane_x;
  dsa_quad_t                                    lane_y;
  dsa_quad_t                                    lane_c;
  dsa_quad_t                                    result;
  logic        [DSA_QUAD_COEFS-1:0][HIGH_W-1:0] high;
  logic        [DSA_QUAD_COEFS-1:0]             hint;
  logic        [DSA_QUAD_COEFS-1:0]             lane_flag;

  // writes
  logic                                         write_space;
  logic                                         write_empty;
  logic                                         write_valid;
  logic        [       WRITE_W-1:0]             write_entry;

  // stream out
  logic        [       GROUP_W-1:0]             group;
  logic                                         pack_space;
  logic                                         pack_beat;
  logic        [        BEAT_W-1:0]             pack_data;
  logic        [        BEAT_W-1:0]             hint_data;
  logic                                         hint_beat;
  logic        [  BEAT_COUNT_W-1:0]             beats_out_q;
  logic                                         final_beat;
  logic                                         out_push;
  logic        [         OUT_W-1:0]             out_push_data;
  logic                                         out_space;
  logic                                         out_empty;
  logic                                         out_valid;
  logic        [         OUT_W-1:0]             out_entry;

  // hints and end
  logic        [  HINT_COUNT_W-1:0]             hint_count;
  logic                                         finish_normal;
  logic                                         finish_cut;
  logic                                         finish;

  assign accept = cmd.valid && cmd.ready;
  assign run = busy_q && !cut_q;

  // command decode
  assign cmd_op = dsa_cod_op_e'(cmd.cmd.op);
  assign cmd_pset = cmd.cmd.pset;
  assign cmd_hint_bytes = BEAT_COUNT_W'(dsa_omega(cmd_pset)) + BEAT_COUNT_W'(dsa_k(cmd_pset));

  always_comb begin
    cmd_width = '0;
    cmd_beats = '0;
    cmd_tail  = NBYTES_W'(BEAT_BYTES);
    cmd_base  = '0;
    cmd_known = 1'b1;
    unique case (cmd_op)
      DSA_COD_UNPACK_ETA: begin
        cmd_width = (dsa_eta(cmd_pset) == 3'd4) ? WIDTH_W'(ETA4_BITS) : WIDTH_W'(ETA2_BITS);
        cmd_beats = (dsa_eta(cmd_pset) == 3'd4) ? BEAT_COUNT_W'(ETA4_BEATS) :
            BEAT_COUNT_W'(ETA2_BEATS);
        cmd_base = DSA_COEF_W'(dsa_eta(cmd_pset));
      end
      DSA_COD_UNPACK_T0: begin
        cmd_width = WIDTH_W'(T0_BITS);
        cmd_beats = BEAT_COUNT_W'(T0_BEATS);
        cmd_base  = DSA_COEF_W'(T0_OFFSET);
      end
      DSA_COD_W1_ENCODE: begin
        cmd_width = dsa_gamma2_32(cmd_pset) ? WIDTH_W'(W1_32_BITS) : WIDTH_W'(W1_88_BITS);
        cmd_beats = dsa_gamma2_32(cmd_pset) ? BEAT_COUNT_W'(W1_32_BEATS) :
            BEAT_COUNT_W'(W1_88_BEATS);
      end
      DSA_COD_PACK_Z: begin
        cmd_width = dsa_gamma1_19(cmd_pset) ? WIDTH_W'(Z_19_BITS) : WIDTH_W'(Z_17_BITS);
        cmd_beats = dsa_gamma1_19(cmd_pset) ? BEAT_COUNT_W'(Z_19_BEATS) : BEAT_COUNT_W'(Z_17_BEATS);
        cmd_base = dsa_gamma1_19(cmd_pset) ? DSA_COEF_W'(GAMMA1_19) : DSA_COEF_W'(GAMMA1_17);
      end
      DSA_COD_PACK_HINT: begin
        cmd_beats = (cmd_hint_bytes + BEAT_COUNT_W'(BEAT_BYTES - 1)) >> 3;
        cmd_tail  = NBYTES_W'(cmd_hint_bytes - ((cmd_beats - 1'b1) << 3));
      end
      DSA_COD_CHECK_Z, DSA_COD_HINT: ;
      default: cmd_known = 1'b0;
    endcase
  end

  // norm bounds: the band [bound, q - bound] of a coefficient fails
  assign cmd_norm_low = (cmd_op == DSA_COD_HINT) ? (dsa_gamma2_32(
      cmd_pset
  ) ? DSA_COEF_W'(DSA_GAMMA2_32) : DSA_COEF_W'(DSA_GAMMA2_88)) : ((dsa_gamma1_19(
      cmd_pset
  ) ? DSA_COEF_W'(GAMMA1_19) : DSA_COEF_W'(GAMMA1_17)) - DSA_COEF_W'(dsa_beta(
      cmd_pset
  )));
  assign cmd_low_bound = (dsa_gamma2_32(
      cmd_pset
  ) ? BOUND_W'(DSA_GAMMA2_32) : BOUND_W'(DSA_GAMMA2_88)) - BOUND_W'(dsa_beta(
      cmd_pset
  ));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      op_eta_q <= 1'b0;
      op_t0_q <= 1'b0;
      op_w1_q <= 1'b0;
      op_z_q <= 1'b0;
      op_hint_q <= 1'b0;
      op_pack_z_q <= 1'b0;
      op_pack_hint_q <= 1'b0;
      op_none_q <= 1'b0;
      pset_q <= DSA_PSET_44;
      gamma2_32_q <= 1'b0;
      gamma1_19_q <= 1'b0;
      slot_a_q <= '0;
      slot_b_q <= '0;
      slot_c_q <= '0;
      row_q <= '0;
      last_q <= 1'b0;
      width_q <= '0;
      beats_q <= '0;
      tail_q <= '0;
      base_q <= '0;
      norm_low_q <= '0;
      norm_high_q <= '0;
      low_bound_q <= '0;
      range_limit_q <= '0;
      omega_q <= '0;
    end else if (accept) begin
      op_eta_q <= cmd_op == DSA_COD_UNPACK_ETA;
      op_t0_q <= cmd_op == DSA_COD_UNPACK_T0;
      op_w1_q <= cmd_op == DSA_COD_W1_ENCODE;
      op_z_q <= cmd_op == DSA_COD_CHECK_Z;
      op_hint_q <= cmd_op == DSA_COD_HINT;
      op_pack_z_q <= cmd_op == DSA_COD_PACK_Z;
      op_pack_hint_q <= cmd_op == DSA_COD_PACK_HINT;
      op_none_q <= !cmd_known;
      pset_q <= cmd_pset;
      gamma2_32_q <= dsa_gamma2_32(cmd_pset);
      gamma1_19_q <= dsa_gamma1_19(cmd_pset);
      slot_a_q <= cmd.cmd.slot_a;
      slot_b_q <= cmd.cmd.slot_b;
      slot_c_q <= cmd.cmd.slot_c;
      row_q <= cmd.cmd.row;
      last_q <= cmd.cmd.last;
      width_q <= cmd_width;
      beats_q <= cmd_beats;
      tail_q <= cmd_tail;
      base_q <= cmd_base;
      norm_low_q <= cmd_norm_low;
      norm_high_q <= DSA_COEF_W'(DSA_Q) - cmd_norm_low;
      low_bound_q <= cmd_low_bound;
      range_limit_q <= LIMIT_W'(2 * dsa_eta(cmd_pset));
      omega_q <= dsa_omega(cmd_pset);
    end
  end

  assign unpacks = op_eta_q || op_t0_q;
  assign packs = op_w1_q || op_pack_z_q;
  assign reads_a = op_w1_q || op_z_q || op_hint_q || op_pack_z_q;
  assign pipelined = unpacks || reads_a;
  assign flagged = op_eta_q || op_z_q || op_hint_q;

  // scratchpad reads, lane a for every read op, b and c for HINT
  dpq_dsa_codec_reader #(
      .DEPTH(READ_DEPTH)
  ) u_read_a (
      .clk(clk),
      .rst_n(rst_n),
      .start(accept),
      .enable(run && reads_a),
      .slot(slot_a_q),
      .pop(pop_a),
      .head(head_a),
      .available(available_a),
      .idle(idle_a),
      .rd(rd_a)
  );

  dpq_dsa_codec_reader #(
      .DEPTH(READ_DEPTH)
  ) u_read_b (
      .clk(clk),
      .rst_n(rst_n),
      .start(accept),
      .enable(run && op_hint_q),
      .slot(slot_b_q),
      .pop(pop_bc),
      .head(head_b),
      .available(available_b),
      .idle(idle_b),
      .rd(rd_b)
  );

  dpq_dsa_codec_reader #(
      .DEPTH(READ_DEPTH)
  ) u_read_c (
      .clk(clk),
      .rst_n(rst_n),
      .start(accept),
      .enable(run && op_hint_q),
      .slot(slot_c_q),
      .pop(pop_bc),
      .head(head_c),
      .available(available_c),
      .idle(idle_c),
      .rd(rd_c)
  );

  // sk bytes
  dpq_dsa_codec_unpack u_unpack (
      .clk(clk),
      .rst_n(rst_n),
      .start(accept),
      .enable(run && unpacks),
      .beats(IN_BEATS_W'(cmd_beats)),
      .width(UNPACK_WIDTH_W'(width_q)),
      .in(in),
      .take(load && unpacks),
      .available(unpack_available),
      .raw(raw)
  );

  // pipeline, every stage moves together
  assign source_ready = unpacks ? unpack_available :
      (op_hint_q ? (available_a && available_b && available_c) : available_a);
  assign sink_ready = unpacks ? write_space : (packs ? pack_space : 1'b1);
  assign advance = !valid_q[STAGES-1] || sink_ready;
  assign load = run && pipelined && advance && source_ready &&
      (loaded_q != QUAD_COUNT_W'(DSA_QUADS));
  assign sink = run && valid_q[STAGES-1] && sink_ready;
  assign pop_a = load && reads_a;
  assign pop_bc = load && op_hint_q;

  always_ff @(posedge clk) begin
    if (!rst_n || !run) begin
      valid_q <= '0;
    end else if (advance) begin
      valid_q <= {valid_q[STAGES-2:0], load};
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || accept) begin
      loaded_q <= '0;
      sunk_q   <= '0;
      flag_q   <= 1'b0;
    end else begin
      loaded_q <= loaded_q + QUAD_COUNT_W'(load);
      sunk_q   <= sunk_q + QUAD_COUNT_W'(sink);
      if (sink && (lane_flag != '0)) begin
        flag_q <= 1'b1;
      end
    end
  end

  // operands: d = x - y mod q, s = d + c mod q
  always_comb begin
    for (int unsigned lane = 0; lane < DSA_QUAD_COEFS; lane++) begin
      lane_x[lane] = (op_w1_q || op_z_q || op_hint_q) ? head_a[lane] : base_q;
      if (op_hint_q) begin
        lane_y[lane] = head_b[lane];
      end else if (op_pack_z_q) begin
        lane_y[lane] = head_a[lane];
      end else if (unpacks) begin
        lane_y[lane] = DSA_COEF_W'(raw[lane]);
      end else begin
        lane_y[lane] = '0;
      end
      lane_c[lane] = op_hint_q ? head_c[lane] : '0;
    end
  end

  for (genvar lane = 0; lane < DSA_QUAD_COEFS; lane++) begin : g_lane
    dpq_dsa_codec_lane u_lane (
        .clk(clk),
        .advance(advance),
        .gamma2_32(gamma2_32_q),
        .check_norm(op_z_q || op_hint_q),
        .norm_on_c(op_hint_q),
        .norm_low(norm_low_q),
        .norm_high(norm_high_q),
        .check_range(op_eta_q),
        .range_limit(range_limit_q),
        .check_low(op_hint_q),
        .low_bound(low_bound_q),
        .x(lane_x[lane]),
        .y(lane_y[lane]),
        .c(lane_c[lane]),
        .result(result[lane]),
        .high(high[lane]),
        .hint(hint[lane]),
        .flag(lane_flag[lane])
    );
  end

  // scratchpad writes
  dpq_dsa_codec_skid #(
      .WIDTH(WRITE_W)
  ) u_write (
      .clk(clk),
      .rst_n(rst_n),
      .flush(1'b0),
      .trim(cut_q),
      .push(sink && unpacks),
      .push_data({sunk_q[DSA_QUAD_IDX_W-1:0], result}),
      .space(write_space),
      .empty(write_empty),
      .valid(write_valid),
      .data(write_entry),
      .ready(wr.ready)
  );

  assign wr.valid = rst_n && write_valid;
  assign wr.slot  = slot_c_q;
  assign wr.quad  = write_entry[DSA_QUAD_W+:DSA_QUAD_IDX_W];
  assign wr.data  = write_entry[DSA_QUAD_W-1:0];

  // w1Encode and BitPack fields, least significant first
  always_comb begin
    group = '0;
    for (int unsigned lane = 0; lane < DSA_QUAD_COEFS; lane++) begin
      if (op_w1_q) begin
        if (gamma2_32_q) begin
          group[lane*W1_32_BITS+:W1_32_BITS] = high[lane][W1_32_BITS-1:0];
        end else begin
          group[lane*W1_88_BITS+:W1_88_BITS] = high[lane];
        end
      end else if (gamma1_19_q) begin
        group[lane*Z_19_BITS+:Z_19_BITS] = result[lane][Z_19_BITS-1:0];
      end else begin
        group[lane*Z_17_BITS+:Z_17_BITS] = result[lane][Z_17_BITS-1:0];
      end
    end
  end

  dpq_dsa_codec_pack u_pack (
      .clk(clk),
      .rst_n(rst_n),
      .start(accept),
      .width(width_q),
      .push(sink && packs),
      .group(group),
      .space(pack_space),
      .room(run && packs && out_space),
      .beat(pack_beat),
      .beat_data(pack_data)
  );

  // hint positions and counts
  dpq_dsa_codec_hints u_hints (
      .clk(clk),
      .rst_n(rst_n),
      .clear(accept && (cmd_op == DSA_COD_HINT) && cmd.cmd.first),
      .push(sink && op_hint_q),
      .hints(hint),
      .quad(sunk_q[DSA_QUAD_IDX_W-1:0]),
      .close(finish_normal && op_hint_q),
      .row(row_q),
      .pset(pset_q),
      .beat(beats_out_q[HINT_BEATS_W-1:0]),
      .beat_data(hint_data),
      .count(hint_count)
  );

  // output beats
  assign hint_beat  = run && op_pack_hint_q && out_space && (beats_out_q != beats_q);
  assign out_push   = pack_beat || hint_beat;
  assign final_beat = beats_out_q == beats_q - 1'b1;

  always_comb begin
    out_push_data = {1'b0, NBYTES_W'(BEAT_BYTES), pack_data};
    if (op_pack_hint_q) begin
      out_push_data = {final_beat, final_beat ? tail_q : NBYTES_W'(BEAT_BYTES), hint_data};
    end else if (op_w1_q) begin
      out_push_data[OUT_W-1] = final_beat && last_q;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || accept) begin
      beats_out_q <= '0;
    end else begin
      beats_out_q <= beats_out_q + BEAT_COUNT_W'(out_push);
    end
  end

  // An offered beat is withdrawn at abort, because the Keccak unit stops taking beats then.
  dpq_dsa_codec_skid #(
      .WIDTH(OUT_W)
  ) u_out (
      .clk(clk),
      .rst_n(rst_n),
      .flush(cut_q),
      .trim(1'b0),
      .push(out_push),
      .push_data(out_push_data),
      .space(out_space),
      .empty(out_empty),
      .valid(out_valid),
      .data(out_entry),
      .ready(out.ready && !cmd.abort)
  );

  assign out.valid = rst_n && out_valid && !cmd.abort;
  assign out.last = out_entry[OUT_W-1];
  assign out.nbytes = out_entry[BEAT_W+:NBYTES_W];
  assign out.data = out_entry[BEAT_W-1:0];

  // command end
  assign finish_normal = run && (op_none_q ||
      (unpacks && (sunk_q == QUAD_COUNT_W'(DSA_QUADS)) && write_empty) ||
      ((op_z_q || op_hint_q) && (sunk_q == QUAD_COUNT_W'(DSA_QUADS))) ||
      ((packs || op_pack_hint_q) && (beats_out_q == beats_q) && out_empty));
  assign finish_cut = busy_q && cut_q && idle_a && idle_b && idle_c && write_empty;
  assign finish = finish_normal || finish_cut;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy_q <= 1'b0;
      cut_q <= 1'b0;
      ready_q <= 1'b0;
      done_q <= 1'b0;
      done_flag_q <= 1'b0;
    end else begin
      done_q <= finish;
      if (finish) begin
        // an aborted check never passes
        done_flag_q <= flagged && (flag_q || cut_q ||
            (op_hint_q && last_q && (hint_count > HINT_COUNT_W'(omega_q))));
      end
      if (accept) begin
        busy_q  <= 1'b1;
        cut_q   <= 1'b0;
        ready_q <= 1'b0;
      end else if (finish) begin
        busy_q  <= 1'b0;
        cut_q   <= 1'b0;
        ready_q <= 1'b1;
      end else begin
        ready_q <= !busy_q;
        if (busy_q && cmd.abort) begin
          cut_q <= 1'b1;
        end
      end
    end
  end

  assign cmd.ready = rst_n && ready_q && !cmd.abort;
  assign cmd.done  = rst_n && done_q;
  assign cmd.flag  = done_flag_q;

endmodule
