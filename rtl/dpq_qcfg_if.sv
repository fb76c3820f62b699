interface dpq_qcfg_if #(
    parameter int unsigned NUM_QUEUES = 16
);
  import dpq_pkg::*;

  logic [NUM_QUEUES-1:0][     ADDR_W-1:0] desc_base;
  logic [NUM_QUEUES-1:0][     ADDR_W-1:0] cpl_base;
  logic [NUM_QUEUES-1:0][RING_LOG2_W-1:0] ring_log2;
  logic [NUM_QUEUES-1:0]                  enable;
  logic [NUM_QUEUES-1:0]                  force_disable;
  logic [NUM_QUEUES-1:0][   WEIGHT_W-1:0] weight;
  logic [NUM_QUEUES-1:0][      IDX_W-1:0] doorbell;
  logic [ QUANTUM_W-1:0]                  quantum;
  logic [NUM_QUEUES-1:0]                  restart;
  logic [     IDX_W-1:0]                  restart_index;

  logic [NUM_QUEUES-1:0][      IDX_W-1:0] head;
  logic [NUM_QUEUES-1:0]                  busy;
  logic [NUM_QUEUES-1:0]                  halted;
  logic [NUM_QUEUES-1:0][            3:0] halt_code;
  logic [NUM_QUEUES-1:0][      IDX_W-1:0] halt_index;
  logic [NUM_QUEUES-1:0][      IDX_W-1:0] cpl_index;
  logic [NUM_QUEUES-1:0]                  done_pulse;
  logic [NUM_QUEUES-1:0]                  error_pulse;
  logic                                   init_done;

  modport regs(
      output desc_base,
      output cpl_base,
      output ring_log2,
      output enable,
      output force_disable,
      output weight,
      output doorbell,
      output quantum,
      output restart,
      output restart_index,
      input head,
      input busy,
      input halted,
      input halt_code,
      input halt_index,
      input cpl_index,
      input done_pulse,
      input error_pulse,
      input init_done
  );
  modport sched(
      input desc_base,
      input cpl_base,
      input ring_log2,
      input enable,
      input force_disable,
      input weight,
      input doorbell,
      input quantum,
      input restart,
      input restart_index,
      output head,
      output busy,
      output halted,
      output halt_code,
      output halt_index,
      output cpl_index,
      output done_pulse,
      output error_pulse,
      output init_done
  );
  modport cpl(input cpl_base, input ring_log2, input restart, input restart_index);
endinterface
