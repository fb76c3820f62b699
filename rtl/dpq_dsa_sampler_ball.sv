module dpq_dsa_sampler_ball
  import dpq_dsa_pkg::*;
#(
    localparam int unsigned SIGN_BITS  = 64,
    localparam int unsigned POSITION_W = 8
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           start,
    input  dsa_pset_e                      pset,
    input  logic                           sign_load,
    input  logic      [     SIGN_BITS-1:0] sign_bits,
    input  logic                           position_valid,
    input  logic      [    POSITION_W-1:0] position,
    input  logic      [DSA_QUAD_IDX_W-1:0] spill_quad,
    output dsa_quad_t                      spill_data,
    output logic                           full
);

  localparam int unsigned INDEX_W = POSITION_W + 1;
  localparam dsa_coef_t MINUS_ONE = dsa_coef_t'(DSA_Q - 1);
  localparam dsa_coef_t PLUS_ONE = dsa_coef_t'(1);

  logic [   INDEX_W-1:0] index_q;
  logic [ SIGN_BITS-1:0] signs_q;
  logic [     DSA_N-1:0] nonzero_q;
  logic [     DSA_N-1:0] negative_q;
  logic                  place;
  logic                  moved_nonzero;
  logic                  moved_negative;
  logic [POSITION_W-1:0] target;

  // index i runs from 256 - tau up to 256, which marks tau placed positions
  assign full = index_q[POSITION_W];
  assign target = index_q[POSITION_W-1:0];
  assign place = position_valid && !full && position <= target;
  assign moved_nonzero = nonzero_q[position];
  assign moved_negative = negative_q[position];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      index_q <= '0;
    end else if (start) begin
      index_q <= INDEX_W'(DSA_N) - INDEX_W'(dsa_tau(pset));
    end else if (place) begin
      index_q <= index_q + 1'b1;
    end
  end

  // sign h[i + tau - 256] is always bit 0 once the used bits are shifted out
  always_ff @(posedge clk) begin
    if (sign_load) begin
      signs_q <= sign_bits;
    end else if (place) begin
      signs_q <= signs_q >> 1;
    end
  end

  // c_i takes c_j, then c_j takes the sign, so j equal to i ends with the sign
  always_ff @(posedge clk) begin
    if (start) begin
      nonzero_q  <= '0;
      negative_q <= '0;
    end else if (place) begin
      for (int unsigned coefficient = 0; coefficient < DSA_N; coefficient++) begin
        if (position == POSITION_W'(coefficient)) begin
          nonzero_q[coefficient]  <= 1'b1;
          negative_q[coefficient] <= signs_q[0];
        end else if (target == POSITION_W'(coefficient)) begin
          nonzero_q[coefficient]  <= moved_nonzero;
          negative_q[coefficient] <= moved_negative;
        end
      end
    end
  end

  // one quad of the finished vector, -1 stored as q - 1
  always_comb begin
    for (int unsigned lane = 0; lane < DSA_QUAD_COEFS; lane++) begin
      logic [POSITION_W-1:0] coefficient;
      coefficient = {spill_quad, 2'(lane)};
      if (!nonzero_q[coefficient]) begin
        spill_data[lane] = '0;
      end else if (negative_q[coefficient]) begin
        spill_data[lane] = MINUS_ONE;
      end else begin
        spill_data[lane] = PLUS_ONE;
      end
    end
  end

endmodule
