module tb_seq;
  import dpq_pkg::*;

  localparam int unsigned MEM_BYTES = 32'h1_8000;
  localparam int unsigned WINDOW = 32'h4000;
  localparam int unsigned WINDOW_WORDS = WINDOW / 8;
  localparam int unsigned CFG_WORDS = 48;
  localparam int unsigned READ_LATENCY = 100;
  localparam int unsigned WRITE_LATENCY = 100;
  localparam int unsigned JOB_LIMIT = 60000;
  localparam int unsigned DRBG_WORDS = 64;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = !clk;

  // engine pieces around the sequencer
  dpq_job_if job ();
  dpq_cmd_if kec_cmd ();
  dpq_cmd_if smp_cmd ();
  dpq_cmd_if poly_cmd ();
  dpq_cmd_if cod_cmd ();
  dpq_stream_if kec_absorb ();
  dpq_stream_if kec_squeeze ();
  dpq_stream_if smp_bytes ();
  dpq_stream_if cod_in ();
  dpq_stream_if cod_out ();
  dpq_dmacmd_if rd_cmd[2] ();
  dpq_dmacmd_if wr_cmd[2] ();
  dpq_stream_if rd_data[2] ();
  dpq_stream_if wr_data[2] ();
  dpq_key_if key ();
  dpq_bank_if bank ();
  dpq_spad_if smp_spad ();
  dpq_spad_if cod_spad ();

  logic [NUM_CTX-1:0] rd_err;
  logic [NUM_CTX-1:0] wr_err;
  logic [NUM_CTX-1:0] rd_idle;
  logic [NUM_CTX-1:0] wr_idle;
  logic [NUM_CTX-1:0] dma_abort;
  logic [NUM_CTX-1:0] scrub_req;
  logic [NUM_CTX-1:0] scrub_busy;
  logic kec_stop;
  logic [1:0] stream_wr_idle;
  logic smp_wr_idle;
  logic smp_stop;
  logic drbg_valid;
  logic [DRBG_W-1:0] drbg_data;
  logic drbg_ready;

  dpq_seq #(
      .NUM_QUEUES(16)
  ) u_seq (
      .clk(clk),
      .rst_n(rst_n),
      .job(job.seq),
      .kec_cmd(kec_cmd.seq),
      .smp_cmd(smp_cmd.seq),
      .poly_cmd(poly_cmd.seq),
      .cod_cmd(cod_cmd.seq),
      .kec_absorb(kec_absorb.src),
      .kec_squeeze(kec_squeeze.snk),
      .kec_stop(kec_stop),
      .smp_bytes(smp_bytes.src),
      .smp_stop(smp_stop),
      .cod_in(cod_in.src),
      .cod_out(cod_out.snk),
      .rd0_cmd(rd_cmd[0].req),
      .rd1_cmd(rd_cmd[1].req),
      .wr0_cmd(wr_cmd[0].req),
      .wr1_cmd(wr_cmd[1].req),
      .rd0_data(rd_data[0].snk),
      .rd1_data(rd_data[1].snk),
      .rd_err(rd_err),
      .wr0_data(wr_data[0].src),
      .wr1_data(wr_data[1].src),
      .dma_abort(dma_abort),
      .rd_idle(rd_idle),
      .wr_idle(wr_idle),
      .wr_err(wr_err),
      .key(key.client),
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

  dpq_sampler u_sampler (
      .clk(clk),
      .rst_n(rst_n),
      .cmd(smp_cmd.unit),
      .bytes(smp_bytes.snk),
      .spad(smp_spad.client),
      .squeeze_stop(smp_stop),
      .spad_wr_idle(smp_wr_idle)
  );

  dpq_poly u_poly (
      .clk  (clk),
      .rst_n(rst_n),
      .cmd  (poly_cmd.unit),
      .bank (bank.poly)
  );

  dpq_codec u_codec (
      .clk(clk),
      .rst_n(rst_n),
      .cmd(cod_cmd.unit),
      .in_bytes(cod_in.snk),
      .out_bytes(cod_out.src),
      .spad(cod_spad.client),
      .spad_wr_idle(stream_wr_idle[1])
  );

  dpq_spad u_spad (
      .clk(clk),
      .rst_n(rst_n),
      .poly(bank.spad),
      .sampler(smp_spad.spad),
      .codec(cod_spad.spad),
      .scrub_req(scrub_req),
      .scrub_busy(scrub_busy),
      .stream_wr_idle(stream_wr_idle)
  );

  // A slow drain holds the sampler's writes in the scratchpad for drain_cycles after each request,
  // as a bank port held by another client would, so its done comes that much after its last take.
  int unsigned drain_cycles;
  int unsigned drain_left;

  always @(posedge clk) begin
    if (!rst_n) begin
      drain_left <= 0;
    end else if (smp_spad.wr_valid && smp_spad.wr_ready) begin
      drain_left <= drain_cycles;
    end else if (drain_left != 0) begin
      drain_left <= drain_left - 1;
    end
  end

  assign smp_wr_idle = stream_wr_idle[0] && drain_left == 0;

  // memory, case configuration and results
  logic [7:0] memory[MEM_BYTES];
  logic [63:0] cfg[NUM_CTX][CFG_WORDS];
  logic [63:0] window_words[WINDOW_WORDS];
  logic [63:0] count_word[1];
  logic [KEY_W-1:0] slot_committed[NUM_CTX];
  logic [NUM_CTX-1:0] slot_commit_seen;
  int unsigned cycle;
  logic steady;
  int unsigned pair_cycles[8];
  int unsigned failures;
  int unsigned rng;

  always @(posedge clk) cycle <= cycle + 1;

  function automatic int unsigned random_next();
    rng = rng * 1103515245 + 12345;
    return rng >> 8;
  endfunction

  // dma read model: requests in order, data after the memory latency
  logic [ADDR_W-1:0] rd_addr_q[NUM_CTX][4];
  logic [LEN_W-1:0] rd_len_q[NUM_CTX][4];
  int unsigned rd_time_q[NUM_CTX][4];
  int unsigned rd_count[NUM_CTX];
  int unsigned rd_offset[NUM_CTX];
  logic [NUM_CTX-1:0] rd_stall;
  int unsigned rd_beats[NUM_CTX];

  for (genvar c = 0; c < NUM_CTX; c++) begin : g_rd
    assign rd_cmd[c].ready = rst_n && rd_count[c] < 4 && !dma_abort[c];
    assign rd_idle[c] = rd_count[c] == 0;
    assign rd_data[c].valid = rst_n && rd_count[c] != 0 && !rd_stall[c] &&
        cycle >= rd_time_q[c][0] + READ_LATENCY;
    always_comb begin
      rd_data[c].data = '0;
      for (int b = 0; b < 8; b++) begin
        rd_data[c].data[8*b+:8] = memory[rd_addr_q[c][0]+rd_offset[c]+b];
      end
    end
    assign rd_data[c].nbytes = 4'd8;
    assign rd_data[c].last = rd_offset[c] + 8 == rd_len_q[c][0];
    assign rd_err[c] = rd_data[c].valid && cfg[c][11] == 2 && rd_beats[c] == cfg[c][12];

    always @(posedge clk) begin
      if (!rst_n || dma_abort[c]) begin
        rd_count[c]  <= 0;
        rd_offset[c] <= 0;
        rd_stall[c]  <= 1'b0;
      end else begin
        int unsigned count;
        count = rd_count[c];
        if (!rd_data[c].valid || rd_data[c].ready) begin
          rd_stall[c] <= !steady && random_next() % 8 == 0;
        end
        if (rd_data[c].valid && rd_data[c].ready) rd_beats[c] <= rd_beats[c] + 1;
        if (rd_data[c].valid && rd_data[c].ready) begin
          if (rd_data[c].last) begin
            for (int e = 0; e < 3; e++) begin
              rd_addr_q[c][e] <= rd_addr_q[c][e+1];
              rd_len_q[c][e]  <= rd_len_q[c][e+1];
              rd_time_q[c][e] <= rd_time_q[c][e+1];
            end
            rd_offset[c] <= 0;
            count = count - 1;
          end else begin
            rd_offset[c] <= rd_offset[c] + 8;
          end
        end
        if (rd_cmd[c].valid && rd_cmd[c].ready) begin
          rd_addr_q[c][count] <= rd_cmd[c].addr;
          rd_len_q[c][count]  <= rd_cmd[c].len;
          rd_time_q[c][count] <= cycle;
          count = count + 1;
          if (rd_cmd[c].queue != QUEUE_W'(c)) begin
            $error("read queue %0d on context %0d", rd_cmd[c].queue, c);
            failures++;
          end
        end
        rd_count[c] <= count;
      end
    end
  end

  // dma write model: bytes land at once, the B response comes later
  logic [ADDR_W-1:0] wr_addr_q[NUM_CTX][4];
  logic [LEN_W-1:0] wr_len_q[NUM_CTX][4];
  int unsigned wr_count[NUM_CTX];
  int unsigned wr_offset[NUM_CTX];
  int unsigned wr_bresp_time[NUM_CTX][8];
  int unsigned wr_bresp_count[NUM_CTX];
  logic [NUM_CTX-1:0] wr_stall;

  for (genvar c = 0; c < NUM_CTX; c++) begin : g_wr
    assign wr_cmd[c].ready = rst_n && wr_count[c] < 4 && !dma_abort[c];
    assign wr_data[c].ready = rst_n && wr_count[c] != 0 && !wr_stall[c] && !dma_abort[c];
    assign wr_idle[c] = wr_count[c] == 0 && wr_bresp_count[c] == 0;
    assign wr_err[c] = wr_bresp_count[c] != 0 && cycle >= wr_bresp_time[c][0] && cfg[c][11] == 3;

    always @(posedge clk) begin
      if (!rst_n || dma_abort[c]) begin
        wr_count[c] <= 0;
        wr_offset[c] <= 0;
        wr_bresp_count[c] <= 0;
        wr_stall[c] <= 1'b0;
      end else begin
        int unsigned count;
        int unsigned bresp;
        count = wr_count[c];
        bresp = wr_bresp_count[c];
        wr_stall[c] <= !steady && random_next() % 5 == 0;
        if (bresp != 0 && cycle >= wr_bresp_time[c][0]) begin
          for (int e = 0; e < 7; e++) wr_bresp_time[c][e] <= wr_bresp_time[c][e+1];
          bresp = bresp - 1;
        end
        if (wr_data[c].valid && wr_data[c].ready) begin
          for (int b = 0; b < 8; b++) begin
            if (b < wr_data[c].nbytes) begin
              memory[wr_addr_q[c][0]+wr_offset[c]+b] <= wr_data[c].data[8*b+:8];
            end
          end
          if (wr_data[c].nbytes != 4'd8) begin
            $error("short write beat on context %0d", c);
            failures++;
          end
          if (wr_data[c].last != (wr_offset[c] + 8 == wr_len_q[c][0])) begin
            $error("write last misplaced on context %0d at offset %0d", c, wr_offset[c]);
            failures++;
          end
          if (wr_offset[c] + 8 == wr_len_q[c][0]) begin
            for (int e = 0; e < 3; e++) begin
              wr_addr_q[c][e] <= wr_addr_q[c][e+1];
              wr_len_q[c][e]  <= wr_len_q[c][e+1];
            end
            wr_offset[c] <= 0;
            count = count - 1;
            wr_bresp_time[c][bresp] <= cycle + WRITE_LATENCY;
            bresp = bresp + 1;
          end else begin
            wr_offset[c] <= wr_offset[c] + 8;
          end
        end
        if (wr_cmd[c].valid && wr_cmd[c].ready) begin
          wr_addr_q[c][count] <= wr_cmd[c].addr;
          wr_len_q[c][count]  <= wr_cmd[c].len;
          count = count + 1;
        end
        wr_count[c] <= count;
        wr_bresp_count[c] <= bresp;
      end
    end
  end

  // drbg with optional long stalls
  logic [63:0] drbg_word[DRBG_WORDS];
  int unsigned drbg_head;
  int unsigned drbg_tail;
  int unsigned drbg_wait;
  logic drbg_stall_mode;

  logic drbg_block;
  logic drbg_flush;
  assign drbg_valid = rst_n && drbg_head != drbg_tail && drbg_wait == 0 && !drbg_block;
  assign drbg_data  = drbg_word[drbg_head%DRBG_WORDS];

  always @(posedge clk) begin
    if (!rst_n) begin
      drbg_head <= drbg_tail;
      drbg_wait <= 0;
    end else if (drbg_flush) begin
      drbg_head <= drbg_tail;
    end else begin
      if (drbg_ready && !rst_n) begin
        $error("drbg ready in reset");
        failures++;
      end
      if (drbg_valid && drbg_ready) begin
        drbg_head <= drbg_head + 1;
        drbg_wait <= drbg_stall_mode ? 50 + random_next() % 300 : steady ? 0 : random_next() % 3;
      end else if (drbg_wait != 0) begin
        drbg_wait <= drbg_wait - 1;
      end
    end
  end

  // key store model, one slot per context
  logic key_rsp_pending;
  int unsigned key_rsp_time;
  key_rsp_e key_rsp_status;
  logic [KEY_W-1:0] key_rsp_data;

  assign key.req_ready = rst_n && !key_rsp_pending;
  assign key.rsp_valid = key_rsp_pending && cycle >= key_rsp_time;
  assign key.rsp_status = key_rsp_status;
  assign key.rsp_gen = '0;
  assign key.rsp_data = key_rsp_data;

  always @(posedge clk) begin
    if (!rst_n) begin
      key_rsp_pending  <= 1'b0;
      slot_commit_seen <= '0;
    end else begin
      if (key.rsp_valid) key_rsp_pending <= 1'b0;
      if (key.req_valid && key.req_ready) begin
        int q;
        q = int'(key.req_queue);
        key_rsp_pending <= 1'b1;
        key_rsp_time <= cycle + 3;
        key_rsp_data <= '0;
        if (key.req_slot != cfg[q][3][KEY_SLOT_W-1:0] || key.req_gen != GEN_W'(q + 7)) begin
          $error("key request names slot %0d gen %0d", key.req_slot, key.req_gen);
          failures++;
        end
        if (key.req_op == KEY_READ) begin
          case (cfg[q][5])
            0: begin
              key_rsp_status <= KEY_OK;
              for (int w = 0; w < 8; w++) key_rsp_data[64*w+:64] <= cfg[q][16+w];
            end
            1: key_rsp_status <= KEY_DENIED;
            default: key_rsp_status <= KEY_EMPTY;
          endcase
        end else begin
          if (cfg[q][5] == 3) begin
            key_rsp_status <= KEY_DENIED;
          end else begin
            key_rsp_status <= KEY_OK;
            slot_committed[q] <= key.req_data;
            slot_commit_seen[q] <= 1'b1;
          end
        end
      end
    end
  end

  // optional issue trace
  logic trace;
  int unsigned dump_at;
  initial begin
    trace = $test$plusargs("trace");
    if (!$value$plusargs("dump=%d", dump_at)) dump_at = 0;
  end
  int unsigned smp_beats, smp_stalled, smp_starved;
  always @(posedge clk) begin
    if (smp_cmd.valid && smp_cmd.ready) begin
      smp_beats   <= 0;
      smp_stalled <= 0;
      smp_starved <= 0;
    end else begin
      if (smp_bytes.valid && smp_bytes.ready) smp_beats <= smp_beats + 1;
      if (smp_bytes.valid && !smp_bytes.ready) smp_stalled <= smp_stalled + 1;
      if (!smp_bytes.valid && u_sampler.busy_q) smp_starved <= smp_starved + 1;
    end
  end
  int unsigned wave_from, wave_to;
  initial begin
    if (!$value$plusargs("wave_from=%d", wave_from)) wave_from = 0;
    if (!$value$plusargs("wave_to=%d", wave_to)) wave_to = 0;
  end
  always @(posedge clk) begin
    if (cycle >= wave_from && cycle < wave_to) begin
      $display("   run %b %b count %0d %0d own %b %b rel %b tags %b cmdv %b",
               u_seq.g_ctx[0].u_route.run_q, u_seq.g_ctx[1].u_route.run_q,
               u_seq.g_ctx[0].u_route.count_q, u_seq.g_ctx[1].u_route.count_q,
               u_seq.u_issue.owner_valid_q, u_seq.u_issue.owner_q, u_seq.u_issue.release_q,
               u_seq.u_issue.tag_valid_q, u_seq.u_issue.cmd_valid_q);
      $display("%0d abs %b%b sq %b%b smp %b%b stop %b ph %0d act %b ol %0d", cycle,
               kec_absorb.valid, kec_absorb.ready, kec_squeeze.valid, kec_squeeze.ready,
               smp_bytes.valid, smp_bytes.ready, smp_stop, u_keccak.phase_q, u_keccak.active_q,
               u_keccak.out_lanes_q);
    end
  end
  always @(posedge clk) begin
    if (trace) begin
      if (kec_cmd.valid && kec_cmd.ready)
        $display("%0d   keccak op %0d len %0d", cycle, kec_cmd.cmd.op, kec_cmd.cmd.len);
      if (kec_cmd.done) $display("%0d   keccak done", cycle);
      if (smp_cmd.valid && smp_cmd.ready)
        $display("%0d   sampler op %0d slot %0d", cycle, smp_cmd.cmd.op, smp_cmd.cmd.slot_a);
      if (smp_cmd.done)
        $display(
            "%0d   sampler done beats %0d stalled %0d starved %0d",
            cycle,
            smp_beats,
            smp_stalled,
            smp_starved
        );
      if (poly_cmd.valid && poly_cmd.ready)
        $display(
            "%0d   poly op %0d %0d %0d %0d",
            cycle,
            poly_cmd.cmd.op,
            poly_cmd.cmd.slot_a,
            poly_cmd.cmd.slot_b,
            poly_cmd.cmd.slot_c
        );
      if (poly_cmd.done) $display("%0d   poly done", cycle);
      if (cod_cmd.valid && cod_cmd.ready)
        $display(
            "%0d   codec op %0d slot %0d d %0d",
            cycle,
            cod_cmd.cmd.op,
            cod_cmd.cmd.slot_a,
            cod_cmd.cmd.d
        );
      if (cod_cmd.done) $display("%0d   codec done flag %0d", cycle, cod_cmd.done_flag);
    end
  end
  for (genvar c = 0; c < NUM_CTX; c++) begin : g_trace
    always @(posedge clk) begin
      if (trace && u_seq.g_ctx[c].u_ctx.issue) begin
        $display("%0d ctx%0d pc %0d kind %0d run %0d i %0d j %0d", cycle, c,
                 u_seq.g_ctx[c].u_ctx.pc_q, u_seq.g_ctx[c].u_ctx.ir_q.kind,
                 u_seq.g_ctx[c].u_ctx.ir_q.run, u_seq.g_ctx[c].u_ctx.i_q, u_seq.g_ctx[c].u_ctx.j_q);
      end
    end
  end

  always @(posedge clk) begin
    if (trace && cycle == dump_at) begin
      $display(
          "ir_valid %0d hazard %0d parts %b entry_free %0d space %0d units %b grant %0d want %0d",
          u_seq.g_ctx[0].u_ctx.ir_valid_q, u_seq.g_ctx[0].u_ctx.hazard,
          u_seq.g_ctx[0].u_ctx.ir_q.parts, u_seq.g_ctx[0].u_ctx.entry_free, u_seq.route_space[0],
          u_seq.g_ctx[0].u_ctx.ir_q.unit_set, u_seq.ctx_grant[0], u_seq.ctx_want[0]);
      $display("owner_valid %b owner %b release %b port_free %b usable %b cmd_valid %b",
               u_seq.u_issue.owner_valid_q, u_seq.u_issue.owner_q, u_seq.u_issue.release_q,
               u_seq.u_issue.port_free, u_seq.u_issue.usable[0], u_seq.u_issue.cmd_valid_q);
      $display("entries %h run %b count %0d", u_seq.g_ctx[0].u_ctx.entry_parts_q,
               u_seq.g_ctx[0].u_route.run_q, u_seq.g_ctx[0].u_route.count_q);
    end
  end

  // aborts at a fixed time after the start
  logic [NUM_CTX-1:0] job_active;
  int unsigned started_at[NUM_CTX];
  always @(posedge clk) begin
    for (int c = 0; c < NUM_CTX; c++) begin
      job.abort[c] <= rst_n && job_active[c] && (cfg[c][11] == 1 || cfg[c][11] == 4) &&
          cycle == started_at[c] + int'(cfg[c][12]);
    end
  end

  // job driver
  logic [NUM_CTX-1:0] ended;
  status_e ended_status[NUM_CTX];
  int unsigned ended_at[NUM_CTX];

  always @(posedge clk) begin
    if (!rst_n) begin
      ended <= '0;
    end else if (job.end_valid) begin
      ended[job.end_ctx] <= 1'b1;
      ended_status[job.end_ctx] <= job.end_status;
      ended_at[job.end_ctx] <= cycle;
    end
  end

  task automatic load_case(int unsigned index, output int unsigned ctx);
    string dir;
    logic [63:0] words[CFG_WORDS];
    logic [63:0] base;
    if (!$value$plusargs("casedir=%s", dir)) dir = "build/seq/cases";
    $readmemh($sformatf("%s/cfg_%0d.hex", dir, index), words);
    if ($isunknown(words[0]) || words[0] == 0) $fatal(1, "case %0d did not load", index);
    ctx = int'(words[7]);
    for (int w = 0; w < CFG_WORDS; w++) cfg[ctx][w] = words[w];
    base = words[9];
    $readmemh($sformatf("%s/mem_%0d.hex", dir, index), window_words);
    for (int w = 0; w < WINDOW_WORDS; w++) begin
      for (int b = 0; b < 8; b++) memory[base+8*w+b] = window_words[w][8*b+:8];
    end
  endtask

  task automatic check_case(int unsigned index, int unsigned ctx);
    string dir;
    logic [63:0] base;
    int unsigned bad;
    logic [KEY_W-1:0] slot_expected;
    bad = 0;
    if (!$value$plusargs("casedir=%s", dir)) dir = "build/seq/cases";
    $readmemh($sformatf("%s/exp_%0d.hex", dir, index), window_words);
    base = cfg[ctx][9];
    for (int w = 0; w < WINDOW_WORDS; w++) begin
      for (int b = 0; b < 8; b++) begin
        if (cfg[ctx][4] < 6 && memory[base+8*w+b] !== window_words[w][8*b+:8]) begin
          if (bad < 4) begin
            $display("  byte %0h: got %02h expected %02h", 8 * w + b, memory[base+8*w+b],
                     window_words[w][8*b+:8]);
          end
          bad++;
        end
      end
    end
    for (int w = 0; w < 8; w++) slot_expected[64*w+:64] = cfg[ctx][24+w];
    if (cfg[ctx][0] == 64'(OP_KEYGEN) && cfg[ctx][2] != 0 && cfg[ctx][4] == 0) begin
      if (!slot_commit_seen[ctx] || slot_committed[ctx] != slot_expected) begin
        $display("  slot commit missing or wrong");
        bad++;
      end
    end
    if (ended_status[ctx] != status_e'(cfg[ctx][4][7:0])) begin
      $display("  status %0d expected %0d", ended_status[ctx], cfg[ctx][4]);
      bad++;
    end
    $display("case %0d ctx %0d op %0d pset %0d slot %0d: %0d cycles, status %0d, %s", index, ctx,
             cfg[ctx][0], cfg[ctx][1], cfg[ctx][2], ended_at[ctx] - started_at[ctx],
             ended_status[ctx], bad == 0 ? "ok" : "MISMATCH");
    if (cfg[ctx][13] != 0) begin
      int unsigned pair;
      pair = int'(cfg[ctx][13]);
      if (pair_cycles[pair] == 0) begin
        pair_cycles[pair] = ended_at[ctx] - started_at[ctx];
      end else if (pair_cycles[pair] != ended_at[ctx] - started_at[ctx]) begin
        $display("  cycle count differs from its pair: %0d", pair_cycles[pair]);
        bad++;
      end
    end
    if (bad != 0) failures++;
  endtask

  task automatic start_job(int unsigned ctx);
    job_t descriptor;
    descriptor = '0;
    descriptor.queue = QUEUE_W'(ctx);
    descriptor.index = IDX_W'(ctx);
    descriptor.opcode = opcode_e'(cfg[ctx][0][3:0]);
    descriptor.pset = pset_e'(cfg[ctx][1][1:0]);
    descriptor.key_slot = cfg[ctx][2][0];
    descriptor.slot = cfg[ctx][3][KEY_SLOT_W-1:0];
    descriptor.slot_gen = GEN_W'(ctx + 7);
    descriptor.tag = 64'h7a6 + 64'(ctx);
    descriptor.addr0 = ADDR_W'(cfg[ctx][9]);
    descriptor.addr1 = ADDR_W'(cfg[ctx][9] + 64'h1000);
    descriptor.addr2 = ADDR_W'(cfg[ctx][9] + 64'h2000);
    while (!job.ctx_free[ctx]) @(posedge clk);
    drbg_stall_mode = cfg[ctx][10][0];
    steady = cfg[ctx][14][0];
    drain_cycles = int'(cfg[ctx][15]);
    for (int w = 0; w < int'(cfg[ctx][6]); w++) begin
      drbg_word[drbg_tail%DRBG_WORDS] = cfg[ctx][32+w];
      drbg_tail++;
    end
    slot_commit_seen[ctx] = 1'b0;
    ended[ctx] = 1'b0;
    rd_beats[ctx] = 0;
    job_active[ctx] = 1'b1;
    if (cfg[ctx][11] == 4) drbg_block = 1'b1;
    job.valid <= 1'b1;
    job.ctx   <= 1'(ctx);
    job.job   <= descriptor;
    started_at[ctx] = cycle;
    @(posedge clk);
    job.valid <= 1'b0;
  endtask

  task automatic wait_end(int unsigned ctx);
    int unsigned limit;
    if (cfg[ctx][11] == 5) begin
      while (cycle < started_at[ctx] + int'(cfg[ctx][12])) @(posedge clk);
      rst_n <= 1'b0;
      repeat (5) @(posedge clk);
      rst_n <= 1'b1;
      @(posedge clk);
      if (job.init_done || job.ctx_free != '0) begin
        $error("context free or init done right after a reset");
        failures++;
      end
      limit = cycle + 2000;
      while (!job.init_done && cycle < limit) @(posedge clk);
      if (!job.init_done) $fatal(1, "no init done after a reset in flight");
      ended[ctx] = 1'b1;
      ended_status[ctx] = status_e'(8'hff);
      ended_at[ctx] = cycle;
      job_active[ctx] = 1'b0;
      return;
    end
    limit = cycle + JOB_LIMIT;
    while (!ended[ctx] && cycle < limit) @(posedge clk);
    if (!ended[ctx]) begin
      $fatal(1, "watchdog: context %0d did not end", ctx);
    end
    job_active[ctx] = 1'b0;
    if (cfg[ctx][11] == 4) begin
      drbg_block = 1'b0;
      drbg_flush = 1'b1;
      @(posedge clk);
      drbg_flush = 1'b0;
    end
  endtask

  initial begin
    int unsigned count;
    int unsigned index;
    int unsigned ctx_a;
    int unsigned ctx_b;
    string dir;
    logic [63:0] together[CFG_WORDS];
    rng = 1;
    cycle = 0;
    failures = 0;
    drbg_tail = 0;
    drbg_stall_mode = 1'b0;
    steady = 1'b0;
    drain_cycles = 0;
    for (int p = 0; p < 8; p++) pair_cycles[p] = 0;
    job.valid = 1'b0;
    job.ctx = 1'b0;
    job.job = '0;
    job_active = '0;
    drbg_block = 1'b0;
    drbg_flush = 1'b0;
    for (int a = 0; a < MEM_BYTES; a++) memory[a] = 8'h00;
    if (!$value$plusargs("casedir=%s", dir)) dir = "build/seq/cases";
    $readmemh($sformatf("%s/count.hex", dir), count_word);
    count = int'(count_word[0]);
    if ($isunknown(count_word[0]) || count == 0) $fatal(1, "no cases in %s", dir);
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    if (job.init_done) $error("init done before the reset scrub");
    while (!job.init_done) @(posedge clk);
    index = 0;
    while (index < count) begin
      load_case(index, ctx_a);
      together[8] = 0;
      if (index + 1 < count) $readmemh($sformatf("%s/cfg_%0d.hex", dir, index + 1), together);
      if (together[8] != 0) begin
        load_case(index + 1, ctx_b);
        start_job(ctx_a);
        // the second job's randomness follows the first job's
        while (drbg_head != drbg_tail) @(posedge clk);
        start_job(ctx_b);
        wait_end(ctx_a);
        wait_end(ctx_b);
        check_case(index, ctx_a);
        check_case(index + 1, ctx_b);
        index += 2;
      end else begin
        start_job(ctx_a);
        wait_end(ctx_a);
        check_case(index, ctx_a);
        index += 1;
      end
      while (job.ctx_free != 2'b11) @(posedge clk);
    end
    if (failures != 0) $fatal(1, "%0d failures", failures);
    $display("PASS");
    $finish;
  end

endmodule
