interface dpq_bind_if;
  import dpq_pkg::*;

  logic                  valid;
  logic                  ready;
  logic [KEY_SLOT_W-1:0] slot;
  logic [   QUEUE_W-1:0] queue;
  logic                  attach;

  logic [KEY_SLOT_W-1:0] info_slot;
  logic [   QUEUE_W-1:0] info_owner;
  logic                  info_bound;
  logic                  info_full;
  logic [     GEN_W-1:0] info_gen;
  logic                  init_done;

  modport regs(
      output valid,
      output slot,
      output queue,
      output attach,
      output info_slot,
      input ready,
      input info_owner,
      input info_bound,
      input info_full,
      input info_gen,
      input init_done
  );
  modport store(
      input valid,
      input slot,
      input queue,
      input attach,
      input info_slot,
      output ready,
      output info_owner,
      output info_bound,
      output info_full,
      output info_gen,
      output init_done
  );
endinterface
