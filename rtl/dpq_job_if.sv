interface dpq_job_if;
  import dpq_pkg::*;

  logic                  valid;
  logic                  ctx;
  job_t                  job;
  logic    [NUM_CTX-1:0] ctx_free;
  logic    [NUM_CTX-1:0] abort;
  logic                  end_valid;
  logic                  end_ctx;
  status_e               end_status;
  logic                  init_done;

  modport sched(
      output valid,
      output ctx,
      output job,
      output abort,
      input ctx_free,
      input end_valid,
      input end_ctx,
      input end_status,
      input init_done
  );
  modport seq(
      input valid,
      input ctx,
      input job,
      input abort,
      output ctx_free,
      output end_valid,
      output end_ctx,
      output end_status,
      output init_done
  );
endinterface
