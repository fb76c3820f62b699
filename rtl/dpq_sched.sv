module dpq_sched
  import dpq_pkg::*;
  import dpq_sched_pkg::*;
#(
    parameter int unsigned NUM_QUEUES = 16,
    parameter int unsigned NUM_KEY_SLOTS = 64
) (
    input logic             clk,
    input logic             rst_n,
          dpq_qcfg_if.sched qcfg,
          dpq_dmacmd_if.req fetch_cmd,
          dpq_stream_if.snk fetch_data,
    input logic             fetch_err,
          dpq_key_if.client key,
          dpq_job_if.sched  job,
          dpq_cpl_if.sched  cpl
);

  localparam int unsigned QUEUE_SEL_W = $clog2(NUM_QUEUES);
  localparam int unsigned ORDER_LATENCY = 1 + $clog2(NUM_QUEUES);
  localparam int unsigned SETTLE_W = 3;
  localparam logic [SETTLE_W-1:0] SETTLE_CYCLES = SETTLE_W'(ORDER_LATENCY);
  localparam logic [CYCLE_W-1:0] CYCLES_MAX = '1;
  localparam int unsigned CANCEL_W = 2;
  localparam logic [CANCEL_W-1:0] PASS_CANCELS = CANCEL_W'(2);

  typedef enum logic [2:0] {
    S_IDLE,
    S_READ,
    S_DECIDE,
    S_KEY_REQ,
    S_KEY_WAIT,
    S_COMMIT,
    S_FAIL,
    S_RECORD
  } state_e;

  function automatic logic [IDX_W-1:0] index_mask(logic [RING_LOG2_W-1:0] log2);
    return IDX_W'((32'd2 << log2) - 32'd1);
  endfunction

  // queue state
  logic [NUM_QUEUES-1:0][IDX_W-1:0] head_q;
  logic [NUM_QUEUES-1:0] held_valid_q;
  head_t [NUM_QUEUES-1:0] head_info_q;
  logic [NUM_QUEUES-1:0] pass_q;
  logic [NUM_QUEUES-1:0][CANCEL_W-1:0] cancels_q;
  logic [NUM_QUEUES-1:0][WEIGHT_W-1:0] key_weight_q;
  logic [NUM_QUEUES-1:0] posted_prev_q;
  logic [NUM_QUEUES-1:0] quiet_prev_q;
  logic [NUM_QUEUES-1:0] halting_q;
  logic [NUM_QUEUES-1:0] halted_q;
  logic [NUM_QUEUES-1:0][3:0] halt_code_q;
  logic [NUM_QUEUES-1:0][IDX_W-1:0] halt_index_q;
  logic [NUM_QUEUES-1:0] error_pulse_q;

  // context state
  logic [NUM_CTX-1:0] ctx_busy_q;
  logic [NUM_CTX-1:0] ctx_aborted_q;
  logic [NUM_CTX-1:0][QUEUE_SEL_W-1:0] ctx_queue_q;
  logic [NUM_CTX-1:0][IDX_W-1:0] ctx_index_q;
  logic [NUM_CTX-1:0][TAG_W-1:0] ctx_tag_q;
  logic [NUM_CTX-1:0] ctx_key_slot_q;
  logic [NUM_CTX-1:0][KEY_SLOT_W-1:0] ctx_slot_q;
  logic [NUM_CTX-1:0][CHARGE_W-1:0] ctx_charge_q;
  logic [NUM_CTX-1:0][SHARE_W-1:0] ctx_share_q;
  logic [NUM_CTX-1:0][CYCLE_W-1:0] ctx_cycles_q;

  // record sources and output
  logic [NUM_CTX-1:0] end_rec_valid_q;
  rec_t [NUM_CTX-1:0] end_rec_q;
  logic fail_rec_valid_q;
  rec_t fail_rec_q;
  logic rec_out_valid_q;
  rec_t rec_out_q;

  // dispatch
  state_e state_q;
  logic [QUEUE_SEL_W-1:0] cur_q;
  logic cur_ctx;
  head_t cur_head;
  held_t cur_held;
  logic [SHARE_W-1:0] cur_key_share;
  logic [GEN_W-1:0] cur_gen;
  status_e cur_status;
  logic job_valid_q;
  logic job_ctx_q;
  job_t job_q;
  logic [QUEUE_SEL_W-1:0] pointer_q;
  logic [SETTLE_W-1:0] settle_q;

  // per-queue view
  logic [NUM_QUEUES-1:0][IDX_W-1:0] mask;
  logic [NUM_QUEUES-1:0][IDX_W-1:0] completed;
  logic [NUM_QUEUES-1:0][IDX_W-1:0] posted_count;
  logic [NUM_QUEUES-1:0] posted;
  logic [NUM_QUEUES-1:0] stopped;
  logic [NUM_QUEUES-1:0] running;
  logic [NUM_QUEUES-1:0] backlogged;
  logic [NUM_QUEUES-1:0] count_held;
  logic [NUM_QUEUES-1:0] older;
  logic [NUM_QUEUES-1:0] slot_clash;
  logic [NUM_QUEUES-1:0] held;
  logic [NUM_QUEUES-1:0] in_debt;
  logic [NUM_QUEUES-1:0] eligible;
  logic [NUM_QUEUES-1:0] pending;
  logic [NUM_QUEUES-1:0] contender;
  logic [NUM_QUEUES-1:0] dispatching;
  logic [NUM_QUEUES-1:0] records_open;
  logic [NUM_QUEUES-1:0] fetching;

  for (genvar queue = 0; queue < NUM_QUEUES; queue++) begin : g_queue
    logic [  IDX_W-1:0] ahead;
    logic [NUM_CTX-1:0] ctx_here;
    logic [NUM_CTX-1:0] ctx_same_slot;
    logic [NUM_CTX-1:0] ctx_record;

    assign mask[queue] = index_mask(qcfg.ring_log2[queue]);
    assign completed[queue] = cpl.cpl_index[queue] & mask[queue];
    // a producer more than a ring ahead of the head is behind it, so nothing is posted
    assign posted_count[queue] = (qcfg.doorbell[queue] - head_q[queue]) & mask[queue];
    assign posted[queue] = posted_count[queue] != '0
        && posted_count[queue] <= (mask[queue] >> 1) + 1'b1;
    assign stopped[queue] = !qcfg.enable[queue] || qcfg.force_disable[queue]
        || halting_q[queue] || halted_q[queue];
    assign running[queue] = !stopped[queue] && qcfg.ring_log2[queue] != '0;
    // a fetched head runs whatever the doorbell does meanwhile
    assign backlogged[queue] = running[queue] && (posted[queue] || held_valid_q[queue]);
    assign ahead = (head_q[queue] - completed[queue]) & mask[queue];
    assign count_held[queue] = ahead >= IDX_W'(2);

    for (genvar ctx = 0; ctx < NUM_CTX; ctx++) begin : g_ctx
      assign ctx_here[ctx] = ctx_busy_q[ctx] && ctx_queue_q[ctx] == QUEUE_SEL_W'(queue);
      assign ctx_same_slot[ctx] = ctx_here[ctx] && ctx_key_slot_q[ctx]
          && ctx_slot_q[ctx] == head_info_q[queue].slot;
      assign ctx_record[ctx] = end_rec_valid_q[ctx] && end_rec_q[ctx].queue == QUEUE_W'(queue);
    end

    assign older[queue] = ctx_here != '0;
    assign slot_clash[queue] = head_info_q[queue].key_slot && ctx_same_slot != '0;
    assign held[queue] = count_held[queue] || (held_valid_q[queue]
        && (slot_clash[queue] || (head_info_q[queue].fence && older[queue])));
    assign eligible[queue] = backlogged[queue] && held_valid_q[queue] && !held[queue];
    assign pending[queue] = backlogged[queue] && !held_valid_q[queue] && !count_held[queue];
    assign contender[queue] = eligible[queue] || (backlogged[queue] && !held_valid_q[queue]);
    assign dispatching[queue] = state_q != S_IDLE && cur_q == QUEUE_SEL_W'(queue);
    assign records_open[queue] = ctx_record != '0
        || (fail_rec_valid_q && fail_rec_q.queue == QUEUE_W'(queue))
        || (rec_out_valid_q && rec_out_q.queue == QUEUE_W'(queue)) || cpl.pending[queue];
  end

  // free context for a grant
  logic [NUM_CTX-1:0] ctx_available;
  logic [NUM_CTX-1:0] ctx_new;

  for (genvar ctx = 0; ctx < NUM_CTX; ctx++) begin : g_available
    assign ctx_new[ctx] = job_valid_q && job_ctx_q == ctx;
    assign ctx_available[ctx] = job.ctx_free[ctx] && !ctx_busy_q[ctx] && !end_rec_valid_q[ctx];
  end

  // deficits
  logic deficit_busy;
  logic deficit_updated;
  logic charge_go;
  logic refill_go;
  logic correct_go;
  logic [CHARGE_W-1:0] cur_charge;
  logic [CHARGE_W-1:0] charge_amount;
  logic [SHARE_W-1:0] charge_share;
  logic signed [BALANCE_W-1:0] balance[NUM_QUEUES];
  assign correct_go = job.end_valid && ctx_busy_q[job.end_ctx];

  dpq_sched_deficit #(
      .NUM_QUEUES(NUM_QUEUES)
  ) u_deficit (
      .clk(clk),
      .rst_n(rst_n),
      .quantum(qcfg.quantum),
      .backlogged(backlogged),
      .restart(qcfg.restart & halted_q),
      .refill(refill_go),
      .charge_valid(charge_go),
      .charge_queue(cur_q),
      .charge_amount(charge_amount),
      .charge_share(charge_share),
      .correct_valid(correct_go),
      .correct_queue(ctx_queue_q[job.end_ctx]),
      .correct_charge(ctx_charge_q[job.end_ctx]),
      .correct_cycles(ctx_cycles_q[job.end_ctx]),
      .correct_share(ctx_share_q[job.end_ctx]),
      .balance(balance),
      .in_debt(in_debt),
      .busy(deficit_busy),
      .updated(deficit_updated)
  );

  // descriptor fetch
  logic [NUM_QUEUES-1:0] want;
  logic fetch_outstanding;
  logic done_valid;
  logic [QUEUE_SEL_W-1:0] done_queue;
  logic done_keep;
  logic done_error;
  head_t done_head;
  held_t done_held;
  logic store_go;
  logic fetch_fault;

  assign want = job.init_done ? (backlogged & ~held_valid_q & ~dispatching) : '0;

  dpq_sched_fetch #(
      .NUM_QUEUES(NUM_QUEUES),
      .NUM_KEY_SLOTS(NUM_KEY_SLOTS)
  ) u_fetch (
      .clk(clk),
      .rst_n(rst_n),
      .init_done(job.init_done),
      .want(want),
      .running(running),
      .head(head_q),
      .desc_base(qcfg.desc_base),
      .ring_log2(qcfg.ring_log2),
      .fetch_cmd(fetch_cmd),
      .fetch_data(fetch_data),
      .fetch_err(fetch_err),
      .fetching(fetching),
      .outstanding(fetch_outstanding),
      .done_valid(done_valid),
      .done_queue(done_queue),
      .done_keep(done_keep),
      .done_error(done_error),
      .done_head(done_head),
      .done_held(done_held)
  );

  assign fetch_fault = done_valid && done_keep && running[done_queue] && done_error;
  assign store_go = done_valid && done_keep && running[done_queue] && !done_error
      && !held_valid_q[done_queue];

  // grant order
  logic grant_go;
  logic consume_go;
  logic [CHARGE_W-1:0] head_estimate;
  logic order_found;
  logic [QUEUE_SEL_W-1:0] order_pick;
  logic order_ready;
  logic order_rotation;
  logic [NUM_QUEUES-1:0] order_waiting;
  logic order_refill;

  dpq_sched_order #(
      .NUM_QUEUES(NUM_QUEUES)
  ) u_order (
      .clk(clk),
      .rst_n(rst_n),
      .weight(qcfg.weight),
      .eligible(eligible),
      .pending(pending),
      .contender(contender),
      .key_weight(key_weight_q),
      .pass(pass_q),
      .in_debt(in_debt),
      .balance(balance),
      .pointer(pointer_q),
      .head_load(store_go),
      .head_queue(done_queue),
      .head_charge(head_estimate),
      .found(order_found),
      .pick(order_pick),
      .pick_ready(order_ready),
      .rotation(order_rotation),
      .waiting(order_waiting),
      .refill_due(order_refill)
  );

  // a head that will be refused is keyed with the charge of a refusal
  assign head_estimate = done_head.invalid ? REFUSE_CHARGE : charge_of(
      opcode_e'(4'(done_held.opcode)), done_held.pset, done_head.key_slot
  );

  // held descriptors, one per queue
  held_t held_read;

  dpq_ram_1r1w #(
      .DEPTH(NUM_QUEUES),
      .WIDTH(HELD_W)
  ) u_held (
      .clk(clk),
      .rd_en(grant_go),
      .rd_addr(order_pick),
      .rd_data(held_read),
      .wr_en(store_go),
      .wr_addr(done_queue),
      .wr_data(done_held),
      .wr_mask('1)
  );

  // dispatch sequence
  logic decide;
  logic still;
  logic commit_go;
  logic fail_go;
  logic cancel_go;
  logic key_answer;
  logic fail_taken;

  assign decide = settle_q == '0 && state_q == S_IDLE && job.init_done && ctx_available != '0
      && !deficit_busy;
  // while a holder waits, a refill goes with the rotation grant, otherwise in place of a grant
  assign grant_go = decide && order_found && order_ready && (!order_refill || order_rotation);
  assign refill_go = decide && order_refill && (!order_rotation || (order_found && order_ready));
  assign still = held_valid_q[cur_q] && running[cur_q];
  assign key_answer = key.rsp_valid
      && (state_q == S_KEY_WAIT || (state_q == S_KEY_REQ && key.req_ready));
  // every outcome of a grant is charged, so each waits for the balances to settle
  assign commit_go = state_q == S_COMMIT && still && !deficit_busy && job.ctx_free[cur_ctx];
  assign fail_go = state_q == S_FAIL && still && !deficit_busy;
  assign cancel_go = !still && !deficit_busy
      && (state_q == S_DECIDE || state_q == S_COMMIT || state_q == S_FAIL);
  assign charge_go = commit_go || fail_go || cancel_go;
  assign charge_amount = commit_go ? cur_charge : REFUSE_CHARGE;
  assign charge_share = commit_go ? unit_share(qcfg.weight[cur_q]) : cur_key_share;
  assign consume_go = commit_go || fail_go;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= S_IDLE;
      cur_q <= '0;
      cur_ctx <= 1'b0;
      cur_head <= '0;
      cur_held <= '0;
      cur_key_share <= '0;
      cur_gen <= '0;
      cur_status <= ST_OK;
      cur_charge <= '0;
      pointer_q <= QUEUE_SEL_W'(NUM_QUEUES - 1);
      settle_q <= SETTLE_CYCLES;
    end else begin
      // a cancelled grant leaves the pointer where it was
      if (consume_go) pointer_q <= cur_q;
      // Decisions wait for the key tree only after the scheduler's own balance and pointer
      // changes. Enable, doorbell and fetch events reach the root a few cycles late and the grant
      // checks that its queue is still eligible, so register writes never hold decisions off.
      if (consume_go || refill_go || deficit_updated) begin
        settle_q <= SETTLE_CYCLES;
      end else if (settle_q != '0) begin
        settle_q <= settle_q - 1'b1;
      end
      case (state_q)
        S_IDLE: begin
          if (grant_go) begin
            cur_q <= order_pick;
            cur_ctx <= !ctx_available[0];
            cur_head <= head_info_q[order_pick];
            cur_key_share <= unit_share(key_weight_q[order_pick]);
            cur_gen <= '0;
            state_q <= S_READ;
          end
        end
        S_READ: begin
          cur_held <= held_read;
          state_q  <= S_DECIDE;
        end
        S_DECIDE: begin
          cur_charge <= charge_of(opcode_e'(4'(cur_held.opcode)), cur_held.pset, cur_head.key_slot);
          if (!still) begin
            if (cancel_go) state_q <= S_IDLE;
          end else if (cur_head.invalid) begin
            cur_status <= ST_DESC_INVALID;
            state_q <= S_FAIL;
          end else if (cur_head.key_slot) state_q <= S_KEY_REQ;
          else state_q <= S_COMMIT;
        end
        S_KEY_REQ, S_KEY_WAIT: begin
          if (key_answer) begin
            cur_gen <= key.rsp_gen;
            if (!still) state_q <= S_COMMIT;
            else if (key.rsp_status == KEY_OK) state_q <= S_COMMIT;
            else begin
              cur_status <= (key.rsp_status == KEY_EMPTY) ? ST_SLOT_EMPTY : ST_SLOT_DENIED;
              state_q <= S_FAIL;
            end
          end else if (state_q == S_KEY_REQ && key.req_ready) begin
            state_q <= S_KEY_WAIT;
          end
        end
        S_COMMIT: begin
          if (cancel_go || commit_go) state_q <= S_IDLE;
        end
        S_FAIL: begin
          if (cancel_go) state_q <= S_IDLE;
          else if (fail_go) state_q <= S_RECORD;
        end
        default: begin
          if (fail_taken) state_q <= S_IDLE;
        end
      endcase
    end
  end


  // key check of a descriptor that names a slot
  assign key.req_valid = state_q == S_KEY_REQ;
  assign key.req_op = KEY_CHECK;
  assign key.req_slot = cur_head.slot;
  assign key.req_queue = QUEUE_W'(cur_q);
  assign key.req_gen = '0;
  assign key.req_need_full = opcode_e'(4'(cur_held.opcode)) == OP_DECAPS;
  assign key.req_data = '0;

  // hand-off
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_valid_q <= 1'b0;
      job_ctx_q <= 1'b0;
      job_q <= '0;
    end else begin
      job_valid_q <= commit_go;
      if (commit_go) begin
        job_ctx_q <= cur_ctx;
        job_q.queue <= QUEUE_W'(cur_q);
        job_q.index <= head_q[cur_q];
        job_q.opcode <= opcode_e'(4'(cur_held.opcode));
        job_q.pset <= cur_held.pset;
        job_q.key_slot <= cur_head.key_slot;
        job_q.fence <= cur_head.fence;
        job_q.slot <= cur_head.slot;
        job_q.slot_gen <= cur_gen;
        job_q.tag <= cur_held.tag;
        job_q.addr0 <= {cur_held.addr0, BUF_ALIGN_BITS'(0)};
        job_q.addr1 <= {cur_held.addr1, BUF_ALIGN_BITS'(0)};
        job_q.addr2 <= {cur_held.addr2, BUF_ALIGN_BITS'(0)};
      end
    end
  end

  assign job.valid = job_valid_q;
  assign job.ctx   = job_ctx_q;
  assign job.job   = job_q;

  // contexts in flight, abort when their queue stops
  logic [NUM_CTX-1:0] abort_now;

  for (genvar ctx = 0; ctx < NUM_CTX; ctx++) begin : g_abort
    assign abort_now[ctx] = ctx_busy_q[ctx] && !ctx_aborted_q[ctx] && !ctx_new[ctx]
        && stopped[ctx_queue_q[ctx]] && !(job.end_valid && job.end_ctx == ctx);
  end
  assign job.abort = abort_now;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ctx_busy_q <= '0;
      ctx_aborted_q <= '0;
      ctx_queue_q <= '0;
      ctx_index_q <= '0;
      ctx_tag_q <= '0;
      ctx_key_slot_q <= '0;
      ctx_slot_q <= '0;
      ctx_charge_q <= '0;
      ctx_share_q <= '0;
      ctx_cycles_q <= '0;
    end else begin
      for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
        if (ctx_busy_q[ctx] && ctx_cycles_q[ctx] != CYCLES_MAX) begin
          ctx_cycles_q[ctx] <= ctx_cycles_q[ctx] + 1'b1;
        end
        if (abort_now[ctx]) ctx_aborted_q[ctx] <= 1'b1;
      end
      if (correct_go) ctx_busy_q[job.end_ctx] <= 1'b0;
      if (commit_go) begin
        ctx_busy_q[cur_ctx] <= 1'b1;
        ctx_aborted_q[cur_ctx] <= 1'b0;
        ctx_queue_q[cur_ctx] <= cur_q;
        ctx_index_q[cur_ctx] <= head_q[cur_q];
        ctx_tag_q[cur_ctx] <= cur_held.tag;
        ctx_key_slot_q[cur_ctx] <= cur_head.key_slot;
        ctx_slot_q[cur_ctx] <= cur_head.slot;
        ctx_charge_q[cur_ctx] <= cur_charge;
        ctx_share_q[cur_ctx] <= unit_share(qcfg.weight[cur_q]);
        ctx_cycles_q[cur_ctx] <= '0;
      end
    end
  end

  // records: job ends, refused descriptors, one output register
  logic [NUM_CTX-1:0] end_drop;
  logic [NUM_QUEUES-1:0] drop_free;
  logic fail_drop;
  logic out_load;
  logic [NUM_CTX-1:0] end_load;
  logic fail_load;

  for (genvar ctx = 0; ctx < NUM_CTX; ctx++) begin : g_end_drop
    assign end_drop[ctx] = end_rec_valid_q[ctx] && !drop_free[QUEUE_SEL_W'(end_rec_q[ctx].queue)];
  end
  assign fail_drop = fail_rec_valid_q && !drop_free[QUEUE_SEL_W'(fail_rec_q.queue)];
  assign drop_free = ~(halting_q | halted_q);
  assign out_load  = !rec_out_valid_q || cpl.ready;

  always_comb begin
    end_load  = '0;
    fail_load = 1'b0;
    if (out_load) begin
      if (end_rec_valid_q[0] && !end_drop[0]) end_load[0] = 1'b1;
      else if (end_rec_valid_q[1] && !end_drop[1]) end_load[1] = 1'b1;
      else if (fail_rec_valid_q && !fail_drop) fail_load = 1'b1;
    end
  end
  assign fail_taken = fail_load || fail_drop;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      end_rec_valid_q <= '0;
      end_rec_q <= '0;
      fail_rec_valid_q <= 1'b0;
      fail_rec_q <= '0;
      rec_out_valid_q <= 1'b0;
      rec_out_q <= '0;
    end else begin
      if (out_load) rec_out_valid_q <= 1'b0;
      for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
        if (end_load[ctx] || end_drop[ctx]) end_rec_valid_q[ctx] <= 1'b0;
        if (end_load[ctx]) begin
          rec_out_valid_q <= 1'b1;
          rec_out_q <= end_rec_q[ctx];
        end
      end
      if (fail_taken) fail_rec_valid_q <= 1'b0;
      if (fail_load) begin
        rec_out_valid_q <= 1'b1;
        rec_out_q <= fail_rec_q;
      end
      if (correct_go) begin
        end_rec_valid_q[job.end_ctx] <= 1'b1;
        end_rec_q[job.end_ctx].queue <= QUEUE_W'(ctx_queue_q[job.end_ctx]);
        end_rec_q[job.end_ctx].index <= ctx_index_q[job.end_ctx];
        end_rec_q[job.end_ctx].tag <= ctx_tag_q[job.end_ctx];
        end_rec_q[job.end_ctx].status <= job.end_status;
        end_rec_q[job.end_ctx].cycles <= ctx_cycles_q[job.end_ctx];
      end
      if (fail_go) begin
        fail_rec_valid_q <= 1'b1;
        fail_rec_q.queue <= QUEUE_W'(cur_q);
        fail_rec_q.index <= head_q[cur_q];
        fail_rec_q.tag <= cur_held.tag;
        fail_rec_q.status <= cur_status;
        fail_rec_q.cycles <= '0;
      end
    end
  end

  assign cpl.valid = rec_out_valid_q;
  assign cpl.rec   = rec_out_q;
  assign cpl.drop  = halting_q | halted_q;

  // queue state updates
  logic [ NUM_QUEUES-1:0] drained;
  logic [QUEUE_SEL_W-1:0] cpl_halt_queue;
  assign cpl_halt_queue = QUEUE_SEL_W'(cpl.halt_queue);
  for (genvar queue = 0; queue < NUM_QUEUES; queue++) begin : g_drained
    assign drained[queue] = !fetching[queue] && !older[queue] && !dispatching[queue]
        && !records_open[queue];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_q <= '0;
      held_valid_q <= '0;
      head_info_q <= '0;
      pass_q <= '0;
      cancels_q <= '0;
      key_weight_q <= '0;
      posted_prev_q <= '0;
      quiet_prev_q <= '0;
      halting_q <= '0;
      halted_q <= '0;
      halt_code_q <= '0;
      halt_index_q <= '0;
      error_pulse_q <= '0;
    end else begin
      error_pulse_q <= '0;
      posted_prev_q <= posted;
      for (int queue = 0; queue < NUM_QUEUES; queue++) begin
        quiet_prev_q[queue] <= head_q[queue] == completed[queue] && !older[queue];

        // first job posted to an empty ring with nothing in flight, kept until the head goes
        if (!posted[queue] || halting_q[queue] || halted_q[queue]) pass_q[queue] <= 1'b0;
        else if (!posted_prev_q[queue] && quiet_prev_q[queue] && cancels_q[queue] != PASS_CANCELS)
          pass_q[queue] <= 1'b1;

        // Cancelled grants are counted per head and survive an emptied ring, with or without a
        // pass. Otherwise a tenant that re-posts after each cancel would get a fresh pass each time.
        if (halting_q[queue] || halted_q[queue]) cancels_q[queue] <= '0;

        // a stopped queue lets go of its held descriptor
        if (!running[queue]) held_valid_q[queue] <= 1'b0;

        // the weight of the key follows the register until the head arrives
        if (!held_valid_q[queue]) key_weight_q[queue] <= qcfg.weight[queue];

        // halt once the queue's jobs and records are gone
        // the first descriptor without a record is the completion index once all is gone
        if (halting_q[queue] && drained[queue]) begin
          halting_q[queue] <= 1'b0;
          halted_q[queue] <= 1'b1;
          halt_index_q[queue] <= cpl.cpl_index[queue] & mask[queue];
          error_pulse_q[queue] <= 1'b1;
        end

        // a ring size change wraps the head in the next cycle
        head_q[queue] <= head_q[queue] & mask[queue];

        if (qcfg.restart[queue] && halted_q[queue]) begin
          halted_q[queue] <= 1'b0;
          halt_code_q[queue] <= HALT_NONE;
          halt_index_q[queue] <= '0;
          head_q[queue] <= qcfg.restart_index & mask[queue];
        end
      end


      if (store_go) begin
        held_valid_q[done_queue] <= 1'b1;
        head_info_q[done_queue]  <= done_head;
      end

      if (consume_go) begin
        head_q[cur_q] <= (head_q[cur_q] + 1'b1) & mask[cur_q];
        held_valid_q[cur_q] <= 1'b0;
        pass_q[cur_q] <= 1'b0;
        cancels_q[cur_q] <= '0;
      end

      // A pass outlives one cancelled grant of the head. A cancel leaves the pointer in place, so
      // a holder that stopped itself at every grant would otherwise be picked again each time.
      if (cancel_go) begin
        if (cancels_q[cur_q] != PASS_CANCELS) cancels_q[cur_q] <= cancels_q[cur_q] + 1'b1;
        if (cancels_q[cur_q] != '0) pass_q[cur_q] <= 1'b0;
      end

      if (fetch_fault) begin
        halting_q[done_queue]   <= 1'b1;
        halt_code_q[done_queue] <= HALT_DESC_BUS;
      end
      if (cpl.halt_valid && drop_free[cpl_halt_queue]) begin
        halting_q[cpl_halt_queue]   <= 1'b1;
        halt_code_q[cpl_halt_queue] <= HALT_CPL_BUS;
      end
    end
  end

  // status to the register file
  for (genvar queue = 0; queue < NUM_QUEUES; queue++) begin : g_status
    assign qcfg.busy[queue] = halting_q[queue] || !drained[queue];
    assign qcfg.halt_code[queue] = halted_q[queue] ? halt_code_q[queue] : HALT_NONE;
    assign qcfg.halt_index[queue] = halted_q[queue] ? halt_index_q[queue] : '0;
  end
  assign qcfg.head = head_q;
  assign qcfg.halted = halted_q;
  assign qcfg.cpl_index = cpl.cpl_index;
  assign qcfg.done_pulse = cpl.done_pulse;
  assign qcfg.error_pulse = error_pulse_q;
  assign qcfg.init_done = job.init_done;

  // the completion unit owns its restart; fetch status is only for the checker
  logic unused_sched;
  assign unused_sched = ^{qcfg.cpl_base, key.rsp_data, fetch_outstanding, order_waiting};

endmodule
