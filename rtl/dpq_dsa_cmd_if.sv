interface dpq_dsa_cmd_if;
  import dpq_dsa_pkg::*;

  logic     valid;
  logic     ready;
  dsa_cmd_t cmd;
  logic     done;
  logic     flag;
  logic     abort;

  modport seq(output valid, output cmd, output abort, input ready, input done, input flag);
  modport unit(input valid, input cmd, input abort, output ready, output done, output flag);
  modport mon(input valid, input cmd, input abort, input ready, input done, input flag);
endinterface
