module dpq_keystore
  import dpq_pkg::*;
#(
    parameter int unsigned NUM_QUEUES = 16,
    parameter int unsigned NUM_KEY_SLOTS = 64
) (
    input logic             clk,
    input logic             rst_n,
          dpq_bind_if.store binding,
          dpq_key_if.store  check,
          dpq_key_if.store  job
);

  localparam int unsigned SLOT_INDEX_W = $clog2(NUM_KEY_SLOTS);
  localparam int unsigned PORTS = 3;

  typedef enum logic [1:0] {
    PORT_BIND  = 2'd0,
    PORT_CHECK = 2'd1,
    PORT_JOB   = 2'd2
  } port_e;

  logic [NUM_KEY_SLOTS-1:0][QUEUE_W-1:0] owner;
  logic [NUM_KEY_SLOTS-1:0] bound;
  logic [NUM_KEY_SLOTS-1:0] full;
  logic [NUM_KEY_SLOTS-1:0][GEN_W-1:0] generation;
  logic [NUM_KEY_SLOTS-1:0] rebound;

  logic init_done;
  logic [SLOT_INDEX_W-1:0] init_slot;

  logic [PORTS-1:0] request;
  logic [PORTS-1:0] grant;
  port_e last_grant;

  key_op_e key_op;
  logic [KEY_SLOT_W-1:0] key_slot;
  logic [QUEUE_W-1:0] key_queue;
  logic [GEN_W-1:0] key_gen;
  logic key_need_full;
  logic [KEY_W-1:0] key_data;
  logic key_grant;
  logic [KEY_SLOT_W-1:0] access_slot;
  logic slot_valid;
  logic [SLOT_INDEX_W-1:0] slot_index;
  logic owner_match;
  logic gen_match;
  logic check_pass;
  logic slot_full;
  key_rsp_e key_status;
  logic read_pass;
  logic commit_pass;
  logic bind_go;

  logic ram_en;
  logic ram_we;
  logic [SLOT_INDEX_W-1:0] ram_addr;
  logic [KEY_W-1:0] ram_wdata;
  logic [KEY_W-1:0] ram_rdata;

  logic check_rsp_valid;
  logic job_rsp_valid;
  logic check_read_pass;
  logic job_read_pass;
  key_rsp_e rsp_status;
  logic [GEN_W-1:0] rsp_gen;

  // reset scrub, one slot a cycle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      init_done <= 1'b0;
      init_slot <= '0;
    end else if (!init_done) begin
      init_slot <= init_slot + 1'b1;
      if (init_slot == SLOT_INDEX_W'(NUM_KEY_SLOTS - 1)) begin
        init_done <= 1'b1;
      end
    end
  end

  // one access a cycle, round robin over binds, checks and job accesses
  assign request[PORT_BIND]  = binding.valid && init_done;
  assign request[PORT_CHECK] = check.req_valid && init_done;
  assign request[PORT_JOB]   = job.req_valid && init_done;

  always_comb begin
    grant = '0;
    unique case (last_grant)
      PORT_BIND: begin
        if (request[PORT_CHECK]) grant[PORT_CHECK] = 1'b1;
        else if (request[PORT_JOB]) grant[PORT_JOB] = 1'b1;
        else if (request[PORT_BIND]) grant[PORT_BIND] = 1'b1;
      end
      PORT_CHECK: begin
        if (request[PORT_JOB]) grant[PORT_JOB] = 1'b1;
        else if (request[PORT_BIND]) grant[PORT_BIND] = 1'b1;
        else if (request[PORT_CHECK]) grant[PORT_CHECK] = 1'b1;
      end
      default: begin
        if (request[PORT_BIND]) grant[PORT_BIND] = 1'b1;
        else if (request[PORT_CHECK]) grant[PORT_CHECK] = 1'b1;
        else if (request[PORT_JOB]) grant[PORT_JOB] = 1'b1;
      end
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_grant <= PORT_JOB;
    end else if (grant[PORT_BIND]) begin
      last_grant <= PORT_BIND;
    end else if (grant[PORT_CHECK]) begin
      last_grant <= PORT_CHECK;
    end else if (grant[PORT_JOB]) begin
      last_grant <= PORT_JOB;
    end
  end

  assign binding.ready   = rst_n && grant[PORT_BIND];
  assign check.req_ready = rst_n && grant[PORT_CHECK];
  assign job.req_ready   = rst_n && grant[PORT_JOB];

  // granted request
  always_comb begin
    if (grant[PORT_JOB]) begin
      key_op        = job.req_op;
      key_slot      = job.req_slot;
      key_queue     = job.req_queue;
      key_gen       = job.req_gen;
      key_need_full = job.req_need_full;
      key_data      = job.req_data;
    end else begin
      key_op        = check.req_op;
      key_slot      = check.req_slot;
      key_queue     = check.req_queue;
      key_gen       = check.req_gen;
      key_need_full = check.req_need_full;
      key_data      = check.req_data;
    end
  end

  assign key_grant   = grant[PORT_CHECK] || grant[PORT_JOB];
  assign access_slot = grant[PORT_BIND] ? binding.slot : key_slot;
  assign slot_valid  = int'(access_slot) < NUM_KEY_SLOTS;
  assign slot_index  = SLOT_INDEX_W'(access_slot);

  // ownership is checked in the cycle the RAM is accessed
  assign owner_match = slot_valid && bound[slot_index] && (owner[slot_index] == key_queue);
  assign gen_match   = generation[slot_index] == key_gen;
  assign slot_full   = full[slot_index];

  always_comb begin
    if (!owner_match) begin
      key_status = KEY_DENIED;
    end else if (key_op == KEY_COMMIT) begin
      key_status = (gen_match && !rebound[slot_index]) ? KEY_OK : KEY_DENIED;
    end else if (key_need_full && !slot_full) begin
      key_status = KEY_EMPTY;
    end else begin
      key_status = KEY_OK;
    end
  end

  // the generation wraps, so a commit also needs its owner's check since the last bind
  assign read_pass = key_grant && (key_op == KEY_READ) && owner_match && slot_full;
  assign commit_pass = key_grant && (key_op == KEY_COMMIT) && owner_match && gen_match
      && !rebound[slot_index];
  assign check_pass = key_grant && (key_op == KEY_CHECK) && owner_match;
  assign bind_go = grant[PORT_BIND] && slot_valid
      && (!binding.attach || (int'(binding.queue) < NUM_QUEUES));

  // slot state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owner      <= '0;
      bound      <= '0;
      full       <= '0;
      generation <= '0;
    end else if (bind_go) begin
      generation[slot_index] <= generation[slot_index] + 1'b1;
      bound[slot_index] <= binding.attach;
      full[slot_index] <= 1'b0;
      if (binding.attach) begin
        owner[slot_index] <= binding.queue;
      end
    end else if (commit_pass) begin
      full[slot_index] <= 1'b1;
    end
  end

  // set by every bind or unbind, cleared by a check of the slot by its owner
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rebound <= '1;
    end else if (bind_go) begin
      rebound[slot_index] <= 1'b1;
    end else if (check_pass) begin
      rebound[slot_index] <= 1'b0;
    end
  end

  // seed RAM, zero written by the reset scrub and by every bind
  assign ram_en    = !init_done || bind_go || read_pass || commit_pass;
  assign ram_we    = !init_done || bind_go || commit_pass;
  assign ram_addr  = init_done ? slot_index : init_slot;
  assign ram_wdata = commit_pass ? key_data : '0;

  dpq_ram_1rw #(
      .DEPTH(NUM_KEY_SLOTS),
      .WIDTH(KEY_W)
  ) u_ram (
      .clk  (clk),
      .en   (ram_en),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(ram_wdata),
      .rdata(ram_rdata)
  );

  // responses, one cycle after the grant
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      check_rsp_valid <= 1'b0;
      job_rsp_valid   <= 1'b0;
      check_read_pass <= 1'b0;
      job_read_pass   <= 1'b0;
    end else begin
      check_rsp_valid <= grant[PORT_CHECK];
      job_rsp_valid   <= grant[PORT_JOB];
      check_read_pass <= grant[PORT_CHECK] && read_pass;
      job_read_pass   <= grant[PORT_JOB] && read_pass;
    end
  end

  always_ff @(posedge clk) begin
    if (key_grant) begin
      rsp_status <= key_status;
      rsp_gen    <= owner_match ? generation[slot_index] : '0;
    end
  end

  // seed leaves only with a read that passed its check
  assign check.rsp_valid  = rst_n && check_rsp_valid;
  assign check.rsp_status = rsp_status;
  assign check.rsp_gen    = rsp_gen;
  assign check.rsp_data   = check_read_pass ? ram_rdata : '0;
  assign job.rsp_valid    = rst_n && job_rsp_valid;
  assign job.rsp_status   = rsp_status;
  assign job.rsp_gen      = rsp_gen;
  assign job.rsp_data     = job_read_pass ? ram_rdata : '0;

  // slot information
  always_comb begin
    if (int'(binding.info_slot) < NUM_KEY_SLOTS) begin
      binding.info_owner = owner[SLOT_INDEX_W'(binding.info_slot)];
      binding.info_bound = bound[SLOT_INDEX_W'(binding.info_slot)];
      binding.info_full  = full[SLOT_INDEX_W'(binding.info_slot)];
      binding.info_gen   = generation[SLOT_INDEX_W'(binding.info_slot)];
    end else begin
      binding.info_owner = '0;
      binding.info_bound = 1'b0;
      binding.info_full  = 1'b0;
      binding.info_gen   = '0;
    end
  end

  assign binding.init_done = init_done;

endmodule
