`ifndef SYNTHESIS
module dpq_dsa_sig_gate_chk
  import dpq_dsa_ucode_pkg::*;
(
    input logic  clk,
    input logic  rst_n,
    input logic  start,
    input logic  done,
    input logic  decide,
    input logic  failed,
    input logic  wr_valid,
    input logic  data_valid,
    input logic  running,
    input logic  scrubbing,
    input logic  quiet,
    input logic  refused,
    input pc_t   pc,
    input logic  ir_valid,
    input kind_e ir_kind,
    input pc_t   ir_target,
    input logic  ir_run,
    input logic  wr_command,
    input logic  sigma_busy,
    input logic  flush
);

  // pc of the accept-or-reject decision; only a reject jumps back before it
  function automatic pc_t decide_pc();
    for (int index = 0; index < 2 ** PC_W; index++) begin
      if (fetch(PC_W'(index)).kind == KIND_DECIDE) return PC_W'(index);
    end
    return '1;
  endfunction

  localparam pc_t DECIDE_PC = decide_pc();

  // accepting decision of the running job, until a reject, its status or the next start
  logic accepted;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      accepted <= 1'b0;
    end else if (start || done) begin
      accepted <= 1'b0;
    end else if (decide) begin
      accepted <= !failed;
    end
  end

  logic gate;
  assign gate = !(wr_valid || data_valid) || accepted;

  // invariants for the induction: the instruction register holds the instruction at pc, the
  // program gets past the decision only by accepting, a refused job ends before its first fetch,
  // and the write path is empty outside a job
  instr_t at_pc;
  logic   program_match;
  logic   past_decision;
  logic   write_held;
  logic   write_clear;

  assign at_pc = fetch(pc);
  assign program_match = !(running && ir_valid) || (ir_kind == at_pc.kind
      && ir_target == at_pc.target && (ir_run || at_pc.cond != COND_ALWAYS));
  assign past_decision = (!running || accepted == (pc > DECIDE_PC))
      && (!(running && refused) || (pc == '0 && !ir_valid));
  assign write_held = (!wr_command || accepted) && (!sigma_busy || accepted);
  assign write_clear = !quiet || (!wr_command && (!sigma_busy || (scrubbing && flush)));

`ifdef FORMAL
  assert_write_accepted :
  assert property (@(posedge clk) !rst_n || gate);

  assert_program_match :
  assert property (@(posedge clk) !rst_n || program_match);

  assert_past_decision :
  assert property (@(posedge clk) !rst_n || past_decision);

  assert_write_held :
  assert property (@(posedge clk) !rst_n || write_held);

  assert_write_clear :
  assert property (@(posedge clk) !rst_n || write_clear);
`else
  assert_write_accepted :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) wr_valid || data_valid |-> accepted)
  else $error("write command or sigma beat without an accepting decision");

  assert_program_match :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) program_match)
  else $error("instruction register differs from the program at pc %0d", pc);

  assert_past_decision :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) past_decision)
  else $error("program past the decision at pc %0d without an accept", pc);

  assert_write_held :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) write_held)
  else $error("sigma write state without an accepting decision");

  assert_write_clear :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) write_clear)
  else $error("sigma write state left over outside a job");
`endif

endmodule

// phase and sigma state names are local to their modules, so they are decoded in those scopes
module dpq_dsa_sig_gate_probe #(
    parameter int unsigned WIDTH = 1
) (
    input logic [WIDTH-1:0] value
);
endmodule

bind dpq_dsa_seq_ctl dpq_dsa_sig_gate_probe #(
    .WIDTH(3)
) u_sig_gate_phase (
    .value({
      phase_q == PHASE_RUN,
      phase_q == PHASE_SCRUB,
      phase_q inside {PHASE_SCRUB, PHASE_SCRUB_WAIT, PHASE_DONE, PHASE_IDLE, PHASE_INIT}
    })
);

bind dpq_dsa_seq_route dpq_dsa_sig_gate_probe u_sig_gate_sigma (.value(sigma_q != SIGMA_IDLE));

bind dpq_dsa_seq dpq_dsa_sig_gate_chk u_sig_gate_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .start     (job.start),
    .done      (job.done),
    .decide    (u_ctl.executes && u_ctl.ir_q.kind == dpq_dsa_ucode_pkg::KIND_DECIDE),
    .failed    (u_ctl.flag_q),
    .wr_valid  (dma.wr_valid),
    .data_valid(dma_wr.valid),
    .running   (u_ctl.u_sig_gate_phase.value[2]),
    .scrubbing (u_ctl.u_sig_gate_phase.value[1]),
    .quiet     (u_ctl.u_sig_gate_phase.value[0]),
    .refused   (u_ctl.job_q.cfg_error != dpq_dsa_pkg::DSA_CFG_OK),
    .pc        (u_ctl.pc_q),
    .ir_valid  (u_ctl.ir_valid_q),
    .ir_kind   (u_ctl.ir_q.kind),
    .ir_target (u_ctl.ir_q.target),
    .ir_run    (u_ctl.ir_q.run),
    .wr_command(u_ctl.wr_valid_q),
    .sigma_busy(u_route.u_sig_gate_sigma.value),
    .flush     (u_ctl.flush_q)
);
`endif
