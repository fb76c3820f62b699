`ifndef SYNTHESIS
module dpq_spad_chk
  import dpq_pkg::*;
#(
    localparam int unsigned CLIENTS = 2,
    localparam int unsigned RESPONSES = 8,
    localparam int unsigned RESPONSE_COUNT_W = $clog2(RESPONSES + 1),
    localparam int unsigned QUEUE_DEPTH = 4,
    localparam int unsigned QUEUE_PTR_W = $clog2(QUEUE_DEPTH),
    localparam int unsigned QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1)
) (
    input logic                                                  clk,
    input logic                                                  rst_n,
    input logic [NUM_CTX-1:0]                                    lock,
    input logic                                                  rd_part,
    input logic [  BANKS-1:0]                                    rd_en,
    input logic [  BANKS-1:0][           ROW_W-1:0]              rd_row,
    input logic                                                  wr_part,
    input logic [  BANKS-1:0]                                    wr_en,
    input logic [  BANKS-1:0][           ROW_W-1:0]              wr_row,
    input logic [  BANKS-1:0][          COEF_W-1:0]              wr_data,
    input logic [CLIENTS-1:0]                                    stream_wr_valid,
    input logic [CLIENTS-1:0]                                    stream_wr_ready,
    input logic [CLIENTS-1:0]                                    stream_wr_part,
    input logic [CLIENTS-1:0][          SLOT_W-1:0]              stream_wr_slot,
    input logic [CLIENTS-1:0][           LANES-1:0]              stream_wr_en,
    input logic [CLIENTS-1:0][           LANES-1:0][SADDR_W-1:0] stream_wr_addr,
    input logic [CLIENTS-1:0][           LANES-1:0][ COEF_W-1:0] stream_wr_data,
    input logic [CLIENTS-1:0]                                    stream_rd_valid,
    input logic [CLIENTS-1:0]                                    stream_rd_ready,
    input logic [CLIENTS-1:0]                                    stream_rd_part,
    input logic [CLIENTS-1:0][          SLOT_W-1:0]              stream_rd_slot,
    input logic [CLIENTS-1:0][           LANES-1:0][SADDR_W-1:0] stream_rd_addr,
    input logic [CLIENTS-1:0]                                    stream_rsp_valid,
    input logic [NUM_CTX-1:0]                                    scrub_req,
    input logic [NUM_CTX-1:0]                                    scrub_busy,
    input logic [NUM_CTX-1:0][           BANKS-1:0]              bank_rd_en,
    input logic [NUM_CTX-1:0][           BANKS-1:0][  ROW_W-1:0] bank_rd_row,
    input logic [NUM_CTX-1:0][           BANKS-1:0]              bank_wr_en,
    input logic [NUM_CTX-1:0][           BANKS-1:0][  ROW_W-1:0] bank_wr_row,
    input logic [NUM_CTX-1:0][           BANKS-1:0][ COEF_W-1:0] bank_wr_data,
    input logic [NUM_CTX-1:0][           BANKS-1:0][CLIENTS-1:0] stream_rd_grant,
    input logic [NUM_CTX-1:0][           BANKS-1:0][CLIENTS-1:0] stream_wr_grant,
    input logic [CLIENTS-1:0][           BANKS-1:0]              wq_push,
    input logic [CLIENTS-1:0][           BANKS-1:0]              wq_full,
    input logic [CLIENTS-1:0][           BANKS-1:0]              rq_push,
    input logic [CLIENTS-1:0][           BANKS-1:0]              rq_full,
    input logic [CLIENTS-1:0][RESPONSE_COUNT_W-1:0]              response_count
);

  function automatic logic lanes_apart(logic [LANES-1:0] enable, logic [SLOT_W-1:0] slot,
                                       logic [LANES-1:0][SADDR_W-1:0] addr);
    logic apart;
    apart = 1'b1;
    for (int first = 0; first < LANES; first++) begin
      for (int second = first + 1; second < LANES; second++) begin
        if (enable[first] && enable[second] && (spad_bank(
                slot, addr[first]
            ) == spad_bank(
                slot, addr[second]
            ))) begin
          apart = 1'b0;
        end
      end
    end
    return apart;
  endfunction

  localparam int unsigned QUEUES = 2 * CLIENTS;

  function automatic logic held(logic [QUEUE_PTR_W-1:0] head, logic [QUEUE_COUNT_W-1:0] count,
                                int unsigned entry);
    logic [QUEUE_PTR_W-1:0] offset;
    offset = QUEUE_PTR_W'(entry) - head;
    return QUEUE_COUNT_W'(offset) < count;
  endfunction

  // every entry of every bank queue: sampler writes, sampler reads, codec writes, codec reads
  logic [QUEUES-1:0][BANKS-1:0][QUEUE_DEPTH-1:0] entry_held;
  logic [QUEUES-1:0][BANKS-1:0][QUEUE_DEPTH-1:0] entry_live;
  logic [QUEUES-1:0][BANKS-1:0][QUEUE_DEPTH-1:0] entry_part;
  logic [NUM_CTX-1:0] queued_parts;
  logic [NUM_CTX-1:0] dropped_parts;

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_queue
    for (genvar entry = 0; entry < QUEUE_DEPTH; entry++) begin : g_entry
      assign entry_held[0][bank][entry] = held(
          u_sampler.g_bank[bank].u_write_queue.head,
          u_sampler.g_bank[bank].u_write_queue.count,
          entry
      );
      assign entry_live[0][bank][entry] = u_sampler.g_bank[bank].u_write_queue.live[entry];
      assign entry_part[0][bank][entry] = u_sampler.g_bank[bank].u_write_queue.entry_part[entry];
      assign entry_held[1][bank][entry] = held(
          u_sampler.g_bank[bank].u_read_queue.head, u_sampler.g_bank[bank].u_read_queue.count, entry
      );
      assign entry_live[1][bank][entry] = u_sampler.g_bank[bank].u_read_queue.live[entry];
      assign entry_part[1][bank][entry] = u_sampler.g_bank[bank].u_read_queue.entry_part[entry];
      assign entry_held[2][bank][entry] = held(
          u_codec.g_bank[bank].u_write_queue.head, u_codec.g_bank[bank].u_write_queue.count, entry
      );
      assign entry_live[2][bank][entry] = u_codec.g_bank[bank].u_write_queue.live[entry];
      assign entry_part[2][bank][entry] = u_codec.g_bank[bank].u_write_queue.entry_part[entry];
      assign entry_held[3][bank][entry] = held(
          u_codec.g_bank[bank].u_read_queue.head, u_codec.g_bank[bank].u_read_queue.count, entry
      );
      assign entry_live[3][bank][entry] = u_codec.g_bank[bank].u_read_queue.live[entry];
      assign entry_part[3][bank][entry] = u_codec.g_bank[bank].u_read_queue.entry_part[entry];
    end
  end

  // partitions with a request still to be carried out, and with a dropped one still queued
  always_comb begin
    queued_parts  = '0;
    dropped_parts = '0;
    for (int queue = 0; queue < QUEUES; queue++) begin
      for (int bank = 0; bank < BANKS; bank++) begin
        for (int entry = 0; entry < QUEUE_DEPTH; entry++) begin
          if (entry_held[queue][bank][entry]) begin
            if (entry_live[queue][bank][entry]) begin
              queued_parts[entry_part[queue][bank][entry]] = 1'b1;
            end else begin
              dropped_parts[entry_part[queue][bank][entry]] = 1'b1;
            end
          end
        end
      end
    end
  end

  // stream port rules
  for (genvar client = 0; client < CLIENTS; client++) begin : g_client
    assert_wr_lanes_apart :
    assert property (@(posedge clk) disable iff (!$sampled(
        rst_n
    )) stream_wr_valid[client] |-> lanes_apart(
        stream_wr_en[client], stream_wr_slot[client], stream_wr_addr[client]
    ));

    assert_rd_lanes_apart :
    assert property (@(posedge clk) disable iff (!$sampled(
        rst_n
    )) stream_rd_valid[client] |-> lanes_apart(
        '1, stream_rd_slot[client], stream_rd_addr[client]
    ));

    assert_wr_slot :
    assert property (@(posedge clk) disable iff (!$sampled(
        rst_n
    )) stream_wr_valid[client] |-> stream_wr_slot[client] < SLOT_W'(SLOTS));

    assert_rd_slot :
    assert property (@(posedge clk) disable iff (!$sampled(
        rst_n
    )) stream_rd_valid[client] |-> stream_rd_slot[client] < SLOT_W'(SLOTS));

    assert_wr_held :
    assert property (@(posedge clk) disable iff (!$sampled(
        rst_n
    )) stream_wr_valid[client] && !stream_wr_ready[client] |=> stream_wr_valid[client] && $stable(
        stream_wr_part[client]
    ) && $stable(
        stream_wr_slot[client]
    ) && $stable(
        stream_wr_en[client]
    ) && $stable(
        stream_wr_addr[client]
    ) && $stable(
        stream_wr_data[client]
    ));

    assert_rd_held :
    assert property (@(posedge clk) disable iff (!$sampled(
        rst_n
    )) stream_rd_valid[client] && !stream_rd_ready[client] |=> stream_rd_valid[client] && $stable(
        stream_rd_part[client]
    ) && $stable(
        stream_rd_slot[client]
    ) && $stable(
        stream_rd_addr[client]
    ));

    for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
      assert_wr_reduced :
      assert property (@(posedge clk) disable iff (!$sampled(
          rst_n
      )) stream_wr_valid[client] &&
          stream_wr_en[client][lane] |-> stream_wr_data[client][lane] < COEF_W'(Q));
    end

    // queues and response buffer
    assert_write_queue_overflow :
    assert property (@(posedge clk) disable iff (!$sampled(
        rst_n
    )) (wq_push[client] & wq_full[client]) == '0);

    assert_read_queue_overflow :
    assert property (@(posedge clk) disable iff (!$sampled(
        rst_n
    )) (rq_push[client] & rq_full[client]) == '0);

    assert_response_count :
    assert property (@(posedge clk) disable iff (!$sampled(
        rst_n
    )) response_count[client] <= RESPONSE_COUNT_W'(RESPONSES));

    assert_response_owed :
    assert property (@(posedge clk) disable iff (!$sampled(
        rst_n
    )) stream_rsp_valid[client] |-> response_count[client] != '0);
  end

  // bank ports
  for (genvar part = 0; part < NUM_CTX; part++) begin : g_part
    for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
      assert_poly_read_served :
      assert property (@(posedge clk) disable iff (!$sampled(
          rst_n
      )) rd_en[bank] && (rd_part == 1'(part)) |-> bank_rd_en[part][bank] &&
          (bank_rd_row[part][bank] == rd_row[bank]) && (stream_rd_grant[part][bank] == '0));

      assert_poly_write_served :
      assert property (@(posedge clk) disable iff (!$sampled(
          rst_n
      )) wr_en[bank] && (wr_part == 1'(part)) |-> bank_wr_en[part][bank] && (
          bank_wr_row[part][bank] == wr_row[bank]) && (bank_wr_data[part][bank] == wr_data[bank]) &&
          (stream_wr_grant[part][bank] == '0) && !scrub_busy[part]);

      assert_stream_read_open :
      assert property (@(posedge clk) disable iff (!$sampled(
          rst_n
      )) stream_rd_grant[part][bank] != '0 |-> !lock[part] && !scrub_busy[part]);

      assert_stream_write_open :
      assert property (@(posedge clk) disable iff (!$sampled(
          rst_n
      )) stream_wr_grant[part][bank] != '0 |-> !lock[part] && !scrub_busy[part]);

      assert_one_stream_read :
      assert property (@(posedge clk) disable iff (!$sampled(
          rst_n
      )) $onehot0(
          stream_rd_grant[part][bank]
      ));

      assert_one_stream_write :
      assert property (@(posedge clk) disable iff (!$sampled(
          rst_n
      )) $onehot0(
          stream_wr_grant[part][bank]
      ));

      assert_bank_write_reduced :
      assert property (@(posedge clk) disable iff (!$sampled(
          rst_n
      )) bank_wr_en[part][bank] |-> bank_wr_data[part][bank] < COEF_W'(Q));

      assert_bank_read_row :
      assert property (@(posedge clk) disable iff (!$sampled(
          rst_n
      )) bank_rd_en[part][bank] |-> bank_rd_row[part][bank] < ROW_W'(BANK_ROWS));

      assert_bank_write_row :
      assert property (@(posedge clk) disable iff (!$sampled(
          rst_n
      )) bank_wr_en[part][bank] |-> bank_wr_row[part][bank] < ROW_W'(BANK_ROWS));
    end

    assert_scrub_start :
    assert property (@(posedge clk) disable iff (!$sampled(
        rst_n
    )) scrub_req[part] |=> scrub_busy[part]);

    // the bank queues are searched whole, not only at their heads
    assert_scrub_leaves_no_request :
    assert property (@(posedge clk) disable iff (!$sampled(
        rst_n
    )) $past(
        rst_n
    ) && $fell(
        scrub_busy[part]
    ) |-> !queued_parts[part]);
  end

  // coverage
  cover_scrub_meets_requests :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) (scrub_busy & queued_parts) != '0);
  cover_scrub_ends_behind_lock :
  cover property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) $past(
      rst_n
  ) && (($fell(
      scrub_busy[0]
  ) && dropped_parts[0]) || ($fell(
      scrub_busy[1]
  ) && dropped_parts[1])));
  cover_write_queue_full :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) wq_full != '0);
  cover_read_queue_full :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) rq_full != '0);
  cover_responses_full :
  cover property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) response_count[0] == RESPONSE_COUNT_W'(RESPONSES) ||
      response_count[1] == RESPONSE_COUNT_W'(RESPONSES));
  cover_write_stall :
  cover property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) (stream_wr_valid & ~stream_wr_ready) != '0);
  cover_read_stall :
  cover property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) (stream_rd_valid & ~stream_rd_ready) != '0);

endmodule

bind dpq_spad dpq_spad_chk u_spad_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .lock            (poly.lock),
    .rd_part         (poly.rd_part),
    .rd_en           (poly.rd_en),
    .rd_row          (poly.rd_row),
    .wr_part         (poly.wr_part),
    .wr_en           (poly.wr_en),
    .wr_row          (poly.wr_row),
    .wr_data         (poly.wr_data),
    .stream_wr_valid ({codec.wr_valid, sampler.wr_valid}),
    .stream_wr_ready ({codec.wr_ready, sampler.wr_ready}),
    .stream_wr_part  ({codec.wr_part, sampler.wr_part}),
    .stream_wr_slot  ({codec.wr_slot, sampler.wr_slot}),
    .stream_wr_en    ({codec.wr_en, sampler.wr_en}),
    .stream_wr_addr  ({codec.wr_addr, sampler.wr_addr}),
    .stream_wr_data  ({codec.wr_data, sampler.wr_data}),
    .stream_rd_valid ({codec.rd_valid, sampler.rd_valid}),
    .stream_rd_ready ({codec.rd_ready, sampler.rd_ready}),
    .stream_rd_part  ({codec.rd_part, sampler.rd_part}),
    .stream_rd_slot  ({codec.rd_slot, sampler.rd_slot}),
    .stream_rd_addr  ({codec.rd_addr, sampler.rd_addr}),
    .stream_rsp_valid({codec.rsp_valid, sampler.rsp_valid}),
    .scrub_req       (scrub_req),
    .scrub_busy      (scrub_busy),
    .bank_rd_en      (bank_rd_en),
    .bank_rd_row     (bank_rd_row),
    .bank_wr_en      (bank_wr_en),
    .bank_wr_row     (bank_wr_row),
    .bank_wr_data    (bank_wr_data),
    .stream_rd_grant (stream_rd_grant),
    .stream_wr_grant (stream_wr_grant),
    .wq_push         ({u_codec.wq_push, u_sampler.wq_push}),
    .wq_full         ({u_codec.wq_full, u_sampler.wq_full}),
    .rq_push         ({u_codec.rq_push, u_sampler.rq_push}),
    .rq_full         ({u_codec.rq_full, u_sampler.rq_full}),
    .response_count  ({u_codec.response_count, u_sampler.response_count})
);
`endif
