module dpq_dsa_seq_route
  import dpq_dsa_pkg::*;
  import dpq_dsa_ucode_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic flush,
    input logic cut,

    // sponge taken by the Keccak unit, and its end
    input logic       kec_take,
    input kec_route_t kec_job,
    input logic       kec_done,

    // the sampler holds the command that belongs to the running sponge
    input  logic sampler_matched,
    input  logic sampler_armed,
    input  logic smp_stop,
    output logic kec_stop,

    // read runs and DRBG words from their queues
    input  logic        read_valid,
    input  read_route_t read_route,
    output logic        read_take,
    output logic        read_done,
    input  logic        drbg_job,
    output logic        drbg_take,
    output logic        drbg_done,

    // codec output to the sponge, or sigma to the write engine
    input  logic                    codec_to_absorb,
    input  logic                    sigma_start,
    input  logic [SEED_COUNT_W-1:0] sigma_words,
    output logic                    codec_space,
    output logic                    idle,

    // seed registers
    output logic                                          seed_start,
    output seed_word_t                                    seed_word,
    output logic       [  SEED_COUNT_W-1:0]               seed_words,
    output logic                                          seed_suffix,
    output logic       [              15:0]               seed_suffix_data,
    output logic                                          seed_last,
    input  logic                                          seed_valid,
    output logic                                          seed_ready,
    input  logic       [      STREAM_W-1:0]               seed_data,
    input  logic       [STREAM_BYTES_W-1:0]               seed_nbytes,
    input  logic                                          seed_final,
    input  logic                                          seed_end,
    output logic       [               2:0]               write_valid,
    output seed_word_t [               2:0]               write_word,
    output logic       [               2:0][STREAM_W-1:0] write_data,

    // streams
    dpq_stream_if.src kec_absorb,
    dpq_stream_if.snk kec_squeeze,
    dpq_stream_if.src smp_bytes,
    dpq_stream_if.src cod_in,
    dpq_stream_if.snk cod_out,
    dpq_stream_if.snk dma_rd,
    dpq_stream_if.src dma_wr,

    input  logic                  drbg_valid,
    input  logic [DSA_DRBG_W-1:0] drbg_data,
    output logic                  drbg_ready
);

  localparam int unsigned PORT_READ = 0;
  localparam int unsigned PORT_SQUEEZE = 1;
  localparam int unsigned PORT_DRBG = 2;
  localparam int unsigned DRBG_WORDS = DSA_RND_BYTES / 8;
  localparam logic [STREAM_BYTES_W-1:0] FULL_BEAT = STREAM_BYTES_W'(8);

  typedef enum logic [1:0] {
    ABSORB_SEED,
    ABSORB_FOLLOW,
    ABSORB_END
  } absorb_e;

  typedef enum logic [1:0] {
    SIGMA_IDLE,
    SIGMA_SEED,
    SIGMA_CODEC
  } sigma_e;

  // running sponge
  logic                            sponge_q;
  follow_e                         follow_q;
  logic                            to_sampler_q;
  absorb_e                         absorb_q;
  seed_word_t                      squeeze_at_q;

  // read run
  logic                            read_q;
  read_dest_e                      dest_q;
  logic       [  ROUTE_BEAT_W-1:0] read_left_q;
  seed_word_t                      read_at_q;

  // drbg run
  logic                            drbg_q;
  logic       [               1:0] drbg_at_q;

  // codec output run, to the sponge or to the write engine; the challenge and sigma never overlap
  logic                            codec_q;
  logic                            codec_write_q;

  sigma_e                          sigma_q;

  logic                            read_fire;
  logic                            read_final;
  logic                            read_sink_ready;
  logic                            stage_q;
  logic       [      STREAM_W-1:0] stage_data_q;
  logic       [STREAM_BYTES_W-1:0] stage_nbytes_q;
  logic                            stage_last_q;
  logic                            absorb_fire;
  logic                            squeeze_fire;
  logic                            codec_fire;
  logic                            seed_fire;
  logic                            wr_fire;
  logic                            drbg_fire;
  logic                            absorb_from_seed;
  logic                            absorb_from_dma;
  logic                            absorb_from_codec;
  logic                            write_from_seed;
  logic                            write_from_codec;
  logic                            codec_pop;
  logic                            codec_push;
  logic                            live;
  logic                            drain;

  // nothing moves in reset, and an abort drains every source into no sink
  assign live = rst_n && !flush;
  assign drain = rst_n && flush;

  // selections
  assign absorb_from_seed = live && sponge_q && absorb_q == ABSORB_SEED;
  assign absorb_from_dma = live && sponge_q && absorb_q == ABSORB_FOLLOW &&
      follow_q == FOLLOW_DMA && read_q && dest_q == READ_TO_ABSORB;
  assign absorb_from_codec = live && sponge_q && absorb_q == ABSORB_FOLLOW &&
      follow_q == FOLLOW_CODEC && codec_q && !codec_write_q;
  assign write_from_seed = live && sigma_q == SIGMA_SEED;
  assign write_from_codec = live && sigma_q == SIGMA_CODEC && codec_q && codec_write_q;

  // seed reader, shared by the sponge and the sigma write
  assign seed_start = kec_take || sigma_start;
  assign seed_word = sigma_start ? field_base(DSA_SEED_CTILDE) : kec_job.seed_word;
  assign seed_words = sigma_start ? sigma_words : kec_job.seed_words;
  assign seed_suffix = !sigma_start && kec_job.suffix;
  assign seed_suffix_data = kec_job.suffix_data;
  assign seed_last = !sigma_start && kec_job.seed_last;
  assign seed_ready = drain || (absorb_from_seed && kec_absorb.ready) ||
      (write_from_seed && dma_wr.ready);
  assign seed_fire = seed_valid && seed_ready && live;

  // keccak absorb
  always_comb begin
    kec_absorb.valid  = 1'b0;
    kec_absorb.data   = seed_data;
    kec_absorb.nbytes = seed_nbytes;
    kec_absorb.last   = seed_end;
    if (absorb_from_seed) begin
      kec_absorb.valid = seed_valid;
    end else if (absorb_from_dma) begin
      kec_absorb.valid  = stage_q;
      kec_absorb.data   = stage_data_q;
      kec_absorb.nbytes = stage_nbytes_q;
      kec_absorb.last   = stage_last_q;
    end else if (absorb_from_codec) begin
      kec_absorb.valid  = cod_out.valid;
      kec_absorb.data   = cod_out.data;
      kec_absorb.nbytes = cod_out.nbytes;
      kec_absorb.last   = cod_out.last;
    end
  end
  assign absorb_fire = kec_absorb.valid && kec_absorb.ready;

  // keccak squeeze, to the seed registers or the sampler
  assign smp_bytes.valid = live && sponge_q && to_sampler_q && sampler_matched && kec_squeeze.valid;
  assign smp_bytes.data = kec_squeeze.data;
  assign smp_bytes.nbytes = kec_squeeze.nbytes;
  assign smp_bytes.last = kec_squeeze.last;
  assign kec_squeeze.ready = drain || live && (sponge_q && (to_sampler_q ?
      (sampler_matched && smp_bytes.ready) : 1'b1));
  assign squeeze_fire = kec_squeeze.valid && kec_squeeze.ready && live;

  // a stop left over from the sampler's previous command must not end this sponge
  assign kec_stop = live && sponge_q && to_sampler_q && sampler_matched && sampler_armed &&
      smp_stop;

  // dma read runs
  assign read_take = live && !read_q;
  assign read_final = (dest_q == READ_TO_ABSORB) ? stage_last_q : read_left_q == ROUTE_BEAT_W'(1);

  always_comb begin
    case (dest_q)
      READ_TO_SEED:  read_sink_ready = 1'b1;
      READ_TO_CODEC: read_sink_ready = cod_in.ready;
      default:       read_sink_ready = absorb_from_dma && kec_absorb.ready;
    endcase
  end
  assign read_fire = live && read_q && stage_q && read_sink_ready;
  assign read_done = read_fire && read_final;

  // Read beats pass through a register. The DMA engine withdraws an offered beat when a read
  // fails, and the register keeps that from reaching the Keccak unit or the codec before their
  // abort.
  assign dma_rd.ready = drain || (live && (!stage_q || read_fire));

  assign cod_in.valid = live && read_q && dest_q == READ_TO_CODEC && stage_q;
  assign cod_in.data = stage_data_q;
  assign cod_in.nbytes = stage_nbytes_q;
  assign cod_in.last = read_left_q == ROUTE_BEAT_W'(1);

  // codec output
  always_comb begin
    cod_out.ready = drain;
    if (absorb_from_codec) cod_out.ready = kec_absorb.ready;
    else if (write_from_codec) cod_out.ready = dma_wr.ready;
  end
  assign codec_fire  = cod_out.valid && cod_out.ready && live;
  assign codec_pop   = codec_fire && cod_out.last;
  assign codec_push  = codec_to_absorb || sigma_start;
  assign codec_space = !codec_q;

  // sigma to the write engine
  always_comb begin
    dma_wr.valid  = 1'b0;
    dma_wr.data   = seed_data;
    dma_wr.nbytes = FULL_BEAT;
    dma_wr.last   = 1'b0;
    if (write_from_seed) begin
      dma_wr.valid = seed_valid;
    end else if (write_from_codec) begin
      dma_wr.valid  = cod_out.valid;
      dma_wr.data   = cod_out.data;
      dma_wr.nbytes = cod_out.nbytes;
      dma_wr.last   = cod_out.last;
    end
  end
  assign wr_fire = dma_wr.valid && dma_wr.ready;

  // drbg words
  assign drbg_take = live && !drbg_q;
  assign drbg_ready = live && drbg_q && !cut;
  assign drbg_fire = drbg_valid && drbg_ready;
  assign drbg_done = drbg_fire && drbg_at_q == 2'(DRBG_WORDS - 1);

  // seed writes
  assign write_valid[PORT_READ] = read_fire && dest_q == READ_TO_SEED;
  assign write_word[PORT_READ] = read_at_q;
  assign write_data[PORT_READ] = stage_data_q;
  assign write_valid[PORT_SQUEEZE] = squeeze_fire && !to_sampler_q;
  assign write_word[PORT_SQUEEZE] = squeeze_at_q;
  assign write_data[PORT_SQUEEZE] = kec_squeeze.data;
  assign write_valid[PORT_DRBG] = drbg_fire;
  assign write_word[PORT_DRBG] = field_base(DSA_SEED_RND) + SEED_WORD_W'(drbg_at_q);
  assign write_data[PORT_DRBG] = drbg_data;

  assign idle = !read_q && !drbg_q && !codec_q && sigma_q == SIGMA_IDLE;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      sponge_q <= 1'b0;
      follow_q <= FOLLOW_NONE;
      to_sampler_q <= 1'b0;
      absorb_q <= ABSORB_END;
      squeeze_at_q <= '0;
      read_q <= 1'b0;
      stage_q <= 1'b0;
      stage_data_q <= '0;
      stage_nbytes_q <= '0;
      stage_last_q <= 1'b0;
      dest_q <= READ_TO_SEED;
      read_left_q <= '0;
      read_at_q <= '0;
      drbg_q <= 1'b0;
      drbg_at_q <= '0;
      codec_q <= 1'b0;
      codec_write_q <= 1'b0;
      sigma_q <= SIGMA_IDLE;
    end else begin
      // sponge
      if (kec_take) begin
        sponge_q <= 1'b1;
        follow_q <= kec_job.follow;
        to_sampler_q <= kec_job.to_sampler;
        absorb_q <= ABSORB_SEED;
        squeeze_at_q <= kec_job.squeeze_word;
      end else begin
        if (kec_done) sponge_q <= 1'b0;
        if (absorb_fire) begin
          if (absorb_from_seed && seed_final) begin
            absorb_q <= (follow_q == FOLLOW_NONE) ? ABSORB_END : ABSORB_FOLLOW;
          end else if (!absorb_from_seed && kec_absorb.last) begin
            absorb_q <= ABSORB_END;
          end
        end
        if (squeeze_fire) squeeze_at_q <= squeeze_at_q + 1'b1;
      end

      // read stage
      if (dma_rd.valid && dma_rd.ready) begin
        stage_q <= 1'b1;
        stage_data_q <= dma_rd.data;
        stage_nbytes_q <= dma_rd.nbytes;
        stage_last_q <= dma_rd.last;
      end else if (read_fire) begin
        stage_q <= 1'b0;
      end

      // read run
      if (read_take && read_valid) begin
        read_q <= 1'b1;
        dest_q <= read_route.dest;
        read_left_q <= read_route.beats;
        read_at_q <= read_route.word;
      end else if (read_fire) begin
        read_left_q <= read_left_q - 1'b1;
        read_at_q   <= read_at_q + 1'b1;
        if (read_final) read_q <= 1'b0;
      end

      // drbg run
      if (drbg_take && drbg_job) begin
        drbg_q <= 1'b1;
        drbg_at_q <= '0;
      end else if (drbg_fire) begin
        drbg_at_q <= drbg_at_q + 1'b1;
        if (drbg_done) drbg_q <= 1'b0;
      end

      // codec output run
      if (codec_push) begin
        codec_q <= 1'b1;
        codec_write_q <= sigma_start;
      end else if (codec_pop) begin
        codec_q <= 1'b0;
      end

      // sigma
      case (sigma_q)
        SIGMA_SEED: if (seed_fire && seed_final) sigma_q <= SIGMA_CODEC;
        SIGMA_CODEC: if (wr_fire && dma_wr.last) sigma_q <= SIGMA_IDLE;
        default: if (sigma_start) sigma_q <= SIGMA_SEED;
      endcase
    end
  end

endmodule
