module dpq_dsa_codec_pack #(
    localparam int unsigned WIDTH_W = 5,
    localparam int unsigned GROUP_W = 80,
    localparam int unsigned BEAT_W  = dpq_pkg::STREAM_W
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               start,
    input  logic [WIDTH_W-1:0] width,
    input  logic               push,
    input  logic [GROUP_W-1:0] group,
    output logic               space,
    input  logic               room,
    output logic               beat,
    output logic [ BEAT_W-1:0] beat_data
);

  // a quad of w-bit fields is w nibbles, so the packer counts in nibbles
  localparam int unsigned BEAT_NIBBLES = BEAT_W / 4;
  localparam int unsigned PACK_NIBBLES = 48;
  localparam int unsigned COUNT_W = $clog2(PACK_NIBBLES + 1);
  localparam int unsigned SUM_W = COUNT_W + 1;

  logic [PACK_NIBBLES-1:0][3:0] pack_q;
  logic [PACK_NIBBLES-1:0][3:0] pack_shifted;
  logic [PACK_NIBBLES-1:0][3:0] pack_group;
  logic [PACK_NIBBLES-1:0][3:0] pack_next;
  logic [     COUNT_W-1:0]      count_q;
  logic [     COUNT_W-1:0]      insert_at;

  assign space = SUM_W'(count_q) + SUM_W'(width) <= SUM_W'(PACK_NIBBLES);
  assign beat = room && (count_q >= COUNT_W'(BEAT_NIBBLES));
  assign insert_at = count_q - (beat ? COUNT_W'(BEAT_NIBBLES) : '0);
  assign pack_shifted = beat ? (pack_q >> BEAT_W) : pack_q;
  assign pack_group = (PACK_NIBBLES * 4)'(group) << (4 * insert_at);

  always_comb begin
    for (int unsigned position = 0; position < PACK_NIBBLES; position++) begin
      if (push && (position >= insert_at)) begin
        pack_next[position] = pack_group[position];
      end else begin
        pack_next[position] = pack_shifted[position];
      end
    end
  end

  always_ff @(posedge clk) begin
    pack_q <= pack_next;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      count_q <= '0;
    end else begin
      count_q <= insert_at + (push ? COUNT_W'(width) : '0);
    end
  end

  assign beat_data = pack_q[BEAT_NIBBLES-1:0];

endmodule
