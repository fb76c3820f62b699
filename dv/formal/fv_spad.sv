module fv_spad
  import dpq_pkg::*;
#(
    parameter int unsigned FOLLOW = 0
) (
    input logic                                        clk,
    input logic                                        rst_n_in,
    input logic [NUM_CTX-1:0]                          lock,
    input logic                                        poly_rd_part,
    input logic [  BANKS-1:0]                          poly_rd_en,
    input logic [  BANKS-1:0][ ROW_W-1:0]              poly_rd_row,
    input logic                                        poly_wr_part,
    input logic [  BANKS-1:0]                          poly_wr_en,
    input logic [  BANKS-1:0][ ROW_W-1:0]              poly_wr_row,
    input logic [  BANKS-1:0][COEF_W-1:0]              poly_wr_data,
    input logic [        1:0]                          wr_valid,
    input logic [        1:0]                          wr_part,
    input logic [        1:0][SLOT_W-1:0]              wr_slot,
    input logic [        1:0][ LANES-1:0]              wr_en,
    input logic [        1:0][ LANES-1:0][SADDR_W-1:0] wr_addr,
    input logic [        1:0][ LANES-1:0][ COEF_W-1:0] wr_data,
    input logic [        1:0]                          rd_valid,
    input logic [        1:0]                          rd_part,
    input logic [        1:0][SLOT_W-1:0]              rd_slot,
    input logic [        1:0][ LANES-1:0][SADDR_W-1:0] rd_addr,
    input logic [NUM_CTX-1:0]                          scrub_req
);

  localparam int unsigned CLIENTS = 2;
  localparam int unsigned RESPONSES = 8;
  localparam int unsigned RESPONSE_W = 3;

  logic rst_n;
  logic [NUM_CTX-1:0] scrub_busy;
  logic [CLIENTS-1:0] stream_wr_idle;
  logic [CLIENTS-1:0] wr_ready;
  logic [CLIENTS-1:0] rd_ready;
  logic [CLIENTS-1:0] rsp_valid;
  logic [CLIENTS-1:0][LANES-1:0][COEF_W-1:0] rsp_data;

  dpq_bank_if poly ();
  dpq_spad_if port[CLIENTS] ();

  assign rst_n = rst_n_in;
  assign poly.lock = lock;
  assign poly.rd_part = poly_rd_part;
  assign poly.rd_en = poly_rd_en;
  assign poly.rd_row = poly_rd_row;
  assign poly.wr_part = poly_wr_part;
  assign poly.wr_en = poly_wr_en;
  assign poly.wr_row = poly_wr_row;
  assign poly.wr_data = poly_wr_data;

  for (genvar client = 0; client < CLIENTS; client++) begin : g_port
    assign port[client].wr_valid = wr_valid[client];
    assign port[client].wr_part = wr_part[client];
    assign port[client].wr_slot = wr_slot[client];
    assign port[client].wr_en = wr_en[client];
    assign port[client].wr_addr = wr_addr[client];
    assign port[client].wr_data = wr_data[client];
    assign port[client].rd_valid = rd_valid[client];
    assign port[client].rd_part = rd_part[client];
    assign port[client].rd_slot = rd_slot[client];
    assign port[client].rd_addr = rd_addr[client];
    assign wr_ready[client] = port[client].wr_ready;
    assign rd_ready[client] = port[client].rd_ready;
    assign rsp_valid[client] = port[client].rsp_valid;
    assign rsp_data[client] = port[client].rsp_data;
  end

  dpq_spad dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .poly          (poly.spad),
      .sampler       (port[0].spad),
      .codec         (port[1].spad),
      .scrub_req     (scrub_req),
      .scrub_busy    (scrub_busy),
      .stream_wr_idle(stream_wr_idle)
  );

  // secret partition and value, fixed for the whole trace
  logic secret_part;
  logic [COEF_W-1:0] secret;
  always_ff @(posedge clk) begin
    secret_part <= secret_part;
    secret <= secret;
  end

  logic first = 1'b1;
  always_ff @(posedge clk) first <= 1'b0;

  always_comb begin
    if (first) assume (!rst_n);
    assume (secret != '0);
  end

  function automatic logic lanes_apart(logic [LANES-1:0] enable, logic [SLOT_W-1:0] slot,
                                       logic [LANES-1:0][SADDR_W-1:0] addr);
    logic apart;
    apart = 1'b1;
    for (int one = 0; one < LANES; one++) begin
      for (int two = one + 1; two < LANES; two++) begin
        if (enable[one] && enable[two] && (spad_bank(
                slot, addr[one]
            ) == spad_bank(
                slot, addr[two]
            )))
          apart = 1'b0;
      end
    end
    return apart;
  endfunction

  // client rules and the secret stays in its partition on the way in
  always_comb begin
    for (int client = 0; client < CLIENTS; client++) begin
      assume (!wr_valid[client] || lanes_apart(wr_en[client], wr_slot[client], wr_addr[client]));
      assume (!rd_valid[client] || lanes_apart('1, rd_slot[client], rd_addr[client]));
      assume (!wr_valid[client] || wr_slot[client] < SLOT_W'(SLOTS));
      assume (!rd_valid[client] || rd_slot[client] < SLOT_W'(SLOTS));
      for (int lane = 0; lane < LANES; lane++) begin
        assume (!wr_valid[client] || !wr_en[client][lane] || (wr_part[client] == secret_part)
                || (wr_data[client][lane] != secret));
      end
    end
    for (int bank = 0; bank < BANKS; bank++) begin
      assume (!poly_wr_en[bank] || (poly_wr_part == secret_part) || (poly_wr_data[bank] != secret));
      assume (!poly_rd_en[bank] || poly_rd_row[bank] < ROW_W'(BANK_ROWS));
      assume (!poly_wr_en[bank] || poly_wr_row[bank] < ROW_W'(BANK_ROWS));
    end
  end

  // the macros are cut points: a bank of the other partition holds only what was written to it
  for (genvar part = 0; part < NUM_CTX; part++) begin : g_store
    for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
      always_comb begin
        if (1'(part) != secret_part) assume (dut.bank_rd_data[part][bank] != secret);
        if (rst_n && !first && 1'(part) != secret_part)
          assert (!dut.bank_wr_en[part][bank] || dut.bank_wr_data[part][bank] != secret);
      end
    end
  end

  // request partitions in response order
  logic [CLIENTS-1:0][ RESPONSES-1:0] shadow_part;
  logic [CLIENTS-1:0][RESPONSE_W-1:0] shadow_head;
  logic [CLIENTS-1:0][RESPONSE_W-1:0] shadow_tail;
  logic [CLIENTS-1:0][  RESPONSE_W:0] shadow_count;

  always_ff @(posedge clk) begin
    for (int client = 0; client < CLIENTS; client++) begin
      if (!rst_n) begin
        shadow_head[client]  <= '0;
        shadow_tail[client]  <= '0;
        shadow_count[client] <= '0;
      end else begin
        if (rd_valid[client] && rd_ready[client]) begin
          shadow_part[client][shadow_tail[client]] <= rd_part[client];
          shadow_tail[client] <= shadow_tail[client] + 1'b1;
        end
        if (rsp_valid[client]) shadow_head[client] <= shadow_head[client] + 1'b1;
        shadow_count[client] <= shadow_count[client] + (rd_valid[client] && rd_ready[client])
            - rsp_valid[client];
      end
    end
  end

  // polynomial unit reads
  logic [1:0][BANKS-1:0] poly_rd_en_d;
  logic [1:0] poly_rd_part_d;
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      poly_rd_en_d <= '0;
    end else begin
      poly_rd_en_d <= {poly_rd_en_d[0], poly_rd_en};
    end
    poly_rd_part_d <= {poly_rd_part_d[0], poly_rd_part};
  end

  always_comb begin
    if (rst_n && !first) begin
      for (int bank = 0; bank < BANKS; bank++) begin
        assert (!poly_rd_en_d[1][bank] || poly_rd_part_d[1] == secret_part
                || poly.rd_data[bank] != secret);
        assert (poly_rd_en_d[0][bank] == dut.poly_rd_en_q[bank]);
        assert (!poly_rd_en_d[0][bank] || poly_rd_part_d[0] == dut.poly_rd_part_q);
      end
    end
  end

  // client state seen by the invariants; the read bookkeeping of client FOLLOW is followed, so
  // the proof runs once for each client
  localparam int unsigned QUEUE_DEPTH = 4;
  localparam int unsigned TAG_W = RESPONSE_W + 2;
  localparam int unsigned RD_ENTRY_W = 1 + ROW_W + TAG_W;
  localparam int unsigned WR_ENTRY_W = 2 + ROW_W + COEF_W;

  logic [CLIENTS-1:0][RESPONSE_W-1:0] response_head;
  logic [CLIENTS-1:0][RESPONSE_W-1:0] response_tail;
  logic [CLIENTS-1:0][RESPONSE_W:0] response_count;
  logic [CLIENTS-1:0][RESPONSES-1:0][LANES-1:0] response_have;
  logic [CLIENTS-1:0][RESPONSES-1:0][LANES-1:0][COEF_W-1:0] response_data;
  logic [CLIENTS-1:0][BANKS-1:0] return_valid;
  logic [CLIENTS-1:0][BANKS-1:0][TAG_W-1:0] return_tag;
  logic [CLIENTS-1:0][BANKS-1:0][QUEUE_DEPTH-1:0][RD_ENTRY_W-1:0] rq_data;
  logic [CLIENTS-1:0][BANKS-1:0][1:0] rq_head;
  logic [CLIENTS-1:0][BANKS-1:0][1:0] rq_tail;
  logic [CLIENTS-1:0][BANKS-1:0][2:0] rq_count;
  logic [CLIENTS-1:0][BANKS-1:0][QUEUE_DEPTH-1:0][WR_ENTRY_W-1:0] wq_data;
  logic [CLIENTS-1:0][BANKS-1:0][1:0] wq_head;
  logic [CLIENTS-1:0][BANKS-1:0][1:0] wq_tail;
  logic [CLIENTS-1:0][BANKS-1:0][2:0] wq_count;

  assign response_head[0] = dut.u_sampler.response_head;
  assign response_tail[0] = dut.u_sampler.response_tail;
  assign response_count[0] = dut.u_sampler.response_count;
  assign response_have[0] = dut.u_sampler.response_have;
  assign response_data[0] = dut.u_sampler.response_data;
  assign return_valid[0] = dut.u_sampler.return_valid;
  assign return_tag[0] = dut.u_sampler.return_tag;
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_u_sampler
    for (genvar entry = 0; entry < QUEUE_DEPTH; entry++) begin : g_entry
      assign rq_data[0][bank][entry] = dut.u_sampler.g_bank[bank].u_read_queue.data[entry];
      assign wq_data[0][bank][entry] = dut.u_sampler.g_bank[bank].u_write_queue.data[entry];
    end
    assign rq_head[0][bank]  = dut.u_sampler.g_bank[bank].u_read_queue.head;
    assign rq_tail[0][bank]  = dut.u_sampler.g_bank[bank].u_read_queue.tail;
    assign rq_count[0][bank] = dut.u_sampler.g_bank[bank].u_read_queue.count;
    assign wq_head[0][bank]  = dut.u_sampler.g_bank[bank].u_write_queue.head;
    assign wq_tail[0][bank]  = dut.u_sampler.g_bank[bank].u_write_queue.tail;
    assign wq_count[0][bank] = dut.u_sampler.g_bank[bank].u_write_queue.count;
  end

  assign response_head[1] = dut.u_codec.response_head;
  assign response_tail[1] = dut.u_codec.response_tail;
  assign response_count[1] = dut.u_codec.response_count;
  assign response_have[1] = dut.u_codec.response_have;
  assign response_data[1] = dut.u_codec.response_data;
  assign return_valid[1] = dut.u_codec.return_valid;
  assign return_tag[1] = dut.u_codec.return_tag;
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_u_codec
    for (genvar entry = 0; entry < QUEUE_DEPTH; entry++) begin : g_entry
      assign rq_data[1][bank][entry] = dut.u_codec.g_bank[bank].u_read_queue.data[entry];
      assign wq_data[1][bank][entry] = dut.u_codec.g_bank[bank].u_write_queue.data[entry];
    end
    assign rq_head[1][bank]  = dut.u_codec.g_bank[bank].u_read_queue.head;
    assign rq_tail[1][bank]  = dut.u_codec.g_bank[bank].u_read_queue.tail;
    assign rq_count[1][bank] = dut.u_codec.g_bank[bank].u_read_queue.count;
    assign wq_head[1][bank]  = dut.u_codec.g_bank[bank].u_write_queue.head;
    assign wq_tail[1][bank]  = dut.u_codec.g_bank[bank].u_write_queue.tail;
    assign wq_count[1][bank] = dut.u_codec.g_bank[bank].u_write_queue.count;
  end

  // every lane of a request in flight is in one place at most (its bank's read queue, a return
  // register or the response buffer), while its request is outstanding, with its request's
  // partition
  localparam int unsigned PLACES = BANKS * QUEUE_DEPTH + BANKS;

  function automatic logic outstanding(logic [RESPONSE_W-1:0] slot, logic [RESPONSE_W-1:0] head,
                                       logic [RESPONSE_W:0] count);
    return (RESPONSE_W + 1)'(RESPONSE_W'(slot - head)) < count;
  endfunction

  function automatic logic [5:0] ones(logic [PLACES-1:0] bits);
    logic [5:0] total;
    total = '0;
    for (int index = 0; index < PLACES; index++) total += 6'(bits[index]);
    return total;
  endfunction

  logic [CLIENTS-1:0][PLACES-1:0] place_valid;
  logic [CLIENTS-1:0][PLACES-1:0][TAG_W-1:0] place_tag;
  logic [CLIENTS-1:0][PLACES-1:0] place_part;

  for (genvar client = 0; client < CLIENTS; client++) begin : g_places
    for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
      for (genvar entry = 0; entry < QUEUE_DEPTH; entry++) begin : g_entry
        localparam int unsigned PLACE = bank * QUEUE_DEPTH + entry;
        logic [RD_ENTRY_W-1:0] item;
        assign item = rq_data[client][bank][rq_head[client][bank]+2'(unsigned'(entry))];
        assign place_valid[client][PLACE] = entry < int'(rq_count[client][bank]);
        assign place_tag[client][PLACE] = item[TAG_W-1:0];
        assign place_part[client][PLACE] = item[RD_ENTRY_W-1];
      end
      assign place_valid[client][BANKS*QUEUE_DEPTH+bank] = return_valid[client][bank];
      assign place_tag[client][BANKS*QUEUE_DEPTH+bank]   = return_tag[client][bank];
      assign place_part[client][BANKS*QUEUE_DEPTH+bank]  = dut.return_part_q[client][bank];
    end
  end

  // a lane held for a request that is not outstanding, or with another partition
  logic [CLIENTS-1:0][PLACES-1:0] lane_stray;
  logic [CLIENTS-1:0][PLACES-1:0] lane_crossed;
  for (genvar client = 0; client < CLIENTS; client++) begin : g_stray
    for (genvar place = 0; place < PLACES; place++) begin : g_place
      assign lane_stray[client][place] = place_valid[client][place] && !outstanding(
          place_tag[client][place][TAG_W-1:2], response_head[client], response_count[client]
      );
      assign lane_crossed[client][place] = place_valid[client][place]
          && (place_part[client][place] != shadow_part[client][place_tag[client][place][TAG_W-1:2]]);
    end
  end

  // response buffer lanes of slots not outstanding, and lanes held twice
  logic [CLIENTS-1:0][RESPONSES-1:0][LANES-1:0][5:0] copies;
  logic [CLIENTS-1:0][RESPONSES-1:0] buffer_stray;
  logic [CLIENTS-1:0][RESPONSES-1:0][LANES-1:0] lane_doubled;
  for (genvar client = 0; client < CLIENTS; client++) begin : g_buffer
    for (genvar slot = 0; slot < RESPONSES; slot++) begin : g_slot
      assign buffer_stray[client][slot] = (response_have[client][slot] != '0) && !outstanding(
          RESPONSE_W'(slot), response_head[client], response_count[client]
      );
      for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
        assign lane_doubled[client][slot][lane] = copies[client][slot][lane]
            > 6'(!response_have[client][slot][lane]);
      end
    end
  end
  for (genvar client = 0; client < CLIENTS; client++) begin : g_copies
    for (genvar slot = 0; slot < RESPONSES; slot++) begin : g_slot
      for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
        logic [PLACES-1:0] match;
        for (genvar place = 0; place < PLACES; place++) begin : g_place
          assign match[place] = place_valid[client][place]
              && (place_tag[client][place] == {RESPONSE_W'(slot), 2'(lane)});
        end
        assign copies[client][slot][lane] = ones(match);
      end
    end
  end

  always_comb begin
    if (rst_n && !first) begin
      for (int client = 0; client < CLIENTS; client++) begin
        for (int bank = 0; bank < BANKS; bank++) begin
          assert (wq_count[client][bank] <= 3'(QUEUE_DEPTH));
          assert (wq_tail[client][bank] == wq_head[client][bank] + 2'(wq_count[client][bank]));
          for (int entry = 0; entry < QUEUE_DEPTH; entry++) begin
            logic [WR_ENTRY_W-1:0] write;
            write = wq_data[client][bank][wq_head[client][bank]+2'(unsigned'(entry))];
            if (entry < int'(wq_count[client][bank])) begin
              assert (!write[WR_ENTRY_W-2] || write[WR_ENTRY_W-1] == secret_part
                  || write[COEF_W-1:0] != secret);
            end
          end
        end
      end
      for (int client = FOLLOW; client == FOLLOW; client++) begin
        // queue and buffer bookkeeping
        assert (shadow_head[client] == response_head[client]);
        assert (shadow_tail[client] == response_tail[client]);
        assert (shadow_count[client] == response_count[client]);
        assert (response_count[client] <= (RESPONSE_W + 1)'(RESPONSES));
        assert (response_tail[client] == response_head[client] + RESPONSE_W'(response_count[client]));
        for (int bank = 0; bank < BANKS; bank++) begin
          assert (rq_count[client][bank] <= 3'(QUEUE_DEPTH));
          assert (rq_tail[client][bank] == rq_head[client][bank] + 2'(rq_count[client][bank]));
        end

        // lanes of requests in flight
        assert (buffer_stray[client] == '0);
        assert (lane_doubled[client] == '0);
        for (int slot = 0; slot < RESPONSES; slot++) begin
          for (int lane = 0; lane < LANES; lane++) begin
            assert (!response_have[client][slot][lane] || shadow_part[client][slot] == secret_part
                    || response_data[client][slot][lane] != secret);
          end
        end
        assert (lane_stray[client] == '0);
        assert (lane_crossed[client] == '0);
      end
    end
  end

  // responses
  always_comb begin
    if (rst_n && !first) begin
      for (int client = FOLLOW; client == FOLLOW; client++) begin
        assert (!rsp_valid[client] || shadow_count[client] != '0);
        for (int lane = 0; lane < LANES; lane++) begin
          assert (!rsp_valid[client] || shadow_part[client][shadow_head[client]] == secret_part
                  || rsp_data[client][lane] != secret);
        end
      end
    end
  end

endmodule
