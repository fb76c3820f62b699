`ifndef SYNTHESIS
module dpq_keystore_chk
  import dpq_pkg::*;
#(
    parameter int unsigned NUM_KEY_SLOTS = 64,
    localparam int unsigned PORTS = 3,
    localparam int unsigned SLOT_INDEX_W = $clog2(NUM_KEY_SLOTS)
) (
    input logic                                        clk,
    input logic                                        rst_n,
    input logic                                        bind_valid,
    input logic                                        bind_ready,
    input logic    [   KEY_SLOT_W-1:0]                 bind_slot,
    input logic    [      QUEUE_W-1:0]                 bind_queue,
    input logic                                        bind_attach,
    input logic                                        init_done,
    input logic    [        PORTS-2:0]                 req_valid,
    input logic    [        PORTS-2:0]                 req_ready,
    input key_op_e [        PORTS-2:0]                 req_op,
    input logic    [        PORTS-2:0][KEY_SLOT_W-1:0] req_slot,
    input logic    [        PORTS-2:0][   QUEUE_W-1:0] req_queue,
    input logic    [        PORTS-2:0][     GEN_W-1:0] req_gen,
    input logic    [        PORTS-2:0]                 req_need_full,
    input logic    [        PORTS-2:0][     KEY_W-1:0] req_data,
    input logic    [        PORTS-2:0]                 rsp_valid,
    input logic    [        PORTS-2:0][     KEY_W-1:0] rsp_data,
    input logic    [NUM_KEY_SLOTS-1:0][   QUEUE_W-1:0] owner,
    input logic    [NUM_KEY_SLOTS-1:0]                 bound,
    input logic    [NUM_KEY_SLOTS-1:0]                 full,
    input logic    [NUM_KEY_SLOTS-1:0][     GEN_W-1:0] generation,
    input logic                                        ram_en,
    input logic                                        ram_we,
    input logic    [        KEY_W-1:0]                 ram_wdata
);

  logic [PORTS-2:0] accepted;
  logic [PORTS-2:0] read_allowed;
  logic [PORTS-2:0] read_allowed_q;
  logic [PORTS-2:0] commit_allowed;
  logic [PORTS-2:0] commit_stale;
  logic [PORTS-2:0] commit_denied;
  logic [PORTS-2:0] empty_read;
  logic [PORTS-2:0] owner_check;
  logic [NUM_KEY_SLOTS-1:0] armed;
  logic [PORTS-2:0] leak;
  logic bind_taken;
  logic [SLOT_INDEX_W-1:0] bind_slot_q;
  logic [GEN_W-1:0] bind_gen_q;
  logic stray_write;

  function automatic logic owns(logic [KEY_SLOT_W-1:0] slot, logic [QUEUE_W-1:0] queue);
    return (int'(slot) < NUM_KEY_SLOTS) && bound[SLOT_INDEX_W'(slot)]
        && (owner[SLOT_INDEX_W'(slot)] == queue);
  endfunction

  assign bind_taken = bind_valid && bind_ready;

  for (genvar port = 0; port < PORTS - 1; port++) begin : g_port
    assign accepted[port] = req_valid[port] && req_ready[port];
    assign read_allowed[port] = accepted[port] && (req_op[port] == KEY_READ) && owns(
        req_slot[port], req_queue[port]
    ) && full[SLOT_INDEX_W'(req_slot[port])];
    assign commit_allowed[port] = accepted[port] && (req_op[port] == KEY_COMMIT) && owns(
        req_slot[port], req_queue[port]
    ) && (generation[SLOT_INDEX_W'(req_slot[port])] == req_gen[port]) &&
        armed[SLOT_INDEX_W'(req_slot[port])];
    assign commit_stale[port] = accepted[port] && (req_op[port] == KEY_COMMIT) && owns(
        req_slot[port], req_queue[port]
    ) && (generation[SLOT_INDEX_W'(req_slot[port])] == req_gen[port]) &&
        !armed[SLOT_INDEX_W'(req_slot[port])];
    assign commit_denied[port] = accepted[port] && (req_op[port] == KEY_COMMIT)
        && !commit_allowed[port];
    assign empty_read[port] = accepted[port] && req_need_full[port] && owns(
        req_slot[port], req_queue[port]
    ) && !full[SLOT_INDEX_W'(req_slot[port])];
    assign owner_check[port] = accepted[port] && (req_op[port] == KEY_CHECK) && owns(
        req_slot[port], req_queue[port]
    );

    // isolation: seed data only with a read by the owner of a full slot
    assign leak[port] = (rsp_data[port] != '0) && !(rsp_valid[port] && read_allowed_q[port]);

    assert_isolation :
    assert property (@(posedge clk) disable iff (!$sampled(rst_n)) !leak[port]);

    assert_one_response :
    assert property (@(posedge clk) disable iff (!$sampled(
        rst_n
    )) rsp_valid[port] == $past(
        accepted[port]
    ));

    assert_request_held :
    assert property (@(posedge clk) disable iff (!$sampled(
        rst_n
    )) req_valid[port] && !req_ready[port] |=> req_valid[port] && $stable(
        req_op[port]
    ) && $stable(
        req_slot[port]
    ) && $stable(
        req_queue[port]
    ) && $stable(
        req_gen[port]
    ) && $stable(
        req_need_full[port]
    ) && $stable(
        req_data[port]
    ));

    assert_ready_after_init :
    assert property (@(posedge clk) disable iff (!$sampled(rst_n)) req_ready[port] |-> init_done);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_allowed_q <= '0;
    end else begin
      read_allowed_q <= read_allowed;
    end
  end

  // a slot takes a commit only after a check by its owner since its last bind or unbind
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      armed <= '0;
    end else begin
      for (int port = 0; port < PORTS - 1; port++) begin
        if (owner_check[port]) armed[SLOT_INDEX_W'(req_slot[port])] <= 1'b1;
      end
      if (bind_taken && (int'(bind_slot) < NUM_KEY_SLOTS)) begin
        armed[SLOT_INDEX_W'(bind_slot)] <= 1'b0;
      end
    end
  end

  // the RAM takes nonzero data only from a commit that passed its check
  assign stray_write = ram_en && ram_we && (ram_wdata != '0) && (commit_allowed == '0);

  assert_commit_checked :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) !stray_write);

  assert_one_access :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) $onehot0({bind_taken, accepted}));

  assert_bind_after_init :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) bind_ready |-> init_done);

  assert_bind_held :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) bind_valid && !bind_ready |=> bind_valid && $stable(
      bind_slot
  ) && $stable(
      bind_queue
  ) && $stable(
      bind_attach
  ));

  // a bind or unbind moves the generation on and empties the slot
  always_ff @(posedge clk) begin
    if (bind_taken && (int'(bind_slot) < NUM_KEY_SLOTS)) begin
      bind_slot_q <= SLOT_INDEX_W'(bind_slot);
      bind_gen_q  <= generation[SLOT_INDEX_W'(bind_slot)];
    end
  end

  assert_bind_generation :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) bind_taken &&
      (int'(bind_slot) < NUM_KEY_SLOTS) |=> (generation[bind_slot_q] == bind_gen_q + 1'b1) &&
      !full[bind_slot_q] && (bound[bind_slot_q] == $past(
      bind_attach
  )));

  assert_init_scrub :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) !init_done |-> ram_en && ram_we && (ram_wdata == '0));

  // coverage
  cover_commit :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) commit_allowed != '0);
  cover_commit_denied :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) commit_denied != '0);
  cover_commit_rebound :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) commit_stale != '0);
  cover_key_empty :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) empty_read != '0);
  cover_read :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) read_allowed != '0);
  cover_bind_waits :
  cover property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) bind_valid && !bind_ready && accepted != '0);

endmodule

bind dpq_keystore dpq_keystore_chk #(
    .NUM_KEY_SLOTS(NUM_KEY_SLOTS)
) u_keystore_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .bind_valid   (binding.valid),
    .bind_ready   (binding.ready),
    .bind_slot    (binding.slot),
    .bind_queue   (binding.queue),
    .bind_attach  (binding.attach),
    .init_done    (init_done),
    .req_valid    ({job.req_valid, check.req_valid}),
    .req_ready    ({job.req_ready, check.req_ready}),
    .req_op       ({job.req_op, check.req_op}),
    .req_slot     ({job.req_slot, check.req_slot}),
    .req_queue    ({job.req_queue, check.req_queue}),
    .req_gen      ({job.req_gen, check.req_gen}),
    .req_need_full({job.req_need_full, check.req_need_full}),
    .req_data     ({job.req_data, check.req_data}),
    .rsp_valid    ({job.rsp_valid, check.rsp_valid}),
    .rsp_data     ({job.rsp_data, check.rsp_data}),
    .owner        (owner),
    .bound        (bound),
    .full         (full),
    .generation   (generation),
    .ram_en       (ram_en),
    .ram_we       (ram_we),
    .ram_wdata    (ram_wdata)
);
`endif
