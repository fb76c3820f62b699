`ifndef SYNTHESIS
module dpq_cpl_order_chk
  import dpq_pkg::*;
#(
    parameter int unsigned NUM_QUEUES = 16
) (
    input logic                                   clk,
    input logic                                   rst_n,
    input logic [NUM_QUEUES-1:0][RING_LOG2_W-1:0] ring_log2,
    input logic [NUM_QUEUES-1:0]                  restart,
    input logic [     IDX_W-1:0]                  restart_index,
    input logic                                   in_valid,
    input logic                                   in_ready,
    input rec_t                                   in_rec,
    input logic [NUM_QUEUES-1:0]                  drop,
    input logic [NUM_QUEUES-1:0][      IDX_W-1:0] cpl_index,
    input logic                                   rec_valid,
    input logic                                   rec_ready,
    input logic [   QUEUE_W-1:0]                  rec_queue,
    input logic [     REC_W-1:0]                  rec_data,
    input logic                                   rsp_valid,
    input logic                                   rsp_err
);

  localparam int unsigned ORDER = 8;
  localparam int unsigned ORDER_W = $clog2(ORDER);

  logic                               rec_fire;
  logic                               in_fire;
  logic [   QUEUE_W-1:0]              answer_queue;
  logic [     IDX_W-1:0]              issue_index;
  logic [NUM_QUEUES-1:0][  IDX_W-1:0] expected;
  logic [NUM_QUEUES-1:0]              open;
  logic [NUM_QUEUES-1:0]              failed;
  logic [     ORDER-1:0][QUEUE_W-1:0] order_queue;
  logic [   ORDER_W-1:0]              order_head;
  logic [   ORDER_W-1:0]              order_tail;
  logic [     ORDER_W:0]              order_count;
  logic                               in_order;

  function automatic logic [IDX_W-1:0] wrap(logic [IDX_W-1:0] index, logic [RING_LOG2_W-1:0] log2);
    return index & IDX_W'((1 << (log2 + 1)) - 1);
  endfunction

  assign rec_fire = rec_valid && rec_ready;
  assign in_fire = in_valid && in_ready;
  assign issue_index = rec_data[REC_INDEX_LSB+:IDX_W];
  assign answer_queue = order_queue[order_head];

  // completion index kept apart from the unit, records written and not answered, and queues
  // whose last record write failed
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      expected <= '0;
      open <= '0;
      failed <= '0;
      order_head <= '0;
      order_tail <= '0;
      order_count <= '0;
    end else begin
      if (rec_fire) begin
        order_queue[order_tail] <= rec_queue;
        order_tail <= order_tail + 1'b1;
      end
      if (rsp_valid) order_head <= order_head + 1'b1;
      order_count <= order_count + (ORDER_W + 1)'(rec_fire) - (ORDER_W + 1)'(rsp_valid);
      for (int q = 0; q < NUM_QUEUES; q++) begin
        if (rec_fire && rec_queue == QUEUE_W'(q)) open[q] <= 1'b1;
        else if (rsp_valid && answer_queue == QUEUE_W'(q)) open[q] <= 1'b0;
        expected[q] <= wrap(expected[q], ring_log2[q]);
        if (restart[q]) begin
          expected[q] <= wrap(restart_index, ring_log2[q]);
          failed[q]   <= 1'b0;
        end else if (rsp_valid && answer_queue == QUEUE_W'(q)) begin
          if (rsp_err) failed[q] <= 1'b1;
          else expected[q] <= wrap(expected[q] + 1'b1, ring_log2[q]);
        end
      end
    end
  end

  // a written record goes out at the queue's completion index, alone, and not after a failed one
  assign in_order = (issue_index == expected[rec_queue]) && !open[rec_queue] && !failed[rec_queue];

`ifdef FORMAL
  // one record of one queue is followed from the scheduler to its write
  logic [QUEUE_W-1:0] watch_queue;
  logic [IDX_W-1:0] watch_index;
  logic watch_held;
  logic watch_written;
  rec_t watch_rec;
  logic watch_in;
  logic watch_out;
  logic watch_match;

  always_ff @(posedge clk) begin
    watch_queue <= watch_queue;
    watch_index <= watch_index;
  end

  assign watch_in = in_fire && (in_rec.queue == watch_queue) && (in_rec.index == watch_index)
      && !drop[watch_queue];
  assign watch_out = rec_fire && (rec_queue == watch_queue) && (issue_index == watch_index);
  assign watch_match = (rec_data[REC_TAG_LSB+:TAG_W] == watch_rec.tag)
      && (rec_data[REC_STATUS_LSB+:8] == watch_rec.status)
      && (rec_data[REC_CYCLES_LSB+:CYCLE_W] == watch_rec.cycles);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      watch_held <= 1'b0;
      watch_written <= 1'b0;
    end else if (watch_in) begin
      watch_held <= 1'b1;
      watch_written <= 1'b0;
      watch_rec <= in_rec;
    end else if (watch_out) begin
      watch_written <= 1'b1;
    end
  end

  assert_ring_order :
  assert property (@(posedge clk) !rst_n || !rec_fire || in_order);

  assert_index_matches :
  assert property (@(posedge clk) !rst_n || (cpl_index == expected));

  assert_answer_owed :
  assert property (@(posedge clk) !rst_n || !rsp_valid || (order_count != '0));

  assert_written_once :
  assert property (@(posedge clk) !rst_n || !watch_out || (watch_held && !watch_written
      && watch_match));
`else
  // every record handed over is written once, with its own contents
  rec_t held[logic [QUEUE_W+IDX_W-1:0]];
  logic written_once;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held.delete();
    end else begin
      if (rec_fire) held.delete({rec_queue, issue_index});
      if (in_fire && !drop[in_rec.queue]) held[{in_rec.queue, in_rec.index}] = in_rec;
    end
  end

  always_comb begin
    written_once = 1'b0;
    if (held.exists({rec_queue, issue_index})) begin
      written_once = (rec_data[REC_TAG_LSB+:TAG_W] == held[{rec_queue, issue_index}].tag)
          && (rec_data[REC_STATUS_LSB+:8] == held[{rec_queue, issue_index}].status)
          && (rec_data[REC_CYCLES_LSB+:CYCLE_W] == held[{rec_queue, issue_index}].cycles);
    end
  end

  assert_not_after_failure :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) rec_fire |-> !failed[rec_queue]);

  assert_written_once :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) rec_fire |-> written_once);
`endif

endmodule

bind dpq_cpl dpq_cpl_order_chk #(
    .NUM_QUEUES(NUM_QUEUES)
) u_order_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .ring_log2    (qcfg.ring_log2),
    .restart      (qcfg.restart),
    .restart_index(qcfg.restart_index),
    .in_valid     (cpl.valid),
    .in_ready     (cpl.ready),
    .in_rec       (cpl.rec),
    .drop         (cpl.drop),
    .cpl_index    (cpl.cpl_index),
    .rec_valid    (rec.valid),
    .rec_ready    (rec.ready),
    .rec_queue    (rec.queue),
    .rec_data     (rec.data),
    .rsp_valid    (rec.rsp_valid),
    .rsp_err      (rec.rsp_err)
);
`endif
