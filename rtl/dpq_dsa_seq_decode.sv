module dpq_dsa_seq_decode
  import dpq_dsa_pkg::*;
  import dpq_dsa_ucode_pkg::*;
(
    input  instr_t                        instr,
    input  dsa_pset_e                     pset,
    input  dsa_mode_e                     mode,
    input  logic                          hedged,
    input  logic      [   DSA_ADDR_W-1:0] sk_addr,
    input  logic      [   DSA_ADDR_W-1:0] msg_addr,
    input  logic      [DSA_MSG_LEN_W-1:0] msg_len,
    input  logic      [   DSA_ADDR_W-1:0] ctx_addr,
    input  logic      [DSA_CTX_LEN_W-1:0] ctx_len,
    input  logic      [              3:0] k,
    input  logic      [              2:0] l,
    input  logic      [              2:0] x,
    input  logic      [              2:0] pi,
    input  logic      [              2:0] pj,
    input  logic      [              1:0] pe,
    input  logic      [              2:0] si,
    input  logic      [              2:0] sj,
    input  logic      [              1:0] se,
    input  logic                          sample_done,
    input  logic                          scratch,
    input  logic      [             15:0] kappa,
    output decoded_t                      decoded
);

  logic [2:0] x_next;
  logic [3:0] x_plus;

  assign x_plus = 4'(x) + 4'd1;
  assign x_next = x_plus[2:0];

  function automatic logic [DSA_SLOT_W-1:0] slot_of(ref_e operand);
    case (operand)
      REF_S1_X:     return slot_s1(x);
      REF_S1_NEXT:  return slot_s1(x_next);
      REF_S2_X:     return slot_s2(x);
      REF_S2_NEXT:  return slot_s2(x_next);
      REF_T0_X:     return slot_t0(x);
      REF_T0_NEXT:  return slot_t0(x_next);
      REF_Y_X:      return slot_y(x);
      REF_Y_NEXT:   return slot_y(x_next);
      REF_Y_PJ:     return slot_y(pj);
      REF_Y_SJ:     return slot_y(sj);
      REF_W_X:      return slot_w(x);
      REF_W_PI:     return slot_w(pi);
      REF_MAT_PE:   return slot_matrix(pe);
      REF_MAT_SE:   return slot_matrix(se);
      REF_CS2_X:    return slot_cs2(x[0]);
      REF_CS2_NEXT: return slot_cs2(x_next[0]);
      REF_CT0_X:    return slot_ct0(x[0]);
      REF_CT0_NEXT: return slot_ct0(x_next[0]);
      REF_C:        return SLOT_C;
      REF_SCRATCH:  return slot_scratch(scratch);
      default:      return '0;
    endcase
  endfunction

  function automatic fields_t field_range(dsa_seed_e first, dsa_seed_e last);
    fields_t mask;
    mask = '0;
    for (int field = 0; field < FIELDS; field++) begin
      if (field_base(
              dsa_seed_e'(field)
          ) >= field_base(
              first
          ) && field_base(
              dsa_seed_e'(field)
          ) <= field_base(
              last
          )) begin
        mask[field] = 1'b1;
      end
    end
    return mask;
  endfunction

  function automatic fields_t field_bit(dsa_seed_e field);
    fields_t mask;
    mask = '0;
    mask[field] = 1'b1;
    return mask;
  endfunction

  always_comb begin
    logic                        holds;
    logic     [  DSA_SLOT_W-1:0] slot_a;
    logic     [  DSA_SLOT_W-1:0] slot_b;
    logic     [  DSA_SLOT_W-1:0] slot_c;
    logic     [SEED_COUNT_W-1:0] run_words;
    logic     [            15:0] nonce;
    dsa_cmd_t                    command;
    usage_t                      usage;
    kec_job_t                    sponge;

    // condition
    case (instr.cond)
      COND_PURE:        holds = mode == DSA_MODE_PURE;
      COND_HASHED:      holds = mode != DSA_MODE_MU;
      COND_MU:          holds = mode == DSA_MODE_MU;
      COND_HEDGED:      holds = hedged;
      COND_SAMPLE_ROW0: holds = !sample_done && si == '0;
      COND_SAMPLE_MORE: holds = !sample_done;
      COND_ROW0:        holds = pi == '0;
      COND_COL0:        holds = pj == '0;
      COND_COL_REST:    holds = pj != '0;
      COND_COL_LAST:    holds = pj == l - 1'b1;
      COND_NEXT_Z:      holds = x_plus < 4'(l);
      COND_NEXT_ROW:    holds = x_plus < k;
      COND_Z_ROW:       holds = x < l;
      default:          holds = 1'b1;
    endcase

    slot_a = slot_of(instr.slot_a);
    slot_b = slot_of(instr.slot_b);
    slot_c = slot_of(instr.slot_c);

    // unit command
    command = '0;
    command.op = instr.op;
    command.pset = pset;
    command.slot_a = slot_a;
    command.slot_b = slot_b;
    command.slot_c = slot_c;
    command.row = x;
    command.first = x == '0;
    command.last = x_plus == k;

    // sponge
    run_words = SEED_COUNT_W'(field_base(instr.last) - field_base(instr.first)) +
        field_words(instr.last, pset);
    nonce = kappa + 16'(sj);
    sponge = '0;
    sponge.op = instr.hash_op;
    case (instr.length)
      LENGTH_64:     sponge.len = LEN_W'(64);
      LENGTH_MASK:   sponge.len = LEN_W'(dsa_gamma1_19(pset) ? 640 : 576);
      LENGTH_BALL:   sponge.len = LEN_W'(DSA_BALL_BLOCKS * DSA_SHAKE256_RATE);
      LENGTH_CTILDE: sponge.len = LEN_W'(dsa_ctilde_bytes(pset));
      default:       sponge.len = '0;
    endcase
    sponge.route.seed_word = field_base(instr.first);
    sponge.route.seed_words = run_words;
    sponge.route.suffix = instr.suffix != SUFFIX_NONE;
    sponge.route.suffix_data = (instr.suffix == SUFFIX_NONCE) ? nonce : {5'd0, si, 5'd0, sj};
    sponge.route.seed_last = instr.seed_last;
    sponge.route.follow = instr.follow;
    sponge.route.to_sampler = instr.to_sampler;
    sponge.route.squeeze_word = field_base(instr.squeeze);

    decoded = '0;
    decoded.kind = instr.kind;
    decoded.run = holds;
    decoded.command = command;
    decoded.job = sponge;
    decoded.scratch = instr.slot_b == REF_SCRATCH;
    decoded.walk = instr.walk;
    decoded.loop = instr.loop;
    decoded.target = instr.target;

    case (instr.kind)
      KIND_READ: begin
        decoded.read_last = 1'b1;
        case (instr.buffer)
          BUFFER_SK: begin
            decoded.address = sk_addr;
            decoded.length  = DSA_MSG_LEN_W'(dsa_sk_bytes(pset));
          end
          BUFFER_CTX: begin
            decoded.address = ctx_addr;
            decoded.length = DSA_MSG_LEN_W'(ctx_len);
            decoded.prefix = 1'b1;
            decoded.prefix_data = {ctx_len, 8'h00};
            decoded.read_last = 1'b0;
          end
          BUFFER_MSG: begin
            decoded.address = msg_addr;
            decoded.length  = msg_len;
          end
          default: begin
            decoded.address = msg_addr;
            decoded.length  = DSA_MSG_LEN_W'(DSA_MU_BYTES);
          end
        endcase
      end

      KIND_MOVE: begin
        decoded.push_a = 1'b1;
        decoded.queue_a = QUEUE_READ;
        decoded.usage_a.writes.fields = field_range(instr.first, instr.last);
        decoded.route.dest = READ_TO_SEED;
        decoded.route.beats = ROUTE_BEAT_W'(run_words);
        decoded.route.word = field_base(instr.first);
      end

      KIND_RANDOM: begin
        decoded.push_a = 1'b1;
        decoded.queue_a = QUEUE_DRBG;
        decoded.usage_a.writes.fields = field_bit(DSA_SEED_RND);
      end

      KIND_CODEC: begin
        decoded.push_a = 1'b1;
        decoded.queue_a = QUEUE_CODEC;
        usage = '0;
        case (dsa_cod_op_e'(instr.op))
          DSA_COD_UNPACK_ETA, DSA_COD_UNPACK_T0: begin
            usage.writes.valid[0] = 1'b1;
            usage.writes.slot[0]  = slot_c;
          end
          DSA_COD_HINT: begin
            usage.reads.valid = 3'b111;
            usage.reads.slot  = {slot_c, slot_b, slot_a};
          end
          DSA_COD_PACK_HINT: ;
          default: begin
            usage.reads.valid[0] = 1'b1;
            usage.reads.slot[0]  = slot_a;
          end
        endcase
        decoded.usage_a = usage;
        if (instr.length == LENGTH_ETA || instr.length == LENGTH_T0) begin
          decoded.push_b = 1'b1;
          decoded.queue_b = QUEUE_READ;
          decoded.route.dest = READ_TO_CODEC;
          if (instr.length == LENGTH_T0) begin
            decoded.route.beats = ROUTE_BEAT_W'(DSA_T0_POLY_BYTES / 8);
          end else begin
            decoded.route.beats = ROUTE_BEAT_W'(dsa_eta_poly_bytes(pset) >> 3);
          end
        end
      end

      KIND_POLY: begin
        decoded.push_a = 1'b1;
        decoded.queue_a = QUEUE_POLY;
        usage = '0;
        case (dsa_poly_op_e'(instr.op))
          DSA_POLY_NTT, DSA_POLY_INTT: begin
            usage.reads.valid[0] = 1'b1;
            usage.reads.slot[0]  = slot_a;
            usage.writes.valid   = 2'b11;
            usage.writes.slot    = {slot_b, slot_a};
          end
          DSA_POLY_MAC: begin
            usage.reads.valid     = 3'b111;
            usage.reads.slot      = {slot_c, slot_b, slot_a};
            usage.writes.valid[0] = 1'b1;
            usage.writes.slot[0]  = slot_c;
          end
          default: begin
            usage.reads.valid     = 3'b011;
            usage.reads.slot      = {slot_c, slot_b, slot_a};
            usage.writes.valid[0] = 1'b1;
            usage.writes.slot[0]  = slot_c;
          end
        endcase
        decoded.usage_a = usage;
      end

      KIND_HASH: begin
        decoded.push_a = 1'b1;
        decoded.queue_a = QUEUE_KECCAK;
        decoded.usage_a.reads.fields = field_range(instr.first, instr.last);
        decoded.usage_a.writes.fields = field_bit(instr.squeeze);
        decoded.push_b = instr.follow == FOLLOW_DMA;
        decoded.queue_b = QUEUE_READ;
        decoded.route.dest = READ_TO_ABSORB;
        decoded.codec_out = instr.follow == FOLLOW_CODEC;
      end

      KIND_SAMPLE: begin
        decoded.push_a = 1'b1;
        decoded.queue_a = QUEUE_KECCAK;
        decoded.usage_a.reads.fields = field_range(instr.first, instr.last);
        decoded.push_b = 1'b1;
        decoded.queue_b = QUEUE_SAMPLER;
        decoded.usage_b.writes.valid[0] = 1'b1;
        decoded.usage_b.writes.slot[0] = slot_c;
      end

      default: ;
    endcase
  end

endmodule
