module dpq_spad_client
  import dpq_pkg::*;
#(
    parameter logic UNIFORM_WRITES = 1'b0
) (
    input  logic                                      clk,
    input  logic                                      rst_n,
           dpq_spad_if.spad                           port,
    input  logic            [NUM_CTX-1:0]             part_busy,
    output logic            [  BANKS-1:0]             rd_head_valid,
    output logic            [  BANKS-1:0]             rd_head_live,
    output logic            [  BANKS-1:0]             rd_head_part,
    output logic            [  BANKS-1:0][ ROW_W-1:0] rd_head_row,
    input  logic            [  BANKS-1:0]             rd_grant,
    input  logic            [  BANKS-1:0][COEF_W-1:0] rd_return_data,
    output logic            [  BANKS-1:0]             wr_head_valid,
    output logic            [  BANKS-1:0]             wr_head_live,
    output logic            [  BANKS-1:0]             wr_head_part,
    output logic            [  BANKS-1:0][ ROW_W-1:0] wr_head_row,
    output logic            [  BANKS-1:0][COEF_W-1:0] wr_head_data,
    output logic            [  BANKS-1:0]             wr_head_write,
    input  logic            [  BANKS-1:0]             wr_grant,
    output logic                                      wr_idle
);

  localparam int unsigned QUEUE_DEPTH = 4;
  localparam int unsigned QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam int unsigned RESPONSES = 8;
  localparam int unsigned RESPONSE_W = $clog2(RESPONSES);
  localparam int unsigned RESPONSE_COUNT_W = $clog2(RESPONSES + 1);
  localparam int unsigned LANE_W = $clog2(LANES);
  localparam int unsigned RETURN_TAG_W = RESPONSE_W + LANE_W;
  localparam int unsigned RD_ENTRY_W = 1 + ROW_W + RETURN_TAG_W;
  localparam int unsigned WR_ENTRY_W = 2 + ROW_W + COEF_W;

  logic wr_space;
  logic rd_space;
  logic wr_fire;
  logic rd_fire;
  logic [LANES-1:0][BANK_W-1:0] wr_lane_bank;
  logic [LANES-1:0][ROW_W-1:0] wr_lane_row;
  logic [LANES-1:0][BANK_W-1:0] rd_lane_bank;
  logic [LANES-1:0][ROW_W-1:0] rd_lane_row;

  logic [BANKS-1:0] wq_push;
  logic [BANKS-1:0] wq_full;
  logic [BANKS-1:0][QUEUE_COUNT_W-1:0] wq_count;
  logic [BANKS-1:0][QUEUE_COUNT_W-1:0] wq_wait;
  logic [BANKS-1:0][WR_ENTRY_W-1:0] wq_push_entry;
  logic [BANKS-1:0][WR_ENTRY_W-1:0] wq_head_entry;
  logic [BANKS-1:0] rq_push;
  logic [BANKS-1:0] rq_full;
  logic [BANKS-1:0][QUEUE_COUNT_W-1:0] rq_count;
  logic [BANKS-1:0][QUEUE_COUNT_W-1:0] rq_wait;
  logic [BANKS-1:0][RD_ENTRY_W-1:0] rq_push_entry;
  logic [BANKS-1:0][RD_ENTRY_W-1:0] rq_head_entry;

  logic [BANKS-1:0] return_valid;
  logic [BANKS-1:0][RETURN_TAG_W-1:0] return_tag;
  logic [RESPONSES-1:0][LANES-1:0] response_have;
  logic [RESPONSES-1:0][LANES-1:0][COEF_W-1:0] response_data;
  logic [RESPONSE_W-1:0] response_head;
  logic [RESPONSE_W-1:0] response_tail;
  logic [RESPONSE_COUNT_W-1:0] response_count;
  logic response_fire;

  // lane placement
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      wr_lane_bank[lane] = spad_bank(port.wr_slot, port.wr_addr[lane]);
      wr_lane_row[lane]  = spad_row(port.wr_slot, port.wr_addr[lane]);
      rd_lane_bank[lane] = spad_bank(port.rd_slot, port.rd_addr[lane]);
      rd_lane_row[lane]  = spad_row(port.rd_slot, port.rd_addr[lane]);
    end
  end

  // with uniform writes every request takes an entry in every bank queue, and the entries with no
  // lane wait for a port like writes and then write nothing. Queue levels and ready then follow
  // the request times alone, not the lanes' banks, which depend on the data.
  always_comb begin
    wr_space = !part_busy[port.wr_part];
    rd_space = !part_busy[port.rd_part] && (response_count != RESPONSE_COUNT_W'(RESPONSES));
    if (UNIFORM_WRITES && (wq_full != '0)) begin
      wr_space = 1'b0;
    end
    for (int lane = 0; lane < LANES; lane++) begin
      if (port.wr_en[lane] && wq_full[wr_lane_bank[lane]]) begin
        wr_space = 1'b0;
      end
      if (rq_full[rd_lane_bank[lane]]) begin
        rd_space = 1'b0;
      end
    end
  end

  // ready stays low in reset and while the partition scrubs
  assign port.wr_ready = rst_n && wr_space;
  assign wr_idle = wq_count == '0;
  assign port.rd_ready = rst_n && rd_space;
  assign wr_fire = port.wr_valid && port.wr_ready;
  assign rd_fire = port.rd_valid && port.rd_ready;

  // split requests into bank queues
  always_comb begin
    wq_push = '0;
    wq_push_entry = '0;
    rq_push = '0;
    rq_push_entry = '0;
    if (UNIFORM_WRITES) begin
      for (int bank = 0; bank < BANKS; bank++) begin
        wq_push[bank] = wr_fire;
        wq_push_entry[bank] = {port.wr_part, 1'b0, ROW_W'(0), COEF_W'(0)};
      end
    end
    for (int lane = 0; lane < LANES; lane++) begin
      if (port.wr_en[lane]) begin
        wq_push[wr_lane_bank[lane]] = wr_fire;
        wq_push_entry[wr_lane_bank[lane]] = {
          port.wr_part, 1'b1, wr_lane_row[lane], port.wr_data[lane]
        };
      end
      rq_push[rd_lane_bank[lane]] = rd_fire;
      rq_push_entry[rd_lane_bank[lane]] = {
        port.rd_part, rd_lane_row[lane], response_tail, LANE_W'(lane)
      };
    end
  end

  // a write and a read taken in one cycle count the write as older
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    assign wq_wait[bank] = rq_count[bank] - QUEUE_COUNT_W'(rd_grant[bank]);
    assign rq_wait[bank] = wq_count[bank] - QUEUE_COUNT_W'(wr_grant[bank])
        + QUEUE_COUNT_W'(wq_push[bank]);

    dpq_spad_fifo #(
        .WIDTH(WR_ENTRY_W),
        .DEPTH(QUEUE_DEPTH)
    ) u_write_queue (
        .clk       (clk),
        .rst_n     (rst_n),
        .push      (wq_push[bank]),
        .push_data (wq_push_entry[bank]),
        .push_wait (wq_wait[bank]),
        .pop       (wr_grant[bank]),
        .other_pop (rd_grant[bank]),
        .part_scrub(part_busy),
        .head_valid(wr_head_valid[bank]),
        .head_live (wr_head_live[bank]),
        .head_data (wq_head_entry[bank]),
        .count     (wq_count[bank]),
        .full      (wq_full[bank])
    );

    dpq_spad_fifo #(
        .WIDTH(RD_ENTRY_W),
        .DEPTH(QUEUE_DEPTH)
    ) u_read_queue (
        .clk       (clk),
        .rst_n     (rst_n),
        .push      (rq_push[bank]),
        .push_data (rq_push_entry[bank]),
        .push_wait (rq_wait[bank]),
        .pop       (rd_grant[bank]),
        .other_pop (wr_grant[bank]),
        .part_scrub(part_busy),
        .head_valid(rd_head_valid[bank]),
        .head_live (rd_head_live[bank]),
        .head_data (rq_head_entry[bank]),
        .count     (rq_count[bank]),
        .full      (rq_full[bank])
    );

    assign {wr_head_part[bank], wr_head_write[bank], wr_head_row[bank], wr_head_data[bank]} =
        wq_head_entry[bank];
    assign rd_head_part[bank] = rq_head_entry[bank][RD_ENTRY_W-1];
    assign rd_head_row[bank] = rq_head_entry[bank][RETURN_TAG_W+:ROW_W];
  end

  // read returns, one cycle after the grant
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      return_valid <= '0;
    end else begin
      return_valid <= rd_grant;
    end
  end

  always_ff @(posedge clk) begin
    for (int bank = 0; bank < BANKS; bank++) begin
      if (rd_grant[bank]) begin
        return_tag[bank] <= rq_head_entry[bank][RETURN_TAG_W-1:0];
      end
    end
  end

  // responses in request order
  assign response_fire  = &response_have[response_head];
  assign port.rsp_valid = rst_n && response_fire;
  assign port.rsp_data  = response_data[response_head];

  always_ff @(posedge clk) begin
    for (int bank = 0; bank < BANKS; bank++) begin
      if (return_valid[bank]) begin
        response_data[return_tag[bank][LANE_W+:RESPONSE_W]][return_tag[bank][LANE_W-1:0]] <=
            rd_return_data[bank];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      response_have  <= '0;
      response_head  <= '0;
      response_tail  <= '0;
      response_count <= '0;
    end else begin
      if (response_fire) begin
        response_have[response_head] <= '0;
        response_head <= response_head + 1'b1;
      end
      for (int bank = 0; bank < BANKS; bank++) begin
        if (return_valid[bank]) begin
          response_have[return_tag[bank][LANE_W+:RESPONSE_W]][return_tag[bank][LANE_W-1:0]] <= 1'b1;
        end
      end
      if (rd_fire) begin
        response_tail <= response_tail + 1'b1;
      end
      response_count <= response_count + RESPONSE_COUNT_W'(rd_fire)
          - RESPONSE_COUNT_W'(response_fire);
    end
  end

endmodule
