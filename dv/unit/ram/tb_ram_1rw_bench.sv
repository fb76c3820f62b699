module tb_ram_1rw_bench #(
    parameter string NAME = "1rw",
    parameter int unsigned DEPTH = 16,
    parameter int unsigned WIDTH = 64,
    parameter int unsigned RANDOM_CYCLES = 2000,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic clk,
    output logic done
);

  typedef logic [WIDTH-1:0] word_t;

  logic               en;
  logic               we;
  logic  [ADDR_W-1:0] addr;
  word_t              wdata;
  word_t              rdata;

  dpq_ram_1rw #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk  (clk),
      .en   (en),
      .we   (we),
      .addr (addr),
      .wdata(wdata),
      .rdata(rdata)
  );

  // reference array and the read data it predicts
  word_t       reference        [DEPTH];
  word_t       expected;
  bit          expected_known;
  int unsigned reads_checked;
  int unsigned writes_done;
  int unsigned write_after_read;

  function automatic word_t random_word();
    word_t word;
    for (int unsigned bit_index = 0; bit_index < WIDTH; bit_index += 32) begin
      word = (word << 32) | word_t'($urandom);
    end
    return word;
  endfunction

  // one cycle: drive at the falling edge, check the output after the rising edge
  task automatic step(bit enable, bit write, int unsigned row, word_t data);
    en    = enable;
    we    = write;
    addr  = ADDR_W'(row);
    wdata = data;
    @(posedge clk);
    if (enable && write) begin
      reference[row] = data;
      writes_done++;
    end else if (enable) begin
      expected = reference[row];
      expected_known = 1'b1;
    end
    @(negedge clk);
    if (expected_known) begin
      if (rdata !== expected) begin
        $fatal(1, "%s: read data %h, expected %h", NAME, rdata, expected);
      end
      reads_checked++;
    end
  endtask

  task automatic read_all();
    for (int unsigned row = 0; row < DEPTH; row++) begin
      step(1'b1, 1'b0, row, '0);
    end
  endtask

  initial begin
    done = 1'b0;
    expected_known = 1'b0;
    reads_checked = 0;
    writes_done = 0;
    write_after_read = 0;
    en = 1'b0;
    we = 1'b0;
    @(negedge clk);

    // every row written, then read back
    for (int unsigned row = 0; row < DEPTH; row++) begin
      step(1'b1, 1'b1, row, random_word());
    end
    read_all();

    // the read word holds through idle cycles and through a write of its own row
    for (int unsigned row = 0; row < DEPTH; row += (DEPTH > 8) ? DEPTH / 8 : 1) begin
      step(1'b1, 1'b0, row, '0);
      step(1'b1, 1'b1, row, random_word());
      write_after_read++;
      step(1'b0, 1'b1, row, random_word());
      step(1'b0, 1'b0, row, '0);
      step(1'b1, 1'b0, row, '0);
    end

    // random traffic
    for (int unsigned cycle = 0; cycle < RANDOM_CYCLES; cycle++) begin
      step($urandom_range(0, 3) != 0, $urandom_range(0, 1) != 0, $urandom_range(0, DEPTH - 1),
           random_word());
    end
    read_all();

    $display("%s (%0d x %0d): %0d reads checked, %0d writes (%0d right after a read of the row)",
             NAME, DEPTH, WIDTH, reads_checked, writes_done, write_after_read);
    done = 1'b1;
  end

endmodule
