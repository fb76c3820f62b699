module tb_ram_1r1w_bench #(
    parameter string NAME = "1r1w",
    parameter int unsigned DEPTH = 16,
    parameter int unsigned WIDTH = 36,
    parameter int unsigned LANE_W = 12,
    parameter int unsigned RANDOM_CYCLES = 4000,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic clk,
    output logic done
);

  localparam int unsigned LANES = (WIDTH + LANE_W - 1) / LANE_W;
  localparam int unsigned COMBINATIONS = (LANES <= 8) ? (1 << LANES) : 256;

  typedef logic [WIDTH-1:0] word_t;

  logic               rd_en;
  logic  [ADDR_W-1:0] rd_addr;
  word_t              rd_data;
  logic               wr_en;
  logic  [ADDR_W-1:0] wr_addr;
  word_t              wr_data;
  word_t              wr_mask;

  dpq_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk    (clk),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_data(rd_data),
      .wr_en  (wr_en),
      .wr_addr(wr_addr),
      .wr_data(wr_data),
      .wr_mask(wr_mask)
  );

  // reference array and the read data it predicts
  word_t       reference      [DEPTH];
  word_t       expected;
  bit          expected_known;
  int unsigned reads_checked;
  int unsigned writes_done;
  int unsigned masked_writes;
  int unsigned same_row;

  function automatic word_t random_word();
    word_t word;
    for (int unsigned bit_index = 0; bit_index < WIDTH; bit_index += 32) begin
      word = (word << 32) | word_t'($urandom);
    end
    return word;
  endfunction

  function automatic word_t lane_mask(int unsigned lanes);
    word_t mask;
    mask = '0;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      if (lanes[lane]) begin
        for (
            int unsigned bit_index = lane * LANE_W;
            bit_index < (lane + 1) * LANE_W && bit_index < WIDTH;
            bit_index++
        ) begin
          mask[bit_index] = 1'b1;
        end
      end
    end
    return mask;
  endfunction

  // one cycle: drive at the falling edge, check the read of the previous cycle
  task automatic step(bit read, int unsigned read_row, bit write, int unsigned write_row,
                      word_t data, word_t mask);
    rd_en   = read;
    rd_addr = ADDR_W'(read_row);
    wr_en   = write;
    wr_addr = ADDR_W'(write_row);
    wr_data = data;
    wr_mask = mask;
    @(posedge clk);
    if (read) begin
      expected = reference[read_row];
      expected_known = 1'b1;
    end
    if (write) begin
      reference[write_row] = (reference[write_row] & ~mask) | (data & mask);
      writes_done++;
      if (mask != '1) masked_writes++;
      if (read && read_row == write_row) same_row++;
    end
    @(negedge clk);
    if (expected_known) begin
      if (rd_data !== expected) begin
        $fatal(1, "%s: read data %h, expected %h", NAME, rd_data, expected);
      end
      reads_checked++;
    end
  endtask

  task automatic idle(int unsigned cycles);
    repeat (cycles) step(1'b0, 0, 1'b0, 0, '0, '0);
  endtask

  task automatic read_all();
    for (int unsigned row = 0; row < DEPTH; row++) begin
      step(1'b1, row, 1'b0, 0, '0, '0);
    end
  endtask

  initial begin
    done = 1'b0;
    expected_known = 1'b0;
    reads_checked = 0;
    writes_done = 0;
    masked_writes = 0;
    same_row = 0;
    rd_en = 1'b0;
    wr_en = 1'b0;
    @(negedge clk);

    // every row written whole, then read back
    for (int unsigned row = 0; row < DEPTH; row++) begin
      step(1'b0, 0, 1'b1, row, random_word(), '1);
    end
    read_all();

    // read data holds while no read is made, also through writes
    step(1'b1, DEPTH - 1, 1'b0, 0, '0, '0);
    step(1'b0, 0, 1'b1, DEPTH - 1, random_word(), '1);
    idle(3);

    // a read and a write of one row in one cycle return the old word
    for (int unsigned row = 0; row < DEPTH; row += (DEPTH > 8) ? DEPTH / 8 : 1) begin
      step(1'b1, row, 1'b1, row, random_word(), '1);
      step(1'b1, row, 1'b0, 0, '0, '0);
      step(1'b1, row, 1'b1, row, random_word(), lane_mask(1));
      step(1'b1, row, 1'b0, 0, '0, '0);
    end

    // every lane alone and every combination of lanes, on the first and last rows
    for (int unsigned lanes = 0; lanes < COMBINATIONS; lanes++) begin
      step(1'b0, 0, 1'b1, 0, random_word(), lane_mask(lanes));
      step(1'b1, 0, 1'b1, DEPTH - 1, random_word(), lane_mask(lanes));
      step(1'b1, DEPTH - 1, 1'b0, 0, '0, '0);
    end

    // every bit alone
    for (int unsigned bit_index = 0; bit_index < WIDTH; bit_index++) begin
      step(1'b0, 0, 1'b1, 1, ~reference[1], word_t'(1) << bit_index);
      step(1'b1, 1, 1'b0, 0, '0, '0);
    end

    // random traffic with random masks
    for (int unsigned cycle = 0; cycle < RANDOM_CYCLES; cycle++) begin
      word_t mask;
      int unsigned read_row;
      int unsigned write_row;
      read_row  = $urandom_range(0, DEPTH - 1);
      write_row = ($urandom_range(0, 3) == 0) ? read_row : $urandom_range(0, DEPTH - 1);
      case ($urandom_range(
          0, 3
      ))
        0: mask = '1;
        1: mask = lane_mask($urandom_range(0, COMBINATIONS - 1));
        default: mask = random_word();
      endcase
      step($urandom_range(0, 2) != 0, read_row, $urandom_range(0, 1) != 0, write_row, random_word(),
           mask);
    end
    read_all();

    $display("%s (%0d x %0d): %0d reads checked, %0d writes (%0d masked, %0d to the row read)",
             NAME, DEPTH, WIDTH, reads_checked, writes_done, masked_writes, same_row);
    done = 1'b1;
  end

endmodule
