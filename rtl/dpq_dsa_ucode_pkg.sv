package dpq_dsa_ucode_pkg;
  import dpq_dsa_pkg::*;

  localparam int unsigned LEN_W = dpq_pkg::LEN_W;
  localparam int unsigned STREAM_W = dpq_pkg::STREAM_W;
  localparam int unsigned STREAM_BYTES_W = dpq_pkg::STREAM_BYTES_W;

  // seed registers, 64-bit words
  localparam int unsigned FIELDS = 7;
  localparam int unsigned SEED_WORDS = 44;
  localparam int unsigned SEED_WORD_W = 6;
  localparam int unsigned SEED_COUNT_W = 5;
  typedef logic [SEED_WORD_W-1:0] seed_word_t;

  // rho, K, rnd and mu sit back to back so that the rho'' input K || rnd || mu is one run of words
  function automatic seed_word_t field_base(dsa_seed_e field);
    case (field)
      DSA_SEED_RHO:   return 6'd0;
      DSA_SEED_K:     return 6'd4;
      DSA_SEED_RND:   return 6'd8;
      DSA_SEED_MU:    return 6'd12;
      DSA_SEED_TR:    return 6'd20;
      DSA_SEED_RHOPP: return 6'd28;
      default:        return 6'd36;
    endcase
  endfunction

  function automatic logic [SEED_COUNT_W-1:0] field_words(dsa_seed_e field, dsa_pset_e pset);
    case (field)
      DSA_SEED_RHO, DSA_SEED_K, DSA_SEED_RND: return 5'd4;
      DSA_SEED_CTILDE: return SEED_COUNT_W'(dsa_ctilde_bytes(pset) >> 3);
      default: return 5'd8;
    endcase
  endfunction

  // scoreboard resources: every slot, then every seed field
  localparam int unsigned RESOURCES = DSA_SLOTS + FIELDS;
  localparam int unsigned RES_FIELD = DSA_SLOTS;
  typedef logic [RESOURCES-1:0] resources_t;
  typedef logic [FIELDS-1:0] fields_t;

  typedef struct packed {
    logic [2:0]                 valid;
    logic [2:0][DSA_SLOT_W-1:0] slot;
    fields_t                    fields;
  } reads_t;

  typedef struct packed {
    logic [1:0]                 valid;
    logic [1:0][DSA_SLOT_W-1:0] slot;
    fields_t                    fields;
  } writes_t;

  typedef struct packed {
    reads_t  reads;
    writes_t writes;
  } usage_t;

  function automatic resources_t slot_bit(logic [DSA_SLOT_W-1:0] slot);
    resources_t mask;
    mask = '0;
    for (int index = 0; index < DSA_SLOTS; index++) begin
      if (slot == DSA_SLOT_W'(index)) mask[index] = 1'b1;
    end
    return mask;
  endfunction

  function automatic resources_t read_mask(reads_t reads);
    resources_t mask;
    mask = '0;
    for (int port = 0; port < 3; port++) begin
      if (reads.valid[port]) mask = mask | slot_bit(reads.slot[port]);
    end
    mask[RES_FIELD+:FIELDS] = reads.fields;
    return mask;
  endfunction

  function automatic resources_t write_mask(writes_t writes);
    resources_t mask;
    mask = '0;
    for (int port = 0; port < 2; port++) begin
      if (writes.valid[port]) mask = mask | slot_bit(writes.slot[port]);
    end
    mask[RES_FIELD+:FIELDS] = writes.fields;
    return mask;
  endfunction

  // command queues, one per unit and one for each stream the sequencer moves itself
  localparam int unsigned QUEUES = 6;
  typedef enum logic [2:0] {
    QUEUE_POLY    = 3'd0,
    QUEUE_CODEC   = 3'd1,
    QUEUE_KECCAK  = 3'd2,
    QUEUE_SAMPLER = 3'd3,
    QUEUE_READ    = 3'd4,
    QUEUE_DRBG    = 3'd5
  } queue_e;

  localparam int unsigned POLY_DEPTH = 8;
  localparam int unsigned CODEC_DEPTH = 4;
  localparam int unsigned KECCAK_DEPTH = 4;
  localparam int unsigned SAMPLER_DEPTH = 4;
  localparam int unsigned READ_DEPTH = 4;
  localparam int unsigned DRBG_DEPTH = 2;

  // one sponge: its absorb starts with a run of seed words, then may take a stream up to its last
  typedef enum logic [1:0] {
    FOLLOW_NONE  = 2'd0,
    FOLLOW_DMA   = 2'd1,
    FOLLOW_CODEC = 2'd2
  } follow_e;

  typedef struct packed {
    seed_word_t              seed_word;
    logic [SEED_COUNT_W-1:0] seed_words;
    logic                    suffix;
    logic [15:0]             suffix_data;
    logic                    seed_last;
    follow_e                 follow;
    logic                    to_sampler;
    seed_word_t              squeeze_word;
  } kec_route_t;

  typedef struct packed {
    dpq_pkg::kec_op_e op;
    logic [LEN_W-1:0] len;
    kec_route_t       route;
  } kec_job_t;

  // where the next run of DMA read beats goes
  typedef enum logic [1:0] {
    READ_TO_SEED   = 2'd0,
    READ_TO_CODEC  = 2'd1,
    READ_TO_ABSORB = 2'd2
  } read_dest_e;

  localparam int unsigned ROUTE_BEAT_W = 7;

  typedef struct packed {
    read_dest_e              dest;
    logic [ROUTE_BEAT_W-1:0] beats;
    seed_word_t              word;
  } read_route_t;

  localparam int unsigned CMD_W = $bits(dsa_cmd_t);
  localparam int unsigned JOB_W = $bits(kec_job_t);
  localparam int unsigned ROUTE_W = $bits(read_route_t);

  // slot map: bits [1:0] of a slot are its column. Every MAC triple, every MUL pair and the HINT
  // triple use three different columns, so their quads always fall in different bank pairs.
  //   column 0: y 0-6, t0 0-4
  //   column 1: s1 0-6, t0 5-6, matrix buffers 0-1, which hold cs2 once the matrix is done
  //   column 2: s2 0-7, t0 7, matrix buffers 2-3, which hold ct0 once the matrix is done
  //   column 3: c, w 0-7, NTT scratch
  localparam logic [DSA_SLOT_W-1:0] SLOT_C = 6'd3;

  function automatic logic [DSA_SLOT_W-1:0] slot_y(logic [2:0] index);
    return {1'b0, index, 2'd0};
  endfunction

  function automatic logic [DSA_SLOT_W-1:0] slot_s1(logic [2:0] index);
    return {1'b0, index, 2'd1};
  endfunction

  function automatic logic [DSA_SLOT_W-1:0] slot_s2(logic [2:0] index);
    return {1'b0, index, 2'd2};
  endfunction

  function automatic logic [DSA_SLOT_W-1:0] slot_w(logic [2:0] index);
    return {4'(index) + 4'd1, 2'd3};
  endfunction

  function automatic logic [DSA_SLOT_W-1:0] slot_t0(logic [2:0] index);
    case (index)
      3'd0: return 6'd28;
      3'd1: return 6'd32;
      3'd2: return 6'd36;
      3'd3: return 6'd40;
      3'd4: return 6'd44;
      3'd5: return 6'd29;
      3'd6: return 6'd33;
      default: return 6'd34;
    endcase
  endfunction

  function automatic logic [DSA_SLOT_W-1:0] slot_matrix(logic [1:0] index);
    case (index)
      2'd0: return 6'd37;
      2'd1: return 6'd41;
      2'd2: return 6'd38;
      default: return 6'd42;
    endcase
  endfunction

  function automatic logic [DSA_SLOT_W-1:0] slot_cs2(logic index);
    return index ? 6'd41 : 6'd37;
  endfunction

  function automatic logic [DSA_SLOT_W-1:0] slot_ct0(logic index);
    return index ? 6'd42 : 6'd38;
  endfunction

  function automatic logic [DSA_SLOT_W-1:0] slot_scratch(logic index);
    return index ? 6'd43 : 6'd39;
  endfunction

  // microcode
  localparam int unsigned PC_W = 6;
  typedef logic [PC_W-1:0] pc_t;

  typedef enum logic [3:0] {
    KIND_NOP        = 4'd0,
    KIND_READ       = 4'd1,
    KIND_MOVE       = 4'd2,
    KIND_RANDOM     = 4'd3,
    KIND_CODEC      = 4'd4,
    KIND_POLY       = 4'd5,
    KIND_HASH       = 4'd6,
    KIND_SAMPLE     = 4'd7,
    KIND_SIGMA      = 4'd8,
    KIND_CHECK      = 4'd9,
    KIND_ITERATE    = 4'd10,
    KIND_DECIDE     = 4'd11,
    KIND_WAIT_WRITE = 4'd12,
    KIND_LOOP       = 4'd13,
    KIND_END        = 4'd14
  } kind_e;

  // an instruction runs only where its condition holds, and is skipped otherwise
  typedef enum logic [3:0] {
    COND_ALWAYS      = 4'd0,
    COND_PURE        = 4'd1,
    COND_HASHED      = 4'd2,
    COND_MU          = 4'd3,
    COND_HEDGED      = 4'd4,
    COND_SAMPLE_ROW0 = 4'd5,
    COND_SAMPLE_MORE = 4'd6,
    COND_ROW0        = 4'd7,
    COND_COL0        = 4'd8,
    COND_COL_REST    = 4'd9,
    COND_COL_LAST    = 4'd10,
    COND_NEXT_Z      = 4'd11,
    COND_NEXT_ROW    = 4'd12,
    COND_Z_ROW       = 4'd13
  } cond_e;

  // operands: x is the loop index, the matrix walk (row pi, column pj, entry pe) is read by the
  // multiply-adds and the sample walk (si, sj, se) runs two entries ahead of it
  typedef enum logic [4:0] {
    REF_NONE     = 5'd0,
    REF_S1_X     = 5'd1,
    REF_S1_NEXT  = 5'd2,
    REF_S2_X     = 5'd3,
    REF_S2_NEXT  = 5'd4,
    REF_T0_X     = 5'd5,
    REF_T0_NEXT  = 5'd6,
    REF_Y_X      = 5'd7,
    REF_Y_NEXT   = 5'd8,
    REF_Y_PJ     = 5'd9,
    REF_Y_SJ     = 5'd10,
    REF_W_X      = 5'd11,
    REF_W_PI     = 5'd12,
    REF_MAT_PE   = 5'd13,
    REF_MAT_SE   = 5'd14,
    REF_CS2_X    = 5'd15,
    REF_CS2_NEXT = 5'd16,
    REF_CT0_X    = 5'd17,
    REF_CT0_NEXT = 5'd18,
    REF_C        = 5'd19,
    REF_SCRATCH  = 5'd20
  } ref_e;

  typedef enum logic [1:0] {
    BUFFER_SK  = 2'd0,
    BUFFER_CTX = 2'd1,
    BUFFER_MSG = 2'd2,
    BUFFER_MU  = 2'd3
  } buffer_e;

  typedef enum logic [2:0] {
    LENGTH_NONE   = 3'd0,
    LENGTH_64     = 3'd1,
    LENGTH_MASK   = 3'd2,
    LENGTH_BALL   = 3'd3,
    LENGTH_CTILDE = 3'd4,
    LENGTH_OPEN   = 3'd5,
    LENGTH_ETA    = 3'd6,
    LENGTH_T0     = 3'd7
  } length_e;

  typedef enum logic [1:0] {
    SUFFIX_NONE   = 2'd0,
    SUFFIX_NONCE  = 2'd1,
    SUFFIX_MATRIX = 2'd2
  } suffix_e;

  typedef enum logic [1:0] {
    LOOP_L      = 2'd0,
    LOOP_K      = 2'd1,
    LOOP_MATRIX = 2'd2
  } loop_e;

  typedef struct packed {
    kind_e            kind;
    cond_e            cond;
    logic [3:0]       op;
    ref_e             slot_a;
    ref_e             slot_b;
    ref_e             slot_c;
    buffer_e          buffer;
    dsa_seed_e        first;
    dsa_seed_e        last;
    suffix_e          suffix;
    logic             seed_last;
    follow_e          follow;
    logic             to_sampler;
    dsa_seed_e        squeeze;
    dpq_pkg::kec_op_e hash_op;
    length_e          length;
    logic             walk;
    loop_e            loop;
    pc_t              target;
  } instr_t;

  // instruction builders

  function automatic instr_t blank(kind_e kind, cond_e cond);
    instr_t r;
    r = '0;
    r.kind = kind;
    r.cond = cond;
    r.hash_op = dpq_pkg::KEC_SHAKE256;
    return r;
  endfunction

  function automatic instr_t read_buffer(buffer_e buffer, cond_e cond);
    instr_t r;
    r = blank(KIND_READ, cond);
    r.buffer = buffer;
    return r;
  endfunction

  function automatic instr_t read_to_seed(dsa_seed_e first, dsa_seed_e last, cond_e cond);
    instr_t r;
    r = blank(KIND_MOVE, cond);
    r.first = first;
    r.last = last;
    return r;
  endfunction

  function automatic instr_t codec(dsa_cod_op_e op, ref_e a, ref_e b, ref_e c, length_e length,
                                   cond_e cond);
    instr_t r;
    r = blank(KIND_CODEC, cond);
    r.op = op;
    r.slot_a = a;
    r.slot_b = b;
    r.slot_c = c;
    r.length = length;
    return r;
  endfunction

  function automatic instr_t poly(dsa_poly_op_e op, ref_e a, ref_e b, ref_e c, cond_e cond);
    instr_t r;
    r = blank(KIND_POLY, cond);
    r.op = op;
    r.slot_a = a;
    r.slot_b = b;
    r.slot_c = c;
    return r;
  endfunction

  function automatic instr_t transform(dsa_poly_op_e op, ref_e a, cond_e cond);
    return poly(op, a, REF_SCRATCH, REF_NONE, cond);
  endfunction

  // a hash into a seed field
  function automatic instr_t hash(length_e length, dsa_seed_e first, dsa_seed_e last,
                                  follow_e follow, dsa_seed_e squeeze, cond_e cond);
    instr_t r;
    r = blank(KIND_HASH, cond);
    r.length = length;
    r.first = first;
    r.last = last;
    r.seed_last = follow == FOLLOW_NONE;
    r.follow = follow;
    r.squeeze = squeeze;
    return r;
  endfunction

  // a sponge squeezed into the sampler
  function automatic instr_t sample (dpq_pkg::kec_op_e hash_op, length_e length, dsa_seed_e field,
                                     suffix_e suffix, dsa_smp_op_e op, ref_e c, cond_e cond);
    instr_t r;
    r = blank(KIND_SAMPLE, cond);
    r.hash_op = hash_op;
    r.length = length;
    r.first = field;
    r.last = field;
    r.suffix = suffix;
    r.seed_last = 1'b1;
    r.to_sampler = 1'b1;
    r.op = op;
    r.slot_c = c;
    r.walk = op == DSA_SMP_REJ_NTT;
    return r;
  endfunction

  function automatic instr_t sample_mask();
    return sample (
        dpq_pkg::KEC_SHAKE256,
        LENGTH_MASK,
        DSA_SEED_RHOPP,
        SUFFIX_NONCE,
        DSA_SMP_MASK,
        REF_Y_SJ,
        COND_SAMPLE_ROW0
    );
  endfunction

  function automatic instr_t sample_matrix();
    return sample (
        dpq_pkg::KEC_SHAKE128,
        LENGTH_OPEN,
        DSA_SEED_RHO,
        SUFFIX_MATRIX,
        DSA_SMP_REJ_NTT,
        REF_MAT_SE,
        COND_SAMPLE_MORE
    );
  endfunction

  function automatic instr_t loop_back(loop_e loop, pc_t target);
    instr_t r;
    r = blank(KIND_LOOP, COND_ALWAYS);
    r.loop = loop;
    r.target = target;
    return r;
  endfunction

  function automatic instr_t control(kind_e kind);
    return blank(kind, COND_ALWAYS);
  endfunction

  // program labels
  localparam pc_t PC_UNPACK_S1 = 6'd4;
  localparam pc_t PC_UNPACK_S2 = 6'd7;
  localparam pc_t PC_UNPACK_T0 = 6'd10;
  localparam pc_t PC_ITERATE = 6'd20;
  localparam pc_t PC_MATRIX = 6'd25;
  localparam pc_t PC_ENCODE = 6'd33;
  localparam pc_t PC_Z = 6'd38;
  localparam pc_t PC_HINT = 6'd45;
  localparam pc_t PC_PACK = 6'd54;

  // Sign_internal, FIPS 204 Algorithm 7. The sample walk is issued two matrix entries ahead of
  // the multiply-adds so that the Keccak unit never waits for a multiply-add to be issued.
  function automatic instr_t fetch(pc_t pc);
    case (pc)
      // skDecode, with rho, K and tr to the seed registers, each polynomial to the NTT domain
      // as soon as it is unpacked
      6'd0: return read_buffer(BUFFER_SK, COND_ALWAYS);
      6'd1: return read_to_seed(DSA_SEED_RHO, DSA_SEED_K, COND_ALWAYS);
      6'd2: return read_to_seed(DSA_SEED_TR, DSA_SEED_TR, COND_ALWAYS);
      6'd3: return blank(KIND_RANDOM, COND_HEDGED);
      6'd4: return codec(DSA_COD_UNPACK_ETA, REF_NONE, REF_NONE, REF_S1_X, LENGTH_ETA, COND_ALWAYS);
      6'd5: return transform(DSA_POLY_NTT, REF_S1_X, COND_ALWAYS);
      6'd6: return loop_back(LOOP_L, PC_UNPACK_S1);
      6'd7: return codec(DSA_COD_UNPACK_ETA, REF_NONE, REF_NONE, REF_S2_X, LENGTH_ETA, COND_ALWAYS);
      6'd8: return transform(DSA_POLY_NTT, REF_S2_X, COND_ALWAYS);
      6'd9: return loop_back(LOOP_K, PC_UNPACK_S2);
      6'd10: return codec(DSA_COD_UNPACK_T0, REF_NONE, REF_NONE, REF_T0_X, LENGTH_T0, COND_ALWAYS);
      6'd11: return transform(DSA_POLY_NTT, REF_T0_X, COND_ALWAYS);
      6'd12: return loop_back(LOOP_K, PC_UNPACK_T0);

      // mu and rho''
      6'd13: return read_buffer(BUFFER_CTX, COND_PURE);
      6'd14: return read_buffer(BUFFER_MSG, COND_HASHED);
      6'd15: return read_buffer(BUFFER_MU, COND_MU);
      6'd16: return hash(LENGTH_64, DSA_SEED_TR, DSA_SEED_TR, FOLLOW_DMA, DSA_SEED_MU, COND_HASHED);
      6'd17: return read_to_seed(DSA_SEED_MU, DSA_SEED_MU, COND_MU);
      6'd18:
      return hash(LENGTH_64, DSA_SEED_K, DSA_SEED_MU, FOLLOW_NONE, DSA_SEED_RHOPP, COND_ALWAYS);

      // the sk check waits for the whole setup, so every iteration starts from the same state
      6'd19: return control(KIND_CHECK);

      // iteration: y and the first two matrix entries
      6'd20: return control(KIND_ITERATE);
      6'd21: return sample_mask();
      6'd22: return sample_matrix();
      6'd23: return sample_mask();
      6'd24: return sample_matrix();

      // w-hat = A-hat o NTT(y), one entry a pass
      6'd25: return sample_mask();
      6'd26: return sample_matrix();
      6'd27: return transform(DSA_POLY_NTT, REF_Y_PJ, COND_ROW0);
      6'd28: return poly(DSA_POLY_MUL, REF_MAT_PE, REF_Y_PJ, REF_W_PI, COND_COL0);
      6'd29: return poly(DSA_POLY_MAC, REF_MAT_PE, REF_Y_PJ, REF_W_PI, COND_COL_REST);
      6'd30: return transform(DSA_POLY_INTT, REF_W_PI, COND_COL_LAST);
      6'd31: return loop_back(LOOP_MATRIX, PC_MATRIX);

      // c-tilde, c and c-hat
      6'd32:
      return hash(
          LENGTH_CTILDE, DSA_SEED_MU, DSA_SEED_MU, FOLLOW_CODEC, DSA_SEED_CTILDE, COND_ALWAYS
      );
      6'd33: return codec(DSA_COD_W1_ENCODE, REF_W_X, REF_NONE, REF_NONE, LENGTH_NONE, COND_ALWAYS);
      6'd34: return loop_back(LOOP_K, PC_ENCODE);
      6'd35:
      return sample (
          dpq_pkg::KEC_SHAKE256,
          LENGTH_BALL,
          DSA_SEED_CTILDE,
          SUFFIX_NONE,
          DSA_SMP_BALL,
          REF_C,
          COND_ALWAYS
      );
      6'd36: return transform(DSA_POLY_NTT, REF_C, COND_ALWAYS);

      // z = y + c s1, each inverse NTT one multiply-add behind
      6'd37: return poly(DSA_POLY_MAC, REF_C, REF_S1_X, REF_Y_X, COND_ALWAYS);
      6'd38: return poly(DSA_POLY_MAC, REF_C, REF_S1_NEXT, REF_Y_NEXT, COND_NEXT_Z);
      6'd39: return transform(DSA_POLY_INTT, REF_Y_X, COND_ALWAYS);
      6'd40: return loop_back(LOOP_L, PC_Z);

      // cs2 and ct0 a row ahead of the checks of the row before
      6'd41: return poly(DSA_POLY_MUL, REF_C, REF_S2_X, REF_CS2_X, COND_ALWAYS);
      6'd42: return poly(DSA_POLY_MUL, REF_C, REF_T0_X, REF_CT0_X, COND_ALWAYS);
      6'd43: return transform(DSA_POLY_INTT, REF_CS2_X, COND_ALWAYS);
      6'd44: return transform(DSA_POLY_INTT, REF_CT0_X, COND_ALWAYS);
      6'd45: return poly(DSA_POLY_MUL, REF_C, REF_S2_NEXT, REF_CS2_NEXT, COND_NEXT_ROW);
      6'd46: return poly(DSA_POLY_MUL, REF_C, REF_T0_NEXT, REF_CT0_NEXT, COND_NEXT_ROW);
      6'd47: return transform(DSA_POLY_INTT, REF_CS2_NEXT, COND_NEXT_ROW);
      6'd48: return transform(DSA_POLY_INTT, REF_CT0_NEXT, COND_NEXT_ROW);
      6'd49: return codec(DSA_COD_CHECK_Z, REF_Y_X, REF_NONE, REF_NONE, LENGTH_NONE, COND_Z_ROW);
      6'd50: return codec(DSA_COD_HINT, REF_W_X, REF_CS2_X, REF_CT0_X, LENGTH_NONE, COND_ALWAYS);
      6'd51: return loop_back(LOOP_K, PC_HINT);
      6'd52: begin
        instr_t r;
        r = control(KIND_DECIDE);
        r.target = PC_ITERATE;
        return r;
      end

      // sigma = c-tilde || z || h
      6'd53: return control(KIND_SIGMA);
      6'd54: return codec(DSA_COD_PACK_Z, REF_Y_X, REF_NONE, REF_NONE, LENGTH_NONE, COND_ALWAYS);
      6'd55: return loop_back(LOOP_L, PC_PACK);
      6'd56:
      return codec(DSA_COD_PACK_HINT, REF_NONE, REF_NONE, REF_NONE, LENGTH_NONE, COND_ALWAYS);
      6'd57: return control(KIND_WAIT_WRITE);
      default: return control(KIND_END);
    endcase
  endfunction

  // an instruction decoded against the loop state
  typedef struct packed {
    kind_e                    kind;
    logic                     run;
    logic                     push_a;
    queue_e                   queue_a;
    usage_t                   usage_a;
    logic                     push_b;
    queue_e                   queue_b;
    usage_t                   usage_b;
    dsa_cmd_t                 command;
    kec_job_t                 job;
    read_route_t              route;
    logic                     codec_out;
    logic [DSA_ADDR_W-1:0]    address;
    logic [DSA_MSG_LEN_W-1:0] length;
    logic                     prefix;
    logic [15:0]              prefix_data;
    logic                     read_last;
    logic                     scratch;
    logic                     walk;
    loop_e                    loop;
    pc_t                      target;
  } decoded_t;

endpackage
