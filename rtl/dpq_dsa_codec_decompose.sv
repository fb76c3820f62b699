module dpq_dsa_codec_decompose
  import dpq_dsa_pkg::*;
#(
    parameter  bit          LOW    = 1'b1,
    localparam int unsigned HIGH_W = 6,
    localparam int unsigned LOW_W  = 24
) (
    input  logic                     clk,
    input  logic                     advance,
    input  logic                     gamma2_32,
    input  dsa_coef_t                value,
    output logic        [HIGH_W-1:0] high,
    output logic signed [ LOW_W-1:0] low
);

  // The quotient by 2 gamma2 is taken from the value rounded up to a multiple of 128, times a
  // scaled reciprocal of 2 gamma2, rounded at the shift. This is exact for every value below q.
  localparam int unsigned COARSE_SHIFT = 7;
  localparam int unsigned COARSE_W = DSA_COEF_W - COARSE_SHIFT;
  localparam int unsigned PRODUCT_W = 30;
  localparam int unsigned SCALE_32 = 1025;
  localparam int unsigned SCALE_88 = 11275;
  localparam int unsigned SHIFT_32 = 22;
  localparam int unsigned SHIFT_88 = 24;
  localparam int unsigned TWO_GAMMA2_32 = 2 * DSA_GAMMA2_32;
  localparam int unsigned TWO_GAMMA2_88 = 2 * DSA_GAMMA2_88;

  // quotient (q - 1) / (2 gamma2), the corner of FIPS 204 Algorithm 36
  localparam int unsigned CORNER_32 = 16;
  localparam int unsigned CORNER_88 = 44;

  logic [COARSE_W-1:0] coarse;
  logic                partial;
  logic [  HIGH_W-1:0] quotient_32;
  logic [  HIGH_W-1:0] quotient_88;
  logic [  HIGH_W-1:0] quotient;
  logic [  HIGH_W-1:0] quotient_q;
  logic                corner;
  logic [  HIGH_W-1:0] high_next;

  // quotient
  assign coarse = value[DSA_COEF_W-1:COARSE_SHIFT];
  assign partial = value[COARSE_SHIFT-1:0] != '0;
  assign quotient_32 = HIGH_W'((PRODUCT_W'(coarse) * PRODUCT_W'(SCALE_32) +
                                (partial ? PRODUCT_W'(SCALE_32) : '0) +
                                (PRODUCT_W'(1) << (SHIFT_32 - 1))) >> SHIFT_32);
  assign quotient_88 = HIGH_W'((PRODUCT_W'(coarse) * PRODUCT_W'(SCALE_88) +
                                (partial ? PRODUCT_W'(SCALE_88) : '0) +
                                (PRODUCT_W'(1) << (SHIFT_88 - 1))) >> SHIFT_88);
  assign quotient = gamma2_32 ? quotient_32 : quotient_88;

  always_ff @(posedge clk) begin
    if (advance) begin
      quotient_q <= quotient;
    end
  end

  // the corner quotient gives high 0 and takes one more off the low part
  assign corner = gamma2_32 ? (quotient_q == HIGH_W'(CORNER_32)) :
      (quotient_q == HIGH_W'(CORNER_88));
  assign high_next = corner ? '0 : quotient_q;

  always_ff @(posedge clk) begin
    if (advance) begin
      high <= high_next;
    end
  end

  // low part
  if (LOW) begin : g_low
    dsa_coef_t               value_q;
    logic signed [LOW_W-1:0] multiple;
    logic signed [LOW_W-1:0] low_next;

    always_ff @(posedge clk) begin
      if (advance) begin
        value_q <= value;
      end
    end

    assign multiple = gamma2_32 ? LOW_W'(quotient_q) * LOW_W'(TWO_GAMMA2_32) :
        LOW_W'(quotient_q) * LOW_W'(TWO_GAMMA2_88);
    assign low_next = LOW_W'(value_q) - multiple - LOW_W'(corner);

    always_ff @(posedge clk) begin
      if (advance) begin
        low <= low_next;
      end
    end
  end else begin : g_no_low
    assign low = '0;
  end

endmodule
