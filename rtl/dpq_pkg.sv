package dpq_pkg;

  // ring and polynomial constants
  localparam int unsigned Q = 3329;
  localparam int unsigned N = 256;
  localparam int unsigned COEF_W = 12;
  localparam int unsigned LANES = 4;

  // scratchpad geometry
  localparam int unsigned NUM_CTX = 2;
  localparam int unsigned SLOTS = 24;
  localparam int unsigned SLOT_W = 5;
  localparam int unsigned SADDR_W = 8;
  localparam int unsigned BANKS = 8;
  localparam int unsigned BANK_W = 3;
  localparam int unsigned BANK_ROWS = 768;
  localparam int unsigned ROW_W = 10;
  localparam int unsigned SPAD_RD_LATENCY = 2;

  // bus and queue widths
  localparam int unsigned ADDR_W = 40;
  localparam int unsigned AXI_ID_W = 4;
  localparam int unsigned AXI_USER_W = 5;
  localparam int unsigned AXIL_ADDR_W = 18;
  localparam int unsigned AXIL_DATA_W = 32;
  localparam int unsigned QUEUE_W = 5;
  localparam int unsigned MAX_QUEUES = 32;
  localparam int unsigned KEY_SLOT_W = 7;
  localparam int unsigned MAX_KEY_SLOTS = 128;
  localparam int unsigned GEN_W = 16;
  localparam int unsigned IDX_W = 13;
  localparam int unsigned RING_LOG2_W = 4;
  localparam int unsigned RING_LOG2_MIN = 1;
  localparam int unsigned RING_LOG2_MAX = 12;
  localparam int unsigned CYCLE_W = 32;
  localparam int unsigned DEFICIT_W = 24;
  localparam int unsigned WEIGHT_W = 4;
  localparam int unsigned WEIGHT_MAX = 8;
  localparam int unsigned QUANTUM_W = 16;
  localparam int unsigned QUANTUM_RESET = 512;
  localparam int unsigned LEN_W = 16;
  localparam int unsigned TAG_W = 64;
  localparam int unsigned SEED_W = 256;
  localparam int unsigned KEY_W = 512;
  localparam int unsigned STREAM_W = 64;
  localparam int unsigned STREAM_BYTES_W = 4;
  localparam int unsigned DRBG_W = 64;

  // axi ids
  localparam logic [AXI_ID_W-1:0] ARID_DESC = 4'd0;
  localparam logic [AXI_ID_W-1:0] ARID_CTX0 = 4'd1;
  localparam logic [AXI_ID_W-1:0] ARID_CTX1 = 4'd2;
  localparam logic [AXI_ID_W-1:0] AWID_CTX0 = 4'd1;
  localparam logic [AXI_ID_W-1:0] AWID_CTX1 = 4'd2;
  localparam logic [AXI_ID_W-1:0] AWID_REC = 4'd3;
  localparam int unsigned AXI_MAX_BEATS = 8;
  localparam int unsigned AXI_MAX_READS = 8;
  localparam logic [3:0] AXI_CACHE = 4'b0010;
  localparam logic [2:0] AXI_PROT = 3'b010;
  localparam logic [1:0] AXI_BURST_INCR = 2'b01;
  localparam logic [1:0] AXI_RESP_OKAY = 2'b00;
  localparam logic [1:0] AXI_RESP_SLVERR = 2'b10;
  localparam logic [1:0] AXI_RESP_DECERR = 2'b11;

  typedef enum logic [3:0] {
    OP_NONE   = 4'd0,
    OP_KEYGEN = 4'd1,
    OP_ENCAPS = 4'd2,
    OP_DECAPS = 4'd3
  } opcode_e;

  typedef enum logic [1:0] {
    PSET_512  = 2'd0,
    PSET_768  = 2'd1,
    PSET_1024 = 2'd2,
    PSET_BAD  = 2'd3
  } pset_e;

  typedef enum logic [7:0] {
    ST_OK           = 8'd0,
    ST_DESC_INVALID = 8'd1,
    ST_SLOT_DENIED  = 8'd2,
    ST_SLOT_EMPTY   = 8'd3,
    ST_EK_INVALID   = 8'd4,
    ST_DK_INVALID   = 8'd5,
    ST_BUS_ERROR    = 8'd6,
    ST_ABORTED      = 8'd7
  } status_e;

  typedef enum logic [3:0] {
    HALT_NONE     = 4'd0,
    HALT_DESC_BUS = 4'd1,
    HALT_CPL_BUS  = 4'd2
  } halt_e;

  // descriptor, 64 bytes little endian, bit offsets into the 512-bit image
  localparam int unsigned DESC_BYTES = 64;
  localparam int unsigned DESC_W = 512;
  localparam int unsigned DESC_OPCODE_LSB = 0;
  localparam int unsigned DESC_PSET_LSB = 4;
  localparam int unsigned DESC_KEY_SLOT_BIT = 6;
  localparam int unsigned DESC_FENCE_BIT = 7;
  localparam int unsigned DESC_SLOT_LSB = 8;
  localparam int unsigned DESC_CTRL_RSVD_LSB = 15;
  localparam int unsigned DESC_CTRL_RSVD_W = 17;
  localparam int unsigned DESC_TAG_LSB = 64;
  localparam int unsigned DESC_ADDR0_LSB = 128;
  localparam int unsigned DESC_ADDR1_LSB = 192;
  localparam int unsigned DESC_ADDR2_LSB = 256;
  localparam int unsigned DESC_ADDR_FIELD_W = 64;
  localparam int unsigned BUF_ALIGN_BITS = 4;

  // completion record, 16 bytes little endian
  localparam int unsigned REC_BYTES = 16;
  localparam int unsigned REC_W = 128;
  localparam int unsigned REC_TAG_LSB = 0;
  localparam int unsigned REC_INDEX_LSB = 64;
  localparam int unsigned REC_STATUS_LSB = 80;
  localparam int unsigned REC_PHASE_BIT = 88;
  localparam int unsigned REC_CYCLES_LSB = 96;

  typedef struct packed {
    logic [QUEUE_W-1:0]    queue;
    logic [IDX_W-1:0]      index;
    opcode_e               opcode;
    pset_e                 pset;
    logic                  key_slot;
    logic                  fence;
    logic [KEY_SLOT_W-1:0] slot;
    logic [GEN_W-1:0]      slot_gen;
    logic [TAG_W-1:0]      tag;
    logic [ADDR_W-1:0]     addr0;
    logic [ADDR_W-1:0]     addr1;
    logic [ADDR_W-1:0]     addr2;
  } job_t;

  typedef struct packed {
    logic [QUEUE_W-1:0] queue;
    logic [IDX_W-1:0]   index;
    logic [TAG_W-1:0]   tag;
    status_e            status;
    logic [CYCLE_W-1:0] cycles;
  } rec_t;

  // parameter sets
  function automatic logic [2:0] pset_k(pset_e pset);
    case (pset)
      PSET_512: return 3'd2;
      PSET_768: return 3'd3;
      default:  return 3'd4;
    endcase
  endfunction

  function automatic logic [1:0] pset_eta1(pset_e pset);
    return (pset == PSET_512) ? 2'd3 : 2'd2;
  endfunction

  localparam logic [1:0] ETA2 = 2'd2;

  function automatic logic [3:0] pset_du(pset_e pset);
    return (pset == PSET_1024) ? 4'd11 : 4'd10;
  endfunction

  function automatic logic [3:0] pset_dv(pset_e pset);
    return (pset == PSET_1024) ? 4'd5 : 4'd4;
  endfunction

  // scratchpad bank map
  function automatic logic [BANK_W-1:0] spad_bank(logic [SLOT_W-1:0] slot,
                                                  logic [SADDR_W-1:0] addr);
    return {addr[7] ^ addr[2] ^ slot[2], addr[1] ^ slot[1], addr[0] ^ slot[0]};
  endfunction

  function automatic logic [ROW_W-1:0] spad_row(logic [SLOT_W-1:0] slot, logic [SADDR_W-1:0] addr);
    return {slot, addr[7:3]};
  endfunction

  // fips index to ntt-domain storage address
  function automatic logic [SADDR_W-1:0] ntt_addr(logic [SADDR_W-1:0] index);
    return {index[0], index[7:1]};
  endfunction

  // unit command encodings
  typedef enum logic [3:0] {
    KEC_SHA3_256 = 4'd0,
    KEC_SHA3_512 = 4'd1,
    KEC_SHAKE128 = 4'd2,
    KEC_SHAKE256 = 4'd3
  } kec_op_e;

  typedef enum logic [3:0] {
    SMP_NTT = 4'd0,
    SMP_CBD = 4'd1
  } smp_op_e;

  typedef enum logic [3:0] {
    POLY_NTT         = 4'd0,
    POLY_INTT        = 4'd1,
    POLY_BASEMUL     = 4'd2,
    POLY_BASEMUL_ACC = 4'd3,
    POLY_ADD         = 4'd4,
    POLY_SUB         = 4'd5
  } poly_op_e;

  typedef enum logic [3:0] {
    COD_DECODE     = 4'd0,
    COD_ENCODE     = 4'd1,
    COD_COMPARE    = 4'd2,
    COD_DECOMPRESS = 4'd3
  } cod_op_e;

  typedef struct packed {
    logic [3:0]        op;
    logic              ctx;
    logic [SLOT_W-1:0] slot_a;
    logic [SLOT_W-1:0] slot_b;
    logic [SLOT_W-1:0] slot_c;
    logic              ntt;
    logic              compress;
    logic              check;
    logic [3:0]        d;
    logic [1:0]        eta;
    logic [LEN_W-1:0]  len;
  } cmd_t;

  // key store
  typedef enum logic [1:0] {
    KEY_CHECK  = 2'd0,
    KEY_READ   = 2'd1,
    KEY_COMMIT = 2'd2
  } key_op_e;

  typedef enum logic [1:0] {
    KEY_OK     = 2'd0,
    KEY_DENIED = 2'd1,
    KEY_EMPTY  = 2'd2
  } key_rsp_e;

  // register map, queue page
  localparam logic [11:0] REG_Q_DESC_BASE_LO = 12'h000;
  localparam logic [11:0] REG_Q_DESC_BASE_HI = 12'h004;
  localparam logic [11:0] REG_Q_CPL_BASE_LO = 12'h008;
  localparam logic [11:0] REG_Q_CPL_BASE_HI = 12'h00C;
  localparam logic [11:0] REG_Q_RING_LOG2 = 12'h010;
  localparam logic [11:0] REG_Q_CTRL = 12'h014;
  localparam logic [11:0] REG_Q_DOORBELL = 12'h018;
  localparam logic [11:0] REG_Q_HEAD = 12'h01C;
  localparam logic [11:0] REG_Q_CPL_INDEX = 12'h020;
  localparam logic [11:0] REG_Q_STATUS = 12'h024;
  localparam logic [11:0] REG_Q_RESTART = 12'h028;
  localparam logic [11:0] REG_Q_IRQ_STATUS = 12'h02C;
  localparam logic [11:0] REG_Q_IRQ_ENABLE = 12'h030;
  localparam logic [11:0] REG_Q_ENGINE_STATUS = 12'h034;

  // register map, privileged page
  localparam logic [AXIL_ADDR_W-1:0] PRIV_PAGE = 18'h20000;
  localparam logic [11:0] REG_P_ENGINE_STATUS = 12'h000;
  localparam logic [11:0] REG_P_QUANTUM = 12'h004;
  localparam logic [11:0] REG_P_FORCE_DISABLE = 12'h008;
  localparam logic [11:0] REG_P_SLOT_CMD = 12'h00C;
  localparam logic [11:0] REG_P_PARAMS = 12'h010;
  localparam logic [11:0] REG_P_WEIGHT_BASE = 12'h100;
  localparam logic [11:0] REG_P_SLOT_INFO_BASE = 12'h400;

  // register fields
  localparam int unsigned Q_STATUS_ENABLED_BIT = 0;
  localparam int unsigned Q_STATUS_BUSY_BIT = 1;
  localparam int unsigned Q_STATUS_HALTED_BIT = 2;
  localparam int unsigned Q_STATUS_FORCED_BIT = 3;
  localparam int unsigned Q_STATUS_CODE_LSB = 4;
  localparam int unsigned Q_STATUS_INDEX_LSB = 16;
  localparam int unsigned IRQ_DONE_BIT = 0;
  localparam int unsigned IRQ_ERROR_BIT = 1;
  localparam int unsigned SLOT_CMD_QUEUE_LSB = 8;
  localparam int unsigned SLOT_CMD_BIND_BIT = 16;
  localparam int unsigned SLOT_CMD_BUSY_BIT = 31;
  localparam int unsigned SLOT_INFO_BOUND_BIT = 8;
  localparam int unsigned SLOT_INFO_FULL_BIT = 9;
  localparam int unsigned SLOT_INFO_GEN_LSB = 16;

endpackage
