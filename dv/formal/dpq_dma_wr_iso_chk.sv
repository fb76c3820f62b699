`ifndef SYNTHESIS
module dpq_dma_wr_iso_chk
  import dpq_pkg::*;
#(
    parameter  int unsigned AXI_DATA_WIDTH = 128,
    parameter  int unsigned NUM_QUEUES     = 16,
    localparam int unsigned WORDS          = AXI_DATA_WIDTH / STREAM_W,
    localparam int unsigned REC_BEATS      = REC_W / AXI_DATA_WIDTH,
    localparam int unsigned ORDER          = 8,
    localparam int unsigned ORDER_W        = $clog2(ORDER),
    localparam int unsigned RECORDS        = 4,
    localparam int unsigned RECORD_W       = $clog2(RECORDS)
) (
    input logic                                    clk,
    input logic                                    rst_n,
    input logic [       NUM_CTX-1:0]               cmd_valid,
    input logic [       NUM_CTX-1:0]               cmd_ready,
    input logic [       NUM_CTX-1:0][ QUEUE_W-1:0] cmd_queue,
    input logic [       NUM_CTX-1:0]               in_valid,
    input logic [       NUM_CTX-1:0]               in_ready,
    input logic [       NUM_CTX-1:0][STREAM_W-1:0] in_data,
    input logic [       NUM_CTX-1:0]               ctx_idle,
    input logic                                    rec_valid,
    input logic                                    rec_ready,
    input logic [        ADDR_W-1:0]               rec_addr,
    input logic [       QUEUE_W-1:0]               rec_queue,
    input logic [         REC_W-1:0]               rec_data,
    input logic [      AXI_ID_W-1:0]               awid,
    input logic [        ADDR_W-1:0]               awaddr,
    input logic [    AXI_USER_W-1:0]               awuser,
    input logic                                    awvalid,
    input logic                                    awready,
    input logic [AXI_DATA_WIDTH-1:0]               wdata,
    input logic                                    wlast,
    input logic                                    wvalid,
    input logic                                    wready
);

  // burst sources in the order of their write addresses
  localparam logic [1:0] SOURCE_REC = 2'd2;
  localparam logic [1:0] SOURCE_NONE = 2'd3;

  function automatic logic [1:0] source_of(logic [AXI_ID_W-1:0] id);
    case (id)
      AWID_CTX0: return 2'd0;
      AWID_CTX1: return 2'd1;
      AWID_REC:  return SOURCE_REC;
      default:   return SOURCE_NONE;
    endcase
  endfunction

  logic past_valid;
  logic aw_taken_q;
  logic aw_valid_q;
  logic aw_new;
  logic aw_fire;
  logic w_fire;
  logic burst_end;
  logic [1:0] aw_source;

  assign aw_fire = awvalid && awready;
  assign w_fire = wvalid && wready;
  assign burst_end = w_fire && wlast;
  assign aw_new = awvalid && (!aw_valid_q || aw_taken_q);
  assign aw_source = source_of(awid);

  logic [ORDER-1:0][1:0] order;
  logic [ORDER_W-1:0] order_head;
  logic [ORDER_W-1:0] order_tail;
  logic [ORDER_W:0] order_count;
  logic [1:0] w_source;
  assign w_source = order[order_head];

  // job queue of each context, taken from its commands; a context whose commands changed queue
  // while it was busy has no single job, and its bursts are not checked until it is idle again
  logic [NUM_CTX-1:0][QUEUE_W-1:0] job_queue;
  logic [NUM_CTX-1:0] one_job;

  // records accepted, with a pointer for the address and one for the data
  logic [RECORDS-1:0][ADDR_W-1:0] record_addr;
  logic [RECORDS-1:0][QUEUE_W-1:0] record_queue;
  logic [RECORDS-1:0][REC_W-1:0] record_data;
  logic [RECORD_W-1:0] record_tail;
  logic [RECORD_W-1:0] record_addr_head;
  logic [RECORD_W-1:0] record_data_head;
  logic [RECORD_W:0] record_addr_count;
  logic [RECORD_W:0] record_data_count;
  logic [$clog2(REC_BEATS+1)-1:0] record_beat;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      past_valid <= 1'b0;
      aw_taken_q <= 1'b0;
      aw_valid_q <= 1'b0;
      order_head <= '0;
      order_tail <= '0;
      order_count <= '0;
      record_tail <= '0;
      record_addr_head <= '0;
      record_data_head <= '0;
      record_addr_count <= '0;
      record_data_count <= '0;
      record_beat <= '0;
      one_job <= '1;
    end else begin
      past_valid <= 1'b1;
      for (int c = 0; c < NUM_CTX; c++) begin
        if (ctx_idle[c]) begin
          one_job[c] <= 1'b1;
        end else if (cmd_valid[c] && cmd_ready[c] && cmd_queue[c] != job_queue[c]) begin
          one_job[c] <= 1'b0;
        end
      end
      aw_taken_q <= aw_fire;
      aw_valid_q <= awvalid;
      if (aw_new) begin
        order[order_tail] <= aw_source;
        order_tail <= order_tail + 1'b1;
      end
      if (burst_end) order_head <= order_head + 1'b1;
      order_count <= order_count + (ORDER_W + 1)'(aw_new) - (ORDER_W + 1)'(burst_end);

      if (rec_valid && rec_ready) begin
        record_addr[record_tail] <= rec_addr;
        record_queue[record_tail] <= rec_queue;
        record_data[record_tail] <= rec_data;
        record_tail <= record_tail + 1'b1;
      end
      if (aw_new && aw_source == SOURCE_REC) record_addr_head <= record_addr_head + 1'b1;
      record_addr_count <= record_addr_count + (RECORD_W + 1)'(rec_valid && rec_ready)
          - (RECORD_W + 1)'(aw_new && aw_source == SOURCE_REC);
      if (w_fire && w_source == SOURCE_REC) begin
        if (wlast) begin
          record_beat <= '0;
          record_data_head <= record_data_head + 1'b1;
        end else begin
          record_beat <= record_beat + 1'b1;
        end
      end
      record_data_count <= record_data_count + (RECORD_W + 1)'(rec_valid && rec_ready)
          - (RECORD_W + 1)'(burst_end && w_source == SOURCE_REC);
    end
    for (int c = 0; c < NUM_CTX; c++) begin
      if (cmd_valid[c] && cmd_ready[c]) job_queue[c] <= cmd_queue[c];
    end
  end

  // address and user of each burst
  logic context_user;
  logic record_user;
  logic record_beat_matches;
  assign context_user = !awvalid || aw_source >= SOURCE_REC || !one_job[aw_source[0]]
      || awuser == AXI_USER_W'(job_queue[aw_source[0]]);
  assign record_user = !aw_new || aw_source != SOURCE_REC || (record_addr_count != '0
      && awuser == AXI_USER_W'(record_queue[record_addr_head])
      && awaddr[ADDR_W-1:4] == record_addr[record_addr_head][ADDR_W-1:4]);
  assign record_beat_matches = !wvalid || w_source != SOURCE_REC || (record_data_count != '0
      && wdata == record_data[record_data_head][record_beat*AXI_DATA_WIDTH+:AXI_DATA_WIDTH]);

`ifdef FORMAL
  // one stream word or record word, given to a single source by the harness and fixed for the
  // whole trace
  logic [STREAM_W-1:0] secret;
  logic [1:0] secret_source;
  always_ff @(posedge clk) begin
    secret <= secret;
    secret_source <= secret_source;
  end
  logic secret_in_beat;
  always_comb begin
    secret_in_beat = 1'b0;
    for (int word = 0; word < WORDS; word++) begin
      if (wdata[word*STREAM_W+:STREAM_W] == secret) secret_in_beat = 1'b1;
    end
  end

  assert_known_id :
  assert property (@(posedge clk) !rst_n || !awvalid || aw_source != SOURCE_NONE);

  assert_data_after_address :
  assert property (@(posedge clk) !rst_n || !wvalid || order_count != '0);

  assert_context_user :
  assert property (@(posedge clk) !rst_n || context_user);

  assert_record_user :
  assert property (@(posedge clk) !rst_n || record_user);

  assert_record_data :
  assert property (@(posedge clk) !rst_n || record_beat_matches);

  assert_data_own_stream :
  assert property (@(posedge clk) !rst_n || !wvalid || !secret_in_beat
      || w_source == secret_source);
`else
  // words each context has sent, looked up for every beat of its bursts
  bit seen[NUM_CTX][logic [STREAM_W-1:0]];
  logic own_words;

  always_ff @(posedge clk) begin
    for (int c = 0; c < NUM_CTX; c++) begin
      if (in_valid[c] && in_ready[c]) seen[c][in_data[c]] = 1'b1;
    end
  end

  always_comb begin
    own_words = 1'b1;
    if (wvalid && w_source < SOURCE_REC) begin
      for (int word = 0; word < WORDS; word++) begin
        if (!seen[w_source[0]].exists(wdata[word*STREAM_W+:STREAM_W])) own_words = 1'b0;
      end
    end
  end

  assert_known_id :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) awvalid |-> aw_source != SOURCE_NONE);

  assert_data_after_address :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) wvalid |-> order_count != '0);

  assert_context_user :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) past_valid |-> context_user);

  assert_record_user :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) past_valid |-> record_user);

  assert_record_data :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) past_valid |-> record_beat_matches);

  assert_data_own_stream :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) past_valid |-> own_words);
`endif

endmodule

bind dpq_dma_wr dpq_dma_wr_iso_chk #(
    .AXI_DATA_WIDTH(AXI_DATA_WIDTH),
    .NUM_QUEUES    (NUM_QUEUES)
) u_dma_wr_iso_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .cmd_valid(cmd_valid),
    .cmd_ready(cmd_ready),
    .cmd_queue(cmd_queue),
    .in_valid (in_valid),
    .in_ready (in_ready),
    .in_data  (in_data),
    .ctx_idle (ctx_idle),
    .rec_valid(rec.valid),
    .rec_ready(rec.ready),
    .rec_addr (rec.addr),
    .rec_queue(rec.queue),
    .rec_data (rec.data),
    .awid     (m_axi_awid),
    .awaddr   (m_axi_awaddr),
    .awuser   (m_axi_awuser),
    .awvalid  (m_axi_awvalid),
    .awready  (m_axi_awready),
    .wdata    (m_axi_wdata),
    .wlast    (m_axi_wlast),
    .wvalid   (m_axi_wvalid),
    .wready   (m_axi_wready)
);
`endif
