module dpq_dsa_seq_ctl
  import dpq_dsa_pkg::*;
  import dpq_dsa_ucode_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // job
    input  logic                             start,
    input  dsa_job_t                         job,
    input  logic                             abort_request,
    output logic                             init_done,
    output logic                             busy,
    output logic                             done,
    output dsa_status_e                      status,
    output logic        [               3:0] detail,
    output logic        [    DSA_ITER_W-1:0] iterations,
    output logic        [DSA_AXI_USER_W-1:0] stream_id,

    // scratchpad scrub and seed clear
    input  logic scrub_busy,
    output logic scrub_req,
    output logic seed_clear,

    // dma commands and events
    input  logic                         dma_err,
    input  dsa_bus_e                     dma_err_code,
    input  logic                         dma_idle,
    output logic                         rd_valid,
    input  logic                         rd_ready,
    output logic     [   DSA_ADDR_W-1:0] rd_addr,
    output logic     [DSA_MSG_LEN_W-1:0] rd_len,
    output logic                         rd_prefix,
    output logic     [             15:0] rd_prefix_data,
    output logic                         rd_last,
    output logic                         wr_valid,
    input  logic                         wr_ready,
    output logic     [   DSA_ADDR_W-1:0] wr_addr,
    output logic     [             15:0] wr_len,
    input  logic                         wr_done,
    output logic                         aborting,
    output logic                         flush,

    // command queues
    output logic        [QUEUES-1:0] push,
    output usage_t      [QUEUES-1:0] push_usage,
    output dsa_cmd_t                 push_command,
    output kec_job_t                 push_job,
    output read_route_t              push_route,
    input  logic        [QUEUES-1:0] space,
    input  logic        [QUEUES-1:0] empty,
    input  resources_t  [QUEUES-1:0] reads,
    input  resources_t  [QUEUES-1:0] writes,

    // streams the sequencer moves itself
    input  logic                    route_idle,
    input  logic                    codec_space,
    output logic                    codec_to_absorb,
    output logic                    sigma_start,
    output logic [SEED_COUNT_W-1:0] sigma_words,

    // a check of the running iteration failed
    input logic check_fail
);

  typedef enum logic [2:0] {
    PHASE_INIT,
    PHASE_IDLE,
    PHASE_RUN,
    PHASE_FINISH,
    PHASE_ABORT,
    PHASE_SCRUB,
    PHASE_SCRUB_WAIT,
    PHASE_DONE
  } phase_e;

  phase_e                          phase_q;
  logic                            seen_busy_q;
  dsa_job_t                        job_q;
  logic        [              3:0] k_q;
  logic        [              2:0] l_q;
  dsa_status_e                     status_q;
  logic        [              3:0] detail_q;
  logic        [   DSA_ITER_W-1:0] iter_q;
  logic        [             15:0] kappa_q;
  logic                            flag_q;
  logic                            wr_done_q;
  logic                            flush_q;

  // program state
  pc_t                             pc_q;
  logic                            ir_valid_q;
  decoded_t                        ir_q;
  decoded_t                        decoded;
  logic        [              2:0] x_q;
  logic        [              2:0] pi_q;
  logic        [              2:0] pj_q;
  logic        [              1:0] pe_q;
  logic        [              2:0] si_q;
  logic        [              2:0] sj_q;
  logic        [              1:0] se_q;
  logic                            sample_done_q;
  logic                            scratch_q;

  // dma commands
  logic                            rd_valid_q;
  logic        [   DSA_ADDR_W-1:0] rd_addr_q;
  logic        [DSA_MSG_LEN_W-1:0] rd_len_q;
  logic                            rd_prefix_q;
  logic        [             15:0] rd_prefix_data_q;
  logic                            rd_last_q;
  logic                            wr_valid_q;

  resources_t  [       QUEUES-1:0] other_reads;
  resources_t  [       QUEUES-1:0] other_writes;
  logic                            hazard;
  logic                            room;
  logic                            can_issue;
  logic                            advance;
  logic                            executes;
  logic                            abort_now;
  logic                            running;
  logic                            settled;
  logic                            drained;
  logic                            loop_more;
  logic        [              3:0] loop_limit;
  logic        [              3:0] x_plus;
  logic                            matrix_last;
  logic                            walk_last;

  dpq_dsa_seq_decode u_decode (
      .instr(fetch(pc_q)),
      .pset(job_q.pset),
      .mode(job_q.mode),
      .hedged(job_q.hedged),
      .sk_addr(job_q.sk_addr),
      .msg_addr(job_q.msg_addr),
      .msg_len(job_q.msg_len),
      .ctx_addr(job_q.ctx_addr),
      .ctx_len(job_q.ctx_len),
      .k(k_q),
      .l(l_q),
      .x(x_q),
      .pi(pi_q),
      .pj(pj_q),
      .pe(pe_q),
      .si(si_q),
      .sj(sj_q),
      .se(se_q),
      .sample_done(sample_done_q),
      .scratch(scratch_q),
      .kappa(kappa_q),
      .decoded(decoded)
  );

  // scoreboard: a command waits while it conflicts with one in another unit's queue, and goes
  // into its own unit's queue behind a conflicting one, which the queue keeps in order
  always_comb begin
    for (int queue = 0; queue < QUEUES; queue++) begin
      other_reads[queue]  = '0;
      other_writes[queue] = '0;
      for (int other = 0; other < QUEUES; other++) begin
        if (other != queue) begin
          other_reads[queue]  = other_reads[queue] | reads[other];
          other_writes[queue] = other_writes[queue] | writes[other];
        end
      end
    end
  end

  function automatic logic conflicts(usage_t usage, resources_t busy_reads,
                                     resources_t busy_writes);
    return ((read_mask(usage.reads) & busy_writes) |
            (write_mask(usage.writes) & (busy_reads | busy_writes))) != '0;
  endfunction

  // the queues an instruction pushes into are few, so each is compared in place of an index
  always_comb begin
    hazard = 1'b0;
    room   = !ir_q.codec_out || codec_space;
    for (int queue = 0; queue < QUEUES; queue++) begin
      if (ir_q.push_a && ir_q.queue_a == queue_e'(queue)) begin
        hazard = hazard || conflicts(ir_q.usage_a, other_reads[queue], other_writes[queue]);
        room   = room && space[queue];
      end
      if (ir_q.push_b && ir_q.queue_b == queue_e'(queue)) begin
        hazard = hazard || conflicts(ir_q.usage_b, other_reads[queue], other_writes[queue]);
        room   = room && space[queue];
      end
    end
  end
  assign settled = empty == '1 && route_idle;

  always_comb begin
    case (ir_q.kind)
      KIND_READ:       can_issue = !rd_valid_q;
      KIND_SIGMA:      can_issue = !wr_valid_q && codec_space;
      KIND_CHECK:      can_issue = settled;
      KIND_DECIDE:     can_issue = settled;
      KIND_WAIT_WRITE: can_issue = wr_done_q;
      KIND_MOVE, KIND_RANDOM, KIND_CODEC, KIND_POLY, KIND_HASH, KIND_SAMPLE: begin
        can_issue = !hazard && room;
      end
      default:         can_issue = 1'b1;
    endcase
  end

  assign running   = phase_q == PHASE_RUN || phase_q == PHASE_FINISH;
  assign abort_now = running && (abort_request || dma_err);
  assign advance   = phase_q == PHASE_RUN && ir_valid_q && !abort_now && (!ir_q.run || can_issue);
  assign executes  = advance && ir_q.run;

  // queue pushes
  always_comb begin
    for (int queue = 0; queue < QUEUES; queue++) begin
      push[queue] = executes && ((ir_q.push_a && ir_q.queue_a == queue_e'(queue)) ||
                                 (ir_q.push_b && ir_q.queue_b == queue_e'(queue)));
      push_usage[queue] = (ir_q.queue_a == queue_e'(queue)) ? ir_q.usage_a : ir_q.usage_b;
    end
  end
  assign push_command = ir_q.command;
  assign push_job = ir_q.job;
  assign push_route = ir_q.route;
  assign codec_to_absorb = executes && ir_q.codec_out;
  assign sigma_start = executes && ir_q.kind == KIND_SIGMA;
  assign sigma_words = field_words(DSA_SEED_CTILDE, job_q.pset);

  // loops
  assign x_plus = 4'(x_q) + 4'd1;
  assign loop_limit = (ir_q.loop == LOOP_L) ? 4'(l_q) : k_q;
  assign loop_more = x_plus < loop_limit;
  assign matrix_last = 4'(pi_q) == k_q - 1'b1 && pj_q == l_q - 1'b1;
  assign walk_last = 4'(si_q) == k_q - 1'b1 && sj_q == l_q - 1'b1;

  // end of job
  assign drained = settled && dma_idle && !rd_valid_q && !wr_valid_q;

  assign init_done = phase_q != PHASE_INIT;
  assign busy = phase_q != PHASE_INIT && phase_q != PHASE_IDLE;
  assign done = phase_q == PHASE_DONE;
  assign status = status_q;
  assign detail = detail_q;
  assign iterations = iter_q;
  assign stream_id = job_q.stream_id;
  assign scrub_req = rst_n && phase_q == PHASE_SCRUB;
  assign seed_clear = phase_q == PHASE_INIT || phase_q == PHASE_SCRUB ||
      phase_q == PHASE_SCRUB_WAIT;
  assign aborting = phase_q == PHASE_ABORT;
  assign flush = flush_q;

  assign rd_valid = rst_n && rd_valid_q;
  assign rd_addr = rd_addr_q;
  assign rd_len = rd_len_q;
  assign rd_prefix = rd_prefix_q;
  assign rd_prefix_data = rd_prefix_data_q;
  assign rd_last = rd_last_q;
  assign wr_valid = rst_n && wr_valid_q;
  assign wr_addr = job_q.sig_addr;
  assign wr_len = 16'(dsa_sig_bytes(job_q.pset));

  // streams stop a cycle after the units see the abort
  always_ff @(posedge clk) begin
    if (!rst_n) flush_q <= 1'b0;
    else flush_q <= phase_q == PHASE_ABORT;
  end

  // phase, status and program
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      phase_q <= PHASE_INIT;
      seen_busy_q <= 1'b0;
      job_q <= '0;
      k_q <= 4'd4;
      l_q <= 3'd4;
      status_q <= DSA_ST_OK;
      detail_q <= '0;
      iter_q <= '0;
      kappa_q <= '0;
      flag_q <= 1'b0;
      pc_q <= '0;
      ir_valid_q <= 1'b0;
      ir_q <= '0;
      x_q <= '0;
      pi_q <= '0;
      pj_q <= '0;
      pe_q <= '0;
      si_q <= '0;
      sj_q <= '0;
      se_q <= '0;
      sample_done_q <= 1'b0;
      scratch_q <= 1'b0;
    end else begin
      // check results gather until the decision that reads them
      if (check_fail && phase_q == PHASE_RUN) flag_q <= 1'b1;

      // an abort before the status cycle decides the status, whatever ended the job before it
      if (abort_request && (phase_q == PHASE_ABORT || phase_q == PHASE_SCRUB ||
                            phase_q == PHASE_SCRUB_WAIT)) begin
        status_q <= DSA_ST_ABORTED;
        detail_q <= '0;
      end

      case (phase_q)
        PHASE_INIT: begin
          seen_busy_q <= seen_busy_q || scrub_busy;
          if (seen_busy_q && !scrub_busy) phase_q <= PHASE_IDLE;
        end

        PHASE_IDLE: begin
          if (start) begin
            job_q <= job;
            k_q <= dsa_k(job.pset);
            l_q <= dsa_l(job.pset);
            detail_q <= '0;
            iter_q <= '0;
            kappa_q <= '0;
            flag_q <= 1'b0;
            pc_q <= '0;
            ir_valid_q <= 1'b0;
            x_q <= '0;
            status_q <= DSA_ST_OK;
            phase_q <= PHASE_RUN;
          end
        end

        PHASE_RUN, PHASE_FINISH: begin
          if (abort_now) begin
            phase_q <= PHASE_ABORT;
            ir_valid_q <= 1'b0;
            if (abort_request) begin
              status_q <= DSA_ST_ABORTED;
            end else begin
              status_q <= DSA_ST_BUS_ERROR;
              detail_q <= dma_err_code;
            end
          end else if (phase_q == PHASE_FINISH) begin
            if (drained) phase_q <= PHASE_SCRUB;
          end else if (job_q.cfg_error != DSA_CFG_OK) begin
            // a refused job reads nothing: no instruction has been fetched yet
            status_q <= DSA_ST_CONFIG_ERROR;
            detail_q <= job_q.cfg_error;
            phase_q  <= PHASE_SCRUB;
          end else if (!ir_valid_q) begin
            ir_q <= decoded;
            ir_valid_q <= 1'b1;
          end else if (advance) begin
            ir_valid_q <= 1'b0;
            pc_q <= pc_q + 1'b1;
            if (executes) begin
              if (ir_q.scratch) scratch_q <= !scratch_q;

              // sample walk, two entries ahead of the matrix walk
              if (ir_q.walk) begin
                se_q <= se_q + 1'b1;
                if (walk_last) begin
                  sample_done_q <= 1'b1;
                end else if (sj_q == l_q - 1'b1) begin
                  si_q <= si_q + 1'b1;
                  sj_q <= '0;
                end else begin
                  sj_q <= sj_q + 1'b1;
                end
              end

              case (ir_q.kind)
                KIND_CHECK: begin
                  flag_q <= 1'b0;
                  if (flag_q) begin
                    phase_q  <= PHASE_ABORT;
                    status_q <= DSA_ST_SK_INVALID;
                  end
                end
                KIND_ITERATE: begin
                  iter_q <= iter_q + 1'b1;
                  flag_q <= 1'b0;
                  x_q <= '0;
                  pi_q <= '0;
                  pj_q <= '0;
                  pe_q <= '0;
                  si_q <= '0;
                  sj_q <= '0;
                  se_q <= '0;
                  sample_done_q <= 1'b0;
                end
                KIND_DECIDE: begin
                  if (flag_q) begin
                    if (iter_q >= job_q.loop_limit) begin
                      phase_q  <= PHASE_FINISH;
                      status_q <= DSA_ST_LOOP_LIMIT;
                    end else begin
                      kappa_q <= kappa_q + 16'(l_q);
                      pc_q <= ir_q.target;
                    end
                  end
                end
                KIND_LOOP: begin
                  if (ir_q.loop == LOOP_MATRIX) begin
                    if (matrix_last) begin
                      pi_q <= '0;
                      pj_q <= '0;
                      pe_q <= '0;
                    end else begin
                      pc_q <= ir_q.target;
                      pe_q <= pe_q + 1'b1;
                      if (pj_q == l_q - 1'b1) begin
                        pi_q <= pi_q + 1'b1;
                        pj_q <= '0;
                      end else begin
                        pj_q <= pj_q + 1'b1;
                      end
                    end
                  end else if (loop_more) begin
                    x_q  <= x_q + 1'b1;
                    pc_q <= ir_q.target;
                  end else begin
                    x_q <= '0;
                  end
                end
                KIND_END: phase_q <= PHASE_FINISH;
                default:  ;
              endcase
            end
          end
        end

        PHASE_ABORT: begin
          if (empty[QUEUE_POLY] && empty[QUEUE_CODEC] && empty[QUEUE_KECCAK] &&
              empty[QUEUE_SAMPLER] && dma_idle) begin
            phase_q <= PHASE_SCRUB;
          end
        end

        PHASE_SCRUB: begin
          seen_busy_q <= scrub_busy;
          phase_q <= PHASE_SCRUB_WAIT;
        end

        PHASE_SCRUB_WAIT: begin
          seen_busy_q <= seen_busy_q || scrub_busy;
          if (seen_busy_q && !scrub_busy) phase_q <= PHASE_DONE;
        end

        default: phase_q <= PHASE_IDLE;
      endcase
    end
  end

  // dma commands, dropped by an abort
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_valid_q <= 1'b0;
      rd_addr_q <= '0;
      rd_len_q <= '0;
      rd_prefix_q <= 1'b0;
      rd_prefix_data_q <= '0;
      rd_last_q <= 1'b0;
      wr_valid_q <= 1'b0;
      wr_done_q <= 1'b0;
    end else if (abort_now || phase_q == PHASE_ABORT) begin
      rd_valid_q <= 1'b0;
      wr_valid_q <= 1'b0;
    end else begin
      if (executes && ir_q.kind == KIND_READ) begin
        rd_valid_q <= 1'b1;
        rd_addr_q <= ir_q.address;
        rd_len_q <= ir_q.length;
        rd_prefix_q <= ir_q.prefix;
        rd_prefix_data_q <= ir_q.prefix_data;
        rd_last_q <= ir_q.read_last;
      end else if (rd_ready) begin
        rd_valid_q <= 1'b0;
      end
      if (sigma_start) begin
        wr_valid_q <= 1'b1;
        wr_done_q  <= 1'b0;
      end else begin
        if (wr_ready) wr_valid_q <= 1'b0;
        if (wr_done) wr_done_q <= 1'b1;
      end
    end
  end

endmodule
