`ifndef SYNTHESIS
module dpq_sched_chk
  import dpq_pkg::*;
  import dpq_sched_pkg::*;
#(
    parameter int unsigned NUM_QUEUES  = 16,
    parameter int unsigned QUEUE_SEL_W = 4
) (
    input logic                                           clk,
    input logic                                           rst_n,
    input logic        [ NUM_QUEUES-1:0][      IDX_W-1:0] head,
    input logic        [ NUM_QUEUES-1:0][      IDX_W-1:0] cpl_index,
    input logic        [ NUM_QUEUES-1:0][RING_LOG2_W-1:0] ring_log2,
    input logic        [ NUM_QUEUES-1:0][     ADDR_W-1:0] desc_base,
    input logic        [ NUM_QUEUES-1:0]                  restart,
    input logic        [      IDX_W-1:0]                  restart_index,
    input logic        [ NUM_QUEUES-1:0]                  halted,
    input logic        [ NUM_QUEUES-1:0]                  busy,
    input logic        [ NUM_QUEUES-1:0]                  error_pulse,
    input logic        [ NUM_QUEUES-1:0]                  held_valid,
    input logic        [ NUM_QUEUES-1:0]                  fetching,
    input logic                                           init_done,
    input logic                                           grant,
    input logic                                           refill,
    input logic                                           consume,
    input logic                                           fail,
    input logic                                           cancel,
    input logic        [QUEUE_SEL_W-1:0]                  consume_queue,
    input logic        [QUEUE_SEL_W-1:0]                  pointer,
    input logic                                           fetch_issue,
    input logic        [QUEUE_SEL_W-1:0]                  fetch_queue,
    input logic                                           fetch_outstanding,
    input logic                                           fetch_valid,
    input logic                                           fetch_ready,
    input logic        [     ADDR_W-1:0]                  fetch_addr,
    input logic        [      LEN_W-1:0]                  fetch_len,
    input logic        [    QUEUE_W-1:0]                  fetch_queue_out,
    input logic                                           data_valid,
    input logic                                           data_ready,
    input logic                                           data_last,
    input logic                                           key_valid,
    input logic                                           key_ready,
    input logic                                           key_rsp,
    input logic        [ KEY_SLOT_W-1:0]                  key_slot,
    input logic        [    QUEUE_W-1:0]                  key_queue,
    input logic                                           job_valid,
    input logic                                           job_ctx,
    input logic        [    QUEUE_W-1:0]                  job_queue,
    input logic        [      IDX_W-1:0]                  job_index,
    input opcode_e                                        job_opcode,
    input pset_e                                          job_pset,
    input logic                                           job_key_slot,
    input logic                                           job_fence,
    input logic        [ KEY_SLOT_W-1:0]                  job_slot,
    input logic        [    NUM_CTX-1:0]                  ctx_free,
    input logic        [    NUM_CTX-1:0]                  abort,
    input logic                                           end_valid,
    input logic                                           end_ctx,
    input logic        [    NUM_CTX-1:0]                  ctx_busy,
    input logic        [    NUM_CTX-1:0][QUEUE_SEL_W-1:0] ctx_queue,
    input logic        [    NUM_CTX-1:0]                  ctx_key_slot,
    input logic        [    NUM_CTX-1:0][ KEY_SLOT_W-1:0] ctx_slot,
    input logic                                           rec_valid,
    input logic                                           rec_ready,
    input rec_t                                           rec,
    input logic        [ NUM_QUEUES-1:0]                  cpl_pending,
    input logic                                           cpl_halt_valid,
    input logic        [    QUEUE_W-1:0]                  cpl_halt_queue,
    input logic                                           charge,
    input logic        [           13:0]                  charge_amount,
    input logic        [    SHARE_W-1:0]                  charge_share,
    input logic        [ NUM_QUEUES-1:0]                  pass,
    input logic        [ NUM_QUEUES-1:0]                  eligible,
    input logic        [ NUM_QUEUES-1:0]                  pending,
    input logic        [ NUM_QUEUES-1:0]                  backlogged,
    input logic        [ NUM_QUEUES-1:0]                  in_debt,
    input logic        [QUEUE_SEL_W-1:0]                  pick,
    input logic                                           rotation,
    input logic        [ NUM_QUEUES-1:0][   WEIGHT_W-1:0] weight,
    input logic signed [  BALANCE_W-1:0]                  balance          [NUM_QUEUES],
    input logic                                           store,
    input logic        [QUEUE_SEL_W-1:0]                  store_queue,
    input logic                                           store_invalid,
    input opcode_e                                        store_opcode,
    input pset_e                                          store_pset,
    input logic                                           store_key_slot
);

  localparam int unsigned DESC_SHIFT = 6;

  function automatic logic [IDX_W-1:0] index_mask(logic [RING_LOG2_W-1:0] log2);
    return IDX_W'((32'd2 << log2) - 32'd1);
  endfunction

  function automatic logic [ADDR_W-1:0] entry_offset(logic [IDX_W-1:0] index,
                                                     logic [RING_LOG2_W-1:0] log2);
    logic [IDX_W-1:0] entry;
    entry = index & (index_mask(log2) >> 1);
    return ADDR_W'(entry) << DESC_SHIFT;
  endfunction

  // expected next index of each queue, and grants not yet resolved
  logic [NUM_QUEUES-1:0][IDX_W-1:0] expected;
  logic grant_open;
  logic key_open;
  logic [2:0] beat;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      expected <= '0;
      grant_open <= 1'b0;
      key_open <= 1'b0;
      beat <= '0;
    end else begin
      for (int queue = 0; queue < NUM_QUEUES; queue++) begin
        expected[queue] <= expected[queue] & index_mask(ring_log2[queue]);
        if (restart[queue] && halted[queue]) begin
          expected[queue] <= restart_index & index_mask(ring_log2[queue]);
        end
      end
      if (consume) begin
        expected[consume_queue] <= (head[consume_queue] + 1'b1) &
            index_mask(ring_log2[consume_queue]);
      end
      if (grant) grant_open <= 1'b1;
      else if (consume || cancel) grant_open <= 1'b0;
      if (key_valid && key_ready) key_open <= 1'b1;
      if (key_rsp) key_open <= 1'b0;
      if (data_valid && data_ready) beat <= beat + 1'b1;
    end
  end

  // the idle-engine estimates charged at dispatch
  function automatic int estimate(opcode_e opcode, pset_e pset, logic from_slot);
    int table_cycles[4][3] = '{
        '{3000, 4300, 6000},
        '{3700, 5300, 7400},
        '{5000, 7500, 10500},
        '{7000, 10200, 14000}
    };
    logic [1:0] row;
    case (opcode)
      OP_KEYGEN: row = 2'd0;
      OP_ENCAPS: row = 2'd1;
      default:   row = from_slot ? 2'd3 : 2'd2;
    endcase
    return table_cycles[row][pset];
  endfunction

  a_charge_table :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) job_valid |-> $past(
      charge
  ) && int'($past(
      charge_amount
  )) == estimate(
      job_opcode, job_pset, job_key_slot
  ));
  a_charge_each_outcome :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) charge == (consume || cancel));
  a_charge_dispatch_only :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) charge && !fail && !cancel |=> job_valid);

  // ring order, exactly once
  a_ring_order :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) consume |-> head[consume_queue] == expected[consume_queue]);
  logic consumed;
  logic [QUEUE_SEL_W-1:0] consumed_queue;
  logic [IDX_W-1:0] consumed_index;
  always_ff @(posedge clk) begin
    consumed <= consume && rst_n;
    consumed_queue <= consume_queue;
    consumed_index <= head[consume_queue];
  end

  a_job_is_consumed :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) job_valid |-> consumed && job_index == consumed_index &&
      job_queue == QUEUE_W'(consumed_queue));

  // one descriptor per grant
  a_no_grant_while_open :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) grant |-> !grant_open);
  a_consume_after_grant :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) (consume || cancel) |-> grant_open);
  a_one_outcome :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) !(consume && cancel));

  // the pointer moves only while a context is free
  a_pointer_needs_context :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) $past(
      rst_n
  ) && pointer != $past(
      pointer
  ) |-> $past(
      ctx_free != '0
  ));
  a_grant_needs_context :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) (grant || refill) |-> ctx_free != '0 && init_done);

  // at most two dispatched and not completed
  for (genvar queue = 0; queue < NUM_QUEUES; queue++) begin : g_queue
    logic [IDX_W-1:0] mask;
    logic [IDX_W-1:0] mask_last;
    assign mask = index_mask(ring_log2[queue]);
    always_ff @(posedge clk) mask_last <= mask;
    a_two_in_flight :
    assert property (@(posedge clk) disable iff (!$sampled(
        rst_n
    )) ring_log2[queue] != '0 |-> ((head[queue] - cpl_index[queue]) & mask) <= IDX_W'(2));
    a_halt_when_drained :
    assert property (@(posedge clk) disable iff (!$sampled(
        rst_n
    )) $past(
        rst_n
    ) && $rose(
        halted[queue]
    ) |-> !fetching[queue] && !cpl_pending[queue] &&
        !(ctx_busy[0] && ctx_queue[0] == QUEUE_SEL_W'(queue)) &&
        !(ctx_busy[1] && ctx_queue[1] == QUEUE_SEL_W'(queue)));
    a_error_with_halt :
    assert property (@(posedge clk) disable iff (!$sampled(
        rst_n
    )) error_pulse[queue] |-> halted[queue] && !$past(
        halted[queue]
    ));
    a_halted_holds_nothing :
    assert property (@(posedge clk) disable iff (!$sampled(
        rst_n
    )) halted[queue] |-> !held_valid[queue] && !busy[queue]);

    // busy holds from a failed record write until the halt shows
    logic halt_request;
    logic halt_open;
    assign halt_request = cpl_halt_valid && 32'(cpl_halt_queue) == queue;
    always_ff @(posedge clk) begin
      if (!rst_n) halt_open <= 1'b0;
      else halt_open <= (halt_open || halt_request) && !halted[queue];
    end
    a_busy_until_halted :
    assert property (@(posedge clk) disable iff (!$sampled(
        rst_n
    )) halt_request || halt_open |-> busy[queue] || halted[queue]);

    // the head may keep the old size's bits only in the cycle after a size change
    a_head_in_ring :
    assert property (@(posedge clk) disable iff (!$sampled(
        rst_n
    )) (head[queue] & ~(mask | mask_last)) == '0);
    a_job_index_in_ring :
    assert property (@(posedge clk) disable iff (!$sampled(
        rst_n
    )) job_valid && job_queue == QUEUE_W'(queue) |-> (job_index & ~mask) == '0);
  end

  // fetch requests
  a_fetch_after_init :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) fetch_valid |-> init_done);
  a_fetch_hold :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) fetch_valid && !fetch_ready |=> fetch_valid && $stable(
      fetch_addr
  ) && $stable(
      fetch_len
  ) && $stable(
      fetch_queue_out
  ));
  a_fetch_once :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) fetch_issue |-> !held_valid[fetch_queue] && !fetching[fetch_queue]);
  a_fetch_address :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) fetch_valid && fetch_ready |-> fetch_len == LEN_W'(DESC_BYTES) &&
      fetch_addr == desc_base[fetch_queue_out[QUEUE_SEL_W-1:0]] + entry_offset(
      head[fetch_queue_out[QUEUE_SEL_W-1:0]], ring_log2[fetch_queue_out[QUEUE_SEL_W-1:0]]
  ));
  a_beats_expected :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) data_valid |-> fetch_outstanding);
  a_last_beat :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) data_valid && data_ready |-> data_last == (beat == 3'd7));

  // key checks
  a_key_hold :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) key_valid && !key_ready |=> key_valid && $stable(
      key_slot
  ) && $stable(
      key_queue
  ));
  a_key_one :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) key_valid |-> !key_open);
  a_key_answer :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) key_rsp |-> key_open || (key_valid && key_ready));

  // hand-off and abort
  a_handoff_free :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) job_valid |-> ctx_free[job_ctx]);
  a_handoff_holds :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) job_valid |->
      !(ctx_busy[!job_ctx] && ctx_queue[!job_ctx] == job_queue[QUEUE_SEL_W-1:0] &&
        (job_fence || (job_key_slot && ctx_key_slot[!job_ctx] && ctx_slot[!job_ctx] == job_slot))));
  a_abort_busy :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) (abort & ~ctx_busy) == '0);
  a_end_busy :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) end_valid |-> ctx_busy[end_ctx]);

  // records
  a_record_hold :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) rec_valid && !rec_ready |=> rec_valid && $stable(
      rec
  ));

  // grant order: round robin after the pointer while a pass holder is offered, else the largest
  // key. The rotation sees the vectors two cycles late and the key tree sees them
  // ORDER_LATENCY cycles late, so only a queue eligible all through that time is compared.
  localparam int unsigned ORDER_LATENCY = 1 + QUEUE_SEL_W;

  // weight of each queue's key: taken when its head arrives, the register while it has none
  logic [NUM_QUEUES-1:0][WEIGHT_W-1:0] stored_weight;
  logic [NUM_QUEUES-1:0][WEIGHT_W-1:0] key_weight;
  logic [NUM_QUEUES-1:0] contender;
  logic [NUM_QUEUES-1:0] outweighed;
  logic [SHARE_W-1:0] granted_share;

  always_ff @(posedge clk) begin
    if (store) stored_weight[store_queue] <= weight[store_queue];
    if (grant) granted_share <= unit_share(key_weight[pick]);
  end

  always_comb begin
    for (int queue = 0; queue < NUM_QUEUES; queue++) begin
      key_weight[queue] = held_valid[queue] ? stored_weight[queue] : weight[queue];
      contender[queue]  = eligible[queue] || (backlogged[queue] && !held_valid[queue]);
    end
    for (int queue = 0; queue < NUM_QUEUES; queue++) begin
      outweighed[queue] = 1'b0;
      for (int other = 0; other < NUM_QUEUES; other++) begin
        if (contender[other] && key_weight[other] > key_weight[queue]) outweighed[queue] = 1'b1;
      end
    end
  end

  // a grant that starts no job costs the refusal charge, scaled by the weight of its head's key
  a_refuse_charge :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) charge && (fail || cancel) |-> charge_amount == 14'd1024 && charge_share == granted_share);
  a_dispatch_share :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) charge && !fail && !cancel |-> charge_share == unit_share(
      weight[consume_queue]
  ));

  logic [NUM_QUEUES-1:0] pass_offered;
  logic [NUM_QUEUES-1:0] offered_last;
  logic [NUM_QUEUES-1:0] offered_before;
  logic [NUM_QUEUES-1:0] eligible_last;
  logic [NUM_QUEUES-1:0] eligible_before;
  logic [NUM_QUEUES-1:0] in_debt_last;
  logic [NUM_QUEUES-1:0] in_debt_before;
  logic [QUEUE_SEL_W-1:0] pointer_last;
  logic [ORDER_LATENCY:0][NUM_QUEUES-1:0] eligible_seen;
  logic [NUM_QUEUES-1:0] considered;
  logic [QUEUE_SEL_W-1:0] rotation_next;
  logic [QUEUE_SEL_W-1:0] pointer_next;
  always_ff @(posedge clk) begin
    offered_last <= pass_offered;
    offered_before <= offered_last;
    eligible_before <= eligible_last;
    in_debt_last <= in_debt;
    in_debt_before <= in_debt_last;
    pointer_last <= pointer;
    eligible_seen <= {eligible_seen[ORDER_LATENCY-1:0], eligible};
  end
  assign pass_offered  = pass & (eligible | pending) & ~outweighed;
  assign eligible_last = eligible_seen[0];

  always_comb begin
    considered = '1;
    for (int age = 0; age <= ORDER_LATENCY; age++) considered &= eligible_seen[age];
  end

  always_comb begin
    rotation_next = pointer_last;
    for (int step = NUM_QUEUES; step >= 1; step--) begin
      int unsigned queue;
      queue = (int'(pointer_last) + step) % NUM_QUEUES;
      if ((eligible_before[queue] && !in_debt_before[queue]) || offered_before[queue]) begin
        rotation_next = QUEUE_SEL_W'(queue);
      end
    end
    pointer_next = pointer;
    for (int step = NUM_QUEUES; step >= 1; step--) begin
      int unsigned queue;
      queue = (int'(pointer) + step) % NUM_QUEUES;
      if (eligible_last[queue]) pointer_next = QUEUE_SEL_W'(queue);
    end
  end

  // key of each head by the Scheduling section: the balance less half the estimate, in the
  // balance units of the weight at the fetch, with the refusal charge for a head that will be
  // refused
  longint half_estimate[NUM_QUEUES];
  longint key[NUM_QUEUES];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int queue = 0; queue < NUM_QUEUES; queue++) half_estimate[queue] <= 0;
    end else if (store) begin
      half_estimate[store_queue] <= longint
          '((store_invalid ? 1024 : estimate(store_opcode, store_pset, store_key_slot)) / 2) *
          longint'(WEIGHT_LCM / int'(weight[store_queue]));
    end
  end

  always_comb begin
    for (int queue = 0; queue < NUM_QUEUES; queue++) begin
      key[queue] = longint'(balance[queue]) - half_estimate[queue];
    end
  end

  a_rotation_mode :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) grant |-> rotation == (offered_before != '0));
  a_rotation_pick :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) grant && rotation |-> pick == rotation_next);
  for (genvar queue = 0; queue < NUM_QUEUES; queue++) begin : g_order
    a_largest_key :
    assert property (@(posedge clk) disable iff (!$sampled(
        rst_n
    )) grant && !rotation && considered[queue] |-> key[queue] <= key[pick]);
  end
  a_grant_eligible :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) grant |-> eligible_last[pick]);
  // every eligible queue but the waiting holders is in debt; while one waits the refill comes
  // with the rotation grant, otherwise in place of a grant
  a_refill_in_debt :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) refill |-> eligible_before != '0 &&
      (eligible_before & ~in_debt_before & ~offered_before) == '0);
  a_refill_with_rotation :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) refill |-> grant == (offered_before != '0));

  c_rotation_grant :
  cover property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) grant && rotation && (eligible_last & ~pass) != '0);
  c_key_over_pointer :
  cover property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) grant && !rotation && pick != pointer_next);
  c_fence_wait :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) job_valid && job_fence);
  c_refill :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) refill);
  c_refill_with_grant :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) refill && grant);
  c_holder_outweighed :
  cover property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) (pass & (eligible | pending) & outweighed) != '0);
  c_refuse_charge :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) charge && fail);
  c_cancel_charge :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) charge && cancel);
  c_cancel :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) cancel);

endmodule

bind dpq_sched dpq_sched_chk #(
    .NUM_QUEUES (NUM_QUEUES),
    .QUEUE_SEL_W(QUEUE_SEL_W)
) u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .head(head_q),
    .cpl_index(cpl.cpl_index),
    .ring_log2(qcfg.ring_log2),
    .desc_base(qcfg.desc_base),
    .restart(qcfg.restart),
    .restart_index(qcfg.restart_index),
    .halted(halted_q),
    .busy(qcfg.busy),
    .error_pulse(error_pulse_q),
    .held_valid(held_valid_q),
    .fetching(fetching),
    .init_done(job.init_done),
    .grant(grant_go),
    .refill(refill_go),
    .consume(consume_go),
    .fail(fail_go),
    .cancel(cancel_go),
    .consume_queue(cur_q),
    .pointer(pointer_q),
    .fetch_issue(u_fetch.issue),
    .fetch_queue(u_fetch.fetch_queue_q),
    .fetch_outstanding(fetch_outstanding),
    .fetch_valid(fetch_cmd.valid),
    .fetch_ready(fetch_cmd.ready),
    .fetch_addr(fetch_cmd.addr),
    .fetch_len(fetch_cmd.len),
    .fetch_queue_out(fetch_cmd.queue),
    .data_valid(fetch_data.valid),
    .data_ready(fetch_data.ready),
    .data_last(fetch_data.last),
    .key_valid(key.req_valid),
    .key_ready(key.req_ready),
    .key_rsp(key.rsp_valid),
    .key_slot(key.req_slot),
    .key_queue(key.req_queue),
    .job_valid(job.valid),
    .job_ctx(job.ctx),
    .job_queue(job.job.queue),
    .job_index(job.job.index),
    .job_opcode(job.job.opcode),
    .job_pset(job.job.pset),
    .job_key_slot(job.job.key_slot),
    .job_fence(job.job.fence),
    .job_slot(job.job.slot),
    .ctx_free(job.ctx_free),
    .abort(job.abort),
    .end_valid(job.end_valid),
    .end_ctx(job.end_ctx),
    .ctx_busy(ctx_busy_q),
    .ctx_queue(ctx_queue_q),
    .ctx_key_slot(ctx_key_slot_q),
    .ctx_slot(ctx_slot_q),
    .rec_valid(cpl.valid),
    .rec_ready(cpl.ready),
    .rec(cpl.rec),
    .cpl_pending(cpl.pending),
    .cpl_halt_valid(cpl.halt_valid),
    .cpl_halt_queue(cpl.halt_queue),
    .charge(charge_go),
    .charge_amount(charge_amount),
    .charge_share(charge_share),
    .pass(pass_q),
    .eligible(eligible),
    .pending(pending),
    .backlogged(backlogged),
    .in_debt(in_debt),
    .pick(order_pick),
    .rotation(order_rotation),
    .weight(qcfg.weight),
    .balance(balance),
    .store(store_go),
    .store_queue(done_queue),
    .store_invalid(done_head.invalid),
    .store_opcode(opcode_e'(4'(done_held.opcode))),
    .store_pset(done_held.pset),
    .store_key_slot(done_head.key_slot)
);
`endif
