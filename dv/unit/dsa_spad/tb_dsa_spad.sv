module tb_dsa_spad;
  import dpq_dsa_pkg::*;

  localparam int unsigned RD_LANES = 6;
  localparam int unsigned WR_LANES = 4;
  localparam int unsigned POLY_RD_LANES = 3;
  localparam int unsigned POLY_WR_LANES = 2;
  localparam int unsigned COD_RD_A = 3;
  localparam int unsigned COD_WR = 2;
  localparam int unsigned SMP_WR = 3;
  localparam int unsigned PAIRS = 4;
  localparam int unsigned SLOTS = 48;
  localparam int unsigned QUADS = 64;
  localparam int unsigned Q = 8380417;
  localparam int unsigned SCRUB_CYCLES = 768;
  localparam int unsigned WATCHDOG_CYCLES = 60000;
  localparam int unsigned POLY_WRITE_LAG = 7;
  localparam int unsigned RANDOM_CYCLES = 6000;

  // ExpandA's SHAKE128 stream brings about 2.24 candidates a cycle, which the sampler must
  // write as they come while the polynomial unit runs
  localparam real SAMPLER_QUADS_PER_CYCLE_MIN = 2.24 / 4.0;

  typedef enum int unsigned {
    AGENT_IDLE,
    AGENT_SEQUENTIAL,
    AGENT_RANDOM,
    AGENT_DIRECT
  } agent_mode_e;

  typedef struct {
    int unsigned lanes;
    int unsigned slot[3];
    int unsigned quad[3];
  } group_t;

  logic clk;
  logic rst_n;
  logic scrub_req;
  logic scrub_busy;
  int unsigned cycle;

  // lanes: polynomial unit reads a, b, c then codec reads a, b, c; polynomial unit writes a, b,
  // then codec write, then sampler write
  logic [RD_LANES-1:0] rd_valid;
  logic [RD_LANES-1:0][DSA_SLOT_W-1:0] rd_slot;
  logic [RD_LANES-1:0][DSA_QUAD_IDX_W-1:0] rd_quad;
  logic [RD_LANES-1:0] rd_ready;
  logic [RD_LANES-1:0] rsp_valid;
  dsa_quad_t [RD_LANES-1:0] rsp_data;
  logic [WR_LANES-1:0] wr_valid;
  logic [WR_LANES-1:0][DSA_SLOT_W-1:0] wr_slot;
  logic [WR_LANES-1:0][DSA_QUAD_IDX_W-1:0] wr_quad;
  dsa_quad_t [WR_LANES-1:0] wr_data;
  logic [WR_LANES-1:0] wr_ready;

  dpq_dsa_rd_if poly_rd_a ();
  dpq_dsa_rd_if poly_rd_b ();
  dpq_dsa_rd_if poly_rd_c ();
  dpq_dsa_rd_if cod_rd_a ();
  dpq_dsa_rd_if cod_rd_b ();
  dpq_dsa_rd_if cod_rd_c ();
  dpq_dsa_wr_if poly_wr_a ();
  dpq_dsa_wr_if poly_wr_b ();
  dpq_dsa_wr_if cod_wr ();
  dpq_dsa_wr_if smp_wr ();

  assign poly_rd_a.req_valid = rd_valid[0];
  assign poly_rd_a.req_slot = rd_slot[0];
  assign poly_rd_a.req_quad = rd_quad[0];
  assign poly_rd_b.req_valid = rd_valid[1];
  assign poly_rd_b.req_slot = rd_slot[1];
  assign poly_rd_b.req_quad = rd_quad[1];
  assign poly_rd_c.req_valid = rd_valid[2];
  assign poly_rd_c.req_slot = rd_slot[2];
  assign poly_rd_c.req_quad = rd_quad[2];
  assign cod_rd_a.req_valid = rd_valid[3];
  assign cod_rd_a.req_slot = rd_slot[3];
  assign cod_rd_a.req_quad = rd_quad[3];
  assign cod_rd_b.req_valid = rd_valid[4];
  assign cod_rd_b.req_slot = rd_slot[4];
  assign cod_rd_b.req_quad = rd_quad[4];
  assign cod_rd_c.req_valid = rd_valid[5];
  assign cod_rd_c.req_slot = rd_slot[5];
  assign cod_rd_c.req_quad = rd_quad[5];
  assign rd_ready = {
    cod_rd_c.req_ready,
    cod_rd_b.req_ready,
    cod_rd_a.req_ready,
    poly_rd_c.req_ready,
    poly_rd_b.req_ready,
    poly_rd_a.req_ready
  };
  assign rsp_valid = {
    cod_rd_c.rsp_valid,
    cod_rd_b.rsp_valid,
    cod_rd_a.rsp_valid,
    poly_rd_c.rsp_valid,
    poly_rd_b.rsp_valid,
    poly_rd_a.rsp_valid
  };
  assign rsp_data = {
    cod_rd_c.rsp_data,
    cod_rd_b.rsp_data,
    cod_rd_a.rsp_data,
    poly_rd_c.rsp_data,
    poly_rd_b.rsp_data,
    poly_rd_a.rsp_data
  };

  assign poly_wr_a.valid = wr_valid[0];
  assign poly_wr_a.slot = wr_slot[0];
  assign poly_wr_a.quad = wr_quad[0];
  assign poly_wr_a.data = wr_data[0];
  assign poly_wr_b.valid = wr_valid[1];
  assign poly_wr_b.slot = wr_slot[1];
  assign poly_wr_b.quad = wr_quad[1];
  assign poly_wr_b.data = wr_data[1];
  assign cod_wr.valid = wr_valid[2];
  assign cod_wr.slot = wr_slot[2];
  assign cod_wr.quad = wr_quad[2];
  assign cod_wr.data = wr_data[2];
  assign smp_wr.valid = wr_valid[3];
  assign smp_wr.slot = wr_slot[3];
  assign smp_wr.quad = wr_quad[3];
  assign smp_wr.data = wr_data[3];
  assign wr_ready = {smp_wr.ready, cod_wr.ready, poly_wr_b.ready, poly_wr_a.ready};

  dpq_dsa_spad u_dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .poly_rd_a (poly_rd_a),
      .poly_rd_b (poly_rd_b),
      .poly_rd_c (poly_rd_c),
      .poly_wr_a (poly_wr_a),
      .poly_wr_b (poly_wr_b),
      .cod_rd_a  (cod_rd_a),
      .cod_rd_b  (cod_rd_b),
      .cod_rd_c  (cod_rd_c),
      .cod_wr    (cod_wr),
      .smp_wr    (smp_wr),
      .scrub_req (scrub_req),
      .scrub_busy(scrub_busy)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $fatal(1, "watchdog: no finish after %0d cycles", cycle);
    end
  end

  // the bank pair map as the storage rules state it, written apart from the package's
  function automatic int unsigned pair_of(int unsigned slot, int unsigned quad);
    int unsigned high;
    int unsigned low;
    high = ((quad / 2) + (slot / 2)) % 2;
    low  = (quad + (quad / 32) + slot) % 2;
    return 2 * high + low;
  endfunction

  function automatic dsa_quad_t random_quad();
    dsa_quad_t quad;
    for (int coef = 0; coef < DSA_QUAD_COEFS; coef++) begin
      case ($urandom_range(
          0, 7
      ))
        0: quad[coef] = DSA_COEF_W'(Q - 1);
        1: quad[coef] = DSA_COEF_W'($urandom_range(1, 3));
        default: quad[coef] = DSA_COEF_W'($urandom_range(0, Q - 1));
      endcase
    end
    return quad;
  endfunction

  // reference memory and the responses it owes, taken one and two cycles ago
  dsa_quad_t model[SLOTS][QUADS];
  logic [RD_LANES-1:0] owed_valid[2];
  dsa_quad_t owed_data[2][RD_LANES];
  int unsigned scrub_left;
  logic expect_busy;

  // stream lane agents
  agent_mode_e rd_mode[RD_LANES];
  agent_mode_e wr_mode[WR_LANES];
  int unsigned rd_agent_slot[RD_LANES];
  int unsigned wr_agent_slot[WR_LANES];
  int unsigned rd_next_quad[RD_LANES];
  int unsigned wr_next_quad[WR_LANES];
  logic [RD_LANES-1:0] rd_taken;
  logic [WR_LANES-1:0] wr_taken;
  int unsigned random_slots;
  int unsigned random_quads;
  int unsigned random_valid_percent;

  // counts
  bit phase_on;
  int unsigned phase_cycles;
  int unsigned phase_rd_takes[RD_LANES];
  int unsigned phase_wr_takes[WR_LANES];
  int unsigned poly_requests;
  int unsigned poly_takes;
  int unsigned responses_checked;
  int unsigned read_meets_write;
  int unsigned stream_refused;
  int unsigned take_cycle_first;
  bit take_watch;

  // expected ready, from the priority rules
  function automatic logic [RD_LANES-1:0] expect_rd_ready(logic open);
    logic [RD_LANES-1:0] ready;
    for (int lane = 0; lane < RD_LANES; lane++) begin
      ready[lane] = open;
      if (lane >= POLY_RD_LANES) begin
        for (int above = 0; above < lane; above++) begin
          if (rd_valid[above] && pair_of(
                  rd_slot[above], rd_quad[above]
              ) == pair_of(
                  rd_slot[lane], rd_quad[lane]
              )) begin
            ready[lane] = 1'b0;
          end
        end
      end
    end
    return ready;
  endfunction

  function automatic logic [WR_LANES-1:0] expect_wr_ready(logic open);
    logic [WR_LANES-1:0] ready;
    for (int lane = 0; lane < WR_LANES; lane++) begin
      ready[lane] = open;
      if (lane >= POLY_WR_LANES) begin
        for (int above = 0; above < lane; above++) begin
          if (wr_valid[above] && pair_of(
                  wr_slot[above], wr_quad[above]
              ) == pair_of(
                  wr_slot[lane], wr_quad[lane]
              )) begin
            ready[lane] = 1'b0;
          end
        end
      end
    end
    return ready;
  endfunction

  function automatic void clear_model();
    for (int slot = 0; slot < SLOTS; slot++) begin
      for (int quad = 0; quad < QUADS; quad++) begin
        model[slot][quad] = '0;
      end
    end
  endfunction

  // monitor: checks every cycle against the model, then applies the cycle's transfers
  always @(posedge clk) begin
    logic [RD_LANES-1:0] rd_take;
    logic [WR_LANES-1:0] wr_take;
    logic [RD_LANES-1:0] rd_expect;
    logic [WR_LANES-1:0] wr_expect;
    logic [RD_LANES-1:0] new_valid;
    dsa_quad_t new_data[RD_LANES];

    if (!rst_n) begin
      if (rd_ready != '0 || wr_ready != '0) begin
        $fatal(1, "cycle %0d: a lane is ready in reset", cycle);
      end
      if (rsp_valid != '0) begin
        $fatal(1, "cycle %0d: a response in reset", cycle);
      end
      if (!scrub_busy) begin
        $fatal(1, "cycle %0d: scrub_busy low in reset", cycle);
      end
      owed_valid[0] = '0;
      owed_valid[1] = '0;
      rd_taken = '0;
      wr_taken = '0;
      scrub_left = SCRUB_CYCLES;
      clear_model();
    end else begin
      // scrub: the request cycle and one cycle a row
      if (scrub_left != 0) begin
        expect_busy = 1'b1;
        scrub_left--;
      end else if (scrub_req) begin
        expect_busy = 1'b1;
        scrub_left  = SCRUB_CYCLES;
      end else begin
        expect_busy = 1'b0;
      end
      if (scrub_busy !== expect_busy) begin
        $fatal(1, "cycle %0d: scrub_busy %b, expected %b", cycle, scrub_busy, expect_busy);
      end

      rd_expect = expect_rd_ready(!expect_busy);
      wr_expect = expect_wr_ready(!expect_busy);
      for (int lane = 0; lane < POLY_RD_LANES; lane++) begin
        if (rd_valid[lane] && !rd_ready[lane] && !expect_busy) begin
          $fatal(1, "cycle %0d: polynomial read lane %0d stalled", cycle, lane);
        end
      end
      for (int lane = 0; lane < POLY_WR_LANES; lane++) begin
        if (wr_valid[lane] && !wr_ready[lane] && !expect_busy) begin
          $fatal(1, "cycle %0d: polynomial write lane %0d stalled", cycle, lane);
        end
      end
      for (int lane = 0; lane < RD_LANES; lane++) begin
        if (rd_valid[lane] && rd_ready[lane] !== rd_expect[lane]) begin
          $fatal(1, "cycle %0d: read lane %0d ready %b, expected %b", cycle, lane, rd_ready[lane],
                 rd_expect[lane]);
        end
      end
      for (int lane = 0; lane < WR_LANES; lane++) begin
        if (wr_valid[lane] && wr_ready[lane] !== wr_expect[lane]) begin
          $fatal(1, "cycle %0d: write lane %0d ready %b, expected %b", cycle, lane, wr_ready[lane],
                 wr_expect[lane]);
        end
      end

      // responses owed from two cycles ago
      for (int lane = 0; lane < RD_LANES; lane++) begin
        if (rsp_valid[lane] !== owed_valid[1][lane]) begin
          $fatal(1, "cycle %0d: read lane %0d rsp_valid %b, expected %b", cycle, lane,
                 rsp_valid[lane], owed_valid[1][lane]);
        end
        if (owed_valid[1][lane]) begin
          if (rsp_data[lane] !== owed_data[1][lane]) begin
            $fatal(1, "cycle %0d: read lane %0d data %h, expected %h", cycle, lane, rsp_data[lane],
                   owed_data[1][lane]);
          end
          responses_checked++;
        end
      end

      // reads see the memory before this cycle's writes
      rd_take = rd_valid & rd_ready;
      wr_take = wr_valid & wr_ready;
      for (int lane = 0; lane < RD_LANES; lane++) begin
        new_valid[lane] = rd_take[lane];
        new_data[lane]  = '0;
        if (rd_take[lane]) begin
          new_data[lane] = model[rd_slot[lane]][rd_quad[lane]];
          for (int writer = 0; writer < WR_LANES; writer++) begin
            if (wr_take[writer] && wr_slot[writer] == rd_slot[lane] &&
                wr_quad[writer] == rd_quad[lane]) begin
              read_meets_write++;
            end
          end
        end
      end
      for (int lane = 0; lane < WR_LANES; lane++) begin
        if (wr_take[lane]) begin
          for (int other = lane + 1; other < WR_LANES; other++) begin
            if (wr_take[other] && wr_slot[other] == wr_slot[lane] &&
                wr_quad[other] == wr_quad[lane]) begin
              $fatal(1, "cycle %0d: two writes of slot %0d quad %0d taken", cycle, wr_slot[lane],
                     wr_quad[lane]);
            end
          end
          model[wr_slot[lane]][wr_quad[lane]] = wr_data[lane];
        end
      end
      if (expect_busy && scrub_left == SCRUB_CYCLES) begin
        clear_model();
      end

      owed_valid[1] = owed_valid[0];
      owed_valid[0] = new_valid;
      for (int lane = 0; lane < RD_LANES; lane++) begin
        owed_data[1][lane] = owed_data[0][lane];
        owed_data[0][lane] = new_data[lane];
      end
      rd_taken = rd_take;
      wr_taken = wr_take;

      // counts
      if (!expect_busy && ((rd_valid[RD_LANES-1:POLY_RD_LANES] & ~rd_ready[RD_LANES-1:POLY_RD_LANES])
          != '0 || (wr_valid[WR_LANES-1:POLY_WR_LANES] & ~wr_ready[WR_LANES-1:POLY_WR_LANES]) != '0))
          begin
        stream_refused++;
      end
      if (take_watch && (rd_take != '0 || wr_take != '0)) begin
        take_cycle_first = cycle;
        take_watch = 1'b0;
      end
      poly_requests += $countones(rd_valid[POLY_RD_LANES-1:0]);
      poly_requests += $countones(wr_valid[POLY_WR_LANES-1:0]);
      poly_takes += $countones(rd_take[POLY_RD_LANES-1:0]);
      poly_takes += $countones(wr_take[POLY_WR_LANES-1:0]);
      if (phase_on) begin
        phase_cycles++;
        for (int lane = 0; lane < RD_LANES; lane++) begin
          phase_rd_takes[lane] += int'(rd_take[lane]);
        end
        for (int lane = 0; lane < WR_LANES; lane++) begin
          phase_wr_takes[lane] += int'(wr_take[lane]);
        end
      end
    end
  end

  // stream agents: a request is held until it is taken
  always @(negedge clk) begin
    for (int lane = POLY_RD_LANES; lane < RD_LANES; lane++) begin
      if (rd_mode[lane] == AGENT_IDLE) begin
        rd_valid[lane] = 1'b0;
      end else if (rd_mode[lane] != AGENT_DIRECT && (!rd_valid[lane] || rd_taken[lane])) begin
        rd_taken[lane] = 1'b0;
        if (rd_mode[lane] == AGENT_SEQUENTIAL) begin
          rd_valid[lane] = 1'b1;
          rd_slot[lane] = DSA_SLOT_W'(rd_agent_slot[lane]);
          rd_quad[lane] = DSA_QUAD_IDX_W'(rd_next_quad[lane]);
          rd_next_quad[lane] = (rd_next_quad[lane] + 1) % QUADS;
        end else begin
          rd_valid[lane] = $urandom_range(0, 99) < random_valid_percent;
          rd_slot[lane]  = DSA_SLOT_W'($urandom_range(0, random_slots - 1));
          rd_quad[lane]  = DSA_QUAD_IDX_W'($urandom_range(0, random_quads - 1));
        end
      end
    end
    for (int lane = POLY_WR_LANES; lane < WR_LANES; lane++) begin
      if (wr_mode[lane] == AGENT_IDLE) begin
        wr_valid[lane] = 1'b0;
      end else if (wr_mode[lane] != AGENT_DIRECT && (!wr_valid[lane] || wr_taken[lane])) begin
        wr_taken[lane] = 1'b0;
        wr_data[lane]  = random_quad();
        if (wr_mode[lane] == AGENT_SEQUENTIAL) begin
          wr_valid[lane] = 1'b1;
          wr_slot[lane] = DSA_SLOT_W'(wr_agent_slot[lane]);
          wr_quad[lane] = DSA_QUAD_IDX_W'(wr_next_quad[lane]);
          wr_next_quad[lane] = (wr_next_quad[lane] + 1) % QUADS;
        end else begin
          wr_valid[lane] = $urandom_range(0, 99) < random_valid_percent;
          wr_slot[lane]  = DSA_SLOT_W'($urandom_range(0, random_slots - 1));
          wr_quad[lane]  = DSA_QUAD_IDX_W'($urandom_range(0, random_quads - 1));
        end
      end
    end
  end

  task automatic agents_idle();
    for (int lane = POLY_RD_LANES; lane < RD_LANES; lane++) begin
      rd_mode[lane] = AGENT_IDLE;
    end
    for (int lane = POLY_WR_LANES; lane < WR_LANES; lane++) begin
      wr_mode[lane] = AGENT_IDLE;
    end
  endtask

  task automatic agents_random(int unsigned slots, int unsigned quads, int unsigned percent);
    random_slots = slots;
    random_quads = quads;
    random_valid_percent = percent;
    for (int lane = POLY_RD_LANES; lane < RD_LANES; lane++) begin
      rd_mode[lane] = AGENT_RANDOM;
    end
    for (int lane = POLY_WR_LANES; lane < WR_LANES; lane++) begin
      wr_mode[lane] = AGENT_RANDOM;
    end
  endtask

  // sampler writes one slot in order, the codec reads three; the codec's write lane stays idle
  task automatic agents_stream(int unsigned sampler_slot, int unsigned codec_a,
                               int unsigned codec_b, int unsigned codec_c);
    rd_mode[COD_RD_A] = AGENT_SEQUENTIAL;
    rd_mode[COD_RD_A+1] = AGENT_SEQUENTIAL;
    rd_mode[COD_RD_A+2] = AGENT_SEQUENTIAL;
    rd_agent_slot[COD_RD_A] = codec_a;
    rd_agent_slot[COD_RD_A+1] = codec_b;
    rd_agent_slot[COD_RD_A+2] = codec_c;
    wr_mode[COD_WR] = AGENT_IDLE;
    wr_mode[SMP_WR] = AGENT_SEQUENTIAL;
    wr_agent_slot[SMP_WR] = sampler_slot;
  endtask

  // polynomial unit driver
  task automatic poly_idle();
    rd_valid[POLY_RD_LANES-1:0] = '0;
    wr_valid[POLY_WR_LANES-1:0] = '0;
  endtask

  task automatic poly_read(int unsigned lane, int unsigned slot, int unsigned quad);
    rd_valid[lane] = 1'b1;
    rd_slot[lane]  = DSA_SLOT_W'(slot);
    rd_quad[lane]  = DSA_QUAD_IDX_W'(quad);
  endtask

  task automatic poly_write(int unsigned lane, int unsigned slot, int unsigned quad);
    wr_valid[lane] = 1'b1;
    wr_slot[lane]  = DSA_SLOT_W'(slot);
    wr_quad[lane]  = DSA_QUAD_IDX_W'(quad);
    wr_data[lane]  = random_quad();
  endtask

  group_t read_groups [$];
  group_t write_groups[$];

  function automatic group_t make_group(int unsigned lanes, int unsigned slot0, int unsigned quad0,
                                        int unsigned slot1, int unsigned quad1, int unsigned slot2,
                                        int unsigned quad2);
    group_t group;
    group.lanes   = lanes;
    group.slot[0] = slot0;
    group.quad[0] = quad0;
    group.slot[1] = slot1;
    group.quad[1] = quad1;
    group.slot[2] = slot2;
    group.quad[2] = quad2;
    return group;
  endfunction

  // forward NTT layers read quads c and c+32 and write 2c and 2c+1, ping-ponging two slots
  function automatic void plan_ntt(int unsigned slot, int unsigned scratch);
    for (int unsigned layer = 0; layer < 8; layer++) begin
      int unsigned source;
      int unsigned target;
      source = (layer % 2 == 0) ? slot : scratch;
      target = (layer % 2 == 0) ? scratch : slot;
      for (int unsigned c = 0; c < 32; c++) begin
        read_groups.push_back(make_group(2, source, c, source, c + 32, 0, 0));
        write_groups.push_back(make_group(2, target, 2 * c, target, 2 * c + 1, 0, 0));
      end
    end
  endfunction

  function automatic void plan_intt(int unsigned slot, int unsigned scratch);
    for (int unsigned layer = 0; layer < 8; layer++) begin
      int unsigned source;
      int unsigned target;
      source = (layer % 2 == 0) ? slot : scratch;
      target = (layer % 2 == 0) ? scratch : slot;
      for (int unsigned c = 0; c < 32; c++) begin
        read_groups.push_back(make_group(2, source, 2 * c, source, 2 * c + 1, 0, 0));
        write_groups.push_back(make_group(2, target, c, target, c + 32, 0, 0));
      end
    end
  endfunction

  function automatic void plan_mac(int unsigned slot_a, int unsigned slot_b, int unsigned slot_c);
    for (int unsigned quad = 0; quad < QUADS; quad++) begin
      read_groups.push_back(make_group(3, slot_a, quad, slot_b, quad, slot_c, quad));
      write_groups.push_back(make_group(1, slot_c, quad, 0, 0, 0, 0));
    end
  endfunction

  function automatic void plan_pointwise(int unsigned slot_a, int unsigned slot_b,
                                         int unsigned slot_c);
    for (int unsigned quad = 0; quad < QUADS; quad++) begin
      read_groups.push_back(make_group(2, slot_a, quad, slot_b, quad, 0, 0));
      write_groups.push_back(make_group(1, slot_c, quad, 0, 0, 0, 0));
    end
  endfunction

  // one read group a cycle, the writes a fixed pipeline later
  task automatic poly_run();
    int unsigned groups;
    groups = read_groups.size();
    for (int unsigned step = 0; step < groups + POLY_WRITE_LAG; step++) begin
      @(negedge clk);
      poly_idle();
      if (step < groups) begin
        for (int unsigned lane = 0; lane < read_groups[step].lanes; lane++) begin
          poly_read(lane, read_groups[step].slot[lane], read_groups[step].quad[lane]);
        end
      end
      if (step >= POLY_WRITE_LAG && step - POLY_WRITE_LAG < write_groups.size()) begin
        for (int unsigned lane = 0; lane < write_groups[step-POLY_WRITE_LAG].lanes; lane++) begin
          poly_write(lane, write_groups[step-POLY_WRITE_LAG].slot[lane],
                     write_groups[step-POLY_WRITE_LAG].quad[lane]);
        end
      end
    end
    @(negedge clk);
    poly_idle();
    read_groups.delete();
    write_groups.delete();
  endtask

  task automatic phase_start();
    phase_cycles = 0;
    poly_requests = 0;
    poly_takes = 0;
    for (int lane = 0; lane < RD_LANES; lane++) begin
      phase_rd_takes[lane] = 0;
    end
    for (int lane = 0; lane < WR_LANES; lane++) begin
      phase_wr_takes[lane] = 0;
    end
    phase_on = 1'b1;
  endtask

  // report the stream rates of a phase and hold the sampler to its floor
  task automatic phase_end(string name, output real sampler_rate);
    real codec_rate[3];
    @(posedge clk);
    phase_on = 1'b0;
    if (poly_takes != poly_requests) begin
      $fatal(1, "%s: %0d of %0d polynomial requests taken", name, poly_takes, poly_requests);
    end
    sampler_rate = real'(phase_wr_takes[SMP_WR]) / real'(phase_cycles);
    for (int lane = 0; lane < 3; lane++) begin
      codec_rate[lane] = real'(phase_rd_takes[COD_RD_A+lane]) / real'(phase_cycles);
    end
    $display(
        "rate %s: %0d cycles, %4d poly requests all taken, sampler %.3f, codec %.3f %.3f %.3f (sum %.3f) quads/cycle",
        name, phase_cycles, poly_requests, sampler_rate, codec_rate[0], codec_rate[1],
        codec_rate[2], codec_rate[0] + codec_rate[1] + codec_rate[2]);
    if (sampler_rate < SAMPLER_QUADS_PER_CYCLE_MIN) begin
      $fatal(1, "%s: sampler rate %.3f below %.3f quads/cycle", name, sampler_rate,
             SAMPLER_QUADS_PER_CYCLE_MIN);
    end
  endtask

  task automatic settle();
    repeat (4) @(negedge clk);
  endtask

  task automatic reset_dut(int unsigned cycles);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic wait_scrub();
    int unsigned waited;
    waited = 0;
    while (scrub_busy) begin
      @(negedge clk);
      waited++;
      if (waited > 2 * SCRUB_CYCLES) begin
        $fatal(1, "scrub did not end after %0d cycles", waited);
      end
    end
  endtask

  task automatic pulse_scrub();
    @(negedge clk);
    scrub_req = 1'b1;
    @(negedge clk);
    scrub_req = 1'b0;
  endtask

  // every quad of every slot, quads c and c+32 a cycle on the polynomial unit's lanes
  task automatic poly_read_all();
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      for (int unsigned c = 0; c < 32; c++) begin
        read_groups.push_back(make_group(2, slot, c, slot, c + 32, 0, 0));
      end
    end
    poly_run();
    settle();
  endtask

  task automatic poly_write_all();
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      for (int unsigned c = 0; c < 32; c++) begin
        write_groups.push_back(make_group(2, slot, 2 * c, slot, 2 * c + 1, 0, 0));
      end
    end
    for (int unsigned step = 0; step < write_groups.size(); step++) begin
      read_groups.push_back(make_group(0, 0, 0, 0, 0, 0, 0));
    end
    poly_run();
    settle();
  endtask

  function automatic int unsigned nonzero_quads();
    int unsigned count;
    count = 0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      for (int quad = 0; quad < QUADS; quad++) begin
        count += int'(model[slot][quad] != '0);
      end
    end
    return count;
  endfunction

  // tests
  task automatic test_reset_scrub();
    int unsigned start;
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    start = cycle;

    // every lane asks from the first cycle after reset and waits for the scrub
    take_watch = 1'b1;
    poly_read(0, 5, 9);
    poly_write(0, 6, 10);
    agents_random(SLOTS, QUADS, 100);
    wait_scrub();
    @(negedge clk);
    poly_idle();
    agents_idle();
    settle();
    if (take_cycle_first != start + SCRUB_CYCLES) begin
      $fatal(1, "reset scrub: first transfer in cycle %0d after reset, expected %0d",
             take_cycle_first - start, SCRUB_CYCLES);
    end
    responses_checked = 0;
    poly_read_all();
    $display("reset scrub: first transfer %0d cycles after reset, %0d reads checked",
             take_cycle_first - start, responses_checked);
  endtask

  task automatic test_fill();
    responses_checked = 0;
    poly_write_all();
    if (nonzero_quads() < SLOTS * QUADS - 4) begin
      $fatal(1, "fill: only %0d quads hold data", nonzero_quads());
    end
    poly_read_all();
    $display("fill: every quad written and read back, %0d reads checked", responses_checked);
  endtask

  task automatic test_streams_under_poly();
    real rate;
    real rate_min;
    rate_min = 1.0;

    agents_stream(2, 3, 4, 7);
    phase_start();
    plan_ntt(0, 1);
    poly_run();
    phase_end("ntt 0/1", rate);
    rate_min = (rate < rate_min) ? rate : rate_min;

    agents_stream(10, 20, 21, 22);
    phase_start();
    plan_ntt(13, 14);
    poly_run();
    phase_end("ntt 13/14", rate);
    rate_min = (rate < rate_min) ? rate : rate_min;

    agents_stream(33, 8, 9, 11);
    phase_start();
    plan_intt(24, 27);
    poly_run();
    phase_end("intt 24/27", rate);
    rate_min = (rate < rate_min) ? rate : rate_min;

    agents_stream(2, 40, 41, 42);
    phase_start();
    plan_intt(46, 47);
    poly_run();
    phase_end("intt 46/47", rate);
    rate_min = (rate < rate_min) ? rate : rate_min;

    // matrix rows: multiply-adds into w-hat while the sampler fills the other matrix buffer
    agents_stream(16, 30, 31, 32);
    phase_start();
    plan_pointwise(4, 5, 6);
    plan_mac(8, 13, 6);
    plan_mac(12, 17, 6);
    plan_mac(24, 37, 6);
    plan_mac(28, 9, 6);
    phase_end_after_run("mac row", rate);
    rate_min = (rate < rate_min) ? rate : rate_min;

    agents_stream(39, 0, 1, 2);
    phase_start();
    plan_mac(44, 45, 46);
    plan_mac(3, 0, 1);
    plan_mac(18, 19, 17);
    phase_end_after_run("mac mixed", rate);
    rate_min = (rate < rate_min) ? rate : rate_min;

    agents_stream(20, 21, 22, 23);
    phase_start();
    plan_pointwise(5, 6, 5);
    plan_pointwise(8, 11, 9);
    phase_end_after_run("pointwise", rate);

    agents_idle();
    settle();
    $display("streams under poly traffic: lowest sampler rate %.3f quads/cycle, floor %.3f",
             rate_min, SAMPLER_QUADS_PER_CYCLE_MIN);
  endtask

  task automatic phase_end_after_run(string name, output real rate);
    poly_run();
    phase_end(name, rate);
  endtask

  // a read and a write of one quad in one cycle return the old value
  task automatic test_read_meets_write();
    int unsigned count_start;
    count_start = read_meets_write;
    rd_mode[COD_RD_A] = AGENT_DIRECT;
    wr_mode[SMP_WR] = AGENT_DIRECT;
    wr_mode[COD_WR] = AGENT_DIRECT;

    @(negedge clk);
    poly_read(0, 7, 5);
    poly_write(0, 7, 5);
    @(negedge clk);
    poly_idle();
    rd_valid[COD_RD_A] = 1'b1;
    rd_slot[COD_RD_A]  = 7;
    rd_quad[COD_RD_A]  = 5;
    poly_write(1, 7, 5);
    @(negedge clk);
    poly_idle();
    poly_read(2, 7, 5);
    rd_valid[COD_RD_A] = 1'b0;
    wr_valid[SMP_WR] = 1'b1;
    wr_slot[SMP_WR] = 7;
    wr_quad[SMP_WR] = 5;
    wr_data[SMP_WR] = random_quad();
    @(negedge clk);
    poly_idle();
    wr_valid[SMP_WR] = 1'b0;
    rd_valid[COD_RD_A] = 1'b1;
    wr_valid[COD_WR] = 1'b1;
    wr_slot[COD_WR] = 7;
    wr_quad[COD_WR] = 5;
    wr_data[COD_WR] = random_quad();
    @(negedge clk);
    rd_valid[COD_RD_A] = 1'b0;
    wr_valid[COD_WR]   = 1'b0;
    poly_read(0, 7, 5);
    @(negedge clk);
    poly_idle();
    agents_idle();
    settle();
    if (read_meets_write - count_start != 4) begin
      $fatal(1, "read meets write: %0d cases seen, expected 4", read_meets_write - count_start);
    end
    $display("read meets write: 4 cases returned the old quad");
  endtask

  // codec reads a > b > c and codec write > sampler write on one free pair
  task automatic test_priority();
    int unsigned count_start;
    rd_mode[COD_RD_A] = AGENT_DIRECT;
    rd_mode[COD_RD_A+1] = AGENT_DIRECT;
    rd_mode[COD_RD_A+2] = AGENT_DIRECT;
    wr_mode[COD_WR] = AGENT_DIRECT;
    wr_mode[SMP_WR] = AGENT_DIRECT;
    count_start = stream_refused;

    // slots 0, 4 and 8 put quad 0 in the same pair
    @(negedge clk);
    for (int lane = 0; lane < 3; lane++) begin
      rd_valid[COD_RD_A+lane] = 1'b1;
      rd_slot[COD_RD_A+lane]  = DSA_SLOT_W'(4 * lane);
      rd_quad[COD_RD_A+lane]  = '0;
    end
    wr_valid[COD_WR] = 1'b1;
    wr_slot[COD_WR]  = 4;
    wr_quad[COD_WR]  = 0;
    wr_data[COD_WR]  = random_quad();
    wr_valid[SMP_WR] = 1'b1;
    wr_slot[SMP_WR]  = 8;
    wr_quad[SMP_WR]  = 0;
    wr_data[SMP_WR]  = random_quad();

    // the polynomial unit takes the pair from all of them
    @(negedge clk);
    if (rd_taken[COD_RD_A+2-:3] != 3'b001 || wr_taken[SMP_WR-:2] != 2'b01) begin
      $fatal(1, "priority: reads taken %b, writes taken %b", rd_taken[COD_RD_A+2-:3],
             wr_taken[SMP_WR-:2]);
    end

    poly_read(1, 12, 0);
    poly_write(0, 12, 0);
    @(negedge clk);
    if (rd_taken[COD_RD_A+2-:3] != '0 || wr_taken[SMP_WR-:2] != '0) begin
      $fatal(1, "priority: stream lanes taken on a pair the polynomial unit uses");
    end
    poly_idle();
    for (int lane = 0; lane < 3; lane++) begin
      rd_valid[COD_RD_A+lane] = 1'b0;
    end
    wr_valid[COD_WR] = 1'b0;
    wr_valid[SMP_WR] = 1'b0;
    agents_idle();
    settle();
    if (stream_refused == count_start) begin
      $fatal(1, "priority: no lane was refused");
    end
    $display("priority: codec rd_a over rd_b over rd_c, codec write over sampler write");
  endtask

  task automatic test_scrub();
    int unsigned held;
    poly_write_all();
    held = nonzero_quads();
    if (held < SLOTS * QUADS - 4) begin
      $fatal(1, "scrub: only %0d quads hold data before the scrub", held);
    end

    // request under stream traffic, and again while the scrub runs
    agents_random(SLOTS, QUADS, 80);
    repeat (20) @(negedge clk);
    scrub_req = 1'b1;
    @(negedge clk);
    scrub_req = 1'b0;
    repeat (300) @(negedge clk);
    pulse_scrub();
    agents_idle();
    wait_scrub();
    settle();
    if (nonzero_quads() != 0) begin
      $fatal(1, "scrub: the model holds data after the scrub");
    end
    responses_checked = 0;
    poly_read_all();
    $display("scrub: %0d quads held data, all %0d read back zero", held, responses_checked);
  endtask

  // reset in the middle of traffic, then an access in the first cycle after it
  task automatic test_reset_traffic(int unsigned reset_cycles);
    int unsigned start;
    agents_random(SLOTS, QUADS, 80);
    plan_ntt(30, 31);
    fork
      poly_run();
      begin
        repeat (100) @(negedge clk);
        rst_n = 1'b0;
        repeat (reset_cycles) @(negedge clk);
        rst_n = 1'b1;
        start = cycle;
        take_watch = 1'b1;
      end
    join
    @(negedge clk);
    poly_read(0, 30, 1);
    poly_read(1, 30, 33);
    poly_write(0, 31, 2);
    wait_scrub();
    @(negedge clk);
    poly_idle();
    agents_idle();
    settle();
    if (take_cycle_first != start + SCRUB_CYCLES) begin
      $fatal(1, "reset in traffic: a transfer %0d cycles after reset", take_cycle_first - start);
    end
    responses_checked = 0;
    poly_read_all();
    $display(
        "reset in traffic (%0d cycles): first transfer %0d cycles after reset, %0d reads checked",
        reset_cycles, take_cycle_first - start, responses_checked);
  endtask

  // random legal polynomial groups against random stream lanes
  task automatic poly_random_cycle(int unsigned slots, int unsigned quads);
    logic [PAIRS-1:0] used;
    poly_idle();
    used = '0;
    for (int unsigned lane = 0; lane < POLY_RD_LANES; lane++) begin
      int unsigned slot;
      int unsigned quad;
      slot = $urandom_range(0, slots - 1);
      quad = $urandom_range(0, quads - 1);
      if ($urandom_range(0, 99) < 60 && !used[pair_of(slot, quad)]) begin
        used[pair_of(slot, quad)] = 1'b1;
        poly_read(lane, slot, quad);
      end
    end
    used = '0;
    for (int unsigned lane = 0; lane < POLY_WR_LANES; lane++) begin
      int unsigned slot;
      int unsigned quad;
      slot = $urandom_range(0, slots - 1);
      quad = $urandom_range(0, quads - 1);
      if ($urandom_range(0, 99) < 50 && !used[pair_of(slot, quad)]) begin
        used[pair_of(slot, quad)] = 1'b1;
        poly_write(lane, slot, quad);
      end
    end
  endtask

  task automatic test_random();
    int unsigned checked_before;
    int unsigned meets_before;
    checked_before = responses_checked;
    meets_before   = read_meets_write;
    for (int unsigned step = 0; step < RANDOM_CYCLES; step++) begin
      int unsigned slots;
      int unsigned quads;
      // dense stretches make lanes meet on one quad
      if ((step / 500) % 2 == 1) begin
        slots = 4;
        quads = 8;
      end else begin
        slots = SLOTS;
        quads = QUADS;
      end
      if (step % 500 == 0) begin
        agents_random(slots, quads, 70);
      end
      @(negedge clk);
      poly_random_cycle(slots, quads);
      scrub_req = (step == 2500 || step == 2600);
    end
    @(negedge clk);
    poly_idle();
    scrub_req = 1'b0;
    agents_idle();
    wait_scrub();
    settle();
    poly_read_all();
    $display("random: %0d cycles, %0d reads checked, %0d reads met a write of their quad",
             RANDOM_CYCLES, responses_checked - checked_before, read_meets_write - meets_before);
    if (read_meets_write == meets_before) begin
      $fatal(1, "random: no read met a write of its quad");
    end
  endtask

  initial begin
    cycle = 0;
    rst_n = 1'b0;
    scrub_req = 1'b0;
    rd_valid = '0;
    rd_slot = '0;
    rd_quad = '0;
    wr_valid = '0;
    wr_slot = '0;
    wr_quad = '0;
    wr_data = '0;
    rd_taken = '0;
    wr_taken = '0;
    phase_on = 1'b0;
    take_watch = 1'b0;
    take_cycle_first = 0;
    responses_checked = 0;
    read_meets_write = 0;
    stream_refused = 0;
    poly_requests = 0;
    poly_takes = 0;
    scrub_left = 0;
    for (int lane = 0; lane < RD_LANES; lane++) begin
      rd_next_quad[lane]  = 0;
      rd_agent_slot[lane] = 0;
    end
    for (int lane = 0; lane < WR_LANES; lane++) begin
      wr_next_quad[lane]  = 0;
      wr_agent_slot[lane] = 0;
    end
    agents_idle();
    @(negedge clk);

    test_reset_scrub();
    test_fill();
    test_streams_under_poly();
    test_read_meets_write();
    test_priority();
    test_scrub();
    test_reset_traffic(3);
    test_reset_traffic(1);
    test_random();
    $display("PASS");
    $finish;
  end

endmodule
