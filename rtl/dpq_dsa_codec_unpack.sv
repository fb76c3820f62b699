module dpq_dsa_codec_unpack
  import dpq_dsa_pkg::*;
#(
    localparam int unsigned WIDTH_W = 4,
    localparam int unsigned BEATS_W = 6,
    localparam int unsigned RAW_W   = 13
) (
    input  logic                                             clk,
    input  logic                                             rst_n,
    input  logic                                             start,
    input  logic                                             enable,
    input  logic             [       BEATS_W-1:0]            beats,
    input  logic             [       WIDTH_W-1:0]            width,
           dpq_stream_if.snk                                 in,
    input  logic                                             take,
    output logic                                             available,
    output logic             [DSA_QUAD_COEFS-1:0][RAW_W-1:0] raw
);

  // A quad of fields w bits wide is w nibbles, so the window counts in nibbles. A beat is taken
  // while the window has room for it before this cycle's quad leaves, which keeps a 13-bit field
  // quad a cycle.
  localparam int unsigned BEAT_NIBBLES = dpq_pkg::STREAM_W / 4;
  localparam int unsigned WINDOW_NIBBLES = 44;
  localparam int unsigned LOAD_MAX = WINDOW_NIBBLES - BEAT_NIBBLES;
  localparam int unsigned COUNT_W = $clog2(WINDOW_NIBBLES + 1);
  localparam int unsigned ETA2_BITS = 3;
  localparam int unsigned ETA4_BITS = 4;

  logic [  WINDOW_NIBBLES-1:0][3:0] window_q;
  logic [  WINDOW_NIBBLES-1:0][3:0] window_shifted;
  logic [  WINDOW_NIBBLES-1:0][3:0] window_beat;
  logic [  WINDOW_NIBBLES-1:0][3:0] window_next;
  logic [WINDOW_NIBBLES*4-1:0]      window_bits;
  logic [         COUNT_W-1:0]      count_q;
  logic [         COUNT_W-1:0]      take_now;
  logic [         COUNT_W-1:0]      insert_at;
  logic [         BEATS_W-1:0]      beats_left_q;
  logic                             beat_in;

  assign in.ready = rst_n && enable && (count_q <= COUNT_W'(LOAD_MAX)) && (beats_left_q != '0);
  assign beat_in = in.valid && in.ready;
  assign available = count_q >= COUNT_W'(width);
  assign take_now = take ? COUNT_W'(width) : '0;
  assign insert_at = count_q - take_now;
  assign window_shifted = window_q >> (4 * take_now);
  assign window_beat = (WINDOW_NIBBLES * 4)'(in.data) << (4 * insert_at);

  always_comb begin
    for (int unsigned position = 0; position < WINDOW_NIBBLES; position++) begin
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
      count_q <= '0;
      beats_left_q <= '0;
    end else if (start) begin
      count_q <= '0;
      beats_left_q <= beats;
    end else begin
      count_q <= insert_at + (beat_in ? COUNT_W'(BEAT_NIBBLES) : '0);
      beats_left_q <= beats_left_q - BEATS_W'(beat_in);
    end
  end

  // fields, least significant bits first
  assign window_bits = window_q;

  always_comb begin
    for (int unsigned lane = 0; lane < DSA_QUAD_COEFS; lane++) begin
      if (width == WIDTH_W'(ETA2_BITS)) begin
        raw[lane] = RAW_W'(window_bits[lane*ETA2_BITS+:ETA2_BITS]);
      end else if (width == WIDTH_W'(ETA4_BITS)) begin
        raw[lane] = RAW_W'(window_bits[lane*ETA4_BITS+:ETA4_BITS]);
      end else begin
        raw[lane] = window_bits[lane*RAW_W+:RAW_W];
      end
    end
  end

endmodule
