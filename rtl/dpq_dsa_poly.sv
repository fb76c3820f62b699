module dpq_dsa_poly
  import dpq_dsa_pkg::*;
  import dpq_dsa_poly_tables_pkg::*;
(
    input logic                clk,
    input logic                rst_n,
          dpq_dsa_cmd_if.unit  cmd,
          dpq_dsa_rd_if.client rd_a,
          dpq_dsa_rd_if.client rd_b,
          dpq_dsa_rd_if.client rd_c,
          dpq_dsa_wr_if.client wr_a,
          dpq_dsa_wr_if.client wr_b
);

  localparam int unsigned BUTTERFLIES = DSA_QUAD_COEFS;
  localparam int unsigned BUTTERFLY_W = $clog2(BUTTERFLIES);
  localparam int unsigned LAYER_W = 3;
  localparam int unsigned STEP_W = DSA_QUAD_IDX_W;
  localparam int unsigned COLUMN_W = STEP_W - 1;
  localparam logic [LAYER_W-1:0] LAST_LAYER = 3'd7;
  localparam logic [LAYER_W-1:0] FIRST_ROW_LEVEL = 3'd2;
  localparam logic [STEP_W-1:0] TRANSFORM_LAST_STEP = 6'd31;
  localparam logic [STEP_W-1:0] POINTWISE_LAST_STEP = 6'd63;

  // pipeline stages, counted from the issue cycle
  localparam int unsigned STAGE_RESPONSE = DSA_SPAD_RD_LATENCY;
  localparam int unsigned STAGE_OPERAND = STAGE_RESPONSE + 1;
  localparam int unsigned BUTTERFLY_LATENCY = 6;
  localparam int unsigned STAGE_RESULT = STAGE_OPERAND + BUTTERFLY_LATENCY;
  localparam int unsigned STAGES = STAGE_RESULT;

  // one issue cycle
  typedef struct packed {
    logic                  live;
    logic access;
    logic                  last;
    dsa_poly_op_e          op;
    logic [STEP_W-1:0]     step;
    logic [DSA_SLOT_W-1:0] target;
  } issue_t;

  // command in issue
  logic run_q;
  dsa_poly_op_e op_q;
  logic [DSA_SLOT_W-1:0] slot_a_q;
  logic [DSA_SLOT_W-1:0] slot_b_q;
  logic [DSA_SLOT_W-1:0] slot_c_q;
  logic [LAYER_W-1:0] layer_q;
  logic [STEP_W-1:0] step_q;

  logic take;
  logic known;
  logic transform;
  logic cut;
  logic step_end;
  logic layer_end;
  logic final_step;
  logic [DSA_SLOT_W-1:0] source;
  logic [COLUMN_W-1:0] column;
  issue_t issue;
  issue_t stage_q[1:STAGES];
  logic [LAYER_W-1:0] layer_stage_q[1:STAGE_RESPONSE];

  // operands and twiddles
  logic response_inverse;
  logic [DSA_TWIDDLE_ROW_W-1:0] twiddle_row;
  logic twiddle_constant;
  dsa_coef_t operand_a_q[BUTTERFLIES];
  dsa_coef_t operand_b_q[BUTTERFLIES];
  dsa_coef_t operand_c_q[BUTTERFLIES];
  dsa_coef_t twiddle_q[BUTTERFLIES];

  // butterflies
  logic bf_inverse;
  logic bf_pointwise;
  dsa_coef_t bf_lo[BUTTERFLIES];
  dsa_coef_t bf_hi[BUTTERFLIES];

  // results
  issue_t result;
  logic [COLUMN_W-1:0] result_column;
  logic write_enable;
  logic done_q;

  function automatic logic op_known(dsa_poly_op_e op);
    return op inside {DSA_POLY_NTT, DSA_POLY_INTT, DSA_POLY_MUL, DSA_POLY_MAC, DSA_POLY_ADD,
                      DSA_POLY_SUB};
  endfunction

  function automatic logic op_transform(dsa_poly_op_e op);
    return op inside {DSA_POLY_NTT, DSA_POLY_INTT};
  endfunction

  // twiddle row: 2^(level-2) + (column mod 2^(level-2)); the inverse runs its levels down and its
  // columns in reverse, and levels 0 and 1 sit in the constant and in row 0
  function automatic logic [DSA_TWIDDLE_ROW_W-1:0] row_of(logic inverse, logic [LAYER_W-1:0] layer,
                                                          logic [COLUMN_W-1:0] step);
    logic [LAYER_W-1:0] level;
    logic [COLUMN_W-1:0] walk;
    logic [DSA_TWIDDLE_ROW_W-1:0] position;
    logic [DSA_TWIDDLE_ROW_W-1:0] top;
    level = inverse ? LAST_LAYER - layer : layer;
    walk = inverse ? ~step : step;
    position = DSA_TWIDDLE_ROW_W'(walk);
    if (level < FIRST_ROW_LEVEL) return '0;
    top = DSA_TWIDDLE_ROW_W'(1) << (level - FIRST_ROW_LEVEL);
    return top | (position & (top - 1'b1));
  endfunction

  function automatic logic level_zero(logic inverse, logic [LAYER_W-1:0] layer);
    return layer == (inverse ? LAST_LAYER : '0);
  endfunction

  // issue control
  assign known = op_known(op_q);
  assign transform = op_transform(op_q);
  assign cut = cmd.abort || !known;
  assign step_end = step_q == (transform ? TRANSFORM_LAST_STEP : POINTWISE_LAST_STEP);
  assign layer_end = !transform || layer_q == LAST_LAYER;
  assign final_step = run_q && (cut || (step_end && layer_end));
  assign take = cmd.valid && cmd.ready;

  // The next command is taken in the last issue cycle of this one, so issue runs back to back
  // whatever the slots. A read comes at least 16 issue cycles after the issue of any write it
  // depends on, in a layer, across layers and across commands, and writes land STAGE_RESULT = 9
  // cycles after their issue.
  assign cmd.ready = rst_n && !cmd.abort && (!run_q || final_step);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      run_q <= 1'b0;
      op_q <= DSA_POLY_NTT;
      slot_a_q <= '0;
      slot_b_q <= '0;
      slot_c_q <= '0;
      layer_q <= '0;
      step_q <= '0;
    end else begin
      if (take) begin
        run_q <= 1'b1;
        op_q <= dsa_poly_op_e'(cmd.cmd.op);
        slot_a_q <= cmd.cmd.slot_a;
        slot_b_q <= cmd.cmd.slot_b;
        slot_c_q <= cmd.cmd.slot_c;
        layer_q <= '0;
        step_q <= '0;
      end else if (final_step) begin
        run_q <= 1'b0;
      end else if (run_q) begin
        step_q <= step_end ? '0 : step_q + 1'b1;
        if (step_end) layer_q <= layer_q + 1'b1;
      end
    end
  end

  // layers ping-pong, even layers read slot_a and odd ones slot_b, so the eighth writes slot_a
  assign source = layer_q[0] ? slot_b_q : slot_a_q;
  assign column = step_q[COLUMN_W-1:0];

  always_comb begin
    issue.live = run_q;
    issue.access = run_q && !cut;
    issue.last = final_step;
    issue.op = op_q;
    issue.step = step_q;
    if (transform) issue.target = layer_q[0] ? slot_a_q : slot_b_q;
    else issue.target = slot_c_q;
  end

  // issue pipeline; abort drops the writes still in flight
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int stage = 1; stage <= STAGES; stage++) stage_q[stage] <= '0;
      for (int stage = 1; stage <= STAGE_RESPONSE; stage++) layer_stage_q[stage] <= '0;
    end else begin
      stage_q[1] <= issue;
      for (int stage = 2; stage <= STAGES; stage++) stage_q[stage] <= stage_q[stage-1];
      layer_stage_q[1] <= layer_q;
      for (int stage = 2; stage <= STAGE_RESPONSE; stage++) begin
        layer_stage_q[stage] <= layer_stage_q[stage-1];
      end
      if (cmd.abort) begin
        for (int stage = 2; stage <= STAGES; stage++) stage_q[stage].access <= 1'b0;
      end
    end
  end

  // read requests
  //   ntt: quads c and c+32 of the source
  //   intt: quads 2c and 2c+1 of the source
  //   pointwise: quad i of slot_a, slot_b and, for mac, slot_c
  always_comb begin
    rd_a.req_valid = rst_n && issue.access;
    rd_b.req_valid = rst_n && issue.access;
    rd_c.req_valid = rst_n && issue.access && op_q == DSA_POLY_MAC;
    rd_c.req_slot  = slot_c_q;
    rd_c.req_quad  = step_q;
    case (op_q)
      DSA_POLY_NTT: begin
        rd_a.req_slot = source;
        rd_a.req_quad = {1'b0, column};
        rd_b.req_slot = source;
        rd_b.req_quad = {1'b1, column};
      end
      DSA_POLY_INTT: begin
        rd_a.req_slot = source;
        rd_a.req_quad = {column, 1'b0};
        rd_b.req_slot = source;
        rd_b.req_quad = {column, 1'b1};
      end
      default: begin
        rd_a.req_slot = slot_a_q;
        rd_a.req_quad = step_q;
        rd_b.req_slot = slot_b_q;
        rd_b.req_quad = step_q;
      end
    endcase
  end

  // operands, registered once more after the scratchpad
  //   intt: butterfly k takes coefficients 2k and 2k+1 of the two quads in a row
  //   others: butterfly k takes coefficient k of rd_a, rd_b and rd_c
  always_ff @(posedge clk) begin
    for (int butterfly = 0; butterfly < BUTTERFLIES; butterfly++) begin
      if (stage_q[STAGE_RESPONSE].op == DSA_POLY_INTT) begin
        if (butterfly < BUTTERFLIES / 2) begin
          operand_a_q[butterfly] <= rd_a.rsp_data[2*butterfly];
          operand_b_q[butterfly] <= rd_a.rsp_data[2*butterfly+1];
        end else begin
          operand_a_q[butterfly] <= rd_b.rsp_data[2*butterfly-BUTTERFLIES];
          operand_b_q[butterfly] <= rd_b.rsp_data[2*butterfly-BUTTERFLIES+1];
        end
      end else begin
        operand_a_q[butterfly] <= rd_a.rsp_data[butterfly];
        operand_b_q[butterfly] <= rd_b.rsp_data[butterfly];
      end
      if (stage_q[STAGE_RESPONSE].op == DSA_POLY_MAC) begin
        operand_c_q[butterfly] <= rd_c.rsp_data[butterfly];
      end else begin
        operand_c_q[butterfly] <= '0;
      end
    end
  end

  // twiddles, one stage ahead of the butterflies; add and subtract multiply by one
  assign response_inverse = stage_q[STAGE_RESPONSE].op == DSA_POLY_INTT;
  assign twiddle_row = row_of(
      response_inverse, layer_stage_q[STAGE_RESPONSE], stage_q[STAGE_RESPONSE].step[COLUMN_W-1:0]
  );
  assign twiddle_constant = level_zero(response_inverse, layer_stage_q[STAGE_RESPONSE]);

  always_ff @(posedge clk) begin
    for (int butterfly = 0; butterfly < BUTTERFLIES; butterfly++) begin
      case (stage_q[STAGE_RESPONSE].op)
        DSA_POLY_NTT: begin
          if (twiddle_constant) twiddle_q[butterfly] <= DSA_TWIDDLE_NTT_FIRST;
          else twiddle_q[butterfly] <= DSA_TWIDDLE_NTT[{BUTTERFLY_W'(butterfly), twiddle_row}];
        end
        DSA_POLY_INTT: begin
          if (twiddle_constant) twiddle_q[butterfly] <= DSA_TWIDDLE_INTT_LAST;
          else twiddle_q[butterfly] <= DSA_TWIDDLE_INTT[{BUTTERFLY_W'(butterfly), twiddle_row}];
        end
        default: twiddle_q[butterfly] <= DSA_COEF_W'(1);
      endcase
    end
  end

  // butterflies
  assign bf_inverse   = stage_q[STAGE_OPERAND].op == DSA_POLY_INTT;
  assign bf_pointwise = stage_q[STAGE_OPERAND].op inside {DSA_POLY_MUL, DSA_POLY_MAC};

  for (genvar butterfly = 0; butterfly < BUTTERFLIES; butterfly++) begin : g_butterfly
    dpq_dsa_butterfly u_butterfly (
        .clk(clk),
        .inverse(bf_inverse),
        .pointwise(bf_pointwise),
        .a(operand_a_q[butterfly]),
        .b(operand_b_q[butterfly]),
        .c(operand_c_q[butterfly]),
        .w(twiddle_q[butterfly]),
        .lo(bf_lo[butterfly]),
        .hi(bf_hi[butterfly])
    );
  end

  // write requests
  //   ntt: sum and difference of butterfly k go to coefficients 2k and 2k+1 of quads 2c, 2c+1
  //   intt: sums to quad c, differences to quad c+32
  //   pointwise: quad i of slot_c, the differences for sub
  assign result = stage_q[STAGE_RESULT];
  assign result_column = result.step[COLUMN_W-1:0];
  assign write_enable = rst_n && !cmd.abort && result.access;

  always_comb begin
    wr_a.valid = write_enable;
    wr_a.slot  = result.target;
    wr_b.valid = write_enable && op_transform(result.op);
    wr_b.slot  = result.target;
    wr_b.quad  = '0;
    wr_b.data  = '0;
    case (result.op)
      DSA_POLY_NTT: begin
        wr_a.quad = {result_column, 1'b0};
        wr_b.quad = {result_column, 1'b1};
        for (int butterfly = 0; butterfly < BUTTERFLIES / 2; butterfly++) begin
          wr_a.data[2*butterfly]   = bf_lo[butterfly];
          wr_a.data[2*butterfly+1] = bf_hi[butterfly];
          wr_b.data[2*butterfly]   = bf_lo[butterfly+BUTTERFLIES/2];
          wr_b.data[2*butterfly+1] = bf_hi[butterfly+BUTTERFLIES/2];
        end
      end
      DSA_POLY_INTT: begin
        wr_a.quad = {1'b0, result_column};
        wr_b.quad = {1'b1, result_column};
        for (int butterfly = 0; butterfly < BUTTERFLIES; butterfly++) begin
          wr_a.data[butterfly] = bf_lo[butterfly];
          wr_b.data[butterfly] = bf_hi[butterfly];
        end
      end
      DSA_POLY_SUB: begin
        wr_a.quad = result.step;
        for (int butterfly = 0; butterfly < BUTTERFLIES; butterfly++) begin
          wr_a.data[butterfly] = bf_hi[butterfly];
        end
      end
      default: begin
        wr_a.quad = result.step;
        for (int butterfly = 0; butterfly < BUTTERFLIES; butterfly++) begin
          wr_a.data[butterfly] = bf_lo[butterfly];
        end
      end
    endcase
  end

  // done one cycle after the command's last write
  always_ff @(posedge clk) begin
    if (!rst_n) done_q <= 1'b0;
    else done_q <= result.live && result.last;
  end

  assign cmd.done = done_q;
  assign cmd.flag = 1'b0;

endmodule
