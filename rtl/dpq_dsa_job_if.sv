interface dpq_dsa_job_if;
  import dpq_dsa_pkg::*;

  // register file to sequencer
  logic                         start;
  dsa_job_t                     job;
  logic                         abort;

  // sequencer to register file
  logic                         init_done;
  logic                         busy;
  logic                         done;
  dsa_status_e                  status;
  logic        [           3:0] detail;
  logic        [DSA_ITER_W-1:0] iterations;

  modport regs(
      output start,
      output job,
      output abort,
      input init_done,
      input busy,
      input done,
      input status,
      input detail,
      input iterations
  );
  modport seq(
      input start,
      input job,
      input abort,
      output init_done,
      output busy,
      output done,
      output status,
      output detail,
      output iterations
  );
  modport mon(
      input start,
      input job,
      input abort,
      input init_done,
      input busy,
      input done,
      input status,
      input detail,
      input iterations
  );
endinterface
