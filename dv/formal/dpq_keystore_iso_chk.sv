`ifndef SYNTHESIS
module dpq_keystore_iso_chk
  import dpq_pkg::*;
#(
    parameter  int unsigned NUM_QUEUES    = 16,
    parameter  int unsigned NUM_KEY_SLOTS = 64,
    localparam int unsigned PORTS         = 2,
    localparam int unsigned SLOT_INDEX_W  = $clog2(NUM_KEY_SLOTS)
) (
    input logic                                        clk,
    input logic                                        rst_n,
    input logic                                        bind_valid,
    input logic                                        bind_ready,
    input logic    [   KEY_SLOT_W-1:0]                 bind_slot,
    input logic    [      QUEUE_W-1:0]                 bind_queue,
    input logic                                        bind_attach,
    input logic                                        init_done,
    input logic    [        PORTS-1:0]                 req_valid,
    input logic    [        PORTS-1:0]                 req_ready,
    input key_op_e [        PORTS-1:0]                 req_op,
    input logic    [        PORTS-1:0][KEY_SLOT_W-1:0] req_slot,
    input logic    [        PORTS-1:0][   QUEUE_W-1:0] req_queue,
    input logic    [        PORTS-1:0][     GEN_W-1:0] req_gen,
    input logic    [        PORTS-1:0][     KEY_W-1:0] req_data,
    input logic    [        PORTS-1:0]                 rsp_valid,
    input logic    [        PORTS-1:0][     KEY_W-1:0] rsp_data,
    input logic    [NUM_KEY_SLOTS-1:0][   QUEUE_W-1:0] owner,
    input logic    [NUM_KEY_SLOTS-1:0]                 bound,
    input logic    [NUM_KEY_SLOTS-1:0]                 full,
    input logic    [NUM_KEY_SLOTS-1:0][     GEN_W-1:0] generation,
    input logic    [NUM_KEY_SLOTS-1:0]                 rebound,
    input logic                                        ram_en,
    input logic                                        ram_we,
    input logic    [ SLOT_INDEX_W-1:0]                 ram_addr,
    input logic    [        KEY_W-1:0]                 ram_wdata
);

  logic [PORTS-1:0] accepted;
  logic [PORTS-1:0] read_passes;
  logic [PORTS-1:0] commit_passes;
  logic [PORTS-1:0] owner_checks;
  logic [NUM_KEY_SLOTS-1:0] armed;
  logic bind_moves;
  logic [PORTS-1:0] read_passed_q;
  logic [PORTS-1:0][SLOT_INDEX_W-1:0] commit_slot;
  logic [PORTS-1:0] write_from_commit;
  logic bind_taken;
  logic write_from_bind;
  logic write_from_init;
  logic write_allowed;
  logic [NUM_KEY_SLOTS-1:0] full_q;
  logic [NUM_KEY_SLOTS-1:0] full_set_q;
  logic [NUM_KEY_SLOTS-1:0] writer_valid;
  logic [NUM_KEY_SLOTS-1:0][QUEUE_W-1:0] writer;
  logic [PORTS-1:0] foreign_read;
  logic past_valid;

  function automatic logic owns(logic [KEY_SLOT_W-1:0] slot, logic [QUEUE_W-1:0] queue);
    return (int'(slot) < NUM_KEY_SLOTS) && bound[SLOT_INDEX_W'(slot)]
        && (owner[SLOT_INDEX_W'(slot)] == queue);
  endfunction

  assign bind_taken = bind_valid && bind_ready;

  for (genvar port = 0; port < PORTS; port++) begin : g_port
    assign accepted[port] = req_valid[port] && req_ready[port];
    assign read_passes[port] = accepted[port] && (req_op[port] == KEY_READ) && owns(
        req_slot[port], req_queue[port]
    ) && full[SLOT_INDEX_W'(req_slot[port])];
    assign commit_passes[port] = accepted[port] && (req_op[port] == KEY_COMMIT) && owns(
        req_slot[port], req_queue[port]
    ) && (generation[SLOT_INDEX_W'(req_slot[port])] == req_gen[port]) &&
        armed[SLOT_INDEX_W'(req_slot[port])];
    assign owner_checks[port] = accepted[port] && (req_op[port] == KEY_CHECK) && owns(
        req_slot[port], req_queue[port]
    );
    assign commit_slot[port] = SLOT_INDEX_W'(req_slot[port]);
    assign write_from_commit[port] = commit_passes[port] && (ram_addr == commit_slot[port])
        && (ram_wdata == req_data[port]);

    // a read passes only where every seed in the slot came from the requesting queue
    assign foreign_read[port] = read_passes[port]
        && writer_valid[SLOT_INDEX_W'(req_slot[port])]
        && (writer[SLOT_INDEX_W'(req_slot[port])] != req_queue[port]);
  end

  assign bind_moves = bind_taken && (int'(bind_slot) < NUM_KEY_SLOTS)
      && (!bind_attach || (int'(bind_queue) < NUM_QUEUES));

  // a slot takes a commit only after a check by its owner since its last bind or unbind
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      armed <= '0;
    end else if (bind_moves) begin
      armed[SLOT_INDEX_W'(bind_slot)] <= 1'b0;
    end else begin
      for (int port = 0; port < PORTS; port++) begin
        if (owner_checks[port]) armed[SLOT_INDEX_W'(req_slot[port])] <= 1'b1;
      end
    end
  end

  assign write_from_init = !init_done && (ram_wdata == '0);
  assign write_from_bind = bind_taken && (int'(bind_slot) < NUM_KEY_SLOTS)
      && (ram_addr == SLOT_INDEX_W'(bind_slot)) && (ram_wdata == '0);
  assign write_allowed = write_from_init || write_from_bind || (write_from_commit != '0);

  // last committing queue of each slot since its last bind, unbind or reset scrub
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      writer_valid <= '0;
      past_valid <= 1'b0;
      read_passed_q <= '0;
      full_q <= '0;
      full_set_q <= '0;
    end else begin
      past_valid <= 1'b1;
      read_passed_q <= read_passes;
      full_q <= full;
      full_set_q <= '0;
      if (ram_en && ram_we) begin
        writer_valid[ram_addr] <= 1'b0;
        for (int port = 0; port < PORTS; port++) begin
          if (write_from_commit[port]) begin
            writer_valid[ram_addr] <= 1'b1;
            writer[ram_addr] <= req_queue[port];
            full_set_q[ram_addr] <= 1'b1;
          end
        end
      end
    end
  end

`ifdef FORMAL
  for (genvar port = 0; port < PORTS; port++) begin : g_formal_port
    assert_seed_only_to_owner :
    assert property (@(posedge clk) !rst_n || !past_valid || (rsp_data[port] == '0)
        || (rsp_valid[port] && read_passed_q[port]));

    assert_owner_data_only :
    assert property (@(posedge clk) !rst_n || !foreign_read[port]);
  end

  assert_write_checked :
  assert property (@(posedge clk) !rst_n || !(ram_en && ram_we) || write_allowed);

  for (genvar slot = 0; slot < NUM_KEY_SLOTS; slot++) begin : g_formal_slot
    assert_writer_owns :
    assert property (@(posedge clk) !rst_n || !writer_valid[slot]
        || (bound[slot] && (owner[slot] == writer[slot])));

    assert_full_by_commit :
    assert property (@(posedge clk) !rst_n || !past_valid || !full[slot] || full_q[slot]
        || full_set_q[slot]);

    assert_armed_by_check :
    assert property (@(posedge clk) !rst_n || !past_valid || (armed[slot] == !rebound[slot]));
  end
`else
  for (genvar port = 0; port < PORTS; port++) begin : g_sim_port
    assert_seed_only_to_owner :
    assert property (@(posedge clk) disable iff (!$sampled(
        rst_n
    )) rsp_data[port] != '0 |-> rsp_valid[port] && $past(
        read_passes[port]
    ));

    assert_owner_data_only :
    assert property (@(posedge clk) disable iff (!$sampled(
        rst_n
    )) read_passes[port] |-> !writer_valid[SLOT_INDEX_W'(req_slot[port])] ||
        (writer[SLOT_INDEX_W'(req_slot[port])] == req_queue[port]));
  end

  assert_write_checked :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) ram_en && ram_we |-> write_allowed);

  for (genvar slot = 0; slot < NUM_KEY_SLOTS; slot++) begin : g_sim_slot
    assert_writer_owns :
    assert property (@(posedge clk) disable iff (!$sampled(
        rst_n
    )) writer_valid[slot] |-> bound[slot] && (owner[slot] == writer[slot]));

    assert_full_by_commit :
    assert property (@(posedge clk) disable iff (!$sampled(
        rst_n
    )) $past(
        rst_n
    ) && $rose(
        full[slot]
    ) |-> $past(
        ram_en && ram_we && (ram_addr == SLOT_INDEX_W'(slot)) && (write_from_commit != '0)
    ));

    assert_armed_by_check :
    assert property (@(posedge clk) disable iff (!$sampled(rst_n)) armed[slot] == !rebound[slot]);
  end
`endif

endmodule

bind dpq_keystore dpq_keystore_iso_chk #(
    .NUM_QUEUES   (NUM_QUEUES),
    .NUM_KEY_SLOTS(NUM_KEY_SLOTS)
) u_keystore_iso_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .bind_valid (binding.valid),
    .bind_ready (binding.ready),
    .bind_slot  (binding.slot),
    .bind_queue (binding.queue),
    .bind_attach(binding.attach),
    .init_done  (init_done),
    .req_valid  ({job.req_valid, check.req_valid}),
    .req_ready  ({job.req_ready, check.req_ready}),
    .req_op     ({job.req_op, check.req_op}),
    .req_slot   ({job.req_slot, check.req_slot}),
    .req_queue  ({job.req_queue, check.req_queue}),
    .req_gen    ({job.req_gen, check.req_gen}),
    .req_data   ({job.req_data, check.req_data}),
    .rsp_valid  ({job.rsp_valid, check.rsp_valid}),
    .rsp_data   ({job.rsp_data, check.rsp_data}),
    .owner      (owner),
    .bound      (bound),
    .full       (full),
    .generation (generation),
    .rebound    (rebound),
    .ram_en     (ram_en),
    .ram_we     (ram_we),
    .ram_addr   (ram_addr),
    .ram_wdata  (ram_wdata)
);
`endif
