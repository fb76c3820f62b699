interface dpq_rec_if;
  import dpq_pkg::*;

  logic               valid;
  logic               ready;
  logic [ ADDR_W-1:0] addr;
  logic [QUEUE_W-1:0] queue;
  logic [  REC_W-1:0] data;
  logic               rsp_valid;
  logic               rsp_err;

  modport cpl(
      output valid,
      output addr,
      output queue,
      output data,
      input ready,
      input rsp_valid,
      input rsp_err
  );
  modport eng(
      input valid,
      input addr,
      input queue,
      input data,
      output ready,
      output rsp_valid,
      output rsp_err
  );
endinterface
