`ifndef SYNTHESIS
module dpq_cpl_chk
  import dpq_pkg::*;
#(
    parameter int unsigned NUM_QUEUES = 16,
    parameter int unsigned PARK = 8,
    parameter int unsigned QW = 4
) (
    input logic                                   clk,
    input logic                                   rst_n,
    input logic [NUM_QUEUES-1:0][     ADDR_W-1:0] cpl_base,
    input logic [NUM_QUEUES-1:0][RING_LOG2_W-1:0] ring_log2,
    input logic [NUM_QUEUES-1:0]                  restart,
    input logic [     IDX_W-1:0]                  restart_index,
    input logic                                   in_valid,
    input logic                                   in_ready,
    input rec_t                                   in_rec,
    input logic [NUM_QUEUES-1:0]                  drop,
    input logic [NUM_QUEUES-1:0][      IDX_W-1:0] cpl_index,
    input logic [NUM_QUEUES-1:0]                  pending,
    input logic [NUM_QUEUES-1:0]                  done_pulse,
    input logic                                   halt_valid,
    input logic [   QUEUE_W-1:0]                  halt_queue,
    input logic [     IDX_W-1:0]                  halt_index,
    input logic                                   rec_valid,
    input logic                                   rec_ready,
    input logic [    ADDR_W-1:0]                  rec_addr,
    input logic [   QUEUE_W-1:0]                  rec_queue,
    input logic [     REC_W-1:0]                  rec_data,
    input logic                                   rsp_valid,
    input logic                                   rsp_err,
    input logic [      PARK-1:0]                  park_valid,
    input logic [      PARK-1:0][         QW-1:0] park_queue
);

  localparam int unsigned ORDER = 8;
  localparam int unsigned ORDER_W = $clog2(ORDER);

  logic                                 live;
  logic                                 rec_fire;
  logic [    NUM_QUEUES-1:0][IDX_W-1:0] expected;
  logic [    NUM_QUEUES-1:0]            open;
  logic [         ORDER-1:0][   QW-1:0] order_queue;
  logic [         ORDER-1:0][IDX_W-1:0] order_index;
  logic [       ORDER_W-1:0]            order_head;
  logic [       ORDER_W-1:0]            order_tail;
  logic [         ORDER_W:0]            order_count;
  logic [            QW-1:0]            answer_queue;
  logic [         IDX_W-1:0]            answer_index;
  logic [            QW-1:0]            issue_queue;
  logic [         IDX_W-1:0]            issue_index;
  logic [         IDX_W-1:0]            issue_slot;
  logic [   RING_LOG2_W-1:0]            issue_log2;
  logic [$clog2(PARK+1)-1:0]            parked;
  logic                                 parked_dropped;
  logic                                 parked_behind;

  assign rec_fire = rec_valid && rec_ready;
  assign issue_queue = QW'(rec_queue);
  assign issue_index = rec_data[REC_INDEX_LSB+:IDX_W];
  assign issue_log2 = ring_log2[issue_queue];
  assign issue_slot = issue_index & IDX_W'((1 << issue_log2) - 1);
  assign answer_queue = order_queue[order_head];
  assign answer_index = order_index[order_head];

  function automatic logic [IDX_W-1:0] wrap(logic [IDX_W-1:0] index, logic [RING_LOG2_W-1:0] log2);
    return index & IDX_W'((1 << (log2 + 1)) - 1);
  endfunction

  always_comb begin
    parked = '0;
    parked_dropped = 1'b0;
    for (int slot = 0; slot < PARK; slot++) begin
      parked = parked + park_valid[slot];
      parked_dropped |= park_valid[slot] && drop[park_queue[slot]];
    end
  end

  assign parked_behind = in_valid && in_ready && 32'(in_rec.queue) < NUM_QUEUES
      && pending[in_rec.queue] && in_rec.index != cpl_index[in_rec.queue];

  always_ff @(posedge clk) live <= rst_n;

  // live is known only from the first clock edge on, also from a random start state
  bit primed = 1'b0;

  initial begin
    @(posedge clk);
    primed <= 1'b1;
  end

  // ring order kept apart from the unit: the next index of each queue and its open write
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      expected <= '0;
      open <= '0;
      order_head <= '0;
      order_tail <= '0;
      order_count <= '0;
    end else begin
      if (rec_fire) begin
        order_queue[order_tail] <= issue_queue;
        order_index[order_tail] <= issue_index;
        order_tail <= order_tail + 1'b1;
      end
      if (rsp_valid) order_head <= order_head + 1'b1;
      order_count <= order_count + (ORDER_W + 1)'(rec_fire) - (ORDER_W + 1)'(rsp_valid);
      for (int q = 0; q < NUM_QUEUES; q++) begin
        if (rec_fire && issue_queue == QW'(q)) open[q] <= 1'b1;
        else if (rsp_valid && answer_queue == QW'(q)) open[q] <= 1'b0;
        expected[q] <= wrap(expected[q], ring_log2[q]);
        if (restart[q]) begin
          expected[q] <= wrap(restart_index, ring_log2[q]);
        end else if (rsp_valid && !rsp_err && answer_queue == QW'(q)) begin
          expected[q] <= wrap(expected[q] + 1'b1, ring_log2[q]);
        end
      end
    end
  end

  // records from the scheduler
  in_stable :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) in_valid && !in_ready |=> in_valid && $stable(
      in_rec
  ));

  in_index :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) in_valid && 32'(in_rec.queue) < NUM_QUEUES |-> in_rec.index == wrap(
      in_rec.index, ring_log2[in_rec.queue]
  ));

  in_queue :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) in_valid |-> 32'(in_rec.queue) < NUM_QUEUES);

  // each queue's records go out in ring order, one at a time, at their slot
  rec_stable :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) rec_valid && !rec_ready |=> rec_valid && $stable(
      {rec_addr, rec_queue, rec_data}
  ));

  rec_ring_order :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) rec_fire |-> issue_index == expected[issue_queue] && !open[issue_queue]);

  rec_slot :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) rec_fire |-> rec_addr == cpl_base[issue_queue] + (ADDR_W'(issue_slot) << $clog2(
      REC_BYTES
  )));

  rec_phase :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) rec_fire |-> rec_data[REC_PHASE_BIT] == !issue_index[issue_log2]);

  rec_answered :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) rsp_valid |-> order_count != '0);

  // state reported to the scheduler
  index_matches :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) cpl_index == expected);

  // the index may keep the old size's bits only in the cycle after a size change
  logic [NUM_QUEUES-1:0][RING_LOG2_W-1:0] ring_log2_last;
  always_ff @(posedge clk) ring_log2_last <= ring_log2;

  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_queue
    index_in_ring :
    assert property (@(posedge clk) disable iff (!$sampled(
        rst_n
    )) cpl_index[q] == wrap(
        cpl_index[q], ring_log2[q]
    ) || cpl_index[q] == wrap(
        cpl_index[q], ring_log2_last[q]
    ));
  end

  done_after_okay :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) done_pulse != '0 |-> $past(
      rsp_valid && !rsp_err
  ) && done_pulse == (NUM_QUEUES'(1) << $past(
      answer_queue
  )));

  halt_after_error :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) halt_valid |-> $past(
      rsp_valid && rsp_err
  ) && 32'(halt_queue) == 32'($past(
      answer_queue
  )) && halt_index == $past(
      answer_index
  ));

  error_halts :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) rsp_valid && rsp_err |=> halt_valid);

  open_is_pending :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) (open & ~pending) == '0);

  for (genvar slot = 0; slot < PARK; slot++) begin : g_slot
    dropped_leave :
    assert property (@(posedge clk) disable iff (!$sampled(
        rst_n
    )) park_valid[slot] && drop[park_queue[slot]] |=> !park_valid[slot]);
  end

  store_bound :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) 32'(parked) <= PARK);

  reset_quiet :
  assert property (@(posedge clk)
    primed && !rst_n && !live |-> !rec_valid && pending == '0 && done_pulse == '0 && !halt_valid);

  // coverage
  cover_record_error :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) rsp_valid && rsp_err);
  cover_halt_with_parked :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) parked_dropped);
  cover_parked_behind :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) parked_behind);
  cover_store_full :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) in_valid && !in_ready);
  cover_record_stall :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) rec_valid && !rec_ready);

endmodule

bind dpq_cpl dpq_cpl_chk #(
    .NUM_QUEUES(NUM_QUEUES),
    .PARK(PARK),
    .QW(QW)
) u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .cpl_base(qcfg.cpl_base),
    .ring_log2(qcfg.ring_log2),
    .restart(qcfg.restart),
    .restart_index(qcfg.restart_index),
    .in_valid(cpl.valid),
    .in_ready(cpl.ready),
    .in_rec(cpl.rec),
    .drop(cpl.drop),
    .cpl_index(cpl.cpl_index),
    .pending(cpl.pending),
    .done_pulse(cpl.done_pulse),
    .halt_valid(cpl.halt_valid),
    .halt_queue(cpl.halt_queue),
    .halt_index(cpl.halt_index),
    .rec_valid(rec.valid),
    .rec_ready(rec.ready),
    .rec_addr(rec.addr),
    .rec_queue(rec.queue),
    .rec_data(rec.data),
    .rsp_valid(rec.rsp_valid),
    .rsp_err(rec.rsp_err),
    .park_valid(park_valid),
    .park_queue(park_queue)
);
`endif
