`ifndef SYNTHESIS
module dpq_dsa_seq_chk
  import dpq_dsa_pkg::*;
(
    input logic              clk,
    input logic              rst_n,
          dpq_dsa_job_if.seq job,
          dpq_dsa_dma_if.seq dma,
          dpq_stream_if.src  dma_wr,
          dpq_stream_if.src  kec_absorb,
          dpq_stream_if.src  smp_bytes,
          dpq_stream_if.src  cod_in,
          dpq_cmd_if.seq     kec_cmd,
          dpq_dsa_cmd_if.seq poly_cmd,
          dpq_dsa_cmd_if.seq smp_cmd,
          dpq_dsa_cmd_if.seq cod_cmd,
    input logic              scrub_req,
    input logic              scrub_busy,
    input logic              drbg_ready,
    input logic              seeds_zero
);

  localparam int unsigned UNITS = 3;
  localparam int unsigned UNIT_POLY = 0;
  localparam int unsigned UNIT_SAMPLER = 1;
  localparam int unsigned UNIT_CODEC = 2;
  localparam int unsigned DEPTH = 4;

  typedef struct packed {
    logic [DSA_SLOTS-1:0] reads;
    logic [DSA_SLOTS-1:0] writes;
  } slots_t;

  typedef struct packed {
    logic [3:0] op;
    slots_t     slots;
  } access_t;

  function automatic logic [DSA_SLOTS-1:0] slot_mask(logic [DSA_SLOT_W-1:0] slot);
    logic [DSA_SLOTS-1:0] mask;
    mask = '0;
    if (slot < DSA_SLOT_W'(DSA_SLOTS)) mask[slot] = 1'b1;
    return mask;
  endfunction

  // slots a command touches, from the command alone
  function automatic access_t access_of(
      int unsigned unit, logic [3:0] op, logic [DSA_SLOT_W-1:0] slot_a,
      logic [DSA_SLOT_W-1:0] slot_b, logic [DSA_SLOT_W-1:0] slot_c);
    access_t access;
    logic [DSA_SLOTS-1:0] a;
    logic [DSA_SLOTS-1:0] b;
    logic [DSA_SLOTS-1:0] c;
    a = slot_mask(slot_a);
    b = slot_mask(slot_b);
    c = slot_mask(slot_c);
    access = '0;
    access.op = op;
    case (unit)
      UNIT_SAMPLER: access.slots.writes = c;
      UNIT_POLY: begin
        case (dsa_poly_op_e'(op))
          DSA_POLY_NTT, DSA_POLY_INTT: begin
            access.slots.reads  = a;
            access.slots.writes = a | b;
          end
          DSA_POLY_MAC: begin
            access.slots.reads  = a | b | c;
            access.slots.writes = c;
          end
          default: begin
            access.slots.reads  = a | b;
            access.slots.writes = c;
          end
        endcase
      end
      default: begin
        case (dsa_cod_op_e'(op))
          DSA_COD_UNPACK_ETA, DSA_COD_UNPACK_T0: access.slots.writes = c;
          DSA_COD_HINT: access.slots.reads = a | b | c;
          DSA_COD_PACK_HINT: ;
          default: access.slots.reads = a;
        endcase
      end
    endcase
    return access;
  endfunction

  function automatic logic conflict(logic [DSA_SLOTS-1:0] x_reads, logic [DSA_SLOTS-1:0] x_writes,
                                    logic [DSA_SLOTS-1:0] y_reads, logic [DSA_SLOTS-1:0] y_writes);
    return ((x_reads & y_writes) | (x_writes & y_reads) | (x_writes & y_writes)) != '0;
  endfunction

  logic     [UNITS-1:0]            take;
  logic     [UNITS-1:0]            done;
  dsa_cmd_t [UNITS-1:0]            command;
  access_t  [UNITS-1:0][DEPTH-1:0] live_q;
  logic     [UNITS-1:0][DEPTH-1:0] live_valid_q;
  logic     [UNITS-1:0]            hazard;
  logic     [UNITS-1:0]            overflow;
  logic     [UNITS-1:0]            ended;
  access_t  [UNITS-1:0]            ending;
  logic                            aborting;

  // job bookkeeping
  logic                            pending_q;
  logic                            scrub_seen_q;
  logic                            scrub_over_q;
  logic                            ball_seen_q;
  logic                            fail_q;
  logic     [      3:0]            hints_q;
  logic     [      3:0]            checks_q;
  logic     [      3:0]            k_q;
  logic     [      2:0]            l_q;
  logic                            iteration_start;
  logic                            write_allowed;

  assign take = {
    cod_cmd.valid && cod_cmd.ready, smp_cmd.valid && smp_cmd.ready, poly_cmd.valid && poly_cmd.ready
  };
  assign done = {cod_cmd.done, smp_cmd.done, poly_cmd.done};
  assign command = {cod_cmd.cmd, smp_cmd.cmd, poly_cmd.cmd};
  assign aborting = dma.abort;

  // commands each unit has taken and not yet ended
  always_comb begin
    for (int unit = 0; unit < UNITS; unit++) begin
      logic [DSA_SLOTS-1:0] reads;
      logic [DSA_SLOTS-1:0] writes;
      {reads, writes} = access_of(unit, command[unit].op, command[unit].slot_a,
                                  command[unit].slot_b, command[unit].slot_c).slots;
      hazard[unit] = 1'b0;
      for (int other = 0; other < UNITS; other++) begin
        for (int index = 0; index < DEPTH; index++) begin
          // the oldest entry of a unit that ends in this cycle no longer counts
          if (live_valid_q[other][index] && !(done[other] && index == 0) && conflict(
                  reads, writes, live_q[other][index].slots.reads, live_q[other][index].slots.writes
              )) begin
            hazard[unit] = 1'b1;
          end
        end
      end
      overflow[unit] = live_valid_q[unit][DEPTH-1] && take[unit] && !done[unit];
      ended[unit] = done[unit] && live_valid_q[unit][0];
      ending[unit] = live_q[unit][0];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      live_valid_q <= '0;
    end else begin
      for (int unit = 0; unit < UNITS; unit++) begin
        logic [DEPTH-1:0] next;
        next = live_valid_q[unit];
        if (done[unit]) begin
          for (int index = 0; index < DEPTH - 1; index++) begin
            live_q[unit][index] <= live_q[unit][index+1];
          end
          next = next >> 1;
        end
        if (take[unit]) begin
          for (int index = 0; index < DEPTH; index++) begin
            if (!next[index] && (index == 0 || next[index-1])) begin
              live_q[unit][index] <= access_of(
                  unit,
                  command[unit].op,
                  command[unit].slot_a,
                  command[unit].slot_b,
                  command[unit].slot_c
              );
            end
          end
          next = (next << 1) | DEPTH'(1);
        end
        live_valid_q[unit] <= next;
      end
    end
  end

  // an iteration starts with the first ExpandMask command after a SampleInBall, and its
  // decision may accept once every check of it has ended without a flag
  assign iteration_start = take[UNIT_SAMPLER] && smp_cmd.cmd.op == DSA_SMP_MASK && ball_seen_q;
  assign write_allowed   = ball_seen_q && !fail_q && 4'(hints_q) == k_q && checks_q == 4'(l_q);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending_q <= 1'b0;
      scrub_seen_q <= 1'b0;
      scrub_over_q <= 1'b0;
      ball_seen_q <= 1'b0;
      fail_q <= 1'b0;
      hints_q <= '0;
      checks_q <= '0;
      k_q <= '0;
      l_q <= '0;
    end else begin
      if (job.start) begin
        pending_q <= 1'b1;
        scrub_seen_q <= 1'b0;
        scrub_over_q <= 1'b0;
        ball_seen_q <= 1'b0;
        fail_q <= 1'b0;
        hints_q <= '0;
        checks_q <= '0;
        k_q <= dsa_k(job.job.pset);
        l_q <= dsa_l(job.job.pset);
      end else begin
        if (job.done) pending_q <= 1'b0;
        if (scrub_req) begin
          scrub_seen_q <= 1'b1;
          scrub_over_q <= 1'b0;
        end else if (scrub_seen_q && !scrub_busy) begin
          scrub_over_q <= 1'b1;
        end
        if (iteration_start) begin
          ball_seen_q <= 1'b0;
          fail_q <= 1'b0;
          hints_q <= '0;
          checks_q <= '0;
        end else begin
          if (ended[UNIT_SAMPLER] && ending[UNIT_SAMPLER].op == DSA_SMP_BALL) ball_seen_q <= 1'b1;
          if ((cod_cmd.done && cod_cmd.flag) || (smp_cmd.done && smp_cmd.flag)) fail_q <= 1'b1;
          if (ended[UNIT_CODEC] && ending[UNIT_CODEC].op == DSA_COD_HINT) hints_q <= hints_q + 4'd1;
          if (ended[UNIT_CODEC] && ending[UNIT_CODEC].op == DSA_COD_CHECK_Z) begin
            checks_q <= checks_q + 4'd1;
          end
        end
      end
    end
  end

  for (genvar unit = 0; unit < UNITS; unit++) begin : g_unit
    // the scoreboard never hands a unit a command on a slot another command still uses
    a_no_hazard :
    assert property (@(posedge clk) disable iff (!$sampled(rst_n)) take[unit] |-> !hazard[unit])
    else $error("unit %0d took a command on a slot still in use", unit);

    a_depth :
    assert property (@(posedge clk) disable iff (!$sampled(rst_n)) !overflow[unit])
    else $error("unit %0d has more commands open than the checker tracks", unit);

    a_done_taken :
    assert property (@(posedge clk) disable iff (!$sampled(
        rst_n
    )) done[unit] |-> live_valid_q[unit][0])
    else $error("unit %0d ended a command it never took", unit);
  end

  // nothing of an iteration reaches the write engine before an accepting decision
  a_write_accepted :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) dma_wr.valid || dma.wr_valid |-> write_allowed)
  else $error("sigma data or a write command before an accepting decision");

  // one status for each start, and only after the scrub and the seed clear
  a_start_idle :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) job.start |-> !pending_q)
  else $error("job started while one was running");

  a_done_once :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) job.done |-> pending_q)
  else $error("job done without a job");

  a_done_scrubbed :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) job.done |-> scrub_over_q && !scrub_busy && seeds_zero)
  else $error("job done before the scrub and the seed clear");

  a_busy :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) pending_q |-> job.busy)
  else $error("busy low during a job");

  a_init :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) job.init_done && !pending_q |-> !scrub_busy && seeds_zero)
  else $error("idle with the scratchpad or seed registers not clear");

  // every unit and the DMA engine see one abort
  a_abort_all :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) poly_cmd.abort == aborting && smp_cmd.abort == aborting && cod_cmd.abort == aborting &&
      kec_cmd.abort[0] == aborting)
  else $error("unit aborts differ");

  a_abort_quiet :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) aborting |-> !poly_cmd.valid && !smp_cmd.valid && !cod_cmd.valid && !kec_cmd.valid &&
      !dma.rd_valid && !dma.wr_valid && !drbg_ready)
  else $error("a command or request during an abort");

  // commands and requests hold until taken
  a_poly_hold :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  ) || aborting) poly_cmd.valid && !poly_cmd.ready |=> aborting || (poly_cmd.valid && $stable(
      poly_cmd.cmd
  )))
  else $error("polynomial command withdrawn");

  a_smp_hold :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  ) || aborting) smp_cmd.valid && !smp_cmd.ready |=> aborting || (smp_cmd.valid && $stable(
      smp_cmd.cmd
  )))
  else $error("sampler command withdrawn");

  a_cod_hold :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  ) || aborting) cod_cmd.valid && !cod_cmd.ready |=> aborting || (cod_cmd.valid && $stable(
      cod_cmd.cmd
  )))
  else $error("codec command withdrawn");

  a_kec_hold :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  ) || aborting) kec_cmd.valid && !kec_cmd.ready |=> aborting || (kec_cmd.valid && $stable(
      kec_cmd.cmd
  )))
  else $error("keccak command withdrawn");

  a_rd_hold :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  ) || aborting) dma.rd_valid && !dma.rd_ready |=> aborting || (dma.rd_valid && $stable(
      dma.rd_addr
  ) && $stable(
      dma.rd_len
  ) && $stable(
      dma.rd_prefix
  ) && $stable(
      dma.rd_last
  )))
  else $error("read segment withdrawn");

  a_wr_hold :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  ) || aborting) dma.wr_valid && !dma.wr_ready |=> aborting || (dma.wr_valid && $stable(
      dma.wr_addr
  ) && $stable(
      dma.wr_len
  )))
  else $error("write command withdrawn");

  // stream beats hold until taken, except the cycle after an abort cut them off
  a_absorb_hold :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  ) || aborting) kec_absorb.valid && !kec_absorb.ready |=> aborting || (kec_absorb.valid && $stable(
      kec_absorb.data
  ) && $stable(
      kec_absorb.nbytes
  ) && $stable(
      kec_absorb.last
  )))
  else $error("absorb beat withdrawn");

  a_cod_in_hold :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  ) || aborting) cod_in.valid && !cod_in.ready |=> aborting || (cod_in.valid && $stable(
      cod_in.data
  ) && $stable(
      cod_in.nbytes
  ) && $stable(
      cod_in.last
  )))
  else $error("codec input beat withdrawn");

  a_wr_data_hold :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  ) || aborting) dma_wr.valid && !dma_wr.ready |=> aborting || (dma_wr.valid && $stable(
      dma_wr.data
  ) && $stable(
      dma_wr.nbytes
  ) && $stable(
      dma_wr.last
  )))
  else $error("sigma beat withdrawn");

  // the sampler's bytes are the Keccak unit's, which withdraws a beat only at a stop or an abort
  a_smp_bytes_hold :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  ) || aborting) smp_bytes.valid && !smp_bytes.ready &&
      !kec_cmd.done |=> aborting || kec_cmd.done || !smp_bytes.valid || $stable(
      smp_bytes.data
  ))
  else $error("sampler beat changed while waiting");

  a_quiet_reset :
  assert property (@(posedge clk) !rst_n |-> !poly_cmd.valid && !smp_cmd.valid && !cod_cmd.valid &&
      !kec_cmd.valid && !dma.rd_valid && !dma.wr_valid && !drbg_ready && !kec_absorb.valid &&
      !smp_bytes.valid && !cod_in.valid && !dma_wr.valid)
  else $error("valid or ready output high in reset");

  c_reject :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) iteration_start && fail_q);
  c_accept :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) dma.wr_valid);
  c_abort :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) aborting);

endmodule

bind dpq_dsa_seq dpq_dsa_seq_chk u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .job(job),
    .dma(dma),
    .dma_wr(dma_wr),
    .kec_absorb(kec_absorb),
    .smp_bytes(smp_bytes),
    .cod_in(cod_in),
    .kec_cmd(kec_cmd),
    .poly_cmd(poly_cmd),
    .smp_cmd(smp_cmd),
    .cod_cmd(cod_cmd),
    .scrub_req(scrub_req),
    .scrub_busy(scrub_busy),
    .drbg_ready(drbg_ready),
    .seeds_zero(u_seed.word_q == '0)
);
`endif
