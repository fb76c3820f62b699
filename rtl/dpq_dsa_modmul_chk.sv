`ifndef SYNTHESIS
module dpq_dsa_modmul_chk
  import dpq_dsa_pkg::*;
(
    input logic      clk,
    input dsa_coef_t a,
    input dsa_coef_t b,
    input dsa_coef_t product
);

  localparam int unsigned LATENCY = 4;
  localparam int unsigned PRODUCT_W = 2 * DSA_COEF_W;

  dsa_coef_t a_q[LATENCY];
  dsa_coef_t b_q[LATENCY];
  logic known;
  logic [PRODUCT_W-1:0] exact;
  logic [PRODUCT_W-1:0] expected;

  always_ff @(posedge clk) begin
    a_q[0] <= a;
    b_q[0] <= b;
    for (int stage = 1; stage < LATENCY; stage++) begin
      a_q[stage] <= a_q[stage-1];
      b_q[stage] <= b_q[stage-1];
    end
  end

  // from a random start state the pipeline holds unrelated values until it has filled once
  bit primed = 1'b0;

  initial begin
    repeat (LATENCY) @(posedge clk);
    primed <= 1'b1;
  end

  assign known = primed && !$isunknown({a_q[LATENCY-1], b_q[LATENCY-1]});
  assign exact = PRODUCT_W'(a_q[LATENCY-1]) * PRODUCT_W'(b_q[LATENCY-1]);
  assign expected = exact % PRODUCT_W'(DSA_Q);

  cover_largest_product :
  cover property (@(posedge clk) known && a_q[LATENCY-1] == DSA_COEF_W'(DSA_Q - 1) &&
      b_q[LATENCY-1] == DSA_COEF_W'(DSA_Q - 1));
  cover_zero_operand :
  cover property (@(posedge clk) known && (a_q[LATENCY-1] == '0 || b_q[LATENCY-1] == '0));
  cover_upper_top_bits :
  cover property (@(posedge clk) known && exact[PRODUCT_W-1:PRODUCT_W-3] != '0);

  // immediate, so that the message shows the operands of the failing product
  always_ff @(posedge clk) begin
    if (known) begin
      a_product :
      assert (PRODUCT_W'(product) == expected)
      else
        $error(
            "dsa modmul: %0d * %0d gave %0d, expected %0d",
            a_q[LATENCY-1],
            b_q[LATENCY-1],
            product,
            expected
        );
    end
  end

endmodule

bind dpq_dsa_modmul dpq_dsa_modmul_chk u_chk (
    .clk(clk),
    .a(a),
    .b(b),
    .product(product)
);
`endif
