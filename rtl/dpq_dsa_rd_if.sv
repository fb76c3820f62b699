interface dpq_dsa_rd_if;
  import dpq_dsa_pkg::*;

  logic                           req_valid;
  logic                           req_ready;
  logic      [    DSA_SLOT_W-1:0] req_slot;
  logic      [DSA_QUAD_IDX_W-1:0] req_quad;
  logic                           rsp_valid;
  dsa_quad_t                      rsp_data;

  modport client(
      output req_valid,
      output req_slot,
      output req_quad,
      input req_ready,
      input rsp_valid,
      input rsp_data
  );
  modport spad(
      input req_valid,
      input req_slot,
      input req_quad,
      output req_ready,
      output rsp_valid,
      output rsp_data
  );
  modport mon(
      input req_valid,
      input req_slot,
      input req_quad,
      input req_ready,
      input rsp_valid,
      input rsp_data
  );
endinterface
