module fv_sched
  import dpq_pkg::*;
#(
    parameter  int unsigned NUM_QUEUES    = 4,
    parameter  int unsigned NUM_KEY_SLOTS = 16,
    localparam int unsigned QW            = $clog2(NUM_QUEUES)
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      init_rise,
    input logic     [NUM_QUEUES-1:0] enable,
    input logic     [NUM_QUEUES-1:0] force_disable,
    input logic     [NUM_QUEUES-1:0] ring_write,
    input logic     [     IDX_W-1:0] ring_value,
    input logic                      fetch_ready,
    input logic                      beat_valid,
    input logic     [  STREAM_W-1:0] beat_data,
    input logic                      key_ready,
    input logic                      key_answer,
    input key_rsp_e                  key_status,
    input logic     [     GEN_W-1:0] key_gen,
    input logic                      end_valid,
    input logic                      end_ctx,
    input status_e                   end_status,
    input logic     [   NUM_CTX-1:0] release_ctx,
    input logic                      cpl_ready,
    input logic     [NUM_QUEUES-1:0] cpl_advance
);

  dpq_qcfg_if #(.NUM_QUEUES(NUM_QUEUES)) qcfg ();
  dpq_dmacmd_if fetch_cmd ();
  dpq_stream_if fetch_data ();
  dpq_key_if key ();
  dpq_job_if job ();
  dpq_cpl_if #(.NUM_QUEUES(NUM_QUEUES)) cpl ();

  dpq_sched #(
      .NUM_QUEUES   (NUM_QUEUES),
      .NUM_KEY_SLOTS(NUM_KEY_SLOTS)
  ) dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .qcfg      (qcfg.sched),
      .fetch_cmd (fetch_cmd.req),
      .fetch_data(fetch_data.snk),
      .fetch_err (1'b0),
      .key       (key.client),
      .job       (job.sched),
      .cpl       (cpl.sched)
  );

  logic first = 1'b1;
  always_ff @(posedge clk) first <= 1'b0;
  always_comb if (first) assume (!rst_n);

  // configuration: fixed ring sizes and bases, equal weights, no halt and so no restart
  logic [NUM_QUEUES-1:0][RING_LOG2_W-1:0] ring_log2;
  logic [NUM_QUEUES-1:0][ADDR_W-1:0] desc_base;
  logic [WEIGHT_W-1:0] weight;
  logic [QUANTUM_W-1:0] quantum;
  always_ff @(posedge clk) begin
    ring_log2 <= ring_log2;
    desc_base <= desc_base;
    weight <= weight;
    quantum <= quantum;
  end

  always_comb begin
    assume (weight >= 1 && weight <= WEIGHT_W'(WEIGHT_MAX));
    assume (quantum != '0);
    for (int q = 0; q < NUM_QUEUES; q++) begin
      assume (ring_log2[q] >= RING_LOG2_W'(RING_LOG2_MIN));
      assume (ring_log2[q] <= RING_LOG2_W'(RING_LOG2_MAX));
    end
  end

  function automatic logic [IDX_W-1:0] index_mask(logic [RING_LOG2_W-1:0] log2);
    return IDX_W'((32'd2 << log2) - 32'd1);
  endfunction

  // doorbells as the register file takes them
  logic [NUM_QUEUES-1:0][IDX_W-1:0] doorbell;
  logic [NUM_QUEUES-1:0][IDX_W-1:0] cpl_index;

  always_ff @(posedge clk) begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      logic [IDX_W-1:0] mask;
      logic [IDX_W-1:0] ahead;
      logic [IDX_W-1:0] fetched;
      mask = index_mask(ring_log2[q]);
      ahead = (ring_value - cpl_index[q]) & mask;
      fetched = (qcfg.head[q] - cpl_index[q]) & mask;
      if (!rst_n) begin
        doorbell[q] <= '0;
      end else if (ring_write[q] && (ahead <= ((mask >> 1) + 1'b1)) && (ahead >= fetched)) begin
        doorbell[q] <= ring_value & mask;
      end
    end
  end

  // the register file takes one write a cycle: one queue's enable, the force-disable word or
  // one doorbell, and software never takes back a posted descriptor
  logic [NUM_QUEUES-1:0] enable_q;
  logic [NUM_QUEUES-1:0] force_disable_q;
  always_ff @(posedge clk) begin
    enable_q <= enable;
    force_disable_q <= force_disable;
  end

  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      assume (!ring_write[q] || (((ring_value - cpl_index[q]) & index_mask(ring_log2[q])) >=
                                 ((doorbell[q] - cpl_index[q]) & index_mask(ring_log2[q]))));
    end
    if (rst_n && !first) begin
      assume (((enable ^ enable_q) & ((enable ^ enable_q) - 1'b1)) == '0);
      assume (((ring_write) & (ring_write - 1'b1)) == '0);
      assume (int'(enable != enable_q) + int'(force_disable != force_disable_q)
              + int'(ring_write != '0) <= 1);
    end
  end

  assign qcfg.desc_base = desc_base;
  assign qcfg.cpl_base = '0;
  assign qcfg.ring_log2 = ring_log2;
  assign qcfg.enable = enable;
  assign qcfg.force_disable = force_disable;
  assign qcfg.weight = {NUM_QUEUES{weight}};
  assign qcfg.doorbell = doorbell;
  assign qcfg.quantum = quantum;
  assign qcfg.restart = '0;
  assign qcfg.restart_index = '0;

  // descriptor reads: eight beats per accepted request, in order
  logic [3:0] fetches_open;
  logic [2:0] beat;
  logic beat_fire;
  assign beat_fire = fetch_data.valid && fetch_data.ready;
  assign fetch_cmd.ready = fetch_ready;
  assign fetch_data.valid = beat_valid && (fetches_open != '0);
  assign fetch_data.data = beat_data;
  assign fetch_data.nbytes = STREAM_BYTES_W'(8);
  assign fetch_data.last = beat == 3'd7;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fetches_open <= '0;
      beat <= '0;
    end else begin
      fetches_open <= fetches_open + 4'(fetch_cmd.valid && fetch_ready)
          - 4'(beat_fire && beat == 3'd7);
      if (beat_fire) beat <= beat + 1'b1;
    end
  end

  // key checks: one answer for each request taken
  logic key_open;
  assign key.req_ready = key_ready;
  assign key.rsp_valid = key_answer && key_open;
  assign key.rsp_status = key_status;
  assign key.rsp_gen = key_gen;
  assign key.rsp_data = '0;

  always_ff @(posedge clk) begin
    if (!rst_n) key_open <= 1'b0;
    else if (key.req_valid && key_ready) key_open <= 1'b1;
    else if (key.rsp_valid) key_open <= 1'b0;
  end

  // job contexts: busy after a hand-off, end, then scrub and free again
  typedef enum logic [1:0] {
    CTX_SCRUB,
    CTX_FREE,
    CTX_RUN
  } ctx_state_e;
  ctx_state_e [NUM_CTX-1:0] ctx_state;
  logic init_done;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      init_done <= 1'b0;
      ctx_state <= {NUM_CTX{CTX_SCRUB}};
    end else begin
      if (init_rise) init_done <= 1'b1;
      for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
        if (job.valid && job.ctx == 1'(ctx)) ctx_state[ctx] <= CTX_RUN;
        else if (job.end_valid && job.end_ctx == 1'(ctx)) ctx_state[ctx] <= CTX_SCRUB;
        else if (ctx_state[ctx] == CTX_SCRUB && release_ctx[ctx] && init_done)
          ctx_state[ctx] <= CTX_FREE;
      end
    end
  end

  assign job.init_done = init_done;
  for (genvar ctx = 0; ctx < NUM_CTX; ctx++) begin : g_ctx
    assign job.ctx_free[ctx] = ctx_state[ctx] == CTX_FREE;
  end
  assign job.end_valid = end_valid && (ctx_state[end_ctx] == CTX_RUN);
  assign job.end_ctx = end_ctx;
  assign job.end_status = end_status;

  // completion unit: each queue's index moves on by one for each record handed over
  logic [NUM_QUEUES-1:0][1:0] records;
  logic [NUM_QUEUES-1:0] done_pulse;

  always_ff @(posedge clk) begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      logic arrived;
      logic written;
      arrived = cpl.valid && cpl_ready && (cpl.rec.queue == QUEUE_W'(q));
      written = cpl_advance[q] && (records[q] != '0);
      if (!rst_n) begin
        records[q] <= '0;
        cpl_index[q] <= '0;
        done_pulse[q] <= 1'b0;
      end else begin
        records[q] <= records[q] + 2'(arrived) - 2'(written);
        done_pulse[q] <= written;
        if (written) cpl_index[q] <= (cpl_index[q] + 1'b1) & index_mask(ring_log2[q]);
      end
    end
  end

  assign cpl.ready = cpl_ready;
  assign cpl.cpl_index = cpl_index;
  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_cpl
    assign cpl.pending[q] = records[q] != '0;
  end
  assign cpl.done_pulse = done_pulse;
  assign cpl.halt_valid = 1'b0;
  assign cpl.halt_queue = '0;
  assign cpl.halt_index = '0;

  // invariants that make the proof inductive
  localparam logic [2:0] STATE_IDLE = 3'd0;
  localparam logic [2:0] STATE_RECORD = 3'd7;

  logic idle;
  logic resolving;
  logic [NUM_QUEUES-1:0][IDX_W-1:0] mask;
  logic [NUM_QUEUES-1:0][IDX_W-1:0] ahead;
  logic [NUM_QUEUES-1:0][IDX_W-1:0] posted_ahead;
  logic [NUM_QUEUES-1:0] posted;
  logic [NUM_QUEUES-1:0][2:0] held_here;
  logic [NUM_QUEUES-1:0] live;
  logic [NUM_QUEUES-1:0][NUM_QUEUES-1:0] passed;
  logic [NUM_QUEUES-1:0][1:0] wait_age;

  // a grant being resolved, before its descriptor is taken
  assign idle = dut.state_q == STATE_IDLE;
  assign resolving = !idle && (dut.state_q != STATE_RECORD);

  function automatic logic behind(logic [QW-1:0] queue, logic [QW-1:0] waiter,
                                  logic [QW-1:0] pointer);
    return ((queue - waiter) != '0) && ((queue - waiter) <= (pointer - waiter));
  endfunction

  always_ff @(posedge clk) begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      if (!rst_n || dut.u_start_chk.started[q]) wait_age[q] <= '0;
      else if (wait_age[q] != 2'd3) wait_age[q] <= wait_age[q] + 1'b1;
    end
  end

  // descriptors taken and not completed, wherever they are
  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      mask[q] = index_mask(ring_log2[q]);
      ahead[q] = (dut.head_q[q] - cpl_index[q]) & mask[q];
      posted_ahead[q] = (doorbell[q] - cpl_index[q]) & mask[q];
      posted[q] = doorbell[q] != dut.head_q[q];
      live[q] = dut.u_start_chk.waiting[q] && !dut.u_start_chk.turn[q]
          && dut.u_start_chk.backlogged[q];
      for (int other = 0; other < NUM_QUEUES; other++) begin
        passed[q][other] = behind(QW'(other), QW'(q), dut.pointer_q);
      end
      held_here[q] = 3'(records[q]);
      for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
        if (dut.ctx_busy_q[ctx] && dut.ctx_queue_q[ctx] == QW'(q)) held_here[q] += 1'b1;
        if (dut.end_rec_valid_q[ctx] && dut.end_rec_q[ctx].queue == QUEUE_W'(q))
          held_here[q] += 1'b1;
      end
      if (dut.fail_rec_valid_q && dut.fail_rec_q.queue == QUEUE_W'(q)) held_here[q] += 1'b1;
      if (dut.rec_out_valid_q && dut.rec_out_q.queue == QUEUE_W'(q)) held_here[q] += 1'b1;
    end
  end

  // the descriptor fetch is a cut point: it completes only for a queue with a descriptor posted
  // that is not being dispatched, and with no error, as the bus returns none
  always_comb begin
    assume (!dut.done_error);
    assume (!dut.done_valid || !dut.done_keep
            || (posted[dut.done_queue] && (idle || dut.cur_q != dut.done_queue)));
  end

  always_comb begin
    if (rst_n && !first) begin
      // dispatch state
      assert (dut.halting_q == '0 && dut.halted_q == '0);
      assert (dut.fail_rec_valid_q == (dut.state_q == STATE_RECORD));
      assert (!dut.fail_rec_valid_q || (dut.fail_rec_q.queue == QUEUE_W'(dut.cur_q)));
      assert (!resolving || (!dut.ctx_busy_q[dut.cur_ctx] && !dut.end_rec_valid_q[dut.cur_ctx]));
      assert (!resolving || posted[dut.cur_q]);
      assert (!resolving || (ahead[dut.cur_q] < IDX_W'(2)));
      assert ((dut.held_valid_q & ~posted) == '0);
      assert ((dut.u_start_chk.quiet_q & dut.posted_prev_q) == '0);
      assert ((dut.u_start_chk.quiet_q & ~dut.quiet_prev_q) == '0);
      for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
        assert (!dut.ctx_busy_q[ctx] || !dut.end_rec_valid_q[ctx]);
        assert (!dut.ctx_busy_q[ctx] || (ctx_state[ctx] == CTX_RUN)
                || (dut.job_valid_q && dut.job_ctx_q == 1'(ctx)));
      end

      // equal weights give equal key weights, so no pass holder is outweighed
      assert (dut.held_valid_q == '0 || dut.key_weight_q[0] == weight);
      for (int q = 0; q < NUM_QUEUES; q++) begin
        assert (dut.key_weight_q[q] == dut.key_weight_q[0]);
        assert (dut.u_order.key_weight_q[q] == dut.u_order.key_weight_q[0]);
      end

      // cancelled grants are counted only while the head is posted, as no producer moves back
      for (int q = 0; q < NUM_QUEUES; q++) begin
        assert (dut.cancels_q[q] <= dut.PASS_CANCELS);
        assert (dut.cancels_q[q] == '0 || (posted[q] && dut.posted_prev_q[q]));
      end

      // ring indices
      for (int q = 0; q < NUM_QUEUES; q++) begin
        assert (cpl_index[q] == (cpl_index[q] & mask[q]));
        assert (dut.head_q[q] == (dut.head_q[q] & mask[q]));
        assert (doorbell[q] == (doorbell[q] & mask[q]));
        assert (posted_ahead[q] <= ((mask[q] >> 1) + 1'b1));
        assert (posted_ahead[q] >= ahead[q]);
        assert (ahead[q] <= IDX_W'(2));
        assert (int'(ahead[q]) == int'(held_here[q]));
      end

      // a waiting queue: the pointer has passed every queue served since, a grant being
      // resolved lies between the pointer and the queue unless nothing was served yet, and the
      // queue is offered with its pass, which puts the grants in rotation
      for (int q = 0; q < NUM_QUEUES; q++) begin
        if (live[q]) begin
          assert (ahead[q] == '0);
          assert (dut.state_q != STATE_RECORD || dut.cur_q != QW'(q));
          for (int other = 0; other < NUM_QUEUES; other++) begin
            assert (!dut.u_start_chk.turns_seen[q][other] || passed[q][other]);
            assert (!dut.u_start_chk.jobs_seen[q][other] || dut.u_start_chk.turns_seen[q][other]);
          end
          if (resolving && dut.cur_q == QW'(q)) assert (dut.held_valid_q[q]);
          if (resolving && dut.cur_q != QW'(q)) begin
            assert (!dut.u_start_chk.turns_seen[q][dut.cur_q]);
            assert (!behind(
                dut.cur_q, QW'(q), dut.pointer_q
            ) || dut.u_start_chk.turns_seen[q] == '0);
          end
          if (idle || dut.cur_q != QW'(q)) begin
            assert (wait_age[q] == '0 || dut.pass_q[q]);
            assert (wait_age[q] < 2'd2 || dut.u_order.eligible_q[q] || dut.u_order.pending_q[q]);
            assert (wait_age[q] < 2'd2 || dut.u_order.pass_q[q]);
            assert (wait_age[q] < 2'd3 || dut.u_order.rotation_q);
          end
        end
      end
    end
  end

endmodule
