interface dpq_dmacmd_if;
  import dpq_pkg::*;

  logic               valid;
  logic               ready;
  logic [ ADDR_W-1:0] addr;
  logic [  LEN_W-1:0] len;
  logic [QUEUE_W-1:0] queue;

  modport req(output valid, output addr, output len, output queue, input ready);
  modport eng(input valid, input addr, input len, input queue, output ready);
  modport mon(input valid, input addr, input len, input queue, input ready);
endinterface
