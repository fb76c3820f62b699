module dpq_dsa_codec_hints
  import dpq_dsa_pkg::*;
#(
    localparam int unsigned COUNT_W = 12,
    localparam int unsigned ROW_W   = 3,
    localparam int unsigned BEAT_W  = dpq_pkg::STREAM_W,
    localparam int unsigned BEATS_W = 4
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           clear,
    input  logic                           push,
    input  logic      [DSA_QUAD_COEFS-1:0] hints,
    input  logic      [DSA_QUAD_IDX_W-1:0] quad,
    input  logic                           close,
    input  logic      [         ROW_W-1:0] row,
    input  dsa_pset_e                      pset,
    input  logic      [       BEATS_W-1:0] beat,
    output logic      [        BEAT_W-1:0] beat_data,
    output logic      [       COUNT_W-1:0] count
);

  // Positions are kept up to the largest omega. Later hints are only counted, because a count
  // above omega rejects the iteration and its hints are never packed.
  localparam int unsigned KEPT = 80;
  localparam int unsigned ROWS = 8;
  localparam int unsigned BYTES = KEPT + ROWS;
  localparam int unsigned BEAT_BYTES = BEAT_W / 8;
  localparam int unsigned BEAT_SLOTS = 1 << BEATS_W;
  localparam int unsigned RANK_W = 3;
  localparam int unsigned END_MAX = 255;

  logic [                 KEPT-1:0][       7:0] positions_q;
  logic [                 ROWS-1:0][       7:0] ends_q;
  logic [              COUNT_W-1:0]             count_q;
  logic [       DSA_QUAD_COEFS-1:0][RANK_W-1:0] rank;
  logic [       DSA_QUAD_COEFS-1:0][       7:0] packed_position;
  logic [               RANK_W-1:0]             added;
  logic [BEAT_SLOTS*BEAT_BYTES-1:0][       7:0] signature_bytes;

  // hints of the quad packed to the front, in coefficient order
  always_comb begin
    rank = '0;
    packed_position = '0;
    added = '0;
    for (int unsigned lane = 0; lane < DSA_QUAD_COEFS; lane++) begin
      rank[lane] = added;
      added = added + RANK_W'(hints[lane]);
    end
    for (int unsigned slot = 0; slot < DSA_QUAD_COEFS; slot++) begin
      for (int unsigned lane = 0; lane < DSA_QUAD_COEFS; lane++) begin
        if (hints[lane] && (rank[lane] == RANK_W'(slot))) begin
          packed_position[slot] = {quad, 2'(lane)};
        end
      end
    end
  end

  // entry e takes packed hint e - count
  for (genvar entry = 0; entry < KEPT; entry++) begin : g_entry
    logic [COUNT_W-1:0] offset;

    assign offset = COUNT_W'(entry) - count_q;

    always_ff @(posedge clk) begin
      if (!rst_n || clear) begin
        positions_q[entry] <= '0;
      end else if (push && (offset < COUNT_W'(added))) begin
        positions_q[entry] <= packed_position[offset[1:0]];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      count_q <= '0;
      ends_q  <= '0;
    end else begin
      if (push) begin
        count_q <= count_q + COUNT_W'(added);
      end
      if (close) begin
        ends_q[row] <= (count_q > COUNT_W'(END_MAX)) ? 8'(END_MAX) : count_q[7:0];
      end
    end
  end

  // HintBitPack layout: omega position bytes, then k row ends
  always_comb begin
    signature_bytes = '0;
    for (int unsigned index = 0; index < BYTES; index++) begin
      if (index < int'(dsa_omega(pset))) begin
        signature_bytes[index] = positions_q[index];
      end else if (index < int'(dsa_omega(pset)) + int'(dsa_k(pset))) begin
        signature_bytes[index] = ends_q[ROW_W'(index-int'(dsa_omega(pset)))];
      end
    end
  end

  assign beat_data = signature_bytes[beat*BEAT_BYTES+:BEAT_BYTES];
  assign count = count_q;

endmodule
