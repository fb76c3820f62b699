module fv_cpl
  import dpq_pkg::*;
#(
    parameter  int unsigned NUM_QUEUES = 4,
    localparam int unsigned QW         = $clog2(NUM_QUEUES),
    localparam int unsigned PARK       = 8,
    localparam int unsigned INFLIGHT   = 4
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic [NUM_QUEUES-1:0] restart,
    input logic [     IDX_W-1:0] restart_index,
    input logic                  in_valid,
    input rec_t                  in_rec,
    input logic [NUM_QUEUES-1:0] drop,
    input logic                  rec_ready,
    input logic                  rsp_valid,
    input logic                  rsp_err
);

  dpq_qcfg_if #(.NUM_QUEUES(NUM_QUEUES)) qcfg ();
  dpq_cpl_if #(.NUM_QUEUES(NUM_QUEUES)) cpl ();
  dpq_rec_if rec ();

  // ring sizes and bases change only while a queue is idle, so they are fixed here
  logic [NUM_QUEUES-1:0][RING_LOG2_W-1:0] ring_log2;
  logic [NUM_QUEUES-1:0][ADDR_W-1:0] cpl_base;
  always_ff @(posedge clk) begin
    ring_log2 <= ring_log2;
    cpl_base  <= cpl_base;
  end

  assign qcfg.ring_log2 = ring_log2;
  assign qcfg.cpl_base = cpl_base;
  assign qcfg.restart = restart;
  assign qcfg.restart_index = restart_index;
  assign cpl.valid = in_valid;
  assign cpl.rec = in_rec;
  assign cpl.drop = drop;
  assign rec.ready = rec_ready;
  assign rec.rsp_valid = rsp_valid;
  assign rec.rsp_err = rsp_err;

  dpq_cpl #(
      .NUM_QUEUES(NUM_QUEUES)
  ) dut (
      .clk  (clk),
      .rst_n(rst_n),
      .qcfg (qcfg.cpl),
      .cpl  (cpl.cpl),
      .rec  (rec.cpl)
  );

  logic first = 1'b1;
  always_ff @(posedge clk) first <= 1'b0;

  // record writes answered in order, one answer each
  logic [3:0] writes_open;
  always_ff @(posedge clk) begin
    if (!rst_n) writes_open <= '0;
    else writes_open <= writes_open + 4'(rec.valid && rec_ready) - 4'(rsp_valid);
  end

  // the last cycle's handshake state of the scheduler side
  logic in_wait;
  rec_t in_rec_q;
  always_ff @(posedge clk) begin
    in_wait  <= rst_n && in_valid && !cpl.ready;
    in_rec_q <= in_rec;
  end

  function automatic logic held(logic [QUEUE_W-1:0] queue, logic [IDX_W-1:0] index);
    logic found;
    found = 1'b0;
    for (int slot = 0; slot < PARK; slot++) begin
      if (dut.park_valid[slot] && (QUEUE_W'(dut.park_queue[slot]) == queue)
          && (dut.park_index[slot] == index))
        found = 1'b1;
    end
    for (int entry = 0; entry < INFLIGHT; entry++) begin
      if ((entry < int'(dut.flight_fifo.count))
          && (dut.flight_fifo.store[(int'(dut.flight_fifo.read_ptr) + entry) % INFLIGHT]
              == {QW'(queue), index}))
        found = 1'b1;
    end
    return found;
  endfunction

  always_comb begin
    if (first) assume (!rst_n);
    for (int q = 0; q < NUM_QUEUES; q++) begin
      assume (ring_log2[q] >= RING_LOG2_W'(RING_LOG2_MIN));
      assume (ring_log2[q] <= RING_LOG2_W'(RING_LOG2_MAX));
      assume (!restart[q] || !cpl.pending[q]);
    end
    assume ((restart & (restart - 1'b1)) == '0);
    assume (!rsp_valid || (writes_open != '0));

    // scheduler side: a held offer, a queue of the build, an index within the ring, and a
    // descriptor's record handed over once
    assume (!in_wait || (in_valid && (in_rec == in_rec_q)));
    assume (!in_valid || (int'(in_rec.queue) < NUM_QUEUES));
    assume (!in_valid
            || (in_rec.index == (in_rec.index & IDX_W'((1 << (ring_log2[QW'(in_rec.queue)] + 1)) - 1))));
    assume (!in_valid || !held(in_rec.queue, in_rec.index));
  end

  // invariants that make the proof inductive: the unit's records match the checker's view
  localparam int unsigned STAGES = 3;
  logic [STAGES-1:0] stage_valid;
  logic [STAGES-1:0][QW-1:0] stage_queue;
  logic [STAGES-1:0][IDX_W-1:0] stage_index;
  logic [STAGES-1:0][TAG_W-1:0] stage_tag;
  logic [STAGES-1:0][7:0] stage_status;
  logic [STAGES-1:0][CYCLE_W-1:0] stage_cycles;

  // oldest first: record write, build, prep
  assign stage_valid = {dut.prep_valid, dut.build_valid, rec.valid};
  assign stage_queue = {dut.prep_queue, dut.build_queue, QW'(rec.queue)};
  assign stage_index = {
    dut.prep_index, dut.build_data[REC_INDEX_LSB+:IDX_W], rec.data[REC_INDEX_LSB+:IDX_W]
  };
  assign stage_tag = {
    dut.prep_tag, dut.build_data[REC_TAG_LSB+:TAG_W], rec.data[REC_TAG_LSB+:TAG_W]
  };
  assign stage_status = {
    8'(dut.prep_status), dut.build_data[REC_STATUS_LSB+:8], rec.data[REC_STATUS_LSB+:8]
  };
  assign stage_cycles = {
    dut.prep_cycles, dut.build_data[REC_CYCLES_LSB+:CYCLE_W], rec.data[REC_CYCLES_LSB+:CYCLE_W]
  };

  logic [QW+IDX_W-1:0] flight_entry[INFLIGHT];
  logic [2:0] stage_count;
  logic [3:0] selected[NUM_QUEUES];
  logic [QW-1:0] answer_queue;

  always_comb begin
    for (int entry = 0; entry < INFLIGHT; entry++) begin
      flight_entry[entry] = dut.flight_fifo.store[dut.flight_fifo.read_ptr+2'(unsigned'(entry))];
    end
    stage_count = 3'(stage_valid[0]) + 3'(stage_valid[1]) + 3'(stage_valid[2]);
    for (int q = 0; q < NUM_QUEUES; q++) begin
      selected[q] = '0;
      for (int stage = 0; stage < STAGES; stage++) begin
        if (stage_valid[stage] && stage_queue[stage] == QW'(q)) selected[q] = selected[q] + 1'b1;
      end
      for (int entry = 0; entry < 8; entry++) begin
        if ((entry < int'(dut.u_order_chk.order_count))
            && (dut.u_order_chk.order_queue[dut.u_order_chk.order_head + 3'(unsigned'(entry))]
                == QUEUE_W'(q)))
          selected[q] = selected[q] + 1'b1;
      end
    end
  end

  always_comb begin
    if (rst_n && !first) begin
      assert (writes_open == 4'(dut.u_order_chk.order_count));
      assert (dut.u_order_chk.order_count <= 4);
      assert (dut.u_order_chk.order_tail
              == dut.u_order_chk.order_head + 3'(dut.u_order_chk.order_count));
      assert (dut.flight_fifo.count <= 3'(INFLIGHT));
      assert (!rec.valid || (int'(rec.queue) < NUM_QUEUES));
      assert (!dut.u_order_chk.watch_held || (int'(dut.u_order_chk.watch_queue) < NUM_QUEUES));
      assert (dut.flight_fifo.write_ptr == dut.flight_fifo.read_ptr + 2'(dut.flight_fifo.count));
      assert (int'(dut.flight_fifo.count) == int'(dut.u_order_chk.order_count) + int'(stage_count));

      // flight entries: written records first, then the stages oldest first
      for (int entry = 0; entry < INFLIGHT; entry++) begin
        if (entry < int'(dut.u_order_chk.order_count)) begin
          assert (QUEUE_W'(flight_entry[entry][IDX_W+:QW])
                  == dut.u_order_chk.order_queue[dut.u_order_chk.order_head + 3'(unsigned'(entry))]);
        end
      end
      for (int stage = 0; stage < STAGES; stage++) begin
        if (stage_valid[stage]) begin
          assert (flight_entry[2'(unsigned'(int'(dut.u_order_chk.order_count)
                                  + ((stage >= 1) ? int'(stage_valid[0]) : 0)
                                  + ((stage >= 2) ? int'(stage_valid[1]) : 0)))]
                  == {stage_queue[stage], stage_index[stage]});
        end
      end

      for (int q = 0; q < NUM_QUEUES; q++) begin
        assert (dut.cpl_index[q] == (dut.cpl_index[q] & dut.index_mask[q]));
        assert (selected[q] <= 1);
        assert (dut.busy[q] == (selected[q] != 0));
        assert (dut.halted[q] == dut.u_order_chk.failed[q]);
        assert (dut.u_order_chk.open[q] == (selected[q] != 0 && !(
            (stage_valid[0] && stage_queue[0] == QW'(q))
            || (stage_valid[1] && stage_queue[1] == QW'(q))
            || (stage_valid[2] && stage_queue[2] == QW'(q)))));
        assert (!dut.u_order_chk.failed[q] || selected[q] == 0);
      end
      for (int entry = 0; entry < INFLIGHT; entry++) begin
        if (entry < int'(dut.flight_fifo.count)) begin
          assert (flight_entry[entry][IDX_W-1:0] == dut.cpl_index[flight_entry[entry][IDX_W+:QW]]);
        end
      end

      // parked records are unique and never the one being written
      for (int slot = 0; slot < PARK; slot++) begin
        assert (!dut.park_valid[slot] || !dut.busy[dut.park_queue[slot]]
                || dut.park_index[slot] != dut.cpl_index[dut.park_queue[slot]]);
        for (int other = slot + 1; other < PARK; other++) begin
          assert (!dut.park_valid[slot] || !dut.park_valid[other]
                  || dut.park_queue[slot] != dut.park_queue[other]
                  || dut.park_index[slot] != dut.park_index[other]);
        end
      end

      // the followed record, wherever it is
      for (int slot = 0; slot < PARK; slot++) begin
        if (dut.park_valid[slot] && QUEUE_W'(dut.park_queue[slot]) == dut.u_order_chk.watch_queue
            && dut.park_index[slot] == dut.u_order_chk.watch_index) begin
          assert (dut.u_order_chk.watch_held && !dut.u_order_chk.watch_written);
          assert (dut.park_tag[slot] == dut.u_order_chk.watch_rec.tag);
          assert (dut.park_status[slot] == dut.u_order_chk.watch_rec.status);
          assert (dut.park_cycles[slot] == dut.u_order_chk.watch_rec.cycles);
        end
      end
      for (int stage = 0; stage < STAGES; stage++) begin
        if (stage_valid[stage] && QUEUE_W'(stage_queue[stage]) == dut.u_order_chk.watch_queue
            && stage_index[stage] == dut.u_order_chk.watch_index) begin
          assert (dut.u_order_chk.watch_held && !dut.u_order_chk.watch_written);
          assert (stage_tag[stage] == dut.u_order_chk.watch_rec.tag);
          assert (stage_status[stage] == 8'(dut.u_order_chk.watch_rec.status));
          assert (stage_cycles[stage] == dut.u_order_chk.watch_rec.cycles);
        end
      end
    end
  end

endmodule
