module dpq_dsa_spad
  import dpq_dsa_pkg::*;
#(
    localparam int unsigned RD_LANES = 6,
    localparam int unsigned WR_LANES = 4,
    localparam int unsigned POLY_RD_LANES = 3,
    localparam int unsigned POLY_WR_LANES = 2
) (
    input  logic              clk,
    input  logic              rst_n,
           dpq_dsa_rd_if.spad poly_rd_a,
           dpq_dsa_rd_if.spad poly_rd_b,
           dpq_dsa_rd_if.spad poly_rd_c,
           dpq_dsa_wr_if.spad poly_wr_a,
           dpq_dsa_wr_if.spad poly_wr_b,
           dpq_dsa_rd_if.spad cod_rd_a,
           dpq_dsa_rd_if.spad cod_rd_b,
           dpq_dsa_rd_if.spad cod_rd_c,
           dpq_dsa_wr_if.spad cod_wr,
           dpq_dsa_wr_if.spad smp_wr,
    input  logic              scrub_req,
    output logic              scrub_busy
);

  localparam logic [DSA_ROW_W-1:0] LAST_ROW = DSA_ROW_W'(DSA_BANK_ROWS - 1);
  localparam int unsigned BANKS_PER_PAIR = DSA_BANKS / DSA_BANK_PAIRS;
  localparam int unsigned WORD_COEFS = DSA_WORD_W / DSA_COEF_W;

  // lanes in priority order, the polynomial unit's first
  logic [RD_LANES-1:0] rd_valid;
  logic [RD_LANES-1:0][DSA_SLOT_W-1:0] rd_slot;
  logic [RD_LANES-1:0][DSA_QUAD_IDX_W-1:0] rd_quad;
  logic [RD_LANES-1:0][DSA_PAIR_W-1:0] rd_pair;
  logic [RD_LANES-1:0][DSA_ROW_W-1:0] rd_row;
  logic [RD_LANES-1:0] rd_ready;
  logic [RD_LANES-1:0] rd_take;
  logic [WR_LANES-1:0] wr_valid;
  logic [WR_LANES-1:0][DSA_SLOT_W-1:0] wr_slot;
  logic [WR_LANES-1:0][DSA_QUAD_IDX_W-1:0] wr_quad;
  logic [WR_LANES-1:0][DSA_PAIR_W-1:0] wr_pair;
  logic [WR_LANES-1:0][DSA_ROW_W-1:0] wr_row;
  logic [WR_LANES-1:0] wr_ready;
  logic [WR_LANES-1:0] wr_take;
  dsa_quad_t [WR_LANES-1:0] wr_data;

  logic open;
  logic [DSA_BANK_PAIRS-1:0] poly_rd_use;
  logic [DSA_BANK_PAIRS-1:0] poly_wr_use;
  logic [DSA_BANK_PAIRS-1:0][RD_LANES-1:0] rd_grant;
  logic [DSA_BANK_PAIRS-1:0][WR_LANES-1:0] wr_grant;
  logic [DSA_BANK_PAIRS-1:0] pair_rd_en;
  logic [DSA_BANK_PAIRS-1:0][DSA_ROW_W-1:0] pair_rd_row;
  dsa_quad_t [DSA_BANK_PAIRS-1:0] pair_rd_data;
  logic [DSA_BANK_PAIRS-1:0] pair_wr_en;
  logic [DSA_BANK_PAIRS-1:0][DSA_ROW_W-1:0] pair_wr_row;
  dsa_quad_t [DSA_BANK_PAIRS-1:0] pair_wr_data;

  logic scrub_active;
  logic [DSA_ROW_W-1:0] scrub_row;
  logic [RD_LANES-1:0] rsp_pending;
  logic [RD_LANES-1:0][DSA_PAIR_W-1:0] rsp_pair;
  logic [RD_LANES-1:0] rsp_valid;
  dsa_quad_t [RD_LANES-1:0] rsp_data;

  // lane gather
  assign rd_valid = {
    cod_rd_c.req_valid,
    cod_rd_b.req_valid,
    cod_rd_a.req_valid,
    poly_rd_c.req_valid,
    poly_rd_b.req_valid,
    poly_rd_a.req_valid
  };
  assign rd_slot = {
    cod_rd_c.req_slot,
    cod_rd_b.req_slot,
    cod_rd_a.req_slot,
    poly_rd_c.req_slot,
    poly_rd_b.req_slot,
    poly_rd_a.req_slot
  };
  assign rd_quad = {
    cod_rd_c.req_quad,
    cod_rd_b.req_quad,
    cod_rd_a.req_quad,
    poly_rd_c.req_quad,
    poly_rd_b.req_quad,
    poly_rd_a.req_quad
  };
  assign wr_valid = {smp_wr.valid, cod_wr.valid, poly_wr_b.valid, poly_wr_a.valid};
  assign wr_slot = {smp_wr.slot, cod_wr.slot, poly_wr_b.slot, poly_wr_a.slot};
  assign wr_quad = {smp_wr.quad, cod_wr.quad, poly_wr_b.quad, poly_wr_a.quad};
  assign wr_data = {smp_wr.data, cod_wr.data, poly_wr_b.data, poly_wr_a.data};

  always_comb begin
    for (int lane = 0; lane < RD_LANES; lane++) begin
      rd_pair[lane] = dsa_pair(rd_slot[lane], rd_quad[lane]);
      rd_row[lane]  = dsa_row(rd_slot[lane], rd_quad[lane]);
    end
    for (int lane = 0; lane < WR_LANES; lane++) begin
      wr_pair[lane] = dsa_pair(wr_slot[lane], wr_quad[lane]);
      wr_row[lane]  = dsa_row(wr_slot[lane], wr_quad[lane]);
    end
  end

  assign open = rst_n && !scrub_active && !scrub_req;

  // ports held by the polynomial unit
  always_comb begin
    poly_rd_use = '0;
    poly_wr_use = '0;
    for (int lane = 0; lane < POLY_RD_LANES; lane++) begin
      if (rd_valid[lane]) begin
        poly_rd_use[rd_pair[lane]] = 1'b1;
      end
    end
    for (int lane = 0; lane < POLY_WR_LANES; lane++) begin
      if (wr_valid[lane]) begin
        poly_wr_use[wr_pair[lane]] = 1'b1;
      end
    end
  end

  // Stream lanes take the ports left free in fixed priority. A lane's ready looks at the valid of
  // the lanes above it and never at their ready, so a client's valid must not depend on its ready.
  always_comb begin
    for (int lane = 0; lane < RD_LANES; lane++) begin
      if (lane < POLY_RD_LANES) begin
        rd_ready[lane] = open;
      end else begin
        rd_ready[lane] = open && !poly_rd_use[rd_pair[lane]];
        for (int above = POLY_RD_LANES; above < lane; above++) begin
          if (rd_valid[above] && (rd_pair[above] == rd_pair[lane])) begin
            rd_ready[lane] = 1'b0;
          end
        end
      end
    end
    for (int lane = 0; lane < WR_LANES; lane++) begin
      if (lane < POLY_WR_LANES) begin
        wr_ready[lane] = open;
      end else begin
        wr_ready[lane] = open && !poly_wr_use[wr_pair[lane]];
        for (int above = POLY_WR_LANES; above < lane; above++) begin
          if (wr_valid[above] && (wr_pair[above] == wr_pair[lane])) begin
            wr_ready[lane] = 1'b0;
          end
        end
      end
    end
  end

  assign rd_take = rd_valid & rd_ready;
  assign wr_take = wr_valid & wr_ready;

  assign poly_rd_a.req_ready = rd_ready[0];
  assign poly_rd_b.req_ready = rd_ready[1];
  assign poly_rd_c.req_ready = rd_ready[2];
  assign cod_rd_a.req_ready = rd_ready[3];
  assign cod_rd_b.req_ready = rd_ready[4];
  assign cod_rd_c.req_ready = rd_ready[5];
  assign poly_wr_a.ready = wr_ready[0];
  assign poly_wr_b.ready = wr_ready[1];
  assign cod_wr.ready = wr_ready[2];
  assign smp_wr.ready = wr_ready[3];

  // scrub, one row of every bank a cycle
  // A request during a scrub is merged into it. No lane can write until the scrub ends, so every
  // row is still zero at the end.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      scrub_active <= 1'b1;
      scrub_row    <= '0;
    end else if (scrub_active) begin
      if (scrub_row == LAST_ROW) begin
        scrub_active <= 1'b0;
        scrub_row    <= '0;
      end else begin
        scrub_row <= scrub_row + 1'b1;
      end
    end else if (scrub_req) begin
      scrub_active <= 1'b1;
    end
  end

  assign scrub_busy = !rst_n || scrub_active || scrub_req;

  // bank pair ports, and-or muxes over one-hot grants
  for (genvar pair = 0; pair < DSA_BANK_PAIRS; pair++) begin : g_pair
    always_comb begin
      for (int lane = 0; lane < RD_LANES; lane++) begin
        rd_grant[pair][lane] = rd_take[lane] && (rd_pair[lane] == DSA_PAIR_W'(pair));
      end
      for (int lane = 0; lane < WR_LANES; lane++) begin
        wr_grant[pair][lane] = wr_take[lane] && (wr_pair[lane] == DSA_PAIR_W'(pair));
      end
    end

    always_comb begin
      pair_rd_row[pair] = '0;
      for (int lane = 0; lane < RD_LANES; lane++) begin
        pair_rd_row[pair] |= rd_row[lane] & {DSA_ROW_W{rd_grant[pair][lane]}};
      end
      pair_wr_row[pair]  = '0;
      pair_wr_data[pair] = '0;
      for (int lane = 0; lane < WR_LANES; lane++) begin
        pair_wr_row[pair] |= wr_row[lane] & {DSA_ROW_W{wr_grant[pair][lane]}};
        pair_wr_data[pair] |= wr_data[lane] & {DSA_QUAD_W{wr_grant[pair][lane]}};
      end
      if (scrub_active) begin
        pair_wr_row[pair] = scrub_row;
      end
    end

    assign pair_rd_en[pair] = |rd_grant[pair];
    assign pair_wr_en[pair] = scrub_active || (|wr_grant[pair]);

    // bank 2p holds coefficients 4i and 4i+1, bank 2p+1 holds 4i+2 and 4i+3
    for (genvar half = 0; half < BANKS_PER_PAIR; half++) begin : g_bank
      dpq_ram_1r1w #(
          .DEPTH(DSA_BANK_ROWS),
          .WIDTH(DSA_WORD_W)
      ) u_ram (
          .clk    (clk),
          .rd_en  (pair_rd_en[pair]),
          .rd_addr(pair_rd_row[pair]),
          .rd_data(pair_rd_data[pair][half*WORD_COEFS+:WORD_COEFS]),
          .wr_en  (pair_wr_en[pair]),
          .wr_addr(pair_wr_row[pair]),
          .wr_data(pair_wr_data[pair][half*WORD_COEFS+:WORD_COEFS]),
          .wr_mask('1)
      );
    end
  end

  // read responses, registered after the pair select
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rsp_pending <= '0;
      rsp_valid   <= '0;
    end else begin
      rsp_pending <= rd_take;
      rsp_valid   <= rsp_pending;
    end
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < RD_LANES; lane++) begin
      if (rd_take[lane]) begin
        rsp_pair[lane] <= rd_pair[lane];
      end
      if (rsp_pending[lane]) begin
        rsp_data[lane] <= pair_rd_data[rsp_pair[lane]];
      end
    end
  end

  // a response due in a reset cycle is dropped
  assign poly_rd_a.rsp_valid = rsp_valid[0] && rst_n;
  assign poly_rd_b.rsp_valid = rsp_valid[1] && rst_n;
  assign poly_rd_c.rsp_valid = rsp_valid[2] && rst_n;
  assign cod_rd_a.rsp_valid  = rsp_valid[3] && rst_n;
  assign cod_rd_b.rsp_valid  = rsp_valid[4] && rst_n;
  assign cod_rd_c.rsp_valid  = rsp_valid[5] && rst_n;
  assign poly_rd_a.rsp_data  = rsp_data[0];
  assign poly_rd_b.rsp_data  = rsp_data[1];
  assign poly_rd_c.rsp_data  = rsp_data[2];
  assign cod_rd_a.rsp_data   = rsp_data[3];
  assign cod_rd_b.rsp_data   = rsp_data[4];
  assign cod_rd_c.rsp_data   = rsp_data[5];

endmodule
