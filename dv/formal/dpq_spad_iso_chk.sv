`ifndef SYNTHESIS
module dpq_spad_iso_chk
  import dpq_pkg::*;
#(
    localparam int unsigned CLIENTS    = 2,
    localparam int unsigned RESPONSES  = 8,
    localparam int unsigned RESPONSE_W = $clog2(RESPONSES),
    localparam int unsigned TAG_W      = RESPONSE_W + $clog2(LANES)
) (
    input logic                                            clk,
    input logic                                            rst_n,
    input logic                                            poly_rd_part,
    input logic [  BANKS-1:0]                              poly_rd_en,
    input logic [CLIENTS-1:0]                              rd_valid,
    input logic [CLIENTS-1:0]                              rd_ready,
    input logic [CLIENTS-1:0]                              rd_part,
    input logic [NUM_CTX-1:0][     BANKS-1:0][CLIENTS-1:0] stream_rd_grant,
    input logic [NUM_CTX-1:0][     BANKS-1:0][CLIENTS-1:0] stream_wr_grant,
    input logic [CLIENTS-1:0][     BANKS-1:0]              rd_head_part,
    input logic [CLIENTS-1:0][     BANKS-1:0]              wr_head_part,
    input logic [CLIENTS-1:0][     BANKS-1:0]              return_valid,
    input logic [CLIENTS-1:0][     BANKS-1:0][  TAG_W-1:0] return_tag,
    input logic [CLIENTS-1:0][     BANKS-1:0]              return_part,
    input logic [CLIENTS-1:0][     BANKS-1:0]              return_zero,
    input logic [CLIENTS-1:0][RESPONSE_W-1:0]              response_tail,
    input logic [  BANKS-1:0]                              poly_rd_en_q,
    input logic                                            poly_rd_part_q
);

  // partition named by the request that owns each response buffer slot
  logic [CLIENTS-1:0][RESPONSES-1:0] slot_part;
  logic [CLIENTS-1:0][BANKS-1:0] return_from_owner;
  logic poly_part_q;

  always_ff @(posedge clk) begin
    for (int client = 0; client < CLIENTS; client++) begin
      if (rd_valid[client] && rd_ready[client]) begin
        slot_part[client][response_tail[client]] <= rd_part[client];
      end
    end
    poly_part_q <= poly_rd_part;
  end

  for (genvar client = 0; client < CLIENTS; client++) begin : g_client
    for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
      assign return_from_owner[client][bank] = return_zero[client][bank]
          || (return_part[client][bank]
              == slot_part[client][return_tag[client][bank][TAG_W-1-:RESPONSE_W]]);
    end
  end

`ifdef FORMAL
  for (genvar part = 0; part < NUM_CTX; part++) begin : g_formal_part
    for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
      for (genvar client = 0; client < CLIENTS; client++) begin : g_client
        assert_read_own_partition :
        assert property (@(posedge clk) !rst_n || !stream_rd_grant[part][bank][client]
            || (rd_head_part[client][bank] == 1'(part)));

        assert_write_own_partition :
        assert property (@(posedge clk) !rst_n || !stream_wr_grant[part][bank][client]
            || (wr_head_part[client][bank] == 1'(part)));
      end
    end
  end

  for (genvar client = 0; client < CLIENTS; client++) begin : g_formal_client
    for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
      assert_return_from_owner :
      assert property (@(posedge clk) !rst_n || !return_valid[client][bank]
          || return_from_owner[client][bank]);
    end
  end
`else
  for (genvar part = 0; part < NUM_CTX; part++) begin : g_sim_part
    for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
      for (genvar client = 0; client < CLIENTS; client++) begin : g_client
        assert_read_own_partition :
        assert property (@(posedge clk) disable iff (!$sampled(
            rst_n
        )) stream_rd_grant[part][bank][client] |-> rd_head_part[client][bank] == 1'(part));

        assert_write_own_partition :
        assert property (@(posedge clk) disable iff (!$sampled(
            rst_n
        )) stream_wr_grant[part][bank][client] |-> wr_head_part[client][bank] == 1'(part));
      end
    end
  end

  for (genvar client = 0; client < CLIENTS; client++) begin : g_sim_client
    for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
      assert_return_from_owner :
      assert property (@(posedge clk) disable iff (!$sampled(
          rst_n
      )) return_valid[client][bank] |-> return_from_owner[client][bank]);
    end
  end

  assert_poly_read_partition :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) poly_rd_en_q != '0 |-> poly_rd_part_q == poly_part_q);
`endif

endmodule

bind dpq_spad dpq_spad_iso_chk u_spad_iso_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .poly_rd_part   (poly.rd_part),
    .poly_rd_en     (poly.rd_en),
    .rd_valid       ({codec.rd_valid, sampler.rd_valid}),
    .rd_ready       ({codec.rd_ready, sampler.rd_ready}),
    .rd_part        ({codec.rd_part, sampler.rd_part}),
    .stream_rd_grant(stream_rd_grant),
    .stream_wr_grant(stream_wr_grant),
    .rd_head_part   (rd_head_part),
    .wr_head_part   (wr_head_part),
    .return_valid   ({u_codec.return_valid, u_sampler.return_valid}),
    .return_tag     ({u_codec.return_tag, u_sampler.return_tag}),
    .return_part    (return_part_q),
    .return_zero    (return_zero_q),
    .response_tail  ({u_codec.response_tail, u_sampler.response_tail}),
    .poly_rd_en_q   (poly_rd_en_q),
    .poly_rd_part_q (poly_rd_part_q)
);
`endif
