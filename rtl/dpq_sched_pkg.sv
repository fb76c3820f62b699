package dpq_sched_pkg;
  import dpq_pkg::*;

  localparam int unsigned CHARGE_W = 14;
  localparam int unsigned BUF_ADDR_W = ADDR_W - BUF_ALIGN_BITS;
  localparam int unsigned OP_W = 2;
  localparam int unsigned DESC_BEATS = DESC_BYTES / (STREAM_W / 8);
  localparam int unsigned BEAT_W = $clog2(DESC_BEATS);
  localparam int unsigned FETCH_SLOTS = 4;

  // balances are deficits per unit weight, in 1/840 cycle, 840 being the lcm of weights 1 to 8
  localparam int unsigned WEIGHT_LCM = 840;
  localparam int unsigned SHARE_W = 10;
  localparam int unsigned BALANCE_W = 32;
  localparam int unsigned ORDER_KEY_W = BALANCE_W + 1;
  localparam int unsigned CREDIT_W = QUANTUM_W + SHARE_W;
  localparam int unsigned CORRECT_CYCLES_W = 20;

  // charge of a grant that starts no job, and the estimate of a head that will be refused
  localparam logic [CHARGE_W-1:0] REFUSE_CHARGE = CHARGE_W'(1024);

  // descriptor fields kept from fetch to dispatch
  typedef struct packed {
    logic [OP_W-1:0]       opcode;
    pset_e                 pset;
    logic [TAG_W-1:0]      tag;
    logic [BUF_ADDR_W-1:0] addr0;
    logic [BUF_ADDR_W-1:0] addr1;
    logic [BUF_ADDR_W-1:0] addr2;
  } held_t;

  localparam int unsigned HELD_W = $bits(held_t);

  // head fields the arbiter needs
  typedef struct packed {
    logic                  invalid;
    logic                  key_slot;
    logic                  fence;
    logic [KEY_SLOT_W-1:0] slot;
  } head_t;

  // round robin: the lowest set bit above last, else the lowest set bit
  function automatic logic [MAX_QUEUES-1:0] first_after(logic [MAX_QUEUES-1:0] requests,
                                                        logic [QUEUE_W-1:0] last);
    logic [MAX_QUEUES-1:0] above;
    logic [MAX_QUEUES-1:0] pool;
    above = requests & ~((MAX_QUEUES'(2) << last) - 1'b1);
    pool  = (above != '0) ? above : requests;
    return pool & (~pool + 1'b1);
  endfunction

  function automatic logic [QUEUE_W-1:0] onehot_index(logic [MAX_QUEUES-1:0] onehot);
    logic [QUEUE_W-1:0] index;
    index = '0;
    for (int position = 0; position < MAX_QUEUES; position++) begin
      if (onehot[position]) index = index | QUEUE_W'(position);
    end
    return index;
  endfunction

  // balance units per engine cycle for each weight
  function automatic logic [SHARE_W-1:0] unit_share(logic [WEIGHT_W-1:0] weight);
    case (weight)
      4'd1: return 10'd840;
      4'd2: return 10'd420;
      4'd3: return 10'd280;
      4'd4: return 10'd210;
      4'd5: return 10'd168;
      4'd6: return 10'd140;
      4'd7: return 10'd120;
      default: return 10'd105;
    endcase
  endfunction

  // idle-engine cycle estimates charged at dispatch
  function automatic logic [CHARGE_W-1:0] charge_of(opcode_e opcode, pset_e pset, logic key_slot);
    logic [2:0][CHARGE_W-1:0] table_row;
    case (opcode)
      OP_KEYGEN: table_row = {14'd6000, 14'd4300, 14'd3000};
      OP_ENCAPS: table_row = {14'd7400, 14'd5300, 14'd3700};
      OP_DECAPS:
      table_row = key_slot ? {14'd14000, 14'd10200, 14'd7000} : {14'd10500, 14'd7500, 14'd5000};
      default: table_row = '0;
    endcase
    case (pset)
      PSET_512:  return table_row[0];
      PSET_768:  return table_row[1];
      PSET_1024: return table_row[2];
      default:   return '0;
    endcase
  endfunction

endpackage
