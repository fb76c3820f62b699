module tb_dsa_dma;

  localparam longint unsigned WATCHDOG = 2_000_000;

  logic done_wide;
  logic done_narrow;
  longint unsigned cycles_wide;
  longint unsigned cycles_narrow;

  tb_dsa_dma_bench #(
      .AXI_DATA_WIDTH(128)
  ) wide (
      .done  (done_wide),
      .cycles(cycles_wide)
  );

  tb_dsa_dma_bench #(
      .AXI_DATA_WIDTH(64)
  ) narrow (
      .done  (done_narrow),
      .cycles(cycles_narrow)
  );

  initial begin
    while (!(done_wide === 1'b1 && done_narrow === 1'b1)) begin
      #1000;
      if (cycles_wide > WATCHDOG || cycles_narrow > WATCHDOG)
        $fatal(1, "FAIL: tb_dsa_dma watchdog after %0d and %0d cycles", cycles_wide, cycles_narrow);
    end
    $display("tb_dsa_dma: %0d and %0d cycles", cycles_wide, cycles_narrow);
    $display("PASS");
    $finish;
  end

endmodule
