package tb_pkg;

  localparam int unsigned MAX_QUEUES = 32;
  localparam int unsigned ADDR_BITS = 40;
  localparam longint unsigned ADDR_MASK = (64'd1 << ADDR_BITS) - 1;

  typedef logic [7:0] byte_q_t[$];

  // region kinds
  localparam int unsigned REGION_DESC = 0;
  localparam int unsigned REGION_CPL = 1;
  localparam int unsigned REGION_IN = 2;
  localparam int unsigned REGION_OUT = 3;

  // channel indices for ready and valid odds
  localparam int unsigned CH_AR = 0;
  localparam int unsigned CH_R = 1;
  localparam int unsigned CH_AW = 2;
  localparam int unsigned CH_W = 3;
  localparam int unsigned CH_B = 4;

  typedef struct {
    longint unsigned lo;
    longint unsigned len;
    int unsigned     queue;
    int unsigned     kind;
  } region_t;

  typedef struct {
    longint unsigned lo;
    longint unsigned hi;
    int unsigned     resp;
    int unsigned     rw;
    int unsigned     remaining;
  } fault_t;

  typedef struct {
    longint unsigned lo;
    longint unsigned hi;
    int unsigned     cycles;
  } delay_t;

  typedef struct {
    bit              valid;
    longint unsigned desc_base;
    longint unsigned cpl_base;
    int unsigned     log2;
    int unsigned     next_index;
  } ring_t;

  typedef struct {
    int unsigned     index;
    longint unsigned tag;
    int unsigned     status;
    int unsigned     phase;
    bit              dispatched;
  } record_t;

  typedef struct {
    longint unsigned cycle;
    int unsigned     queue;
    longint unsigned addr;
  } read_t;

  typedef struct {
    int unsigned     job;
    int unsigned     offset;
    longint unsigned addr;
    int unsigned     len;
    string           file;
  } candidate_t;

  // run state
  longint unsigned cycle;
  int unsigned errors;
  int unsigned checks;
  int unsigned num_queues = 16;
  logic [63:0] seed = 64'd1;

  // memory model contents, bytes never written read as zero
  logic [7:0] memory[longint unsigned];

  // memory timing and faults
  int unsigned rd_latency_min = 100;
  int unsigned rd_latency_max = 100;
  int unsigned wr_latency_min = 100;
  int unsigned wr_latency_max = 100;
  int unsigned ready_percent[5] = '{100, 100, 100, 100, 100};
  bit interleave;
  fault_t faults[$];
  delay_t delays[$];

  // reset release and the first descriptor fetch after it
  longint unsigned release_cycle;
  longint unsigned first_fetch_cycle;

  // scoreboard state
  region_t regions[$];
  ring_t rings[MAX_QUEUES];
  record_t expected[MAX_QUEUES][$];
  int unsigned records_seen[MAX_QUEUES];
  int unsigned records_failed[MAX_QUEUES];
  longint unsigned fetch_cycle[MAX_QUEUES][int unsigned];
  longint unsigned record_b_cycle[MAX_QUEUES][int unsigned];
  longint unsigned record_fetch_cycle[MAX_QUEUES][int unsigned];

  // trace of the ports for a checker that runs after the test, and records written with OKAY
  int trace_fd;
  int unsigned records_ok[MAX_QUEUES];

  // reads of the job contexts, and the cycle a script marked
  read_t job_reads[$];
  longint unsigned mark_cycle;

  // drbg model state
  logic [63:0] drbg_words[$];
  int unsigned drbg_taken;
  int unsigned drbg_base;
  int unsigned drbg_mode;
  int unsigned drbg_gap_first;
  int unsigned drbg_gap_next;
  int unsigned drbg_epoch;

  // register accesses waiting for the driver, and their outcomes
  typedef struct {
    int unsigned id;
    bit          write;
    logic [17:0] addr;
    logic [31:0] data;
    logic [3:0]  strb;
    logic [2:0]  prot;
    logic [31:0] expect_data;
    logic [31:0] mask;
    int unsigned expect_resp;
    bit          check_data;
    bit          first_cycle;
    string       label;
    // cycle in which the handshakes must land, zero for as soon as possible
    bit [63:0]   at_cycle;
  } lite_t;

  typedef struct {
    bit          lost;
    logic [31:0] data;
    int unsigned resp;
  } lite_result_t;

  lite_t lite_writes[$];
  lite_t lite_reads[$];
  lite_result_t lite_results[int unsigned];
  int unsigned lite_next_id;

  // records in write order, for the fairness windows
  typedef struct {
    int unsigned     queue;
    int unsigned     index;
    longint unsigned cycles;
    longint unsigned cycle;
  } record_log_t;

  record_log_t record_log[$];

  // outputs checked when the job's record is written, then refilled so that the next job of the
  // same buffers cannot pass on old contents
  typedef struct {
    longint unsigned addr;
    string           blob;
    logic [7:0]      refill;
  } output_check_t;

  byte_q_t blobs[string];
  output_check_t output_checks[MAX_QUEUES][int unsigned][$];

  // jobs whose outputs depend on where their drbg run starts
  int unsigned job_words[int unsigned];
  int unsigned optional_words[int unsigned];
  candidate_t candidates[$];

  function automatic void fail(string message);
    errors++;
    $display("FAIL cycle %0d: %s", cycle, message);
    $error("%s", message);
  endfunction

  function automatic void check(bit condition, string message);
    checks++;
    if (!condition) fail(message);
  endfunction

  function automatic void note(string message);
    $display("cycle %0d: %s", cycle, message);
  endfunction

  // xorshift generator, one state per user
  function automatic logic [63:0] next_random(ref logic [63:0] state);
    state ^= state << 13;
    state ^= state >> 7;
    state ^= state << 17;
    return state;
  endfunction

  function automatic bit chance(ref logic [63:0] state, input int unsigned percent);
    if (percent >= 100) return 1'b1;
    return (next_random(state) % 100) < percent;
  endfunction

  function automatic int unsigned pick(ref logic [63:0] state, input int unsigned low,
                                       input int unsigned high);
    if (high <= low) return low;
    return low + int'(next_random(state) % (high - low + 1));
  endfunction

  // memory

  function automatic logic [7:0] mem_read(longint unsigned addr);
    longint unsigned key = addr & ADDR_MASK;
    if (memory.exists(key)) return memory[key];
    return 8'h00;
  endfunction

  function automatic void mem_write(longint unsigned addr, logic [7:0] value);
    memory[addr&ADDR_MASK] = value;
  endfunction

  // a fault with a remaining count answers that many bursts and is then gone; zero is for ever
  function automatic int unsigned fault_resp(longint unsigned addr, longint unsigned len,
                                             int unsigned rw);
    foreach (faults[i]) begin
      if ((faults[i].rw & rw) != 0 && addr < faults[i].hi && addr + len > faults[i].lo) begin
        int unsigned resp = faults[i].resp;
        if (faults[i].remaining == 1) faults.delete(i);
        else if (faults[i].remaining > 1) faults[i].remaining--;
        return resp;
      end
    end
    return 0;
  endfunction

  function automatic void trace(string text);
    if (trace_fd != 0) $fdisplay(trace_fd, "%0d %s", cycle, text);
  endfunction

  function automatic int unsigned extra_delay(longint unsigned addr);
    foreach (delays[i]) begin
      if (addr >= delays[i].lo && addr < delays[i].hi) return delays[i].cycles;
    end
    return 0;
  endfunction

  // regions and rings

  function automatic string kind_name(int unsigned kind);
    case (kind)
      REGION_DESC: return "descriptor ring";
      REGION_CPL: return "completion ring";
      REGION_IN: return "input buffer";
      default: return "output buffer";
    endcase
  endfunction

  function automatic void add_region(int unsigned queue, longint unsigned lo, longint unsigned len,
                                     int unsigned kind);
    region_t region;
    region.lo = lo & ADDR_MASK;
    region.len = len;
    region.queue = queue;
    region.kind = kind;
    regions.push_back(region);
  endfunction

  // a burst must sit inside one region of its queue and kind; buffers may wrap at 2^40
  function automatic bit in_region(longint unsigned addr, longint unsigned len, int unsigned queue,
                                   int unsigned kind);
    foreach (regions[i]) begin
      longint unsigned offset = (addr - regions[i].lo) & ADDR_MASK;
      if (regions[i].queue == queue && regions[i].kind == kind && offset + len <= regions[i].len)
        return 1'b1;
    end
    return 1'b0;
  endfunction

  // a read at the start of one of the queue's input buffers, which a job makes once when it starts
  function automatic bit input_start(longint unsigned addr, int unsigned queue);
    foreach (regions[i]) begin
      if (regions[i].queue == queue && regions[i].kind == REGION_IN
          && regions[i].lo == (addr & ADDR_MASK))
        return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic string region_owner(longint unsigned addr);
    foreach (regions[i]) begin
      longint unsigned offset = (addr - regions[i].lo) & ADDR_MASK;
      if (offset < regions[i].len)
        return $sformatf("%s of queue %0d", kind_name(regions[i].kind), regions[i].queue);
    end
    return "no region";
  endfunction

  function automatic void set_ring(int unsigned queue, longint unsigned desc_base,
                                   longint unsigned cpl_base, int unsigned log2,
                                   int unsigned first_index);
    rings[queue].valid = 1'b1;
    rings[queue].desc_base = desc_base;
    rings[queue].cpl_base = cpl_base;
    rings[queue].log2 = log2;
    rings[queue].next_index = first_index;
    add_region(queue, desc_base, 64 << log2, REGION_DESC);
    add_region(queue, cpl_base, 16 << log2, REGION_CPL);
  endfunction

  function automatic void clear_state();
    regions.delete();
    job_reads.delete();
    candidates.delete();
    job_words.delete();
    optional_words.delete();
    for (int q = 0; q < MAX_QUEUES; q++) begin
      rings[q].valid = 1'b0;
      expected[q].delete();
      records_seen[q] = 0;
      records_failed[q] = 0;
      records_ok[q] = 0;
      fetch_cycle[q].delete();
      record_b_cycle[q].delete();
      record_fetch_cycle[q].delete();
      output_checks[q].delete();
    end
    record_log.delete();
  endfunction

  // descriptor fetch seen on AR with ID 0
  function automatic void fetch_seen(int unsigned queue, longint unsigned addr);
    longint unsigned slot;
    if (first_fetch_cycle == 0) first_fetch_cycle = cycle;
    if (queue >= MAX_QUEUES || !rings[queue].valid) return;
    slot = ((addr - rings[queue].desc_base) & ADDR_MASK) >> 6;
    fetch_cycle[queue][int'(slot)] = cycle;
  endfunction

  function automatic longint unsigned bytes_to_int(
      const ref byte_q_t data, input int unsigned first, input int unsigned count);
    longint unsigned value = 0;
    for (int i = count - 1; i >= 0; i--) value = (value << 8) | data[first+i];
    return value;
  endfunction

  function automatic void check_outputs(int unsigned queue, int unsigned index);
    if (!output_checks[queue].exists(index)) return;
    for (int k = 0; k < output_checks[queue][index].size(); k++) begin
      output_check_t entry = output_checks[queue][index][k];
      int unsigned   differ = 0;
      checks++;
      if (!blobs.exists(entry.blob)) begin
        fail($sformatf("queue %0d record %0d: no expected data %s", queue, index, entry.blob));
        continue;
      end
      for (int i = 0; i < blobs[entry.blob].size(); i++) begin
        logic [7:0] seen = mem_read(entry.addr + i);
        if (seen !== blobs[entry.blob][i]) begin
          if (differ == 0)
            fail($sformatf(
                 "queue %0d record %0d %s at %010h: byte %0d is %02h, expected %02h",
                 queue,
                 index,
                 entry.blob,
                 entry.addr,
                 i,
                 seen,
                 blobs[entry.blob][i]
                 ));
          differ++;
        end
        mem_write(entry.addr + i, entry.refill);
      end
    end
    output_checks[queue].delete(index);
  endfunction

  // a write burst whose response has been handed to the engine
  function automatic void write_done(int unsigned id, int unsigned queue, longint unsigned addr,
                                     const ref byte_q_t data, input int unsigned resp,
                                     input longint unsigned aw_cycle);
    record_t want;
    ring_t ring;
    int unsigned slot;
    longint unsigned tag;
    longint unsigned info;
    longint unsigned cycles;
    longint unsigned fetched;
    int unsigned index;
    int unsigned status;
    int unsigned phase;
    if (trace_fd != 0) begin
      string bytes = "";
      foreach (data[i]) bytes = {bytes, $sformatf("%02h", data[i])};
      trace($sformatf("B %0d %0d %0d %010h %0d %s", aw_cycle, id, queue, addr, resp, bytes));
      if (id == 3 && resp == 0 && queue < MAX_QUEUES) records_ok[queue]++;
      return;
    end
    if (id != 3) return;
    if (queue >= MAX_QUEUES || !rings[queue].valid) begin
      fail($sformatf("record write at %010h for queue %0d, which has no ring", addr, queue));
      return;
    end
    ring = rings[queue];
    if (resp != 0) begin
      records_failed[queue]++;
      note($sformatf("queue %0d record write at %010h got response %0d", queue, addr, resp));
      return;
    end
    if (data.size() != 16) begin
      fail($sformatf("queue %0d record write of %0d bytes", queue, data.size()));
      return;
    end
    tag = bytes_to_int(data, 0, 8);
    info = bytes_to_int(data, 8, 4);
    cycles = bytes_to_int(data, 12, 4);
    index = int'(info & 16'hFFFF);
    status = int'((info >> 16) & 8'hFF);
    phase = int'((info >> 24) & 1);
    if (expected[queue].size() == 0) begin
      fail($sformatf(
           "queue %0d unexpected record: index %0d tag %016h status %0d", queue, index, tag, status
           ));
      return;
    end
    want = expected[queue].pop_front();
    records_seen[queue]++;
    slot = want.index & ((1 << ring.log2) - 1);
    checks++;
    if (addr != ((ring.cpl_base + 16 * slot) & ADDR_MASK))
      fail($sformatf(
           "queue %0d record %0d written at %010h, expected %010h",
           queue,
           want.index,
           addr,
           (ring.cpl_base + 16 * slot) & ADDR_MASK
           ));
    if (index != want.index || tag != want.tag || status != want.status || phase != want.phase)
      fail($sformatf(
           "queue %0d record: index %0d tag %016h status %0d phase %0d, expected index %0d tag %016h status %0d phase %0d",
           queue,
           index,
           tag,
           status,
           phase,
           want.index,
           want.tag,
           want.status,
           want.phase
           ));
    if ((info >> 25) != 0)
      fail($sformatf("queue %0d record %0d info word %08h has bits 31:25 set", queue, index, info));
    fetched = fetch_cycle[queue].exists(slot) ? fetch_cycle[queue][slot] : 0;
    if (want.dispatched) begin
      if (cycles == 0)
        fail($sformatf("queue %0d record %0d of a dispatched job has CYCLES 0", queue, index));
      else if (fetch_cycle[queue].exists(slot) && cycles > aw_cycle - fetched)
        fail($sformatf(
             "queue %0d record %0d CYCLES %0d exceeds the %0d cycles from fetch to record",
             queue,
             index,
             cycles,
             aw_cycle - fetched
             ));
    end else if (cycles != 0) begin
      fail($sformatf(
           "queue %0d record %0d of a refused descriptor has CYCLES %0d", queue, index, cycles));
    end
    check_outputs(queue, want.index);
    record_log.push_back('{queue, want.index, cycles, cycle});
    record_b_cycle[queue][want.index] = cycle;
    record_fetch_cycle[queue][want.index] = fetched;
    note($sformatf("queue %0d record %0d status %0d cycles %0d", queue, index, status, cycles));
  endfunction

endpackage
