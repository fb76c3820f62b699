module tb_spad;
  import dpq_pkg::*;

  localparam int unsigned CLIENTS = 2;
  localparam int unsigned SAMPLER = 0;
  localparam int unsigned CODEC = 1;
  localparam int unsigned SCRUB_CYCLES = 128;
  localparam int unsigned WATCHDOG_CYCLES = 200000;
  localparam int unsigned GROUPS = N / BANKS;
  localparam int unsigned SAMPLER_SLOT = 0;
  localparam int unsigned CODEC_SLOT = 8;
  localparam int unsigned POLY_SLOT = 16;
  localparam int unsigned CLIENT_SLOTS = 8;
  localparam int unsigned BLOCK_CYCLES = 16;

  typedef logic [COEF_W-1:0] coef_t;
  typedef logic [LANES-1:0][SADDR_W-1:0] lane_addr_t;
  typedef logic [LANES-1:0][COEF_W-1:0] lane_data_t;

  typedef struct packed {
    logic                         rd_part;
    logic [BANKS-1:0]             rd_en;
    logic [BANKS-1:0][ROW_W-1:0]  rd_row;
    logic                         wr_part;
    logic [BANKS-1:0]             wr_en;
    logic [BANKS-1:0][ROW_W-1:0]  wr_row;
    logic [BANKS-1:0][COEF_W-1:0] wr_data;
  } poly_op_t;

  logic clk;
  logic rst_n;
  logic [NUM_CTX-1:0] scrub_req;
  logic [NUM_CTX-1:0] scrub_busy;
  logic [CLIENTS-1:0] stream_wr_idle;

  dpq_bank_if poly ();
  dpq_spad_if sampler ();
  dpq_spad_if codec ();

  dpq_spad u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .poly          (poly.spad),
      .sampler       (sampler.spad),
      .codec         (codec.spad),
      .scrub_req     (scrub_req),
      .scrub_busy    (scrub_busy),
      .stream_wr_idle(stream_wr_idle)
  );

  // reference state
  logic [15:0] map_table[SLOTS*N];
  coef_t shadow[NUM_CTX][BANKS][BANK_ROWS];
  lane_data_t expect_sampler[$];
  lane_data_t expect_codec[$];
  poly_op_t poly_queue[$];
  string casedir;
  int unsigned cycle;
  int unsigned poly_reads_checked;
  int unsigned responses_checked;
  int unsigned stalls_seen;

  // traffic controls
  bit poly_random;
  logic [NUM_CTX-1:0] poly_random_parts;
  bit lock_random;
  logic [NUM_CTX-1:0] lock_force;
  logic [NUM_CTX-1:0] lock_state;
  bit [CLIENTS-1:0] traffic_stop;

  // a read taken at one clock edge has its data after the next edge
  logic [BANKS-1:0] expect_en;
  coef_t expect_data[BANKS];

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

  function automatic logic [BANK_W-1:0] map_bank(int unsigned slot, int unsigned addr);
    return map_table[slot*N+addr][ROW_W+:BANK_W];
  endfunction

  function automatic logic [ROW_W-1:0] map_row(int unsigned slot, int unsigned addr);
    return map_table[slot*N+addr][ROW_W-1:0];
  endfunction

  function automatic int unsigned ntt_order(int unsigned index);
    return (index % 2) * 128 + index / 2;
  endfunction

  function automatic coef_t random_coef();
    return coef_t'($urandom_range(0, Q - 1));
  endfunction

  // polynomial unit driver
  function automatic poly_op_t group_op(logic part, int unsigned slot, int unsigned group, bit read,
                                        bit write);
    poly_op_t op;
    op = '0;
    op.rd_part = part;
    op.wr_part = part;
    for (int unsigned i = 0; i < BANKS; i++) begin
      int unsigned addr;
      logic [BANK_W-1:0] bank;
      addr = group * BANKS + i;
      bank = map_bank(slot, addr);
      op.rd_en[bank] = read;
      op.rd_row[bank] = map_row(slot, addr);
      op.wr_en[bank] = write;
      op.wr_row[bank] = map_row(slot, addr);
      op.wr_data[bank] = random_coef();
    end
    return op;
  endfunction

  function automatic logic random_part(logic [NUM_CTX-1:0] parts);
    if (parts == 2'b11) begin
      return 1'($urandom_range(0, 1));
    end
    return parts[1];
  endfunction

  function automatic poly_op_t random_poly_op();
    poly_op_t rd_op;
    poly_op_t wr_op;
    logic [NUM_CTX-1:0] parts;
    parts = poly_random_parts & ~scrub_busy;
    if (parts == '0) begin
      return '0;
    end
    rd_op = group_op(
        random_part(
            parts
        ),
        POLY_SLOT + $urandom_range(
            0, CLIENT_SLOTS - 1
        ),
        $urandom_range(
            0, GROUPS - 1
        ),
        1'b1,
        1'b0
    );
    wr_op = group_op(
        random_part(
            parts
        ),
        POLY_SLOT + $urandom_range(
            0, CLIENT_SLOTS - 1
        ),
        $urandom_range(
            0, GROUPS - 1
        ),
        1'b0,
        1'b1
    );
    rd_op.rd_en = rd_op.rd_en & BANKS'($urandom);
    rd_op.wr_part = wr_op.wr_part;
    rd_op.wr_en = wr_op.wr_en & BANKS'($urandom);
    rd_op.wr_row = wr_op.wr_row;
    rd_op.wr_data = wr_op.wr_data;
    return rd_op;
  endfunction

  always @(negedge clk) begin
    poly_op_t op;
    if (!rst_n) begin
      op = '0;
      expect_en = '0;
    end else begin
      for (int unsigned bank = 0; bank < BANKS; bank++) begin
        if (expect_en[bank]) begin
          if (poly.rd_data[bank] !== expect_data[bank]) begin
            $fatal(1, "poly read bank %0d: got %0d, expected %0d", bank, poly.rd_data[bank],
                   expect_data[bank]);
          end
          poly_reads_checked++;
        end
      end

      // reads see the contents before the writes of their own cycle
      expect_en = poly.rd_en;
      for (int unsigned bank = 0; bank < BANKS; bank++) begin
        if (poly.rd_en[bank]) begin
          expect_data[bank] = shadow[poly.rd_part][bank][poly.rd_row[bank]];
        end
        if (poly.wr_en[bank]) begin
          shadow[poly.wr_part][bank][poly.wr_row[bank]] = poly.wr_data[bank];
        end
      end

      if (poly_queue.size() != 0) begin
        op = poly_queue.pop_front();
      end else if (poly_random) begin
        op = random_poly_op();
      end else begin
        op = '0;
      end
    end
    poly.rd_part = op.rd_part;
    poly.rd_en   = op.rd_en;
    poly.rd_row  = op.rd_row;
    poly.wr_part = op.wr_part;
    poly.wr_en   = op.wr_en;
    poly.wr_row  = op.wr_row;
    poly.wr_data = op.wr_data;
  end

  // lock
  always @(negedge clk) begin
    if (!rst_n) begin
      lock_state = '0;
    end else if (lock_random) begin
      for (int part = 0; part < NUM_CTX; part++) begin
        if ($urandom_range(0, 15) == 0) begin
          lock_state[part] = !lock_state[part];
        end
      end
    end else begin
      lock_state = '0;
    end
    poly.lock = lock_state | lock_force;
  end

  task automatic poly_settle();
    while (poly_queue.size() != 0) begin
      @(negedge clk);
    end
    repeat (SPAD_RD_LATENCY + 2) @(negedge clk);
  endtask

  task automatic poly_read_all(logic part, int unsigned first_slot, int unsigned slots);
    for (int unsigned slot = first_slot; slot < first_slot + slots; slot++) begin
      for (int unsigned group = 0; group < GROUPS; group++) begin
        poly_queue.push_back(group_op(part, slot, group, 1'b1, 1'b0));
      end
    end
    poly_settle();
  endtask

  // stream clients
  function automatic lane_addr_t random_lanes();
    lane_addr_t  addr;
    int unsigned first;
    int unsigned pattern;
    pattern = $urandom_range(0, 2);
    first   = $urandom_range(0, N - LANES);
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      case (pattern)
        0: addr[lane] = SADDR_W'(first + lane);
        1: addr[lane] = SADDR_W'(ntt_order(first + lane));
        default: addr[lane] = SADDR_W'((first & ~(LANES - 1)) + lane);
      endcase
    end
    for (int unsigned lane = LANES - 1; lane > 0; lane--) begin
      int unsigned other;
      logic [SADDR_W-1:0] swap;
      other = $urandom_range(0, lane);
      swap = addr[lane];
      addr[lane] = addr[other];
      addr[other] = swap;
    end
    return addr;
  endfunction

  function automatic lane_data_t random_lane_data();
    lane_data_t data;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      data[lane] = random_coef();
    end
    return data;
  endfunction

  function automatic void push_expect(int unsigned client, lane_data_t data);
    if (client == SAMPLER) begin
      expect_sampler.push_back(data);
    end else begin
      expect_codec.push_back(data);
    end
  endfunction

  // a write and a read taken in one cycle: the write is older
  task automatic stream_op(virtual dpq_spad_if port, int unsigned client, bit do_write,
                           logic wr_part, int unsigned wr_slot, lane_addr_t wr_addr,
                           logic [LANES-1:0] wr_en, lane_data_t wr_data, bit do_read, logic rd_part,
                           int unsigned rd_slot, lane_addr_t rd_addr);
    bit wr_pending;
    bit rd_pending;
    wr_pending = do_write;
    rd_pending = do_read;
    port.wr_valid = do_write;
    port.wr_part = wr_part;
    port.wr_slot = SLOT_W'(wr_slot);
    port.wr_addr = wr_addr;
    port.wr_en = wr_en;
    port.wr_data = wr_data;
    port.rd_valid = do_read;
    port.rd_part = rd_part;
    port.rd_slot = SLOT_W'(rd_slot);
    port.rd_addr = rd_addr;
    while (wr_pending || rd_pending) begin
      @(posedge clk);
      if (!rst_n) begin
        if (port.wr_ready || port.rd_ready) begin
          $fatal(1, "stream port ready in reset");
        end
        wr_pending = 1'b0;
        rd_pending = 1'b0;
      end else begin
        if (wr_pending && port.wr_ready) begin
          for (int unsigned lane = 0; lane < LANES; lane++) begin
            if (wr_en[lane]) begin
              shadow[wr_part][map_bank(wr_slot, int'(wr_addr[lane]))][
                  map_row(wr_slot, int'(wr_addr[lane]))] = wr_data[lane];
            end
          end
          wr_pending = 1'b0;
        end else if (wr_pending) begin
          stalls_seen++;
        end
        if (rd_pending && port.rd_ready) begin
          lane_data_t data;
          for (int unsigned lane = 0; lane < LANES; lane++) begin
            data[lane] = shadow[rd_part][map_bank(rd_slot, int'(rd_addr[lane]))][
                map_row(rd_slot, int'(rd_addr[lane]))];
          end
          push_expect(client, data);
          rd_pending = 1'b0;
        end else if (rd_pending) begin
          stalls_seen++;
        end
      end
      @(negedge clk);
      if (!wr_pending) begin
        port.wr_valid = 1'b0;
      end
      if (!rd_pending) begin
        port.rd_valid = 1'b0;
      end
    end
  endtask

  task automatic stream_random(virtual dpq_spad_if port, int unsigned client, int unsigned ops,
                               int unsigned first_slot, logic [NUM_CTX-1:0] parts);
    for (int unsigned op = 0; op < ops && !traffic_stop[client]; op++) begin
      int unsigned kind;
      logic [LANES-1:0] enable;
      kind   = $urandom_range(0, 3);
      enable = LANES'($urandom_range(1, (1 << LANES) - 1));
      if ($urandom_range(0, 1) == 0) begin
        enable = '1;
      end
      stream_op(port, client, kind != 1, random_part(parts), first_slot + $urandom_range(
                0, CLIENT_SLOTS - 1), random_lanes(), enable, random_lane_data(), kind != 0,
                random_part(parts), first_slot + $urandom_range(0, CLIENT_SLOTS - 1),
                random_lanes());
      repeat ($urandom_range(0, 2)) @(negedge clk);
    end
  endtask

  // same lanes written and read back to back
  task automatic stream_ordering(virtual dpq_spad_if port, int unsigned client, int unsigned ops,
                                 int unsigned first_slot, logic part);
    for (int unsigned op = 0; op < ops; op++) begin
      int unsigned slot;
      lane_addr_t  addr;
      slot = first_slot + $urandom_range(0, 1);
      addr = random_lanes();
      stream_op(port, client, 1'b1, part, slot, addr, '1, random_lane_data(), 1'b0, part, slot,
                addr);
      stream_op(port, client, 1'b0, part, slot, addr, '0, '0, 1'b1, part, slot, addr);
      stream_op(port, client, 1'b1, part, slot, addr, LANES'($urandom), random_lane_data(), 1'b1,
                part, slot, addr);
      stream_op(port, client, 1'b1, part, slot, addr, '1, random_lane_data(), 1'b0, part, slot,
                addr);
      stream_op(port, client, 1'b0, part, slot, addr, '0, '0, 1'b1, part, slot, addr);
    end
  endtask

  task automatic wait_responses();
    while (expect_sampler.size() != 0 || expect_codec.size() != 0) begin
      @(negedge clk);
    end
  endtask

  task automatic wait_writes();
    while (stream_wr_idle != '1) begin
      @(negedge clk);
    end
  endtask

  always @(posedge clk) begin
    if (rst_n && sampler.rsp_valid) begin
      if (expect_sampler.size() == 0) begin
        $fatal(1, "sampler response without a request");
      end
      if (sampler.rsp_data !== expect_sampler[0]) begin
        $fatal(1, "sampler response %h, expected %h", sampler.rsp_data, expect_sampler[0]);
      end
      void'(expect_sampler.pop_front());
      responses_checked++;
    end
    if (rst_n && codec.rsp_valid) begin
      if (expect_codec.size() == 0) begin
        $fatal(1, "codec response without a request");
      end
      if (codec.rsp_data !== expect_codec[0]) begin
        $fatal(1, "codec response %h, expected %h", codec.rsp_data, expect_codec[0]);
      end
      void'(expect_codec.pop_front());
      responses_checked++;
    end
  end

  // scrub
  task automatic clear_shadow(int unsigned part);
    for (int unsigned bank = 0; bank < BANKS; bank++) begin
      for (int unsigned row = 0; row < BANK_ROWS; row++) begin
        shadow[part][bank][row] = '0;
      end
    end
  endtask

  task automatic wait_scrub(int unsigned part);
    int unsigned busy_cycles;
    busy_cycles = 0;
    while (scrub_busy[part]) begin
      @(negedge clk);
      busy_cycles++;
    end
    if (busy_cycles != SCRUB_CYCLES) begin
      $fatal(1, "scrub of partition %0d took %0d cycles", part, busy_cycles);
    end
    clear_shadow(part);
  endtask

  task automatic idle_ports();
    sampler.wr_valid = 1'b0;
    sampler.rd_valid = 1'b0;
    codec.wr_valid   = 1'b0;
    codec.rd_valid   = 1'b0;
  endtask

  // reset with requests offered, then the reset scrub
  task automatic reset_engine();
    rst_n = 1'b0;
    sampler.wr_valid = 1'b1;
    codec.rd_valid = 1'b1;
    repeat (4) begin
      @(posedge clk);
      if (sampler.wr_ready || codec.rd_ready || codec.wr_ready || sampler.rd_ready) begin
        $fatal(1, "stream port ready in reset");
      end
      if (scrub_busy != '1) begin
        $fatal(1, "scrub_busy low in reset");
      end
    end
    @(negedge clk);
    idle_ports();
    expect_sampler.delete();
    expect_codec.delete();
    rst_n = 1'b1;
  endtask

  // bank map and access groups
  logic [BANKS-1:0] used_banks;
  int unsigned clashes;

  function automatic void claim(int unsigned slot, int unsigned addr);
    logic [BANK_W-1:0] bank;
    bank = spad_bank(SLOT_W'(slot), SADDR_W'(addr));
    if (used_banks[bank]) begin
      clashes++;
    end
    used_banks[bank] = 1'b1;
  endfunction

  task automatic test_map();
    int unsigned mismatches;
    mismatches = 0;
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      for (int unsigned addr = 0; addr < N; addr++) begin
        if (spad_bank(
                SLOT_W'(slot), SADDR_W'(addr)
            ) != map_bank(
                slot, addr
            ) || spad_row(
                SLOT_W'(slot), SADDR_W'(addr)
            ) != map_row(
                slot, addr
            )) begin
          mismatches++;
        end
      end
    end
    for (int unsigned index = 0; index < N; index++) begin
      if (ntt_addr(SADDR_W'(index)) != SADDR_W'(ntt_order(index))) begin
        mismatches++;
      end
    end
    if (mismatches != 0) begin
      $fatal(1, "map: %0d package entries differ from the table", mismatches);
    end
    $display("map: %0d package bank and row entries match the table", SLOTS * N);
  endtask

  task automatic test_groups();
    int unsigned groups;
    groups  = 0;
    clashes = 0;
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      for (int unsigned t = 0; t < 32; t++) begin
        used_banks = '0;
        for (int unsigned i = 0; i < 4; i++) begin
          claim(slot, 4 * t + i);
          claim(slot, 128 + 4 * t + i);
        end
        used_banks = '0;
        for (int unsigned i = 0; i < 8; i++) begin
          claim(slot, 8 * t + i);
        end
        used_banks = '0;
        for (int unsigned i = 0; i < 8; i++) begin
          claim(slot, ntt_order(8 * t + i));
        end
        groups += 3;
      end
      for (int unsigned first = 0; first + 4 <= N; first++) begin
        used_banks = '0;
        for (int unsigned i = 0; i < 4; i++) begin
          claim(slot, first + i);
        end
        used_banks = '0;
        for (int unsigned i = 0; i < 4; i++) begin
          claim(slot, ntt_order(first + i));
        end
        groups += 2;
      end
    end
    for (int unsigned a = 0; a < SLOTS; a++) begin
      for (int unsigned b = a + 1; b < SLOTS; b++) begin
        if (((a ^ b) & 4) != 0) begin
          for (int unsigned t = 0; t < 64; t++) begin
            used_banks = '0;
            for (int unsigned i = 0; i < 4; i++) begin
              claim(a, 4 * t + i);
              claim(b, 4 * t + i);
            end
            groups++;
          end
        end
        for (int unsigned c = b + 1; c < SLOTS; c++) begin
          if (a % 4 != b % 4 && a % 4 != c % 4 && b % 4 != c % 4) begin
            for (int unsigned i = 0; i < 128; i++) begin
              used_banks = '0;
              claim(a, i);
              claim(a, i + 128);
              claim(b, i);
              claim(b, i + 128);
              claim(c, i);
              claim(c, i + 128);
              groups++;
            end
          end
        end
      end
    end
    if (clashes != 0) begin
      $fatal(1, "groups: %0d bank clashes", clashes);
    end
    $display("groups: %0d access groups conflict-free over the package map", groups);
  endtask

  // functional tests
  task automatic test_reset_scrub();
    reset_engine();
    fork
      wait_scrub(0);
      wait_scrub(1);
    join
    poly_reads_checked = 0;
    poly_read_all(1'b0, 0, SLOTS);
    poly_read_all(1'b1, 0, SLOTS);
    $display("reset scrub: %0d cycles, %0d polynomial reads all zero", SCRUB_CYCLES,
             poly_reads_checked);
  endtask

  task automatic test_poly();
    poly_reads_checked = 0;
    for (int part = 0; part < NUM_CTX; part++) begin
      for (int unsigned slot = 0; slot < SLOTS; slot++) begin
        for (int unsigned group = 0; group < GROUPS; group++) begin
          poly_op_t op;
          op = group_op(1'(part), slot, group, 1'b1, 1'b1);
          op.rd_en = BANKS'($urandom);
          poly_queue.push_back(op);
        end
      end
    end
    poly_settle();
    poly_read_all(1'b0, 0, SLOTS);
    poly_read_all(1'b1, 0, SLOTS);
    $display("poly port: every row written, %0d reads checked", poly_reads_checked);
  endtask

  task automatic test_stream();
    responses_checked = 0;
    stalls_seen = 0;
    poly_reads_checked = 0;
    poly_random_parts = '1;
    poly_random = 1'b1;
    lock_random = 1'b1;
    fork
      stream_random(sampler, SAMPLER, 1500, SAMPLER_SLOT, 2'b11);
      stream_random(codec, CODEC, 1500, CODEC_SLOT, 2'b11);
    join
    wait_responses();
    lock_random = 1'b0;
    wait_writes();
    poly_random = 1'b0;
    poly_settle();
    poly_read_all(1'b0, SAMPLER_SLOT, 2 * CLIENT_SLOTS);
    poly_read_all(1'b1, SAMPLER_SLOT, 2 * CLIENT_SLOTS);
    if (stalls_seen == 0) begin
      $fatal(1, "stream: no request ever waited");
    end
    $display("stream ports: %0d responses and %0d polynomial reads checked, %0d stalls",
             responses_checked, poly_reads_checked, stalls_seen);
  endtask

  task automatic test_ordering();
    responses_checked = 0;
    poly_random_parts = '1;
    poly_random = 1'b1;
    lock_random = 1'b1;
    fork
      stream_ordering(codec, CODEC, 300, CODEC_SLOT, 1'b0);
      stream_ordering(sampler, SAMPLER, 300, SAMPLER_SLOT, 1'b0);
    join
    wait_responses();
    lock_random = 1'b0;
    wait_writes();
    poly_random = 1'b0;
    poly_settle();
    $display("ordering: %0d read-after-write and write-after-read responses checked",
             responses_checked);
  endtask

  // stream writes held by the lock, then seen by the polynomial unit once idle
  task automatic test_idle();
    poly_reads_checked = 0;
    lock_force = 2'b01;
    fork
      for (int unsigned group = 0; group < N / LANES; group++) begin
        lane_addr_t addr;
        for (int unsigned lane = 0; lane < LANES; lane++) begin
          addr[lane] = SADDR_W'(group * LANES + lane);
        end
        stream_op(sampler, SAMPLER, 1'b1, 1'b0, SAMPLER_SLOT, addr, '1, random_lane_data(), 1'b0,
                  1'b0, 0, '0);
      end
      begin
        repeat (40) @(negedge clk);
        if (stream_wr_idle[SAMPLER] || !sampler.wr_valid || sampler.wr_ready) begin
          $fatal(1, "writes to a locked partition neither queued nor backpressured");
        end

        // hold seven banks' write ports so that only bank 0 drains
        for (int unsigned group = 0; group < BLOCK_CYCLES; group++) begin
          poly_op_t op;
          op = group_op(1'b0, POLY_SLOT, group, 1'b0, 1'b1);
          op.wr_en[0] = 1'b0;
          poly_queue.push_back(op);
        end
        lock_force = '0;
        repeat (BLOCK_CYCLES) begin
          @(negedge clk);
          if (stream_wr_idle[SAMPLER]) begin
            $fatal(1, "write idle while banks 1 to 7 still hold writes");
          end
        end
      end
    join
    while (!stream_wr_idle[SAMPLER]) begin
      @(negedge clk);
    end
    poly_read_all(1'b0, SAMPLER_SLOT, 1);
    $display("write idle: %0d polynomial reads of a stream-written slot checked",
             poly_reads_checked);
  endtask

  // queued requests retire when their partition is scrubbed
  task automatic test_scrub();
    lane_addr_t addr;
    responses_checked = 0;
    poly_reads_checked = 0;
    lock_force = 2'b10;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      addr[lane] = SADDR_W'(lane);
    end
    stream_op(sampler, SAMPLER, 1'b1, 1'b1, SAMPLER_SLOT, addr, '1, random_lane_data(), 1'b0, 1'b1,
              0, '0);
    stream_op(codec, CODEC, 1'b0, 1'b1, 0, '0, '0, '0, 1'b1, 1'b1, SAMPLER_SLOT, addr);
    repeat (4) @(negedge clk);
    scrub_req = 2'b10;
    @(negedge clk);
    scrub_req = '0;
    expect_codec.delete();
    push_expect(CODEC, '0);
    fork
      begin
        // a request during the scrub waits for its end
        stream_op(codec, CODEC, 1'b0, 1'b1, 0, '0, '0, '0, 1'b1, 1'b1, SAMPLER_SLOT, addr);
        if (scrub_busy[1]) begin
          $fatal(1, "read taken during the scrub");
        end
      end
      wait_scrub(1);
    join
    lock_force = '0;
    wait_responses();
    wait_writes();
    poly_read_all(1'b1, 0, SLOTS);
    poly_read_all(1'b0, 0, SLOTS);
    $display("scrub: partition 1 reads zero (%0d reads), partition 0 kept, queued requests retired",
             poly_reads_checked + responses_checked);
  endtask

  // requests of a scrubbed partition queued behind requests of a locked partition
  task automatic test_scrub_behind();
    lane_addr_t addr;
    lane_data_t written;
    responses_checked = 0;
    poly_reads_checked = 0;
    lock_force = 2'b10;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      addr[lane] = SADDR_W'(4 + lane);
    end
    stream_op(sampler, SAMPLER, 1'b1, 1'b1, SAMPLER_SLOT, addr, '1, random_lane_data(), 1'b0, 1'b1,
              0, '0);
    stream_op(codec, CODEC, 1'b1, 1'b1, CODEC_SLOT, addr, '1, random_lane_data(), 1'b0, 1'b1, 0,
              '0);
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      written[lane] = coef_t'($urandom_range(1, Q - 1));
    end
    stream_op(sampler, SAMPLER, 1'b1, 1'b0, SAMPLER_SLOT, addr, '1, written, 1'b1, 1'b0,
              SAMPLER_SLOT, addr);
    stream_op(codec, CODEC, 1'b1, 1'b0, CODEC_SLOT, addr, '1, written, 1'b1, 1'b0, CODEC_SLOT,
              addr);
    expect_sampler.delete();
    expect_codec.delete();
    push_expect(SAMPLER, '0);
    push_expect(CODEC, '0);
    repeat (4) @(negedge clk);
    if (stream_wr_idle != '0) begin
      $fatal(1, "scrub behind a lock: writes not queued");
    end

    // the lock outlasts the scrub, so the queued requests stay behind it
    scrub_req = 2'b01;
    @(negedge clk);
    scrub_req = '0;
    wait_scrub(0);
    repeat (BLOCK_CYCLES) @(negedge clk);
    lock_force = '0;
    wait_responses();
    wait_writes();
    poly_read_all(1'b0, 0, SLOTS);
    poly_read_all(1'b1, 0, SLOTS);
    $display(
        "scrub behind a lock: %0d queued lane requests of the scrubbed partition dropped, %0d checks",
        4 * LANES, poly_reads_checked + responses_checked);
  endtask

  task automatic test_reset_traffic();
    lane_addr_t addr;
    lane_data_t data;
    poly_random_parts = '1;
    poly_random = 1'b1;
    lock_random = 1'b1;
    traffic_stop = '0;
    fork
      stream_random(sampler, SAMPLER, 100000, SAMPLER_SLOT, 2'b11);
      stream_random(codec, CODEC, 100000, CODEC_SLOT, 2'b11);
      begin
        repeat (300) @(negedge clk);
        poly_random = 1'b0;
        lock_random = 1'b0;
        traffic_stop = '1;
        rst_n = 1'b0;
        repeat (3) @(negedge clk);
      end
    join
    traffic_stop = '0;
    poly_queue.delete();
    reset_engine();

    // an access in the first cycle after reset waits for the scrub
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      addr[lane] = SADDR_W'(8 + lane);
    end
    data = random_lane_data();
    fork
      wait_scrub(0);
      wait_scrub(1);
      stream_op(codec, CODEC, 1'b1, 1'b0, CODEC_SLOT, addr, '1, data, 1'b0, 1'b0, 0, '0);
    join
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      shadow[0][map_bank(CODEC_SLOT, int'(addr[lane]))][map_row(CODEC_SLOT, int'(addr[lane]))] =
          data[lane];
    end
    stream_op(codec, CODEC, 1'b0, 1'b0, 0, '0, '0, '0, 1'b1, 1'b0, CODEC_SLOT, addr);
    wait_responses();
    wait_writes();
    poly_reads_checked = 0;
    poly_read_all(1'b0, 0, SLOTS);
    poly_read_all(1'b1, 0, SLOTS);
    $display("reset in traffic: scrubbed again, %0d polynomial reads checked", poly_reads_checked);
  endtask

  initial begin
    cycle = 0;
    rst_n = 1'b0;
    scrub_req = '0;
    poly_random = 1'b0;
    poly_random_parts = '0;
    lock_random = 1'b0;
    lock_force = '0;
    traffic_stop = '0;
    stalls_seen = 0;
    idle_ports();
    if (!$value$plusargs("casedir=%s", casedir)) begin
      $fatal(1, "no +casedir given");
    end
    $readmemh({casedir, "/map.hex"}, map_table);
    if ($isunknown(map_table[SLOTS*N-1])) begin
      $fatal(1, "map table not read from %s", casedir);
    end

    test_map();
    test_groups();
    @(negedge clk);
    test_reset_scrub();
    test_poly();
    test_stream();
    test_ordering();
    test_idle();
    test_scrub();
    test_scrub_behind();
    test_reset_traffic();
    $display("PASS");
    $finish;
  end

endmodule
