`ifndef SYNTHESIS
module dpq_dsa_spad_chk
  import dpq_dsa_pkg::*;
#(
    localparam int unsigned RD_LANES = 6,
    localparam int unsigned WR_LANES = 4,
    localparam int unsigned POLY_RD_LANES = 3,
    localparam int unsigned POLY_WR_LANES = 2
) (
    input logic                                               clk,
    input logic                                               rst_n,
    input logic                                               scrub_req,
    input logic                                               scrub_busy,
    input logic                                               scrub_active,
    input logic      [     DSA_ROW_W-1:0]                     scrub_row,
    input logic      [      RD_LANES-1:0]                     rd_valid,
    input logic      [      RD_LANES-1:0][    DSA_SLOT_W-1:0] rd_slot,
    input logic      [      RD_LANES-1:0][DSA_QUAD_IDX_W-1:0] rd_quad,
    input logic      [      RD_LANES-1:0]                     rd_ready,
    input logic      [      RD_LANES-1:0]                     rsp_valid,
    input logic      [      WR_LANES-1:0]                     wr_valid,
    input logic      [      WR_LANES-1:0][    DSA_SLOT_W-1:0] wr_slot,
    input logic      [      WR_LANES-1:0][DSA_QUAD_IDX_W-1:0] wr_quad,
    input dsa_quad_t [      WR_LANES-1:0]                     wr_data,
    input logic      [      WR_LANES-1:0]                     wr_ready,
    input logic      [DSA_BANK_PAIRS-1:0][      RD_LANES-1:0] rd_grant,
    input logic      [DSA_BANK_PAIRS-1:0][      WR_LANES-1:0] wr_grant,
    input logic      [DSA_BANK_PAIRS-1:0]                     pair_rd_en,
    input logic      [DSA_BANK_PAIRS-1:0][     DSA_ROW_W-1:0] pair_rd_row,
    input logic      [DSA_BANK_PAIRS-1:0]                     pair_wr_en,
    input logic      [DSA_BANK_PAIRS-1:0][     DSA_ROW_W-1:0] pair_wr_row,
    input dsa_quad_t [DSA_BANK_PAIRS-1:0]                     pair_wr_data
);

  localparam logic [DSA_ROW_W-1:0] LAST_ROW = DSA_ROW_W'(DSA_BANK_ROWS - 1);

  function automatic logic reduced(dsa_quad_t quad);
    logic below;
    below = 1'b1;
    for (int coef = 0; coef < DSA_QUAD_COEFS; coef++) begin
      if (quad[coef] >= DSA_COEF_W'(DSA_Q)) begin
        below = 1'b0;
      end
    end
    return below;
  endfunction

  logic [RD_LANES-1:0] rd_take;
  logic [WR_LANES-1:0] wr_take;
  logic [RD_LANES-1:0][DSA_PAIR_W-1:0] rd_pair;
  logic [WR_LANES-1:0][DSA_PAIR_W-1:0] wr_pair;
  logic [RD_LANES-1:POLY_RD_LANES] rd_cause;
  logic [WR_LANES-1:POLY_WR_LANES] wr_cause;
  logic ports_open;

  assign rd_take = rd_valid & rd_ready;
  assign wr_take = wr_valid & wr_ready;
  assign ports_open = rst_n && !scrub_busy;

  // a stream lane may be refused only for a port that a lane above it asks for
  always_comb begin
    for (int lane = 0; lane < RD_LANES; lane++) begin
      rd_pair[lane] = dsa_pair(rd_slot[lane], rd_quad[lane]);
    end
    for (int lane = 0; lane < WR_LANES; lane++) begin
      wr_pair[lane] = dsa_pair(wr_slot[lane], wr_quad[lane]);
    end
    for (int lane = POLY_RD_LANES; lane < RD_LANES; lane++) begin
      rd_cause[lane] = 1'b0;
      for (int above = 0; above < lane; above++) begin
        if (rd_valid[above] && (rd_pair[above] == rd_pair[lane])) begin
          rd_cause[lane] = 1'b1;
        end
      end
    end
    for (int lane = POLY_WR_LANES; lane < WR_LANES; lane++) begin
      wr_cause[lane] = 1'b0;
      for (int above = 0; above < lane; above++) begin
        if (wr_valid[above] && (wr_pair[above] == wr_pair[lane])) begin
          wr_cause[lane] = 1'b1;
        end
      end
    end
  end

  // polynomial unit's pair rule
  for (genvar first = 0; first < POLY_RD_LANES; first++) begin : g_poly_rd
    for (genvar second = first + 1; second < POLY_RD_LANES; second++) begin : g_other
      assert_poly_reads_apart :
      assert property (@(posedge clk) disable iff (!$sampled(
          rst_n
      )) rd_valid[first] && rd_valid[second] |-> rd_pair[first] != rd_pair[second]);
    end
  end

  for (genvar first = 0; first < POLY_WR_LANES; first++) begin : g_poly_wr
    for (genvar second = first + 1; second < POLY_WR_LANES; second++) begin : g_other
      assert_poly_writes_apart :
      assert property (@(posedge clk) disable iff (!$sampled(
          rst_n
      )) wr_valid[first] && wr_valid[second] |-> wr_pair[first] != wr_pair[second]);
    end
  end

  // the polynomial unit is never stalled
  assert_poly_rd_ready :
  assert property (@(posedge clk) ports_open |-> &rd_ready[POLY_RD_LANES-1:0]);

  assert_poly_wr_ready :
  assert property (@(posedge clk) ports_open |-> &wr_ready[POLY_WR_LANES-1:0]);

  // nothing taken in reset or while scrubbing
  assert_closed_rd :
  assert property (@(posedge clk) !ports_open |-> rd_ready == '0);

  assert_closed_wr :
  assert property (@(posedge clk) !ports_open |-> wr_ready == '0);

  assert_no_response_in_reset :
  assert property (@(posedge clk) !rst_n |-> rsp_valid == '0);

  // lanes
  for (genvar lane = 0; lane < RD_LANES; lane++) begin : g_rd
    assert_rd_slot :
    assert property (@(posedge clk) disable iff (!$sampled(
        rst_n
    )) rd_valid[lane] |-> rd_slot[lane] < DSA_SLOT_W'(DSA_SLOTS));

    assert_response_follows :
    assert property (@(posedge clk) disable iff (!$sampled(
        rst_n
    )) rd_take[lane] |-> ##DSA_SPAD_RD_LATENCY rsp_valid[lane]);

    assert_response_asked :
    assert property (@(posedge clk) disable iff (!$sampled(
        rst_n
    )) rsp_valid[lane] |-> $past(
        rd_take[lane], DSA_SPAD_RD_LATENCY
    ));

    if (lane >= POLY_RD_LANES) begin : g_stream
      assert_rd_refused_for_cause :
      assert property (@(posedge clk) disable iff (!$sampled(
          rst_n
      )) ports_open && rd_valid[lane] && !rd_ready[lane] |-> rd_cause[lane]);
    end
  end

  for (genvar lane = 0; lane < WR_LANES; lane++) begin : g_wr
    assert_wr_slot :
    assert property (@(posedge clk) disable iff (!$sampled(
        rst_n
    )) wr_valid[lane] |-> wr_slot[lane] < DSA_SLOT_W'(DSA_SLOTS));

    assert_wr_reduced :
    assert property (@(posedge clk) disable iff (!$sampled(
        rst_n
    )) wr_take[lane] |-> reduced(
        wr_data[lane]
    ));

    if (lane >= POLY_WR_LANES) begin : g_stream
      assert_wr_refused_for_cause :
      assert property (@(posedge clk) disable iff (!$sampled(
          rst_n
      )) ports_open && wr_valid[lane] && !wr_ready[lane] |-> wr_cause[lane]);
    end
  end

  // bank pairs
  for (genvar pair = 0; pair < DSA_BANK_PAIRS; pair++) begin : g_pair
    assert_one_read :
    assert property (@(posedge clk) disable iff (!$sampled(rst_n)) $onehot0(rd_grant[pair]));

    assert_one_write :
    assert property (@(posedge clk) disable iff (!$sampled(rst_n)) $onehot0(wr_grant[pair]));

    assert_pair_wr_reduced :
    assert property (@(posedge clk) disable iff (!$sampled(
        rst_n
    )) pair_wr_en[pair] |-> reduced(
        pair_wr_data[pair]
    ));

    assert_pair_rd_row :
    assert property (@(posedge clk) disable iff (!$sampled(
        rst_n
    )) pair_rd_en[pair] |-> pair_rd_row[pair] < DSA_ROW_W'(DSA_BANK_ROWS));

    assert_pair_wr_row :
    assert property (@(posedge clk) disable iff (!$sampled(
        rst_n
    )) pair_wr_en[pair] |-> pair_wr_row[pair] < DSA_ROW_W'(DSA_BANK_ROWS));

    assert_scrub_writes_zero :
    assert property (@(posedge clk) disable iff (!$sampled(
        rst_n
    )) scrub_active |-> pair_wr_en[pair] && (pair_wr_row[pair] == scrub_row) &&
        (pair_wr_data[pair] == '0));
  end

  // scrub walks every row once
  assert_scrub_after_reset :
  assert property (@(posedge clk) !rst_n |=> scrub_active && (scrub_row == '0));

  assert_scrub_start :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) scrub_req && !scrub_active |=> scrub_active && (scrub_row == '0));

  assert_scrub_step :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) scrub_active && (scrub_row != LAST_ROW) |=> scrub_active && (scrub_row == $past(
      scrub_row
  ) + 1'b1));

  assert_scrub_end :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) scrub_active && (scrub_row == LAST_ROW) |=> !scrub_active);

  assert_scrub_busy :
  assert property (@(posedge clk) scrub_busy == (!rst_n || scrub_active || scrub_req));

  // coverage
  cover_stream_read_behind_poly :
  cover property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) ports_open && rd_valid[POLY_RD_LANES] && !rd_ready[POLY_RD_LANES]);
  cover_stream_read_behind_stream :
  cover property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) ports_open && rd_valid[RD_LANES-1] && rd_valid[RD_LANES-2] && rd_valid[RD_LANES-3] &&
      (rd_pair[RD_LANES-1] == rd_pair[RD_LANES-3]) && (rd_pair[RD_LANES-2] == rd_pair[RD_LANES-3]));
  cover_sampler_behind_codec :
  cover property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) ports_open && wr_valid[WR_LANES-1] && wr_valid[WR_LANES-2] &&
      (wr_pair[WR_LANES-1] == wr_pair[WR_LANES-2]) && !wr_cause[WR_LANES-2]);
  cover_every_read_port :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) &pair_rd_en);
  cover_every_write_port :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) !scrub_active && &pair_wr_en);
  cover_read_meets_write :
  cover property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) !scrub_active && pair_rd_en[0] && pair_wr_en[0] && (pair_rd_row[0] == pair_wr_row[0]));
  cover_scrub_request_while_busy :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) scrub_req && scrub_active);

endmodule

bind dpq_dsa_spad dpq_dsa_spad_chk u_dsa_spad_chk (
    .clk(clk),
    .rst_n(rst_n),
    .scrub_req(scrub_req),
    .scrub_busy(scrub_busy),
    .scrub_active(scrub_active),
    .scrub_row(scrub_row),
    .rd_valid(rd_valid),
    .rd_slot(rd_slot),
    .rd_quad(rd_quad),
    .rd_ready(rd_ready),
    .rsp_valid({
      cod_rd_c.rsp_valid,
      cod_rd_b.rsp_valid,
      cod_rd_a.rsp_valid,
      poly_rd_c.rsp_valid,
      poly_rd_b.rsp_valid,
      poly_rd_a.rsp_valid
    }),
    .wr_valid(wr_valid),
    .wr_slot(wr_slot),
    .wr_quad(wr_quad),
    .wr_data(wr_data),
    .wr_ready(wr_ready),
    .rd_grant(rd_grant),
    .wr_grant(wr_grant),
    .pair_rd_en(pair_rd_en),
    .pair_rd_row(pair_rd_row),
    .pair_wr_en(pair_wr_en),
    .pair_wr_row(pair_wr_row),
    .pair_wr_data(pair_wr_data)
);
`endif
