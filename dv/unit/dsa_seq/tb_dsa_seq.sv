module tb_dsa_seq;
  import dpq_dsa_pkg::*;

  localparam int unsigned CFG_WORDS = 25;
  localparam int unsigned READ_LATENCY = 100;
  localparam int unsigned WRITE_LATENCY = 100;
  localparam int unsigned SCRUB_CYCLES = 768;
  localparam int unsigned JOB_LIMIT = 400000;
  localparam int unsigned MAX_CASES = 32;
  localparam int unsigned MAX_FIRSTS = 4096;
  localparam int unsigned MAX_SIG = 4627;
  localparam int unsigned MAX_ITERATIONS = 16;
  localparam logic [31:0] NO_CHECK = 32'hFFFF_FFFF;
  localparam logic [7:0] ST_RESET = 8'hFF;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = !clk;

  int unsigned cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  dpq_dsa_job_if job ();
  dpq_dsa_dma_if dma ();
  dpq_stream_if dma_rd ();
  dpq_stream_if dma_wr ();
  dpq_stream_if kec_absorb ();
  dpq_stream_if kec_squeeze ();
  dpq_stream_if smp_bytes ();
  dpq_stream_if cod_in ();
  dpq_stream_if cod_out ();
  dpq_cmd_if kec_cmd ();
  dpq_dsa_cmd_if poly_cmd ();
  dpq_dsa_cmd_if smp_cmd ();
  dpq_dsa_cmd_if cod_cmd ();

  logic kec_stop;
  logic smp_stop;
  logic scrub_req;
  logic scrub_busy;
  logic drbg_valid;
  logic [DSA_DRBG_W-1:0] drbg_data;
  logic drbg_ready;

  dpq_dsa_seq u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .job(job.seq),
      .dma(dma.seq),
      .dma_rd(dma_rd.snk),
      .dma_wr(dma_wr.src),
      .kec_cmd(kec_cmd.seq),
      .kec_absorb(kec_absorb.src),
      .kec_squeeze(kec_squeeze.snk),
      .kec_stop(kec_stop),
      .poly_cmd(poly_cmd.seq),
      .smp_cmd(smp_cmd.seq),
      .smp_bytes(smp_bytes.src),
      .smp_stop(smp_stop),
      .cod_cmd(cod_cmd.seq),
      .cod_in(cod_in.src),
      .cod_out(cod_out.snk),
      .scrub_req(scrub_req),
      .scrub_busy(scrub_busy),
      .drbg_valid(drbg_valid),
      .drbg_data(drbg_data),
      .drbg_ready(drbg_ready)
  );

  dpq_keccak u_keccak (
      .clk(clk),
      .rst_n(rst_n),
      .cmd(kec_cmd.unit),
      .absorb(kec_absorb.snk),
      .squeeze(kec_squeeze.src),
      .squeeze_stop(kec_stop)
  );

  // case under test
  logic [31:0] cfg[CFG_WORDS];
  logic [7:0] sig_expected[MAX_SIG];
  logic [63:0] firsts[MAX_FIRSTS];
  int errors = 0;

  function automatic dsa_pset_e pset();
    return dsa_pset_e'(cfg[0][1:0]);
  endfunction

  function automatic logic [7:0] mem(longint unsigned addr);
    return 8'(((addr * 64'h3B) ^ (addr >> 7) ^ 64'h5A) & 64'hFF);
  endfunction

  function automatic logic [63:0] drbg_word(int unsigned index);
    return 64'h0123_4567_89AB_CDEF + 64'(index) * 64'h9E37_79B9_7F4A_7C15;
  endfunction

  // scratchpad scrub
  int unsigned scrub_left;
  always_ff @(posedge clk) begin
    if (!rst_n || scrub_req) scrub_left <= SCRUB_CYCLES;
    else if (scrub_left != 0) scrub_left <= scrub_left - 1;
  end
  assign scrub_busy = !rst_n || scrub_req || scrub_left != 0;

  // polynomial unit: takes the next command in the last issue cycle of the one before, as the
  // unit does, and ends each after its pipeline
  int unsigned poly_issue_left;
  int unsigned poly_done_at[$];
  int unsigned poly_taken;
  assign poly_cmd.ready = rst_n && !poly_cmd.abort && poly_issue_left <= 1;
  assign poly_cmd.flag  = 1'b0;
  always @(posedge clk) begin
    poly_cmd.done <= 1'b0;
    if (!rst_n) begin
      poly_issue_left = 0;
      poly_done_at.delete();
      poly_taken = 0;
    end else begin
      if (poly_done_at.size() != 0 && poly_done_at[0] <= cycle) begin
        void'(poly_done_at.pop_front());
        poly_cmd.done <= 1'b1;
      end
      if (poly_cmd.abort) begin
        poly_issue_left = 0;
        foreach (poly_done_at[index]) begin
          if (poly_done_at[index] > cycle + 2 + index) poly_done_at[index] = cycle + 2 + index;
        end
      end else if (poly_cmd.valid && poly_cmd.ready) begin
        int unsigned issue;
        int unsigned latency;
        issue = (poly_cmd.cmd.op inside {DSA_POLY_NTT, DSA_POLY_INTT}) ? 256 : 64;
        latency = (poly_cmd.cmd.op inside {DSA_POLY_NTT, DSA_POLY_INTT}) ? 40 : 10;
        poly_issue_left = issue;
        poly_done_at.push_back(cycle + issue + latency);
        poly_taken++;
      end else if (poly_issue_left != 0) begin
        poly_issue_left--;
      end
    end
  end

  // sampler: rejection on real SHAKE128 output, a stop held as the contract allows, and the
  // first beat of every command checked against the model
  typedef enum {
    SMP_IDLE,
    SMP_RUN,
    SMP_DRAIN
  } smp_state_e;
  smp_state_e smp_state;
  dsa_cmd_t smp_command;
  int unsigned smp_beats;
  int unsigned smp_need;
  int unsigned smp_accepted;
  int unsigned smp_drain;
  int unsigned smp_index;
  int unsigned ball_count;
  logic [7:0] smp_carry[$];
  logic smp_hold;
  logic smp_release;

  assign smp_cmd.ready = rst_n && !smp_cmd.abort && smp_state == SMP_IDLE;
  assign smp_bytes.ready = rst_n && smp_state == SMP_RUN && !smp_cmd.abort;
  assign smp_stop = smp_hold;

  always @(posedge clk) begin
    smp_cmd.done <= 1'b0;
    smp_cmd.flag <= 1'b0;
    if (!rst_n) begin
      smp_state <= SMP_IDLE;
      smp_hold  <= 1'b0;
      smp_release = 1'b0;
      smp_index   = 0;
      ball_count  = 0;
    end else begin
      // a stop is held until the cycle after the next command is taken
      if (smp_release) begin
        smp_hold <= 1'b0;
        smp_release = 1'b0;
      end
      if (smp_cmd.valid && smp_cmd.ready) begin
        smp_release = smp_hold;
        smp_command <= smp_cmd.cmd;
        smp_state   <= SMP_RUN;
        smp_beats = 0;
        smp_accepted = 0;
        smp_carry.delete();
        case (smp_cmd.cmd.op)
          DSA_SMP_MASK: smp_need = dsa_gamma1_19(smp_cmd.cmd.pset) ? 80 : 72;
          DSA_SMP_BALL: begin
            smp_need = 34;
            ball_count++;
          end
          default: smp_need = 0;
        endcase
      end
      if (smp_cmd.abort && smp_state != SMP_IDLE) begin
        smp_state <= SMP_IDLE;
        smp_cmd.done <= 1'b1;
      end else if (smp_state == SMP_RUN && smp_bytes.valid && smp_bytes.ready) begin
        if (smp_beats == 0) begin
          if (cfg[17] != 0) begin
            if (smp_index >= cfg[17]) begin
              $display("FAIL: sampler command %0d beyond the expected %0d", smp_index, cfg[17]);
              errors++;
            end else if (smp_bytes.data != firsts[smp_index]) begin
              $display("FAIL: sampler command %0d first beat %h, expected %h", smp_index,
                       smp_bytes.data, firsts[smp_index]);
              errors++;
            end
          end
          smp_index++;
        end
        smp_beats++;
        if (smp_command.op == DSA_SMP_REJ_NTT) begin
          for (int index = 0; index < 8; index++) smp_carry.push_back(smp_bytes.data[8*index+:8]);
          while (smp_carry.size() >= 3 && smp_accepted < 256) begin
            int unsigned value;
            value = {smp_carry[2][6:0], smp_carry[1], smp_carry[0]};
            repeat (3) void'(smp_carry.pop_front());
            if (value < DSA_Q) smp_accepted++;
          end
          if (smp_accepted == 256) begin
            smp_state <= SMP_DRAIN;
            smp_hold  <= 1'b1;
            smp_drain = 3;
          end
        end else if (smp_beats == smp_need) begin
          smp_state <= SMP_DRAIN;
          smp_drain = (smp_command.op == DSA_SMP_BALL) ? 40 : 3;
        end
      end else if (smp_state == SMP_DRAIN) begin
        if (smp_drain != 0) begin
          smp_drain--;
        end else begin
          smp_state <= SMP_IDLE;
          smp_cmd.done <= 1'b1;
          smp_cmd.flag <= smp_command.op == DSA_SMP_BALL && ball_count == cfg[7];
        end
      end
    end
  end

  // codec: byte counts of FIPS 204, data from the shared patterns
  typedef enum {
    COD_IDLE,
    COD_IN,
    COD_OUT,
    COD_WAIT
  } cod_state_e;
  cod_state_e cod_state;
  dsa_cmd_t cod_command;
  int unsigned cod_left;
  int unsigned cod_total;
  int unsigned cod_wait;
  int unsigned cod_gap;
  int unsigned cod_eta_count;
  int unsigned cod_iteration;
  int unsigned cod_column;
  int unsigned cod_z_count;
  logic cod_flag;
  logic [7:0] cod_bytes[$];

  assign cod_cmd.ready = rst_n && !cod_cmd.abort && cod_state == COD_IDLE;
  assign cod_in.ready  = rst_n && cod_state == COD_IN && !cod_cmd.abort;

  always_comb begin
    cod_out.valid  = rst_n && cod_state == COD_OUT && cod_gap == 0 && !cod_cmd.abort;
    cod_out.data   = '0;
    cod_out.nbytes = 4'd8;
    cod_out.last   = 1'b0;
    for (int index = 0; index < 8; index++) begin
      if (index < cod_bytes.size()) cod_out.data[8*index+:8] = cod_bytes[index];
    end
    if (cod_bytes.size() <= 8) begin
      cod_out.nbytes = 4'(cod_bytes.size());
      cod_out.last   = cod_command.last || cod_command.op == DSA_COD_PACK_HINT;
      if (cod_command.op == DSA_COD_PACK_Z) cod_out.last = 1'b0;
    end
  end

  always @(posedge clk) begin
    cod_cmd.done <= 1'b0;
    cod_cmd.flag <= 1'b0;
    if (!rst_n) begin
      cod_state <= COD_IDLE;
      cod_gap = 0;
    end else if (cod_cmd.abort && cod_state != COD_IDLE) begin
      cod_state <= COD_IDLE;
      cod_cmd.done <= 1'b1;
    end else begin
      case (cod_state)
        COD_IDLE: begin
          if (cod_cmd.valid && cod_cmd.ready) begin
            dsa_cmd_t command;
            int unsigned count;
            command = cod_cmd.cmd;
            cod_command <= command;
            cod_flag = 1'b0;
            cod_bytes.delete();
            cod_gap = 0;
            case (command.op)
              DSA_COD_UNPACK_ETA: begin
                cod_eta_count++;
                cod_flag = cod_eta_count == cfg[8];
                cod_left = dsa_eta_poly_bytes(command.pset) / 8;
                cod_state <= COD_IN;
              end
              DSA_COD_UNPACK_T0: begin
                cod_left = DSA_T0_POLY_BYTES / 8;
                cod_state <= COD_IN;
              end
              DSA_COD_W1_ENCODE: begin
                if (command.row == 0) begin
                  cod_iteration++;
                  cod_z_count = 0;
                end
                count = dsa_w1_poly_bytes(command.pset);
                for (int index = 0; index < count; index++) begin
                  cod_bytes.push_back(8'(command.row * 37 + index + cod_iteration * 11));
                end
                cod_total = count / 8;
                cod_state <= COD_OUT;
              end
              DSA_COD_PACK_Z: begin
                count = dsa_z_poly_bytes(command.pset);
                for (int index = 0; index < count; index++) begin
                  cod_bytes.push_back(8'(cod_column * 29 + index * 3 + 1));
                end
                cod_column++;
                cod_total = count / 8;
                cod_state <= COD_OUT;
              end
              DSA_COD_PACK_HINT: begin
                count = dsa_omega(command.pset) + dsa_k(command.pset);
                for (int index = 0; index < count; index++) begin
                  cod_bytes.push_back(8'(index * 5 + 7));
                end
                cod_state <= COD_OUT;
              end
              DSA_COD_HINT: begin
                cod_flag = cod_iteration <= cfg[6] && command.row == 0;
                cod_wait = 70;
                cod_state <= COD_WAIT;
              end
              DSA_COD_CHECK_Z: begin
                // the last z of the iteration fails
                cod_z_count++;
                cod_flag = cod_iteration == cfg[24] && cod_z_count == dsa_l(command.pset);
                cod_wait = 70;
                cod_state <= COD_WAIT;
              end
              default: begin
                cod_wait = 70;
                cod_state <= COD_WAIT;
              end
            endcase
          end
        end
        COD_IN: begin
          if (cod_in.valid && cod_in.ready) begin
            cod_left--;
            if (cod_left == 0) begin
              cod_wait = 4;
              cod_state <= COD_WAIT;
            end
          end
        end
        COD_OUT: begin
          if (cod_gap != 0) begin
            cod_gap--;
          end else if (cod_out.valid && cod_out.ready) begin
            int unsigned take;
            take = (cod_bytes.size() < 8) ? cod_bytes.size() : 8;
            repeat (take) void'(cod_bytes.pop_front());
            cod_gap = (cod_command.op == DSA_COD_W1_ENCODE) ? 2 : 0;
            if (cod_bytes.size() == 0) begin
              cod_wait = 2;
              cod_state <= COD_WAIT;
            end
          end
        end
        default: begin
          if (cod_wait != 0) begin
            cod_wait--;
          end else begin
            cod_state <= COD_IDLE;
            cod_cmd.done <= 1'b1;
            cod_cmd.flag <= cod_flag;
          end
        end
      endcase
    end
  end

  // dma: a packed read stream after the memory latency, and a sigma write
  typedef struct {
    logic [7:0]  data;
    logic        marker;
    int unsigned at;
  } item_t;
  item_t rd_items[$];
  int unsigned rd_open;
  int unsigned rd_beats;
  int unsigned rd_quiet;
  logic rd_dead;
  logic rd_valid_q;
  logic [63:0] rd_data_q;
  logic [3:0] rd_nbytes_q;
  logic rd_last_q;
  int unsigned rd_segment_items[$];

  logic wr_busy;
  logic [DSA_ADDR_W-1:0] wr_addr_q;
  logic [15:0] wr_len_q;
  logic [7:0] sig_seen[$];
  int unsigned wr_done_at;
  int unsigned wr_beats;
  logic wr_dead;
  int unsigned total_reads;

  assign dma.rd_ready = rst_n && !dma.abort && !rd_dead && rd_open < 2;
  assign dma_rd.valid = rd_valid_q && !dma.abort;
  assign dma_rd.data = rd_data_q;
  assign dma_rd.nbytes = rd_nbytes_q;
  assign dma_rd.last = rd_last_q;
  assign dma.wr_ready = rst_n && !dma.abort && !wr_busy && !wr_dead;
  assign dma_wr.ready = rst_n && wr_busy && !dma.abort && !wr_dead;
  assign dma.idle = rd_items.size() == 0 && !rd_valid_q && !wr_busy && rd_quiet == 0;

  always @(posedge clk) begin
    dma.err <= 1'b0;
    dma.wr_done <= 1'b0;
    if (!rst_n) begin
      rd_items.delete();
      rd_segment_items.delete();
      rd_open = 0;
      rd_valid_q <= 1'b0;
      rd_quiet = 0;
      wr_busy <= 1'b0;
      wr_done_at = 0;
    end else begin
      if (rd_quiet != 0) rd_quiet--;

      // segments
      if (dma.rd_valid && dma.rd_ready) begin
        int unsigned count;
        count = 0;
        total_reads++;
        if (dma.rd_prefix) begin
          rd_items.push_back('{dma.rd_prefix_data[7:0], 1'b0, cycle + READ_LATENCY});
          rd_items.push_back('{dma.rd_prefix_data[15:8], 1'b0, cycle + READ_LATENCY});
          count += 2;
        end
        for (longint unsigned index = 0; index < dma.rd_len; index++) begin
          rd_items.push_back('{mem(dma.rd_addr + index), 1'b0, cycle + READ_LATENCY + index / 16});
          count++;
        end
        if (dma.rd_last) begin
          rd_items.push_back('{8'h00, 1'b1, cycle + READ_LATENCY + dma.rd_len / 16});
          count++;
        end
        if (count != 0) begin
          rd_segment_items.push_back(count);
          rd_open++;
        end
      end

      // packer
      if (dma.abort) begin
        rd_items.delete();
        rd_segment_items.delete();
        rd_open = 0;
        if (rd_valid_q) rd_quiet = 20;
        rd_valid_q <= 1'b0;
      end else if (!rd_valid_q || dma_rd.ready) begin
        int unsigned bytes;
        int unsigned used;
        logic found;
        logic [63:0] data;
        logic last;
        if (rd_valid_q) rd_beats++;
        rd_valid_q <= 1'b0;
        bytes = 0;
        used  = 0;
        found = 1'b0;
        last  = 1'b0;
        data  = '0;
        while (used < rd_items.size() && rd_items[used].at <= cycle && !found) begin
          if (rd_items[used].marker) begin
            last  = 1'b1;
            found = 1'b1;
            used++;
          end else if (bytes == 8) begin
            found = 1'b1;
          end else begin
            data[8*bytes+:8] = rd_items[used].data;
            bytes++;
            used++;
          end
        end
        if (found && cfg[10] != 0 && rd_beats + 1 == cfg[10]) begin
          // the failing beat and everything after it is dropped
          dma.err <= 1'b1;
          dma.err_code <= DSA_BUS_READ_SLVERR;
          rd_dead = 1'b1;
          rd_items.delete();
          rd_segment_items.delete();
          rd_open  = 0;
          rd_quiet = 20;
        end else begin
          if (found) begin
            rd_valid_q  <= 1'b1;
            rd_data_q   <= data;
            rd_nbytes_q <= 4'(bytes);
            rd_last_q   <= last;
            repeat (used) begin
              void'(rd_items.pop_front());
              rd_segment_items[0]--;
              if (rd_segment_items[0] == 0) begin
                void'(rd_segment_items.pop_front());
                rd_open--;
              end
            end
          end
        end
      end

      // sigma write
      if (dma.abort) begin
        wr_busy <= 1'b0;
        wr_done_at = 0;
      end else if (dma.wr_valid && dma.wr_ready) begin
        wr_busy   <= 1'b1;
        wr_addr_q <= dma.wr_addr;
        wr_len_q  <= dma.wr_len;
      end
      if (!dma.abort && dma_wr.valid && dma_wr.ready) begin
        wr_beats++;
        for (int index = 0; index < dma_wr.nbytes; index++)
        sig_seen.push_back(dma_wr.data[8*index+:8]);
        if (cfg[11] != 0 && wr_beats == cfg[11]) begin
          dma.err <= 1'b1;
          dma.err_code <= DSA_BUS_WRITE_SLVERR;
          wr_dead = 1'b1;
          wr_busy <= 1'b0;
        end else if (dma_wr.last) begin
          wr_done_at = cycle + WRITE_LATENCY;
        end
      end
      if (wr_done_at != 0 && cycle == wr_done_at) begin
        wr_done_at = 0;
        wr_busy <= 1'b0;
        dma.wr_done <= 1'b1;
      end
    end
  end

  // drbg, a word every other cycle
  int unsigned drbg_index;
  assign drbg_valid = rst_n && cycle[0];
  assign drbg_data  = drbg_word(drbg_index);
  always @(posedge clk) if (drbg_valid && drbg_ready) drbg_index++;

  // iteration starts seen at the ports: the first ExpandMask after a SampleInBall
  int unsigned starts[$];
  logic ball_seen;
  always @(posedge clk) begin
    if (smp_cmd.valid && smp_cmd.ready) begin
      if (smp_cmd.cmd.op == DSA_SMP_MASK && ball_seen) begin
        starts.push_back(cycle);
        ball_seen = 1'b0;
      end
      if (smp_cmd.cmd.op == DSA_SMP_BALL) ball_seen = 1'b1;
    end
  end

  task automatic load(int unsigned index);
    string dir;
    if (!$value$plusargs("casedir=%s", dir)) dir = "build/dsa_seq/cases";
    $readmemh($sformatf("%s/cfg_%0d.hex", dir, index), cfg);
    $readmemh($sformatf("%s/sig_%0d.hex", dir, index), sig_expected);
    $readmemh($sformatf("%s/smp_%0d.hex", dir, index), firsts);
  endtask

  task automatic run_case(int unsigned index);
    dsa_job_t request;
    int unsigned started;
    int unsigned waited;
    int unsigned ended;
    logic [7:0] code;
    load(index);

    // fresh models
    smp_index  = 0;
    ball_count = 0;
    ball_seen  = 1'b1;
    starts.delete();
    cod_eta_count = 0;
    cod_iteration = 0;
    cod_column = 0;
    rd_beats = 0;
    rd_dead = 1'b0;
    wr_beats = 0;
    wr_dead = 1'b0;
    sig_seen.delete();
    drbg_index = 0;
    total_reads = 0;

    request = '0;
    request.pset = pset();
    request.mode = dsa_mode_e'(cfg[1][1:0]);
    request.hedged = cfg[2][0];
    request.ctx_len = cfg[3][7:0];
    request.msg_len = cfg[4];
    request.loop_limit = cfg[5][15:0];
    request.sk_addr = DSA_ADDR_W'(cfg[18]);
    request.msg_addr = DSA_ADDR_W'(cfg[19]);
    request.ctx_addr = DSA_ADDR_W'(cfg[20]);
    request.sig_addr = DSA_ADDR_W'(cfg[21]);
    request.stream_id = 8'(index + 1);
    request.cfg_error = dsa_cfg_e'(cfg[12][3:0]);

    while (!job.init_done) @(posedge clk);
    @(negedge clk);
    job.job   = request;
    job.start = 1'b1;
    @(negedge clk);
    job.start = 1'b0;
    started = cycle;

    waited = 0;
    code = ST_RESET;
    while (waited < JOB_LIMIT) begin
      @(negedge clk);
      waited++;
      if (cfg[9] != 0 && waited == cfg[9]) begin
        job.abort = 1'b1;
        @(negedge clk);
        job.abort = 1'b0;
        waited++;
      end
      if (cfg[23] != 0 && waited == cfg[23]) begin
        rst_n = 1'b0;
        repeat (5) @(negedge clk);
        rst_n = 1'b1;
        break;
      end
      if (job.done) begin
        code = job.status;
        break;
      end
    end
    ended = cycle;
    if (waited >= JOB_LIMIT) begin
      $display("FAIL: case %0d did not end within %0d cycles", index, JOB_LIMIT);
      $display("  phase %0d pc %0d empty %b dma idle %b", u_dut.u_ctl.phase_q, u_dut.u_ctl.pc_q,
               u_dut.u_ctl.empty, dma.idle);
      errors++;
      return;
    end

    // outcome
    if (code != cfg[13][7:0]) begin
      $display("FAIL: case %0d status %0d, expected %0d", index, code, cfg[13]);
      errors++;
    end
    if (code != ST_RESET && job.detail != cfg[14][3:0]) begin
      $display("FAIL: case %0d detail %0d, expected %0d", index, job.detail, cfg[14]);
      errors++;
    end
    if (code != ST_RESET && cfg[15] != NO_CHECK && job.iterations != cfg[15][15:0]) begin
      $display("FAIL: case %0d iterations %0d, expected %0d", index, job.iterations, cfg[15]);
      errors++;
    end
    if (cfg[12] != 0 && total_reads != 0) begin
      $display("FAIL: case %0d read memory with a configuration error", index);
      errors++;
    end
    if (code == DSA_ST_OK) begin
      if (sig_seen.size() != cfg[16] || wr_len_q != cfg[16][15:0] || wr_addr_q != cfg[21]) begin
        $display("FAIL: case %0d wrote %0d bytes (command %0d at %h), expected %0d at %h", index,
                 sig_seen.size(), wr_len_q, wr_addr_q, cfg[16], cfg[21]);
        errors++;
      end else begin
        for (int byte_index = 0; byte_index < cfg[16]; byte_index++) begin
          if (sig_seen[byte_index] != sig_expected[byte_index]) begin
            $display("FAIL: case %0d sigma byte %0d is %h, expected %h", index, byte_index,
                     sig_seen[byte_index], sig_expected[byte_index]);
            errors++;
            break;
          end
        end
      end
    end else if (code != DSA_ST_BUS_ERROR || cfg[11] == 0) begin
      if (sig_seen.size() != 0) begin
        $display("FAIL: case %0d wrote sigma bytes with status %0d", index, code);
        errors++;
      end
    end
    if (cfg[17] != 0 && (code == DSA_ST_OK || code == DSA_ST_LOOP_LIMIT) && smp_index != cfg[17]) begin
      $display("FAIL: case %0d ran %0d sampler commands, expected %0d", index, smp_index, cfg[17]);
      errors++;
    end

    // cycle counts at the ports
    $display("case %0d: ML-DSA-%0d status %0d, %0d iterations, %0d cycles", index,
             pset() == DSA_PSET_44 ? 44 : (pset() == DSA_PSET_65 ? 65 : 87), code, job.iterations,
             ended - started);
    if (starts.size() != 0) begin
      $display("  first iteration starts %0d cycles after START", starts[0] - started);
      for (int iteration = 1; iteration < starts.size(); iteration++) begin
        $display("  iteration %0d: %0d cycles", iteration, starts[iteration] - starts[iteration-1]);
        // the first iteration overlaps the end of the setup, every later one takes the same time
        if (cfg[22] != 0 && iteration > 2 &&
            starts[iteration] - starts[iteration-1] != starts[2] - starts[1]) begin
          $display("FAIL: case %0d iteration %0d takes %0d cycles, iteration 2 took %0d", index,
                   iteration, starts[iteration] - starts[iteration-1], starts[2] - starts[1]);
          errors++;
        end
      end
    end
  endtask

  initial begin
    logic [31:0] count_word[1];
    string dir;
    job.start = 1'b0;
    job.abort = 1'b0;
    job.job   = '0;
    if (!$value$plusargs("casedir=%s", dir)) dir = "build/dsa_seq/cases";
    $readmemh($sformatf("%s/count.hex", dir), count_word);
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    for (int index = 0; index < count_word[0] && index < MAX_CASES; index++) run_case(index);
    if (errors == 0) $display("PASS");
    else $display("FAIL: %0d errors", errors);
    $finish;
  end

endmodule
