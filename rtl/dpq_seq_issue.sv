module dpq_seq_issue
  import dpq_pkg::*;
  import dpq_ucode_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // job hand-off
    input  logic    job_valid,
    input  logic    job_ctx,
    output logic    init_done,
    output logic    end_valid,
    output logic    end_ctx,
    output status_e end_status,

    // unit commands and shared streams
           dpq_cmd_if.seq    kec_cmd,
           dpq_cmd_if.seq    smp_cmd,
           dpq_cmd_if.seq    poly_cmd,
           dpq_cmd_if.seq    cod_cmd,
           dpq_stream_if.src kec_absorb,
    input  logic             squeeze_valid,
    output logic             squeeze_ready,
    output logic             kec_stop,
           dpq_stream_if.src smp_bytes,
    input  logic             smp_stop,
           dpq_stream_if.src cod_in,
    input  logic             codec_out_valid,
    output logic             codec_out_ready,
    input  logic             drbg_valid,
    output logic             drbg_ready,

    // key store requests
    output logic                     key_req_valid,
    input  logic                     key_req_ready,
    output key_op_e                  key_req_op,
    output logic    [KEY_SLOT_W-1:0] key_req_slot,
    output logic    [   QUEUE_W-1:0] key_req_queue,
    output logic    [     GEN_W-1:0] key_req_gen,
    output logic                     key_req_need_full,
    output logic    [     KEY_W-1:0] key_req_data,
    input  logic                     key_rsp_valid,

    // contexts
    output logic    [NUM_CTX-1:0]                              ctx_start,
    input  logic    [NUM_CTX-1:0]                              ctx_ready,
    input  logic    [NUM_CTX-1:0]                              ctx_running,
    input  logic    [NUM_CTX-1:0]                              ctx_end,
    output logic    [NUM_CTX-1:0]                              end_grant,
    input  status_e [NUM_CTX-1:0]                              ctx_status,
    input  logic    [NUM_CTX-1:0][   QUEUE_W-1:0]              ctx_queue,
    input  logic    [NUM_CTX-1:0][KEY_SLOT_W-1:0]              ctx_slot,
    input  logic    [NUM_CTX-1:0][     GEN_W-1:0]              ctx_slot_gen,
    input  logic    [NUM_CTX-1:0]                              ctx_want,
    input  logic    [NUM_CTX-1:0][     UNITS-1:0]              ctx_need,
    output logic    [NUM_CTX-1:0]                              ctx_grant,
    input  logic    [NUM_CTX-1:0]                              ctx_issue,
    input  logic    [NUM_CTX-1:0]                              ctx_release,
    input  logic    [NUM_CTX-1:0]                              ctx_aborting,
    output logic    [NUM_CTX-1:0]                              ctx_units_idle,
    input  logic    [NUM_CTX-1:0][  UNIT_CODEC:0]              ctx_issue_unit,
    input  cmd_t    [NUM_CTX-1:0]                              ctx_unit_cmd,
    input  cmd_t    [NUM_CTX-1:0]                              ctx_sample_cmd,
    input  logic    [NUM_CTX-1:0][   ENTRY_W-1:0]              ctx_issue_entry,
    output logic    [NUM_CTX-1:0][  UNIT_CODEC:0]              ctx_unit_done,
    output logic    [NUM_CTX-1:0][  UNIT_CODEC:0][ENTRY_W-1:0] done_entry,
    input  logic    [NUM_CTX-1:0]                              ctx_key_request,
    input  key_op_e [NUM_CTX-1:0]                              ctx_key_op,
    output logic    [NUM_CTX-1:0]                              ctx_key_done,
    input  logic    [NUM_CTX-1:0][     KEY_W-1:0]              ctx_key_seed,

    // stream routers
    input  logic [NUM_CTX-1:0][         UNITS-1:0] route_busy,
    input  logic [NUM_CTX-1:0]                     route_dma_ready,
    output logic [NUM_CTX-1:0]                     dma_ready,
    input  logic [NUM_CTX-1:0]                     route_write_valid,
    output logic [NUM_CTX-1:0]                     write_valid,
    output logic [NUM_CTX-1:0]                     route_codec_out_valid,
    input  logic [NUM_CTX-1:0]                     route_codec_out_ready,
    input  logic [NUM_CTX-1:0]                     route_codec_in_valid,
    output logic [NUM_CTX-1:0]                     route_codec_in_ready,
    input  logic [NUM_CTX-1:0][      STREAM_W-1:0] route_codec_in_data,
    input  logic [NUM_CTX-1:0][STREAM_BYTES_W-1:0] route_codec_in_nbytes,
    input  logic [NUM_CTX-1:0]                     route_codec_in_last,
    input  logic [NUM_CTX-1:0]                     route_absorb_valid,
    output logic [NUM_CTX-1:0]                     route_absorb_ready,
    input  logic [NUM_CTX-1:0][      STREAM_W-1:0] route_absorb_data,
    input  logic [NUM_CTX-1:0][STREAM_BYTES_W-1:0] route_absorb_nbytes,
    input  logic [NUM_CTX-1:0]                     route_absorb_last,
    output logic [NUM_CTX-1:0]                     route_squeeze_valid,
    input  logic [NUM_CTX-1:0]                     route_squeeze_ready,
    input  logic [NUM_CTX-1:0]                     route_sample_valid,
    output logic [NUM_CTX-1:0]                     route_sample_ready,
    input  logic [NUM_CTX-1:0][      STREAM_W-1:0] route_sample_data,
    input  logic [NUM_CTX-1:0][STREAM_BYTES_W-1:0] route_sample_nbytes,
    input  logic [NUM_CTX-1:0]                     route_sample_last,
    output logic [NUM_CTX-1:0]                     route_squeeze_done,
    output logic [NUM_CTX-1:0]                     route_drbg_valid,
    input  logic [NUM_CTX-1:0]                     route_drbg_ready
);

  localparam int unsigned COMMAND_UNITS = UNIT_CODEC + 1;
  localparam int unsigned TICKETS = 4;
  localparam int unsigned TICKET_W = $clog2(TICKETS);

  logic                                                   stop_armed_q;

  // unit ownership
  logic    [        UNITS-1:0]                            owner_valid_q;
  logic    [        UNITS-1:0]                            owner_q;
  logic    [        UNITS-1:0]                            release_q;
  logic                                                   older_q;
  logic    [      NUM_CTX-1:0][   UNITS-1:0]              usable;
  logic    [        UNITS-1:0]                            port_free;
  logic    [        UNITS-1:0]                            unit_drained;
  logic    [        UNITS-1:0]                            group_drained;
  logic    [        UNITS-1:0][   UNITS-1:0]              group_q;
  logic    [      NUM_CTX-1:0]                            owns_keccak;
  logic    [      NUM_CTX-1:0]                            owns_sampler;
  logic    [      NUM_CTX-1:0]                            owns_codec;
  logic    [      NUM_CTX-1:0]                            owns_drbg;

  // unit command ports
  logic    [COMMAND_UNITS-1:0]                            cmd_valid_q;
  cmd_t    [COMMAND_UNITS-1:0]                            cmd_q;
  logic    [COMMAND_UNITS-1:0][ ENTRY_W-1:0]              cmd_entry_q;
  logic    [COMMAND_UNITS-1:0]                            cmd_ready;
  logic    [COMMAND_UNITS-1:0]                            cmd_done;
  logic    [COMMAND_UNITS-1:0][ TICKETS-1:0]              tag_valid_q;
  logic    [COMMAND_UNITS-1:0][ TICKETS-1:0]              tag_ctx_q;
  logic    [COMMAND_UNITS-1:0][ TICKETS-1:0][ENTRY_W-1:0] tag_entry_q;
  logic    [COMMAND_UNITS-1:0][TICKET_W-1:0]              tag_head_q;
  logic    [COMMAND_UNITS-1:0][TICKET_W-1:0]              tag_tail_q;
  logic    [COMMAND_UNITS-1:0]                            tag_full;
  logic    [COMMAND_UNITS-1:0]                            tag_empty;
  logic    [COMMAND_UNITS-1:0]                            head_ctx;
  logic    [COMMAND_UNITS-1:0][ ENTRY_W-1:0]              head_entry;

  // key port
  logic                                                   key_valid_q;
  logic                                                   key_wait_q;
  logic                                                   key_ctx_q;
  key_op_e                                                key_op_q;
  logic    [   KEY_SLOT_W-1:0]                            key_slot_q;
  logic    [      QUEUE_W-1:0]                            key_queue_q;
  logic    [        GEN_W-1:0]                            key_gen_q;
  logic    [        KEY_W-1:0]                            key_data_q;

  // end of job, one a cycle
  logic                                                   end_turn_q;

  for (genvar c = 0; c < NUM_CTX; c++) begin : g_ctx
    assign ctx_start[c] = job_valid && job_ctx == 1'(c);

    assign owns_keccak[c] = owner_valid_q[UNIT_KECCAK] && owner_q[UNIT_KECCAK] == 1'(c);
    assign owns_sampler[c] = owner_valid_q[UNIT_SAMPLER] && owner_q[UNIT_SAMPLER] == 1'(c);
    assign owns_codec[c] = owner_valid_q[UNIT_CODEC] && owner_q[UNIT_CODEC] == 1'(c);
    assign owns_drbg[c] = owner_valid_q[UNIT_DRBG] && owner_q[UNIT_DRBG] == 1'(c);

    assign route_codec_out_valid[c] = codec_out_valid && owns_codec[c];
    assign route_codec_in_ready[c] = cod_in.ready && owns_codec[c];
    assign route_absorb_ready[c] = kec_absorb.ready && owns_keccak[c];
    assign route_squeeze_valid[c] = squeeze_valid && owns_keccak[c];
    assign route_sample_ready[c] = smp_bytes.ready && owns_sampler[c];
    assign route_squeeze_done[c] = kec_cmd.done && owns_keccak[c];
    assign route_drbg_valid[c] = drbg_valid && owns_drbg[c];

    assign ctx_key_done[c] = key_rsp_valid && key_wait_q && key_ctx_q == 1'(c);
    assign end_grant[c] = ctx_end[c] && (!ctx_end[1-c] || end_turn_q == 1'(c));
  end

  // job hand-off
  assign init_done = rst_n && (&ctx_ready);
  assign end_valid = |end_grant;
  assign end_ctx = end_grant[1];
  assign end_status = end_grant[1] ? ctx_status[1] : ctx_status[0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      end_turn_q <= 1'b0;
    end else if (|end_grant) begin
      end_turn_q <= !end_grant[1];
    end
  end

  // dma streams are held off in reset
  assign dma_ready   = {NUM_CTX{rst_n}} & route_dma_ready;
  assign write_valid = {NUM_CTX{rst_n}} & route_write_valid;

  // shared streams follow the unit's owner
  always_comb begin
    logic absorb_ctx;
    logic codec_ctx;
    logic sample_ctx;
    absorb_ctx = owner_q[UNIT_KECCAK];
    codec_ctx = owner_q[UNIT_CODEC];
    sample_ctx = owner_q[UNIT_SAMPLER];

    kec_absorb.valid = rst_n && owner_valid_q[UNIT_KECCAK] && route_absorb_valid[absorb_ctx];
    kec_absorb.data = route_absorb_data[absorb_ctx];
    kec_absorb.nbytes = route_absorb_nbytes[absorb_ctx];
    kec_absorb.last = route_absorb_last[absorb_ctx];
    squeeze_ready = rst_n && owner_valid_q[UNIT_KECCAK] && route_squeeze_ready[absorb_ctx];

    cod_in.valid = rst_n && owner_valid_q[UNIT_CODEC] && route_codec_in_valid[codec_ctx];
    cod_in.data = route_codec_in_data[codec_ctx];
    cod_in.nbytes = route_codec_in_nbytes[codec_ctx];
    cod_in.last = route_codec_in_last[codec_ctx];
    codec_out_ready = rst_n && owner_valid_q[UNIT_CODEC] && route_codec_out_ready[codec_ctx];

    smp_bytes.valid = rst_n && owner_valid_q[UNIT_SAMPLER] && route_sample_valid[sample_ctx];
    smp_bytes.data = route_sample_data[sample_ctx];
    smp_bytes.nbytes = route_sample_nbytes[sample_ctx];
    smp_bytes.last = route_sample_last[sample_ctx];

    drbg_ready = rst_n && owner_valid_q[UNIT_DRBG] && route_drbg_ready[owner_q[UNIT_DRBG]];
  end

  // the sampler holds its stop until its next command, so only a running command's stop counts
  assign kec_stop = smp_stop && stop_armed_q;

  // The stop is taken back as soon as the keccak ends its command on it. The sampler's done can
  // come many cycles later, after its last writes leave the bank queues, and by then the next
  // matrix entry's squeeze may have started and would end at once with no output.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stop_armed_q <= 1'b0;
    end else if (smp_cmd.valid && smp_cmd.ready) begin
      stop_armed_q <= 1'b1;
    end else if (smp_cmd.done || (kec_cmd.done && kec_stop)) begin
      stop_armed_q <= 1'b0;
    end
  end

  // arbitration: the older job wins a unit both contexts want
  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      for (int unit = 0; unit < UNITS; unit++) begin
        logic contend;
        contend = ctx_want[1-c] && ctx_need[1-c][unit] && older_q == 1'(1 - c);
        if (owner_valid_q[unit]) begin
          usable[c][unit] = owner_q[unit] == 1'(c) && !(release_q[unit] && contend);
        end else begin
          usable[c][unit] = !contend;
        end
      end
    end
  end

  always_comb begin
    for (int unit = 0; unit < COMMAND_UNITS; unit++) begin
      port_free[unit] = !cmd_valid_q[unit] && !tag_full[unit];
    end
    port_free[UNIT_DRBG] = 1'b1;
    port_free[UNIT_KEY]  = !key_valid_q && !key_wait_q;
  end

  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      ctx_grant[c] = ((ctx_need[c] & ~(usable[c] & port_free)) == '0);
    end
  end

  // a released unit is free once its commands and transfers are over
  always_comb begin
    for (int unit = 0; unit < UNITS; unit++) begin
      unit_drained[unit] = route_busy[owner_q[unit]][unit] == 1'b0;
    end
    for (int unit = 0; unit < COMMAND_UNITS; unit++) begin
      unit_drained[unit] = unit_drained[unit] && !cmd_valid_q[unit] && tag_empty[unit];
    end
    unit_drained[UNIT_KEY] = unit_drained[UNIT_KEY] && !key_valid_q && !key_wait_q;
  end

  // units taken together are given back together
  always_comb begin
    for (int unit = 0; unit < UNITS; unit++) begin
      group_drained[unit] = 1'b1;
      for (int other = 0; other < UNITS; other++) begin
        if (owner_valid_q[other] && owner_q[other] == owner_q[unit] &&
            group_q[other] == group_q[unit] && !unit_drained[other]) begin
          group_drained[unit] = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owner_valid_q <= '0;
      owner_q <= '0;
      group_q <= '0;
      release_q <= '0;
      older_q <= 1'b0;
    end else begin
      for (int unit = 0; unit < UNITS; unit++) begin
        if (owner_valid_q[unit] && release_q[unit] && group_drained[unit]) begin
          owner_valid_q[unit] <= 1'b0;
          release_q[unit] <= 1'b0;
        end
        for (int c = 0; c < NUM_CTX; c++) begin
          if (owner_valid_q[unit] && owner_q[unit] == 1'(c) &&
              (ctx_aborting[c] || ctx_release[c])) begin
            release_q[unit] <= 1'b1;
          end
          if (ctx_issue[c] && ctx_need[c][unit]) begin
            owner_valid_q[unit] <= 1'b1;
            owner_q[unit] <= 1'(c);
            release_q[unit] <= ctx_release[c];
            group_q[unit] <= ctx_need[c];
          end
        end
      end
      for (int c = 0; c < NUM_CTX; c++) begin
        if (ctx_start[c]) older_q <= ctx_running[1-c] ? 1'(1 - c) : 1'(c);
      end
    end
  end

  // unit command ports with their end tags
  assign cmd_ready[UNIT_KECCAK] = kec_cmd.ready;
  assign cmd_ready[UNIT_SAMPLER] = smp_cmd.ready;
  assign cmd_ready[UNIT_POLY] = poly_cmd.ready;
  assign cmd_ready[UNIT_CODEC] = cod_cmd.ready;
  assign cmd_done[UNIT_KECCAK] = kec_cmd.done;
  assign cmd_done[UNIT_SAMPLER] = smp_cmd.done;
  assign cmd_done[UNIT_POLY] = poly_cmd.done;
  assign cmd_done[UNIT_CODEC] = cod_cmd.done;

  assign kec_cmd.valid = rst_n && cmd_valid_q[UNIT_KECCAK];
  assign kec_cmd.cmd = cmd_q[UNIT_KECCAK];
  assign kec_cmd.abort = ctx_aborting;
  assign smp_cmd.valid = rst_n && cmd_valid_q[UNIT_SAMPLER];
  assign smp_cmd.cmd = cmd_q[UNIT_SAMPLER];
  assign smp_cmd.abort = ctx_aborting;
  assign poly_cmd.valid = rst_n && cmd_valid_q[UNIT_POLY];
  assign poly_cmd.cmd = cmd_q[UNIT_POLY];
  assign poly_cmd.abort = ctx_aborting;
  assign cod_cmd.valid = rst_n && cmd_valid_q[UNIT_CODEC];
  assign cod_cmd.cmd = cmd_q[UNIT_CODEC];
  assign cod_cmd.abort = ctx_aborting;

  always_comb begin
    for (int unit = 0; unit < COMMAND_UNITS; unit++) begin
      tag_full[unit]   = tag_valid_q[unit][tag_tail_q[unit]];
      tag_empty[unit]  = !tag_valid_q[unit][tag_head_q[unit]];
      head_ctx[unit]   = tag_ctx_q[unit][tag_head_q[unit]];
      head_entry[unit] = tag_entry_q[unit][tag_head_q[unit]];
    end
    for (int c = 0; c < NUM_CTX; c++) begin
      ctx_units_idle[c] = 1'b1;
      for (int unit = 0; unit < COMMAND_UNITS; unit++) begin
        ctx_unit_done[c][unit] = cmd_done[unit] && !tag_empty[unit] && head_ctx[unit] == 1'(c);
        done_entry[c][unit] = head_entry[unit];
        if (cmd_valid_q[unit] && cmd_q[unit].ctx == 1'(c)) ctx_units_idle[c] = 1'b0;
        for (int tag = 0; tag < TICKETS; tag++) begin
          if (tag_valid_q[unit][tag] && tag_ctx_q[unit][tag] == 1'(c)) ctx_units_idle[c] = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cmd_valid_q <= '0;
      tag_valid_q <= '0;
      tag_head_q  <= '0;
      tag_tail_q  <= '0;
    end else begin
      for (int unit = 0; unit < COMMAND_UNITS; unit++) begin
        if (cmd_valid_q[unit] && cmd_ready[unit]) begin
          cmd_valid_q[unit] <= 1'b0;
          tag_valid_q[unit][tag_tail_q[unit]] <= 1'b1;
          tag_ctx_q[unit][tag_tail_q[unit]] <= cmd_q[unit].ctx;
          tag_entry_q[unit][tag_tail_q[unit]] <= cmd_entry_q[unit];
          tag_tail_q[unit] <= tag_tail_q[unit] + 1'b1;
        end
        if (cmd_done[unit] && !tag_empty[unit]) begin
          tag_valid_q[unit][tag_head_q[unit]] <= 1'b0;
          tag_head_q[unit] <= tag_head_q[unit] + 1'b1;
        end
        for (int c = 0; c < NUM_CTX; c++) begin
          if (ctx_issue_unit[c][unit]) begin
            cmd_valid_q[unit] <= 1'b1;
            cmd_q[unit] <= (unit == UNIT_SAMPLER) ? ctx_sample_cmd[c] : ctx_unit_cmd[c];
            cmd_entry_q[unit] <= ctx_issue_entry[c];
          end
        end
      end
    end
  end

  // key store port, one request at a time
  assign key_req_valid = rst_n && key_valid_q;
  assign key_req_op = key_op_q;
  assign key_req_slot = key_slot_q;
  assign key_req_queue = key_queue_q;
  assign key_req_gen = key_gen_q;
  assign key_req_need_full = key_op_q == KEY_READ;
  assign key_req_data = key_data_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      key_valid_q <= 1'b0;
      key_wait_q <= 1'b0;
      key_ctx_q <= 1'b0;
      key_op_q <= KEY_READ;
      key_slot_q <= '0;
      key_queue_q <= '0;
      key_gen_q <= '0;
      key_data_q <= '0;
    end else begin
      if (key_valid_q && key_req_ready) begin
        key_valid_q <= 1'b0;
        key_wait_q  <= 1'b1;
        key_data_q  <= '0;
      end
      if (key_wait_q && key_rsp_valid) key_wait_q <= 1'b0;
      for (int c = 0; c < NUM_CTX; c++) begin
        if (ctx_key_request[c]) begin
          key_valid_q <= 1'b1;
          key_ctx_q <= 1'(c);
          key_op_q <= ctx_key_op[c];
          key_slot_q <= ctx_slot[c];
          key_queue_q <= ctx_queue[c];
          key_gen_q <= ctx_slot_gen[c];
          key_data_q <= (ctx_key_op[c] == KEY_COMMIT) ? ctx_key_seed[c] : '0;
        end
      end
    end
  end

endmodule
