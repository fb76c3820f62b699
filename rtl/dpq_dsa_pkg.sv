package dpq_dsa_pkg;

  // ring constants, FIPS 204 section 4
  localparam int unsigned DSA_Q = 8380417;
  localparam int unsigned DSA_N = 256;
  localparam int unsigned DSA_COEF_W = 23;
  localparam int unsigned DSA_D = 13;
  localparam int unsigned DSA_ZETA = 1753;

  // a quad is four coefficients 4i..4i+3 held as two bank words of two coefficients
  localparam int unsigned DSA_QUAD_COEFS = 4;
  localparam int unsigned DSA_QUAD_W = DSA_QUAD_COEFS * DSA_COEF_W;
  localparam int unsigned DSA_WORD_W = 2 * DSA_COEF_W;
  localparam int unsigned DSA_QUADS = DSA_N / DSA_QUAD_COEFS;
  localparam int unsigned DSA_QUAD_IDX_W = 6;

  // scratchpad geometry
  localparam int unsigned DSA_SLOTS = 48;
  localparam int unsigned DSA_SLOT_W = 6;
  localparam int unsigned DSA_BANKS = 8;
  localparam int unsigned DSA_BANK_PAIRS = 4;
  localparam int unsigned DSA_PAIR_W = 2;
  localparam int unsigned DSA_BANK_ROWS = 768;
  localparam int unsigned DSA_ROW_W = 10;
  localparam int unsigned DSA_SPAD_RD_LATENCY = 2;

  typedef logic [DSA_COEF_W-1:0] dsa_coef_t;
  typedef dsa_coef_t [DSA_QUAD_COEFS-1:0] dsa_quad_t;

  // bus widths
  localparam int unsigned DSA_ADDR_W = 40;
  localparam int unsigned DSA_AXI_ID_W = 4;
  localparam int unsigned DSA_AXI_USER_W = 8;
  localparam int unsigned DSA_AXIL_ADDR_W = 12;
  localparam int unsigned DSA_AXIL_DATA_W = 32;
  localparam int unsigned DSA_MSG_LEN_W = 32;
  localparam int unsigned DSA_CTX_LEN_W = 8;
  localparam int unsigned DSA_CYCLE_W = 32;
  localparam int unsigned DSA_ITER_W = 16;
  localparam int unsigned DSA_DRBG_W = 64;
  localparam int unsigned DSA_AXI_MAX_BYTES = 128;
  localparam int unsigned DSA_AXI_MAX_READS = 8;
  localparam logic [DSA_AXI_ID_W-1:0] DSA_ARID = 4'd0;
  localparam logic [DSA_AXI_ID_W-1:0] DSA_AWID = 4'd0;
  localparam logic [3:0] DSA_AXI_CACHE = 4'b0010;
  localparam logic [2:0] DSA_AXI_PROT = 3'b010;
  localparam logic [1:0] DSA_AXI_BURST_INCR = 2'b01;
  localparam logic [1:0] DSA_AXI_RESP_OKAY = 2'b00;
  localparam logic [1:0] DSA_AXI_RESP_SLVERR = 2'b10;
  localparam logic [1:0] DSA_AXI_RESP_DECERR = 2'b11;

  // loop limit: FIPS 204 appendix C floor, and the cap that keeps kappa + r below 2^16 at l = 7
  localparam int unsigned DSA_LOOP_LIMIT_FLOOR = 814;
  localparam int unsigned DSA_LOOP_LIMIT_CAP = 9362;

  // job fields
  typedef enum logic [1:0] {
    DSA_PSET_44  = 2'd0,
    DSA_PSET_65  = 2'd1,
    DSA_PSET_87  = 2'd2,
    DSA_PSET_BAD = 2'd3
  } dsa_pset_e;

  typedef enum logic [1:0] {
    DSA_MODE_PURE = 2'd0,
    DSA_MODE_RAW  = 2'd1,
    DSA_MODE_MU   = 2'd2,
    DSA_MODE_BAD  = 2'd3
  } dsa_mode_e;

  typedef enum logic [7:0] {
    DSA_ST_OK           = 8'd0,
    DSA_ST_CONFIG_ERROR = 8'd1,
    DSA_ST_SK_INVALID   = 8'd2,
    DSA_ST_LOOP_LIMIT   = 8'd3,
    DSA_ST_BUS_ERROR    = 8'd4,
    DSA_ST_ABORTED      = 8'd5
  } dsa_status_e;

  // STATUS.DETAIL of CONFIG_ERROR, the first rule broken in this order
  typedef enum logic [3:0] {
    DSA_CFG_OK        = 4'd0,
    DSA_CFG_PSET      = 4'd1,
    DSA_CFG_MODE      = 4'd2,
    DSA_CFG_CTX_LEN   = 4'd3,
    DSA_CFG_SK_ALIGN  = 4'd4,
    DSA_CFG_MU_ALIGN  = 4'd5,
    DSA_CFG_SIG_ALIGN = 4'd6,
    DSA_CFG_RANGE     = 4'd7
  } dsa_cfg_e;

  // STATUS.DETAIL of BUS_ERROR
  typedef enum logic [3:0] {
    DSA_BUS_NONE         = 4'd0,
    DSA_BUS_READ_SLVERR  = 4'd1,
    DSA_BUS_READ_DECERR  = 4'd2,
    DSA_BUS_WRITE_SLVERR = 4'd3,
    DSA_BUS_WRITE_DECERR = 4'd4
  } dsa_bus_e;

  // job as taken at START
  typedef struct packed {
    dsa_pset_e                 pset;
    dsa_mode_e                 mode;
    logic                      hedged;
    logic [DSA_ADDR_W-1:0]     sk_addr;
    logic [DSA_ADDR_W-1:0]     msg_addr;
    logic [DSA_MSG_LEN_W-1:0]  msg_len;
    logic [DSA_ADDR_W-1:0]     ctx_addr;
    logic [DSA_CTX_LEN_W-1:0]  ctx_len;
    logic [DSA_ADDR_W-1:0]     sig_addr;
    logic [DSA_AXI_USER_W-1:0] stream_id;
    logic [DSA_ITER_W-1:0]     loop_limit;
    dsa_cfg_e                  cfg_error;
  } dsa_job_t;

  // parameter sets, FIPS 204 table 1
  function automatic logic [3:0] dsa_k(dsa_pset_e pset);
    case (pset)
      DSA_PSET_44: return 4'd4;
      DSA_PSET_65: return 4'd6;
      default: return 4'd8;
    endcase
  endfunction

  function automatic logic [2:0] dsa_l(dsa_pset_e pset);
    case (pset)
      DSA_PSET_44: return 3'd4;
      DSA_PSET_65: return 3'd5;
      default: return 3'd7;
    endcase
  endfunction

  function automatic logic [2:0] dsa_eta(dsa_pset_e pset);
    return (pset == DSA_PSET_65) ? 3'd4 : 3'd2;
  endfunction

  function automatic logic [6:0] dsa_tau(dsa_pset_e pset);
    case (pset)
      DSA_PSET_44: return 7'd39;
      DSA_PSET_65: return 7'd49;
      default: return 7'd60;
    endcase
  endfunction

  function automatic logic [8:0] dsa_beta(dsa_pset_e pset);
    case (pset)
      DSA_PSET_44: return 9'd78;
      DSA_PSET_65: return 9'd196;
      default: return 9'd120;
    endcase
  endfunction

  // gamma1 = 2^17 at ML-DSA-44, 2^19 otherwise
  function automatic logic dsa_gamma1_19(dsa_pset_e pset);
    return pset != DSA_PSET_44;
  endfunction

  // gamma2 = (q-1)/88 at ML-DSA-44, (q-1)/32 otherwise
  function automatic logic dsa_gamma2_32(dsa_pset_e pset);
    return pset != DSA_PSET_44;
  endfunction

  localparam int unsigned DSA_GAMMA2_88 = 95232;
  localparam int unsigned DSA_GAMMA2_32 = 261888;

  function automatic logic [6:0] dsa_omega(dsa_pset_e pset);
    case (pset)
      DSA_PSET_44: return 7'd80;
      DSA_PSET_65: return 7'd55;
      default: return 7'd75;
    endcase
  endfunction

  // c-tilde is lambda/4 bytes
  function automatic logic [6:0] dsa_ctilde_bytes(dsa_pset_e pset);
    case (pset)
      DSA_PSET_44: return 7'd32;
      DSA_PSET_65: return 7'd48;
      default: return 7'd64;
    endcase
  endfunction

  function automatic logic [12:0] dsa_sk_bytes(dsa_pset_e pset);
    case (pset)
      DSA_PSET_44: return 13'd2560;
      DSA_PSET_65: return 13'd4032;
      default: return 13'd4896;
    endcase
  endfunction

  function automatic logic [12:0] dsa_sig_bytes(dsa_pset_e pset);
    case (pset)
      DSA_PSET_44: return 13'd2420;
      DSA_PSET_65: return 13'd3309;
      default: return 13'd4627;
    endcase
  endfunction

  // packed polynomial sizes in bytes
  function automatic logic [9:0] dsa_eta_poly_bytes(dsa_pset_e pset);
    return (pset == DSA_PSET_65) ? 10'd128 : 10'd96;
  endfunction

  localparam int unsigned DSA_T0_POLY_BYTES = 416;

  function automatic logic [9:0] dsa_z_poly_bytes(dsa_pset_e pset);
    return (pset == DSA_PSET_44) ? 10'd576 : 10'd640;
  endfunction

  function automatic logic [9:0] dsa_w1_poly_bytes(dsa_pset_e pset);
    return (pset == DSA_PSET_44) ? 10'd192 : 10'd128;
  endfunction

  // sk layout: rho 32, K 32, tr 64, then s1, s2, t0
  localparam int unsigned DSA_SK_RHO_OFFSET = 0;
  localparam int unsigned DSA_SK_K_OFFSET = 32;
  localparam int unsigned DSA_SK_TR_OFFSET = 64;
  localparam int unsigned DSA_SK_S1_OFFSET = 128;
  localparam int unsigned DSA_MU_BYTES = 64;
  localparam int unsigned DSA_RND_BYTES = 32;

  // SampleInBall consumes exactly this many SHAKE256 blocks
  localparam int unsigned DSA_BALL_BLOCKS = 2;
  localparam int unsigned DSA_SHAKE256_RATE = 136;
  localparam int unsigned DSA_SHAKE128_RATE = 168;

  // scratchpad bank map: quad i of slot s sits in bank pair dsa_pair(s, i), banks 2p and 2p+1,
  // at row dsa_row(s, i). Quads 2c and 2c+1, and quads c and c+32, always fall in different pairs.
  function automatic logic [DSA_PAIR_W-1:0] dsa_pair(logic [DSA_SLOT_W-1:0] slot,
                                                     logic [DSA_QUAD_IDX_W-1:0] quad);
    return {quad[1] ^ slot[1], quad[0] ^ quad[5] ^ slot[0]};
  endfunction

  function automatic logic [DSA_ROW_W-1:0] dsa_row(logic [DSA_SLOT_W-1:0] slot,
                                                   logic [DSA_QUAD_IDX_W-1:0] quad);
    return {slot, quad[5:2]};
  endfunction

  // seed register fields
  typedef enum logic [2:0] {
    DSA_SEED_RHO    = 3'd0,
    DSA_SEED_K      = 3'd1,
    DSA_SEED_TR     = 3'd2,
    DSA_SEED_MU     = 3'd3,
    DSA_SEED_RND    = 3'd4,
    DSA_SEED_RHOPP  = 3'd5,
    DSA_SEED_CTILDE = 3'd6
  } dsa_seed_e;

  // unit command encodings
  typedef enum logic [3:0] {
    DSA_POLY_NTT  = 4'd0,
    DSA_POLY_INTT = 4'd1,
    DSA_POLY_MUL  = 4'd2,
    DSA_POLY_MAC  = 4'd3,
    DSA_POLY_ADD  = 4'd4,
    DSA_POLY_SUB  = 4'd5
  } dsa_poly_op_e;

  typedef enum logic [3:0] {
    DSA_SMP_REJ_NTT = 4'd0,
    DSA_SMP_MASK    = 4'd1,
    DSA_SMP_BALL    = 4'd2
  } dsa_smp_op_e;

  typedef enum logic [3:0] {
    DSA_COD_UNPACK_ETA = 4'd0,
    DSA_COD_UNPACK_T0  = 4'd1,
    DSA_COD_W1_ENCODE  = 4'd2,
    DSA_COD_CHECK_Z    = 4'd3,
    DSA_COD_HINT       = 4'd4,
    DSA_COD_PACK_Z     = 4'd5,
    DSA_COD_PACK_HINT  = 4'd6
  } dsa_cod_op_e;

  typedef struct packed {
    logic [3:0]            op;
    dsa_pset_e             pset;
    logic [DSA_SLOT_W-1:0] slot_a;
    logic [DSA_SLOT_W-1:0] slot_b;
    logic [DSA_SLOT_W-1:0] slot_c;
    logic [2:0]            row;
    logic                  first;
    logic                  last;
  } dsa_cmd_t;

  // register map
  localparam logic [11:0] DSA_REG_ID = 12'h000;
  localparam logic [11:0] DSA_REG_CTRL = 12'h004;
  localparam logic [11:0] DSA_REG_STATUS = 12'h008;
  localparam logic [11:0] DSA_REG_JOB = 12'h00C;
  localparam logic [11:0] DSA_REG_SK_ADDR_LO = 12'h010;
  localparam logic [11:0] DSA_REG_SK_ADDR_HI = 12'h014;
  localparam logic [11:0] DSA_REG_MSG_ADDR_LO = 12'h018;
  localparam logic [11:0] DSA_REG_MSG_ADDR_HI = 12'h01C;
  localparam logic [11:0] DSA_REG_MSG_LEN = 12'h020;
  localparam logic [11:0] DSA_REG_CTX_ADDR_LO = 12'h024;
  localparam logic [11:0] DSA_REG_CTX_ADDR_HI = 12'h028;
  localparam logic [11:0] DSA_REG_CTX_LEN = 12'h02C;
  localparam logic [11:0] DSA_REG_SIG_ADDR_LO = 12'h030;
  localparam logic [11:0] DSA_REG_SIG_ADDR_HI = 12'h034;
  localparam logic [11:0] DSA_REG_STREAM_ID = 12'h038;
  localparam logic [11:0] DSA_REG_LOOP_LIMIT = 12'h03C;
  localparam logic [11:0] DSA_REG_ITERATIONS = 12'h040;
  localparam logic [11:0] DSA_REG_CYCLES = 12'h044;
  localparam logic [11:0] DSA_REG_IRQ_STATUS = 12'h048;
  localparam logic [11:0] DSA_REG_IRQ_ENABLE = 12'h04C;
  localparam logic [11:0] DSA_REG_PARAMS = 12'h050;

  localparam logic [31:0] DSA_ID_VALUE = 32'h4453_0100;

  // register fields
  localparam int unsigned DSA_CTRL_START_BIT = 0;
  localparam int unsigned DSA_CTRL_ABORT_BIT = 1;
  localparam int unsigned DSA_STATUS_BUSY_BIT = 0;
  localparam int unsigned DSA_STATUS_INIT_DONE_BIT = 1;
  localparam int unsigned DSA_STATUS_START_IGNORED_BIT = 2;
  localparam int unsigned DSA_STATUS_ENDED_BIT = 3;
  localparam int unsigned DSA_STATUS_CODE_LSB = 8;
  localparam int unsigned DSA_STATUS_DETAIL_LSB = 16;
  localparam int unsigned DSA_JOB_PSET_LSB = 0;
  localparam int unsigned DSA_JOB_MODE_LSB = 4;
  localparam int unsigned DSA_JOB_HEDGED_BIT = 8;
  localparam int unsigned DSA_IRQ_DONE_BIT = 0;
  localparam int unsigned DSA_PARAMS_WIDE_BIT = 0;
  localparam int unsigned DSA_PARAMS_MIN_LOOP_LSB = 16;

endpackage
