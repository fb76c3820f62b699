module dpq_dsa_codec_lane
  import dpq_dsa_pkg::*;
#(
    localparam int unsigned HIGH_W  = 6,
    localparam int unsigned LOW_W   = 24,
    localparam int unsigned BOUND_W = 18,
    localparam int unsigned LIMIT_W = 4
) (
    input  logic                    clk,
    input  logic                    advance,
    input  logic                    gamma2_32,
    input  logic                    check_norm,
    input  logic                    norm_on_c,
    input  dsa_coef_t               norm_low,
    input  dsa_coef_t               norm_high,
    input  logic                    check_range,
    input  logic      [LIMIT_W-1:0] range_limit,
    input  logic                    check_low,
    input  logic      [BOUND_W-1:0] low_bound,
    input  dsa_coef_t               x,
    input  dsa_coef_t               y,
    input  dsa_coef_t               c,
    output dsa_coef_t               result,
    output logic      [ HIGH_W-1:0] high,
    output logic                    hint,
    output logic                    flag
);

  localparam int unsigned WIDE_W = DSA_COEF_W + 1;

  // stage 1 operands
  dsa_coef_t                x_q;
  dsa_coef_t                y_q;
  dsa_coef_t                c_q;

  // stage 2, d = x - y mod q
  logic        [WIDE_W-1:0] difference;
  dsa_coef_t                difference_wrapped;
  logic                     in_band;
  logic                     over_range;
  dsa_coef_t                d2_q;
  dsa_coef_t                c2_q;
  logic                     flag2_q;

  // stage 3, s = d + c mod q
  dsa_coef_t                sum;
  logic        [WIDE_W-1:0] sum_reduced;
  dsa_coef_t                d3_q;
  dsa_coef_t                s3_q;
  logic                     flag3_q;

  // stages 4 and 5, Decompose of d and s
  logic        [HIGH_W-1:0] high_d;
  logic        [HIGH_W-1:0] high_s;
  logic signed [ LOW_W-1:0] low_d;
  logic signed [ LOW_W-1:0] low_s_unused;
  dsa_coef_t                d4_q;
  dsa_coef_t                d5_q;
  logic                     flag4_q;
  logic                     flag5_q;

  // stage 6, results
  logic                     low_over;
  dsa_coef_t                d6_q;
  logic        [HIGH_W-1:0] high6_q;
  logic                     hint6_q;
  logic                     flag6_q;

  always_ff @(posedge clk) begin
    if (advance) begin
      x_q <= x;
      y_q <= y;
      c_q <= c;
    end
  end

  // modular difference, the norm band [bound, q - bound] and the eta range
  assign difference = WIDE_W'(x_q) - WIDE_W'(y_q);
  assign difference_wrapped = DSA_COEF_W'(WIDE_W'(x_q) - WIDE_W'(y_q) + WIDE_W'(DSA_Q));
  assign in_band = norm_on_c ? (c_q >= norm_low && c_q <= norm_high) :
      (x_q >= norm_low && x_q <= norm_high);
  assign over_range = y_q > DSA_COEF_W'(range_limit);

  always_ff @(posedge clk) begin
    if (advance) begin
      d2_q <= difference[WIDE_W-1] ? difference_wrapped : difference[DSA_COEF_W-1:0];
      c2_q <= c_q;
      flag2_q <= (check_norm && in_band) || (check_range && over_range);
    end
  end

  // modular sum
  assign sum = d2_q + c2_q;
  assign sum_reduced = WIDE_W'(d2_q) + WIDE_W'(c2_q) - WIDE_W'(DSA_Q);

  always_ff @(posedge clk) begin
    if (advance) begin
      d3_q <= d2_q;
      s3_q <= sum_reduced[WIDE_W-1] ? sum : sum_reduced[DSA_COEF_W-1:0];
      flag3_q <= flag2_q;
    end
  end

  // Decompose
  dpq_dsa_codec_decompose #(
      .LOW(1'b1)
  ) u_decompose_d (
      .clk(clk),
      .advance(advance),
      .gamma2_32(gamma2_32),
      .value(d3_q),
      .high(high_d),
      .low(low_d)
  );

  dpq_dsa_codec_decompose #(
      .LOW(1'b0)
  ) u_decompose_s (
      .clk(clk),
      .advance(advance),
      .gamma2_32(gamma2_32),
      .value(s3_q),
      .high(high_s),
      .low(low_s_unused)
  );

  always_ff @(posedge clk) begin
    if (advance) begin
      d4_q <= d3_q;
      d5_q <= d4_q;
      flag4_q <= flag3_q;
      flag5_q <= flag4_q;
    end
  end

  // LowBits norm and MakeHint
  assign low_over = (low_d >= $signed(LOW_W'(low_bound))) || (low_d <= -$signed(LOW_W'(low_bound)));

  always_ff @(posedge clk) begin
    if (advance) begin
      d6_q <= d5_q;
      high6_q <= high_d;
      hint6_q <= high_d != high_s;
      flag6_q <= flag5_q || (check_low && low_over);
    end
  end

  assign result = d6_q;
  assign high   = high6_q;
  assign hint   = hint6_q;
  assign flag   = flag6_q;

endmodule
