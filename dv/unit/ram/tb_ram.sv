module tb_ram;

  localparam int unsigned WATCHDOG_CYCLES = 100000;
  localparam int unsigned BENCHES = 6;

  logic clk;
  logic [BENCHES-1:0] done;
  int unsigned cycle;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // flop arrays, up to 4,096 bits
  tb_ram_1r1w_bench #(
      .NAME ("1r1w flops"),
      .DEPTH(16),
      .WIDTH(36)
  ) flop_1r1w (
      .clk (clk),
      .done(done[0])
  );

  tb_ram_1rw_bench #(
      .NAME ("1rw flops"),
      .DEPTH(16),
      .WIDTH(256)
  ) flop_1rw (
      .clk (clk),
      .done(done[1])
  );

  // one macro row, as in a scratchpad bank and the key store's default build
  tb_ram_1r1w_bench #(
      .NAME ("1r1w one macro row"),
      .DEPTH(128),
      .WIDTH(36)
  ) macro_1r1w (
      .clk (clk),
      .done(done[2])
  );

  tb_ram_1rw_bench #(
      .NAME ("1rw one macro row"),
      .DEPTH(64),
      .WIDTH(512)
  ) macro_1rw (
      .clk (clk),
      .done(done[3])
  );

  // several macro rows and columns, with a padded last column
  tb_ram_1r1w_bench #(
      .NAME  ("1r1w macro tiles"),
      .DEPTH (384),
      .WIDTH (100),
      .LANE_W(16)
  ) tiles_1r1w (
      .clk (clk),
      .done(done[4])
  );

  tb_ram_1rw_bench #(
      .NAME ("1rw macro tiles"),
      .DEPTH(128),
      .WIDTH(300)
  ) tiles_1rw (
      .clk (clk),
      .done(done[5])
  );

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $fatal(1, "watchdog: no finish after %0d cycles", cycle);
    end
  end

  // each bench reaches the wrapper configuration it is named for
  function automatic void expect_width(string what, int unsigned width, int unsigned expected);
    if (width != expected) begin
      $fatal(1, "%s is %0d bits wide, expected %0d", what, width, expected);
    end
  endfunction

  initial begin
    expect_width("1r1w flop row", $bits(flop_1r1w.u_ram.g_flop.mem[0]), 36);
    expect_width("1rw flop row", $bits(flop_1rw.u_ram.g_flop.mem[0]), 256);
    expect_width("1r1w macro outputs", $bits(macro_1r1w.u_ram.g_macro.tile_rd_data), 64);
    expect_width("1rw macro outputs", $bits(macro_1rw.u_ram.g_macro.tile_rdata), 512);
    expect_width("1r1w tiled outputs", $bits(tiles_1r1w.u_ram.g_macro.tile_rd_data), 3 * 128);
    expect_width("1r1w tile select", $bits(tiles_1r1w.u_ram.g_macro.g_rows.rd_tile_q), 2);
    expect_width("1rw tiled outputs", $bits(tiles_1rw.u_ram.g_macro.tile_rdata), 2 * 512);
    expect_width("1rw tile select", $bits(tiles_1rw.u_ram.g_macro.g_rows.rd_tile_q), 1);
  end

  initial begin
    cycle = 0;
    wait (done === '1);
    $display("PASS");
    $finish;
  end

endmodule
