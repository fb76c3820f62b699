interface dpq_cpl_if #(
    parameter int unsigned NUM_QUEUES = 16
);
  import dpq_pkg::*;

  logic                             valid;
  logic                             ready;
  rec_t                             rec;

  logic [NUM_QUEUES-1:0]            drop;
  logic [NUM_QUEUES-1:0][IDX_W-1:0] cpl_index;
  logic [NUM_QUEUES-1:0]            pending;
  logic [NUM_QUEUES-1:0]            done_pulse;
  logic                             halt_valid;
  logic [   QUEUE_W-1:0]            halt_queue;
  logic [     IDX_W-1:0]            halt_index;

  modport sched(
      output valid,
      output rec,
      output drop,
      input ready,
      input cpl_index,
      input pending,
      input done_pulse,
      input halt_valid,
      input halt_queue,
      input halt_index
  );
  modport cpl(
      input valid,
      input rec,
      input drop,
      output ready,
      output cpl_index,
      output pending,
      output done_pulse,
      output halt_valid,
      output halt_queue,
      output halt_index
  );
endinterface
