interface dpq_key_if;
  import dpq_pkg::*;

  logic                      req_valid;
  logic                      req_ready;
  key_op_e                   req_op;
  logic     [KEY_SLOT_W-1:0] req_slot;
  logic     [   QUEUE_W-1:0] req_queue;
  logic     [     GEN_W-1:0] req_gen;
  logic                      req_need_full;
  logic     [     KEY_W-1:0] req_data;

  logic                      rsp_valid;
  key_rsp_e                  rsp_status;
  logic     [     GEN_W-1:0] rsp_gen;
  logic     [     KEY_W-1:0] rsp_data;

  modport client(
      output req_valid,
      output req_op,
      output req_slot,
      output req_queue,
      output req_gen,
      output req_need_full,
      output req_data,
      input req_ready,
      input rsp_valid,
      input rsp_status,
      input rsp_gen,
      input rsp_data
  );
  modport store(
      input req_valid,
      input req_op,
      input req_slot,
      input req_queue,
      input req_gen,
      input req_need_full,
      input req_data,
      output req_ready,
      output rsp_valid,
      output rsp_status,
      output rsp_gen,
      output rsp_data
  );
  modport mon(
      input req_valid,
      input req_op,
      input req_slot,
      input req_queue,
      input req_gen,
      input req_need_full,
      input req_data,
      input req_ready,
      input rsp_valid,
      input rsp_status,
      input rsp_gen,
      input rsp_data
  );
endinterface
