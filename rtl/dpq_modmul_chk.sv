`ifndef SYNTHESIS
module dpq_modmul_chk
  import dpq_pkg::*;
(
    input logic              clk,
    input logic [COEF_W-1:0] a,
    input logic [COEF_W-1:0] b,
    input logic [COEF_W-1:0] product
);

  localparam int unsigned LATENCY = 3;
  localparam int unsigned PRODUCT_W = 2 * COEF_W;

  logic [COEF_W-1:0] a_q[LATENCY];
  logic [COEF_W-1:0] b_q[LATENCY];
  logic known;
  logic [PRODUCT_W-1:0] expected;
  logic [PRODUCT_W-1:0] exact;
  logic [PRODUCT_W-1:0] estimate;
  logic corrected;

  always_ff @(posedge clk) begin
    a_q[0] <= a;
    b_q[0] <= b;
    for (int stage = 1; stage < LATENCY; stage++) begin
      a_q[stage] <= a_q[stage-1];
      b_q[stage] <= b_q[stage-1];
    end
  end

  // from a random start state both pipelines hold unrelated values until they have filled once
  bit primed = 1'b0;

  initial begin
    repeat (LATENCY) @(posedge clk);
    primed <= 1'b1;
  end

  assign known = primed && !$isunknown({a_q[LATENCY-1], b_q[LATENCY-1]});
  assign expected = ({{COEF_W{1'b0}}, a_q[LATENCY-1]} * {{COEF_W{1'b0}}, b_q[LATENCY-1]}) %
      PRODUCT_W'(Q);

  // the quotient estimate (p >> 10) * 5039 >> 14 is floor(p / q) or one less
  assign exact = {{COEF_W{1'b0}}, a_q[LATENCY-1]} * {{COEF_W{1'b0}}, b_q[LATENCY-1]};
  assign estimate = PRODUCT_W'(((32'(exact) >> 10) * 32'd5039) >> 14);
  assign corrected = exact - estimate * PRODUCT_W'(Q) >= PRODUCT_W'(Q);

  cover_estimate_exact :
  cover property (@(posedge clk) known && !corrected && exact >= PRODUCT_W'(Q));
  cover_estimate_short :
  cover property (@(posedge clk) known && corrected);
  cover_largest_operand :
  cover property (@(posedge clk) known && (a_q[LATENCY-1] == COEF_W'(Q - 1)
      || b_q[LATENCY-1] == COEF_W'(Q - 1)));

  // immediate, so that the message shows the operands of the failing product
  always_ff @(posedge clk) begin
    if (known) begin
      a_product :
      assert ({{COEF_W{1'b0}}, product} == expected)
      else
        $error(
            "modmul: %0d * %0d gave %0d, expected %0d",
            a_q[LATENCY-1],
            b_q[LATENCY-1],
            product,
            expected
        );
    end
  end

endmodule

bind dpq_modmul dpq_modmul_chk u_chk (
    .clk(clk),
    .a(a),
    .b(b),
    .product(product)
);
`endif
