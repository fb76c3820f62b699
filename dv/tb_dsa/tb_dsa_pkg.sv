package tb_dsa_pkg;

  import tb_pkg::*;

  localparam longint unsigned TOP_ADDR = 64'd1 << 40;
  localparam int unsigned MAX_BURST_BYTES = 128;
  localparam int unsigned MAX_READS = 8;
  localparam int unsigned ABORT_ISSUE_CYCLES = 8;
  localparam int unsigned ABORT_STATUS_CYCLES = 1000;
  localparam int unsigned HEDGED_WORDS = 4;

  // a job buffer: reads must fall in the bus words of an input, writes in sigma
  typedef struct {
    string           name;
    longint unsigned lo;
    longint unsigned len;
    bit              write;
    bit              required;
  } buffer_t;

  buffer_t buffers[$];

  // per buffer: bus words read (input) or bytes written (sigma), with counts
  int unsigned word_reads[string][longint unsigned];
  int unsigned byte_writes[longint unsigned];
  longint unsigned buffer_first_ar[string];
  longint unsigned buffer_last_r[string];

  // the job in progress as the testbench sees it at the ports
  typedef struct {
    bit              active;
    bit              hedged;
    logic [7:0]      stream_id;
    longint unsigned start_cycle;
    longint unsigned done_cycle;
    longint unsigned abort_cycle;
    longint unsigned error_cycle;
    longint unsigned first_aw_cycle;
    longint unsigned last_response_cycle;
    int unsigned     ars;
    int unsigned     aws;
    int unsigned     bs;
    int unsigned     r_beats;
    int unsigned     drbg_words;
  } job_t;

  job_t job;
  logic [7:0] stream_id;
  int unsigned reads_outstanding;
  int unsigned writes_outstanding;
  int w_beats_owed;

  // register accesses for the driver, each landing no earlier than its due cycle (0: at once)
  typedef struct {
    int unsigned     id;
    bit              write;
    logic [11:0]     addr;
    logic [31:0]     data;
    logic [3:0]      strb;
    longint unsigned due;
  } reg_req_t;

  typedef struct {
    bit              lost;
    logic [31:0]     data;
    int unsigned     resp;
    longint unsigned landed;
  } reg_result_t;

  reg_req_t reg_writes[$];
  reg_req_t reg_reads[$];
  reg_result_t reg_results[int unsigned];
  int unsigned reg_next_id;
  int unsigned reg_ready_percent = 100;

  function automatic longint unsigned round_down(longint unsigned value, longint unsigned unit);
    return value - value % unit;
  endfunction

  function automatic longint unsigned round_up(longint unsigned value, longint unsigned unit);
    return round_down(value + unit - 1, unit);
  endfunction

  function automatic void clear_job(bit hedged);
    job = '{default: 0};
    job.active = 1'b1;
    job.hedged = hedged;
    job.stream_id = stream_id;
    job.start_cycle = cycle;
    word_reads.delete();
    byte_writes.delete();
    buffer_first_ar.delete();
    buffer_last_r.delete();
  endfunction

  // index of the buffer whose bus words hold [addr, addr + bytes), or -1
  function automatic int find_buffer(longint unsigned addr, longint unsigned bytes, bit write,
                                     int unsigned word_bytes);
    foreach (buffers[i]) begin
      longint unsigned lo;
      longint unsigned hi;
      if (buffers[i].write != write || buffers[i].len == 0) continue;
      lo = round_down(buffers[i].lo, word_bytes);
      hi = round_up(buffers[i].lo + buffers[i].len, word_bytes);
      if (addr >= lo && addr + bytes <= hi) return i;
    end
    return -1;
  endfunction

endpackage
