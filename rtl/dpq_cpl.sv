module dpq_cpl
  import dpq_pkg::*;
#(
    parameter int unsigned NUM_QUEUES = 16
) (
    input logic           clk,
    input logic           rst_n,
          dpq_qcfg_if.cpl qcfg,
          dpq_cpl_if.cpl  cpl,
          dpq_rec_if.cpl  rec
);

  localparam int unsigned QW = (NUM_QUEUES > 1) ? $clog2(NUM_QUEUES) : 1;

  // a parked record waits on its queue's one older record, held by a job (two), by the scheduler's
  // four record registers or here, so eight entries always admit a record that frees one
  localparam int unsigned PARK = 8;
  localparam int unsigned PARK_W = $clog2(PARK);
  localparam int unsigned INFLIGHT = 4;
  localparam int unsigned INFLIGHT_W = QW + IDX_W;

  typedef logic [QW-1:0] queue_t;

  // parking store
  logic    [              PARK-1:0]              park_valid;
  queue_t  [              PARK-1:0]              park_queue;
  logic    [              PARK-1:0][  IDX_W-1:0] park_index;
  logic    [              PARK-1:0][  TAG_W-1:0] park_tag;
  status_e [              PARK-1:0]              park_status;
  logic    [              PARK-1:0][CYCLE_W-1:0] park_cycles;
  logic    [              PARK-1:0]              park_eligible;
  logic    [              PARK-1:0]              park_drop;
  logic    [              PARK-1:0]              park_free;
  logic    [            PARK_W-1:0]              free_slot;
  logic    [            PARK_W-1:0]              pick;
  logic    [            PARK_W-1:0]              last_pick;
  logic                                          take;
  logic                                          store;
  logic                                          select;
  queue_t                                        in_queue;

  // queue state
  logic    [        NUM_QUEUES-1:0][  IDX_W-1:0] cpl_index;
  logic    [        NUM_QUEUES-1:0]              busy;
  logic    [        NUM_QUEUES-1:0]              halted;
  logic    [        NUM_QUEUES-1:0]              parked;
  logic    [        NUM_QUEUES-1:0][  IDX_W-1:0] index_mask;

  // issue pipeline
  logic                                          prep_valid;
  queue_t                                        prep_queue;
  logic    [             IDX_W-1:0]              prep_index;
  logic    [             TAG_W-1:0]              prep_tag;
  status_e                                       prep_status;
  logic    [           CYCLE_W-1:0]              prep_cycles;
  logic                                          prep_move;
  logic                                          build_valid;
  logic    [            ADDR_W-1:0]              build_base;
  logic    [            ADDR_W-1:0]              build_offset;
  queue_t                                        build_queue;
  logic    [             REC_W-1:0]              build_data;
  logic                                          build_move;
  logic    [       RING_LOG2_W-1:0]              prep_log2;
  logic    [             IDX_W-1:0]              prep_slot;
  logic    [  (1<<RING_LOG2_W)-1:0]              prep_lap;

  // responses
  logic                                          flight_full;
  logic                                          flight_empty;
  logic    [        INFLIGHT_W-1:0]              flight_head;
  queue_t                                        answer_queue;
  logic    [             IDX_W-1:0]              answer_index;
  logic    [             IDX_W-1:0]              answer_next;
  logic    [$clog2(INFLIGHT+1)-1:0]              flight_count;
  logic                                          unused_flight;

  function automatic logic [PARK_W-1:0] rotate_pick(logic [PARK-1:0] request,
                                                    logic [PARK_W-1:0] last);
    logic [PARK_W-1:0] choice = last;
    for (int step = PARK; step >= 1; step--) begin
      int unsigned candidate = int'(last) + step;
      if (candidate >= PARK) candidate -= PARK;
      if (request[PARK_W'(candidate)]) choice = PARK_W'(candidate);
    end
    return choice;
  endfunction

  // index arithmetic is modulo 2^(n+1)
  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_mask
    assign index_mask[q] = IDX_W'((IDX_W + 1)'(1) << (qcfg.ring_log2[q] + 1'b1)) - 1'b1;
  end

  // intake
  assign in_queue = queue_t'(cpl.rec.queue);
  assign cpl.ready = rst_n && !(&park_valid);
  assign take = cpl.valid && cpl.ready;
  assign store = take && !cpl.drop[in_queue] && !halted[in_queue];

  always_comb begin
    free_slot = '0;
    for (int slot = PARK - 1; slot >= 0; slot--) begin
      if (!park_valid[slot]) free_slot = PARK_W'(slot);
    end
  end

  // a record is issued when its index is the queue's completion index, which moves only on an
  // okay answer, so a queue never has two records out
  for (genvar slot = 0; slot < PARK; slot++) begin : g_park
    assign park_drop[slot] = cpl.drop[park_queue[slot]] || halted[park_queue[slot]];
    assign park_eligible[slot] = park_valid[slot] && !park_drop[slot] &&
        (park_index[slot] == cpl_index[park_queue[slot]]);
    assign park_free[slot] = park_drop[slot] || (select && pick == PARK_W'(slot));

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        park_valid[slot] <= 1'b0;
      end else if (store && free_slot == PARK_W'(slot)) begin
        park_valid[slot] <= 1'b1;
      end else if (park_free[slot]) begin
        park_valid[slot] <= 1'b0;
      end
    end

    always_ff @(posedge clk) begin
      if (store && free_slot == PARK_W'(slot)) begin
        park_queue[slot]  <= in_queue;
        park_index[slot]  <= cpl.rec.index;
        park_tag[slot]    <= cpl.rec.tag;
        park_status[slot] <= cpl.rec.status;
        park_cycles[slot] <= cpl.rec.cycles;
      end
    end
  end

  assign pick   = rotate_pick(park_eligible, last_pick);
  assign select = (|park_eligible) && (!prep_valid || prep_move) && !flight_full;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_pick <= PARK_W'(PARK - 1);
    end else if (select) begin
      last_pick <= pick;
    end
  end

  // record fields
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      prep_valid <= 1'b0;
    end else if (select) begin
      prep_valid <= 1'b1;
    end else if (prep_move) begin
      prep_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (select) begin
      prep_queue  <= park_queue[pick];
      prep_index  <= park_index[pick];
      prep_tag    <= park_tag[pick];
      prep_status <= park_status[pick];
      prep_cycles <= park_cycles[pick];
    end
  end

  assign prep_move = prep_valid && (!build_valid || build_move);
  assign prep_log2 = qcfg.ring_log2[prep_queue];
  assign prep_slot = prep_index & (IDX_W'(1 << prep_log2) - 1'b1);
  assign prep_lap  = (1 << RING_LOG2_W)'(prep_index);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      build_valid <= 1'b0;
    end else if (prep_move) begin
      build_valid <= 1'b1;
    end else if (build_move) begin
      build_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (prep_move) begin
      build_base <= qcfg.cpl_base[prep_queue];
      build_offset <= ADDR_W'(prep_slot) << $clog2(REC_BYTES);
      build_queue <= prep_queue;
      build_data <= '0;
      build_data[REC_TAG_LSB+:TAG_W] <= prep_tag;
      build_data[REC_INDEX_LSB+:IDX_W] <= prep_index;
      build_data[REC_STATUS_LSB+:8] <= prep_status;
      build_data[REC_PHASE_BIT] <= !prep_lap[prep_log2];
      build_data[REC_CYCLES_LSB+:CYCLE_W] <= prep_cycles;
    end
  end

  // record write
  assign build_move = build_valid && (!rec.valid || rec.ready);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rec.valid <= 1'b0;
    end else if (build_move) begin
      rec.valid <= 1'b1;
    end else if (rec.ready) begin
      rec.valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (build_move) begin
      rec.addr  <= build_base + build_offset;
      rec.queue <= QUEUE_W'(build_queue);
      rec.data  <= build_data;
    end
  end

  // records issued and not yet answered, in issue order
  dpq_dma_rd_fifo #(
      .DEPTH(INFLIGHT),
      .WIDTH(INFLIGHT_W)
  ) flight_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .flush(1'b0),
      .push(select),
      .push_data({park_queue[pick], park_index[pick]}),
      .pop(rec.rsp_valid),
      .head(flight_head),
      .empty(flight_empty),
      .full(flight_full),
      .count(flight_count)
  );

  assign {answer_queue, answer_index} = flight_head;
  assign answer_next = (answer_index + 1'b1) & index_mask[answer_queue];
  assign unused_flight = ^{flight_empty, flight_count};

  // queue state
  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_queue
    logic answered;

    assign answered = rec.rsp_valid && (answer_queue == queue_t'(q));

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        cpl_index[q] <= '0;
        busy[q]      <= 1'b0;
        halted[q]    <= 1'b0;
      end else begin
        if (select && park_queue[pick] == queue_t'(q)) begin
          busy[q] <= 1'b1;
        end else if (answered) begin
          busy[q] <= 1'b0;
        end
        // a ring size change wraps the index in the next cycle
        cpl_index[q] <= cpl_index[q] & index_mask[q];
        if (qcfg.restart[q]) begin
          cpl_index[q] <= qcfg.restart_index & index_mask[q];
          halted[q]    <= 1'b0;
        end else if (answered && !rec.rsp_err) begin
          cpl_index[q] <= answer_next;
        end else if (answered) begin
          halted[q] <= 1'b1;
        end
      end
    end

    always_comb begin
      parked[q] = 1'b0;
      for (int slot = 0; slot < PARK; slot++) begin
        if (park_valid[slot] && park_queue[slot] == queue_t'(q)) parked[q] = 1'b1;
      end
    end
  end

  // status
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cpl.done_pulse <= '0;
      cpl.halt_valid <= 1'b0;
    end else begin
      cpl.done_pulse <= '0;
      if (rec.rsp_valid && !rec.rsp_err) cpl.done_pulse[answer_queue] <= 1'b1;
      cpl.halt_valid <= rec.rsp_valid && rec.rsp_err;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cpl.halt_queue <= '0;
      cpl.halt_index <= '0;
    end else if (rec.rsp_valid && rec.rsp_err) begin
      cpl.halt_queue <= QUEUE_W'(answer_queue);
      cpl.halt_index <= answer_index;
    end
  end

  // A failed queue stays pending until its halt request has reached the scheduler. Its record
  // is answered a cycle earlier, and busy would otherwise fall for that one cycle.
  logic [NUM_QUEUES-1:0] halt_hold;
  assign halt_hold = cpl.halt_valid ? (NUM_QUEUES'(1) << cpl.halt_queue) : '0;

  assign cpl.cpl_index = cpl_index;
  assign cpl.pending = busy | parked | halt_hold;

endmodule
