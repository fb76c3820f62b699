`ifndef SYNTHESIS
module dpq_seq_chk
  import dpq_pkg::*;
  import dpq_ucode_pkg::*;
(
    input logic                                      clk,
    input logic                                      rst_n,
          dpq_job_if.seq                             job,
          dpq_cmd_if.seq                             kec_cmd,
          dpq_cmd_if.seq                             smp_cmd,
          dpq_cmd_if.seq                             poly_cmd,
          dpq_cmd_if.seq                             cod_cmd,
          dpq_stream_if.src                          kec_absorb,
          dpq_stream_if.src                          smp_bytes,
          dpq_stream_if.src                          cod_in,
          dpq_stream_if.src                          wr0_data,
          dpq_stream_if.src                          wr1_data,
    input logic             [NUM_CTX-1:0]            wr_idle,
    input logic             [NUM_CTX-1:0]            dma_abort,
    input logic                                      drbg_ready,
    input logic                                      drbg_valid,
    input logic                                      kec_stop,
    input logic             [  UNITS-1:0]            owner_valid,
    input logic             [  UNITS-1:0]            owner,
    input logic             [NUM_CTX-1:0]            ctx_issue,
    input logic             [NUM_CTX-1:0][UNITS-1:0] ctx_need,
    input logic                                      key_req_valid,
    input logic                                      key_req_ready,
    input logic             [NUM_CTX-1:0]            ctx_running,
    input logic             [NUM_CTX-1:0]            ctx_aborting,
    input logic             [NUM_CTX-1:0]            ctx_in_run,
    input logic             [NUM_CTX-1:0]            ctx_in_finish,
    input logic             [NUM_CTX-1:0]            ctx_stalled
);

  localparam int unsigned COMMAND_UNITS = UNIT_CODEC + 1;
  localparam int unsigned DEPTH = 4;

  typedef struct packed {
    logic             ctx;
    logic [SLOTS-1:0] reads;
    logic [SLOTS-1:0] writes;
  } access_t;

  function automatic logic [SLOTS-1:0] slot_mask(logic [SLOT_W-1:0] slot);
    logic [SLOTS-1:0] mask;
    mask = '0;
    if (slot < SLOT_W'(SLOTS)) mask[slot] = 1'b1;
    return mask;
  endfunction

  // slots a command touches, taken from the command alone
  function automatic access_t access_of(int unsigned unit, cmd_t command);
    access_t access;
    logic [SLOTS-1:0] a;
    logic [SLOTS-1:0] b;
    logic [SLOTS-1:0] c;
    a = slot_mask(command.slot_a);
    b = slot_mask(command.slot_b);
    c = slot_mask(command.slot_c);
    access = '0;
    access.ctx = command.ctx;
    case (unit)
      UNIT_SAMPLER: access.writes = a;
      UNIT_POLY: begin
        case (poly_op_e'(command.op))
          POLY_NTT, POLY_INTT: begin
            access.reads  = a;
            access.writes = a | b;
          end
          POLY_BASEMUL: begin
            access.reads  = a | b;
            access.writes = c;
          end
          POLY_BASEMUL_ACC: begin
            access.reads  = a | b | c;
            access.writes = c;
          end
          default: begin
            access.reads  = a | b;
            access.writes = c;
          end
        endcase
      end
      UNIT_CODEC: begin
        case (cod_op_e'(command.op))
          COD_DECODE:  access.writes = a;
          COD_ENCODE:  access.reads = a;
          COD_COMPARE: access.reads = a | b;
          default: begin
            access.reads  = a;
            access.writes = b;
          end
        endcase
      end
      default: ;
    endcase
    return access;
  endfunction

  function automatic logic conflict(access_t x, access_t y);
    return x.ctx == y.ctx &&
        ((x.reads & y.writes) | (x.writes & y.reads) | (x.writes & y.writes)) != '0;
  endfunction

  logic    [COMMAND_UNITS-1:0]            valid;
  logic    [COMMAND_UNITS-1:0]            ready;
  logic    [COMMAND_UNITS-1:0]            done;
  logic    [COMMAND_UNITS-1:0]            done_ctx;
  cmd_t    [COMMAND_UNITS-1:0]            command;
  logic    [COMMAND_UNITS-1:0]            held_q;
  logic    [COMMAND_UNITS-1:0]            fresh;
  access_t [COMMAND_UNITS-1:0][DEPTH-1:0] live_q;
  logic    [COMMAND_UNITS-1:0][DEPTH-1:0] live_valid_q;
  logic    [COMMAND_UNITS-1:0]            hazard;
  logic    [COMMAND_UNITS-1:0]            mixed;
  logic    [      NUM_CTX-1:0]            aborting_q;
  logic    [      NUM_CTX-1:0]            abort_start;
  logic    [      NUM_CTX-1:0]            serving;
  logic    [COMMAND_UNITS-1:0]            fire;
  logic    [COMMAND_UNITS-1:0]            cut;

  assign valid = {cod_cmd.valid, poly_cmd.valid, smp_cmd.valid, kec_cmd.valid};
  assign ready = {cod_cmd.ready, poly_cmd.ready, smp_cmd.ready, kec_cmd.ready};
  assign done = {cod_cmd.done, poly_cmd.done, smp_cmd.done, kec_cmd.done};
  assign command = {cod_cmd.cmd, poly_cmd.cmd, smp_cmd.cmd, kec_cmd.cmd};
  assign done_ctx = {cod_cmd.done_ctx, poly_cmd.done_ctx, smp_cmd.done_ctx, kec_cmd.done_ctx};

  // a command shows up in the cycle its valid rises or follows an accepted one
  assign fresh = valid & ~held_q;

  always_comb begin
    for (int unit = 0; unit < COMMAND_UNITS; unit++) begin
      access_t access;
      access = access_of(unit, command[unit]);
      hazard[unit] = 1'b0;
      mixed[unit] = 1'b0;
      for (int other = 0; other < COMMAND_UNITS; other++) begin
        for (int index = 0; index < DEPTH; index++) begin
          if (live_valid_q[other][index] && conflict(access, live_q[other][index])) begin
            hazard[unit] = 1'b1;
          end
        end
        if (other != unit && valid[other] && !fresh[other] && conflict(
                access, access_of(other, command[other])
            )) begin
          hazard[unit] = 1'b1;
        end
      end
      for (int index = 0; index < DEPTH; index++) begin
        if (live_valid_q[unit][index] && live_q[unit][index].ctx != command[unit].ctx) begin
          mixed[unit] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_q <= '0;
      live_valid_q <= '0;
      aborting_q <= '0;
    end else begin
      held_q <= valid & ~ready;
      aborting_q <= ctx_aborting;
      for (int unit = 0; unit < COMMAND_UNITS; unit++) begin
        logic [DEPTH-1:0] next;
        next = live_valid_q[unit];
        if (done[unit]) begin
          for (int index = 0; index < DEPTH - 1; index++) begin
            live_q[unit][index] <= live_q[unit][index+1];
          end
          next = next >> 1;
        end
        if (valid[unit] && ready[unit]) begin
          for (int index = 0; index < DEPTH; index++) begin
            if (!next[index] && (index == 0 || next[index-1])) begin
              live_q[unit][index] <= access_of(unit, command[unit]);
            end
          end
          next = (next << 1) | 1'b1;
        end
        live_valid_q[unit] <= next;
      end
    end
  end

  for (genvar unit = 0; unit < COMMAND_UNITS; unit++) begin : g_unit
    // the scoreboard keeps hazards out of the units
    assert property (@(posedge clk) disable iff (!$sampled(rst_n)) fresh[unit] |-> !hazard[unit])
    else $error("unit %0d got a command that conflicts with a running one", unit);

    // a unit serves one context at a time
    assert property (@(posedge clk) disable iff (!$sampled(rst_n)) fresh[unit] |-> !mixed[unit])
    else $error("unit %0d got commands of both contexts", unit);

    assert property (@(posedge clk) disable iff (!$sampled(
        rst_n
    )) done[unit] |-> live_valid_q[unit][0])
    else $error("unit %0d ended a command it never took", unit);

    assert property (@(posedge clk) disable iff (!$sampled(
        rst_n
    )) done[unit] |-> done_ctx[unit] == live_q[unit][0].ctx)
    else $error("unit %0d ended a command of the wrong context", unit);

    assert property (@(posedge clk) disable iff (!$sampled(
        rst_n
    )) valid[unit] && !ready[unit] |=> valid[unit] && $stable(
        command[unit]
    ))
    else $error("unit %0d command changed while waiting", unit);
  end

  // ownership
  for (genvar unit = 0; unit < UNITS; unit++) begin : g_owner
    assert property (@(posedge clk) disable iff (!$sampled(
        rst_n
    )) !(ctx_issue[0] && ctx_need[0][unit] && ctx_issue[1] && ctx_need[1][unit]))
    else $error("both contexts took unit %0d", unit);

    assert property (@(posedge clk) disable iff (!$sampled(
        rst_n
    )) ctx_issue[0] && ctx_need[0][unit] && owner_valid[unit] |-> owner[unit] == 1'b0)
    else $error("context 0 used unit %0d owned by context 1", unit);

    assert property (@(posedge clk) disable iff (!$sampled(
        rst_n
    )) ctx_issue[1] && ctx_need[1][unit] && owner_valid[unit] |-> owner[unit] == 1'b1)
    else $error("context 1 used unit %0d owned by context 0", unit);
  end

  // job ends
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) job.end_valid |-> wr_idle[job.end_ctx])
  else $error("job ended with writes outstanding");

  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) job.valid |-> job.ctx_free[job.ctx])
  else $error("job handed to a busy context");

  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) job.valid |=> !job.ctx_free[$past(
      job.ctx
  )])
  else $error("context stayed free after taking a job");

  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) job.end_valid |-> !job.ctx_free[job.end_ctx])
  else $error("free context ended a job");

  // reset
  assert property (@(posedge clk) !rst_n |-> !drbg_ready && !job.end_valid &&
                   job.ctx_free == '0 && !kec_cmd.valid && !smp_cmd.valid && !poly_cmd.valid &&
                   !cod_cmd.valid)
  else $error("sequencer output active in reset");

  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) drbg_ready |-> owner_valid[UNIT_DRBG])
  else $error("drbg ready without a randomness command");

  // streams hold while they wait, except when an abort cuts them
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  ) || dma_abort != '0) kec_absorb.valid && !kec_absorb.ready |=> kec_absorb.valid && $stable(
      kec_absorb.data
  ) && $stable(
      kec_absorb.last
  ) && $stable(
      kec_absorb.nbytes
  ))
  else $error("absorb stream changed while waiting");

  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  ) || dma_abort != '0) smp_bytes.valid && !smp_bytes.ready &&
      !kec_stop |=> smp_bytes.valid && $stable(
      smp_bytes.data
  ))
  else $error("sampler stream changed while waiting");

  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  ) || dma_abort != '0) cod_in.valid && !cod_in.ready |=> cod_in.valid && $stable(
      cod_in.data
  ) && $stable(
      cod_in.last
  ))
  else $error("codec input stream changed while waiting");

  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  ) || dma_abort[0]) wr0_data.valid && !wr0_data.ready |=> wr0_data.valid && $stable(
      wr0_data.data
  ) && $stable(
      wr0_data.last
  ))
  else $error("context 0 write stream changed while waiting");

  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  ) || dma_abort[1]) wr1_data.valid && !wr1_data.ready |=> wr1_data.valid && $stable(
      wr1_data.data
  ) && $stable(
      wr1_data.last
  ))
  else $error("context 1 write stream changed while waiting");

  // scenarios
  assign abort_start = ctx_aborting & ~aborting_q;
  assign fire = valid & ready;

  always_comb begin
    serving = '0;
    for (int unit = 0; unit < COMMAND_UNITS; unit++) begin
      cut[unit] = live_valid_q[unit][0] && abort_start[live_q[unit][0].ctx];
      if (live_valid_q[unit][0]) serving[live_q[unit][0].ctx] = 1'b1;
    end
  end

  // every command port serves both contexts
  c_keccak_ctx0 :
  cover property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) fire[UNIT_KECCAK] && command[UNIT_KECCAK].ctx == 1'b0);
  c_keccak_ctx1 :
  cover property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) fire[UNIT_KECCAK] && command[UNIT_KECCAK].ctx == 1'b1);
  c_sampler_ctx0 :
  cover property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) fire[UNIT_SAMPLER] && command[UNIT_SAMPLER].ctx == 1'b0);
  c_sampler_ctx1 :
  cover property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) fire[UNIT_SAMPLER] && command[UNIT_SAMPLER].ctx == 1'b1);
  c_poly_ctx0 :
  cover property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) fire[UNIT_POLY] && command[UNIT_POLY].ctx == 1'b0);
  c_poly_ctx1 :
  cover property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) fire[UNIT_POLY] && command[UNIT_POLY].ctx == 1'b1);
  c_codec_ctx0 :
  cover property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) fire[UNIT_CODEC] && command[UNIT_CODEC].ctx == 1'b0);
  c_codec_ctx1 :
  cover property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) fire[UNIT_CODEC] && command[UNIT_CODEC].ctx == 1'b1);
  c_drbg_ctx0 :
  cover property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) drbg_valid && drbg_ready && owner[UNIT_DRBG] == 1'b0);
  c_drbg_ctx1 :
  cover property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) drbg_valid && drbg_ready && owner[UNIT_DRBG] == 1'b1);
  c_key_request :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) key_req_valid && key_req_ready);

  // aborts in each phase, and the commands they cut off
  c_abort_running :
  cover property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) (abort_start & $past(
      ctx_in_run
  )) != '0);
  c_abort_finishing :
  cover property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) (abort_start & $past(
      ctx_in_finish
  )) != '0);
  c_abort_cuts_keccak :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) cut[UNIT_KECCAK]);
  c_abort_cuts_sampler :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) cut[UNIT_SAMPLER]);
  c_abort_cuts_poly :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) cut[UNIT_POLY]);
  c_abort_cuts_codec :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) cut[UNIT_CODEC]);
  c_abort_cuts_drbg_wait :
  cover property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) owner_valid[UNIT_DRBG] && abort_start[owner[UNIT_DRBG]] && !drbg_valid);

  // two jobs at once
  c_both_running :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) ctx_running == '1);
  c_both_served :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) serving == '1);

  // issue held back by the scoreboard
  c_scoreboard_stall :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) (ctx_in_run & ctx_stalled) != '0);

endmodule

bind dpq_seq dpq_seq_chk u_seq_chk (
    .clk(clk),
    .rst_n(rst_n),
    .job(job),
    .kec_cmd(kec_cmd),
    .smp_cmd(smp_cmd),
    .poly_cmd(poly_cmd),
    .cod_cmd(cod_cmd),
    .kec_absorb(kec_absorb),
    .smp_bytes(smp_bytes),
    .cod_in(cod_in),
    .wr0_data(wr0_data),
    .wr1_data(wr1_data),
    .wr_idle(wr_idle),
    .dma_abort(dma_abort),
    .drbg_ready(drbg_ready),
    .drbg_valid(drbg_valid),
    .kec_stop(kec_stop),
    .owner_valid(u_issue.owner_valid_q),
    .owner(u_issue.owner_q),
    .ctx_issue(ctx_issue),
    .ctx_need(ctx_need),
    .key_req_valid(key.req_valid),
    .key_req_ready(key.req_ready),
    .ctx_running(ctx_running),
    .ctx_aborting(ctx_aborting),
    .ctx_in_run({
      g_ctx[1].u_ctx.phase_q == g_ctx[1].u_ctx.PHASE_RUN,
      g_ctx[0].u_ctx.phase_q == g_ctx[0].u_ctx.PHASE_RUN
    }),
    .ctx_in_finish({
      g_ctx[1].u_ctx.phase_q == g_ctx[1].u_ctx.PHASE_FINISH,
      g_ctx[0].u_ctx.phase_q == g_ctx[0].u_ctx.PHASE_FINISH
    }),
    .ctx_stalled({
      g_ctx[1].u_ctx.ir_valid_q && g_ctx[1].u_ctx.ir_q.run && g_ctx[1].u_ctx.hazard,
      g_ctx[0].u_ctx.ir_valid_q && g_ctx[0].u_ctx.ir_q.run && g_ctx[0].u_ctx.hazard
    })
);
`endif
