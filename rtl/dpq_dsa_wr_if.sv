interface dpq_dsa_wr_if;
  import dpq_dsa_pkg::*;

  logic                           valid;
  logic                           ready;
  logic      [    DSA_SLOT_W-1:0] slot;
  logic      [DSA_QUAD_IDX_W-1:0] quad;
  dsa_quad_t                      data;

  modport client(output valid, output slot, output quad, output data, input ready);
  modport spad(input valid, input slot, input quad, input data, output ready);
  modport mon(input valid, input slot, input quad, input data, input ready);
endinterface
