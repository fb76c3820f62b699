module dpq_dsa_modmul
  import dpq_dsa_pkg::*;
(
    input  logic      clk,
    input  dsa_coef_t a,
    input  dsa_coef_t b,
    output dsa_coef_t product
);

  localparam int unsigned SPLIT = 12;
  localparam int unsigned LOW_W = DSA_COEF_W + SPLIT;
  localparam int unsigned HIGH_W = DSA_COEF_W + DSA_COEF_W - SPLIT;
  localparam int unsigned PRODUCT_W = 2 * DSA_COEF_W;
  localparam int unsigned FOLD_W = DSA_COEF_W + 3;
  localparam int unsigned SHIFT = 13;
  localparam int unsigned CARRY_LSB = 10;
  localparam int unsigned TOP_LSB = 20;
  localparam int unsigned SUM_W = DSA_COEF_W + 1;
  localparam logic [FOLD_W-1:0] TWO_Q = FOLD_W'(2 * DSA_Q);

  logic [LOW_W-1:0] low_q;
  logic [HIGH_W-1:0] high_q;
  logic [PRODUCT_W-1:0] full_q;
  logic [DSA_COEF_W-1:0] upper;
  logic [FOLD_W-1:0] folded;
  logic [FOLD_W-1:0] folded_q;
  logic [2:0] excess;
  dsa_coef_t excess_value;
  logic [SUM_W-1:0] excess_less_q;
  dsa_coef_t reduced;
  logic [SUM_W-1:0] reduced_less_q;
  dsa_coef_t product_q;

  // partial products
  always_ff @(posedge clk) begin
    low_q  <= LOW_W'(a) * LOW_W'(b[SPLIT-1:0]);
    high_q <= HIGH_W'(a) * HIGH_W'(b[DSA_COEF_W-1:SPLIT]);
  end

  always_ff @(posedge clk) begin
    full_q <= PRODUCT_W'(low_q) + (PRODUCT_W'(high_q) << SPLIT);
  end

  // fold the upper half u, 2^23 u = (2^13 - 1) u, twice more on u's own top bits, plus 2q to stay
  // positive; the sum lies below 5 * 2^23
  assign upper = full_q[PRODUCT_W-1:DSA_COEF_W];
  assign folded = FOLD_W'(full_q[DSA_COEF_W-1:0]) +
      (FOLD_W'(upper[CARRY_LSB-1:0]) << SHIFT) +
      (FOLD_W'(upper[TOP_LSB-1:CARRY_LSB]) << SHIFT) +
      (FOLD_W'(upper[DSA_COEF_W-1:TOP_LSB]) << SHIFT) + TWO_Q - FOLD_W'(upper) -
      FOLD_W'(upper[DSA_COEF_W-1:CARRY_LSB]) - FOLD_W'(upper[DSA_COEF_W-1:TOP_LSB]);

  always_ff @(posedge clk) begin
    folded_q <= folded;
  end

  // last fold of the three bits above 23, with and without q taken off, below 2q
  assign excess = folded_q[FOLD_W-1:DSA_COEF_W];
  assign excess_value = (DSA_COEF_W'(excess) << SHIFT) - DSA_COEF_W'(excess);
  assign excess_less_q = SUM_W'(excess_value) - SUM_W'(DSA_Q);
  assign reduced = folded_q[DSA_COEF_W-1:0] + excess_value;
  assign reduced_less_q = SUM_W'(folded_q[DSA_COEF_W-1:0]) + excess_less_q;

  always_ff @(posedge clk) begin
    product_q <= reduced_less_q[SUM_W-1] ? reduced : reduced_less_q[DSA_COEF_W-1:0];
  end

  assign product = product_q;

endmodule
