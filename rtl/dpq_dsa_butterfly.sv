module dpq_dsa_butterfly
  import dpq_dsa_pkg::*;
(
    input  logic      clk,
    input  logic      inverse,
    input  logic      pointwise,
    input  dsa_coef_t a,
    input  dsa_coef_t b,
    input  dsa_coef_t c,
    input  dsa_coef_t w,
    output dsa_coef_t lo,
    output dsa_coef_t hi
);

  localparam int unsigned MODMUL_LATENCY = 4;
  localparam int unsigned SUM_W = DSA_COEF_W + 1;
  localparam logic [SUM_W-1:0] Q_WIDE = SUM_W'(DSA_Q);

  logic inverse_q[MODMUL_LATENCY+1];
  dsa_coef_t addend_q[MODMUL_LATENCY+1];
  dsa_coef_t factor_q;
  dsa_coef_t scale_q;
  dsa_coef_t product;
  dsa_coef_t lo_q;
  dsa_coef_t hi_q;

  // each result is formed with and without q in parallel and picked by sign, one adder deep
  function automatic dsa_coef_t mod_add(dsa_coef_t x, dsa_coef_t y);
    dsa_coef_t sum;
    logic [SUM_W-1:0] less_q;
    sum = x + y;
    less_q = SUM_W'(x) + SUM_W'(y) - Q_WIDE;
    return less_q[SUM_W-1] ? sum : less_q[DSA_COEF_W-1:0];
  endfunction

  function automatic dsa_coef_t mod_sub(dsa_coef_t x, dsa_coef_t y);
    logic [SUM_W-1:0] difference;
    dsa_coef_t plus_q;
    difference = SUM_W'(x) - SUM_W'(y);
    plus_q = x - y + DSA_COEF_W'(DSA_Q);
    return difference[SUM_W-1] ? plus_q : difference[DSA_COEF_W-1:0];
  endfunction

  // (x + y) / 2 mod q: an even sum s gives s / 2, an odd one (s + q) / 2 below q, else (s - q) / 2
  function automatic dsa_coef_t mod_half_sum(dsa_coef_t x, dsa_coef_t y);
    logic [SUM_W-1:0] sum;
    logic [SUM_W-1:0] plus_q;
    logic [SUM_W-1:0] less_q;
    sum = SUM_W'(x) + SUM_W'(y);
    plus_q = SUM_W'(x) + SUM_W'(y) + Q_WIDE;
    less_q = SUM_W'(x) + SUM_W'(y) - Q_WIDE;
    if (!sum[0]) return DSA_COEF_W'(sum >> 1);
    if (less_q[SUM_W-1]) return DSA_COEF_W'(plus_q >> 1);
    return DSA_COEF_W'(less_q >> 1);
  endfunction

  // operands
  //   forward: a + w*b, a - w*b
  //   inverse: (a + b) / 2, w * (b - a)
  //   pointwise: c + a*b
  always_ff @(posedge clk) begin
    inverse_q[0] <= inverse && !pointwise;
    if (pointwise) begin
      addend_q[0] <= c;
      factor_q <= a;
      scale_q <= b;
    end else if (inverse) begin
      addend_q[0] <= mod_half_sum(a, b);
      factor_q <= mod_sub(b, a);
      scale_q <= w;
    end else begin
      addend_q[0] <= a;
      factor_q <= b;
      scale_q <= w;
    end

    for (int stage = 1; stage <= MODMUL_LATENCY; stage++) begin
      inverse_q[stage] <= inverse_q[stage-1];
      addend_q[stage]  <= addend_q[stage-1];
    end
  end

  dpq_dsa_modmul u_modmul (
      .clk(clk),
      .a(factor_q),
      .b(scale_q),
      .product(product)
  );

  // sum and difference
  always_ff @(posedge clk) begin
    if (inverse_q[MODMUL_LATENCY]) begin
      lo_q <= addend_q[MODMUL_LATENCY];
      hi_q <= product;
    end else begin
      lo_q <= mod_add(addend_q[MODMUL_LATENCY], product);
      hi_q <= mod_sub(addend_q[MODMUL_LATENCY], product);
    end
  end

  assign lo = lo_q;
  assign hi = hi_q;

endmodule
