`ifndef SYNTHESIS
module dpq_dma_rd_fifo_chk #(
    parameter int unsigned DEPTH = 4
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       flush,
    input logic                       push,
    input logic                       pop,
    input logic                       empty,
    input logic                       full,
    input logic [$clog2(DEPTH+1)-1:0] count
);

  no_overflow :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n) || flush) push |-> !full);

  no_underflow :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n) || flush) pop |-> !empty);

  count_range :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) count <= ($clog2(
      DEPTH + 1
  ))'(DEPTH));

  // coverage
  cover_full :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n) || flush) full);
  cover_pop_full :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n) || flush) full && pop);
  cover_flush_held :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) flush && !empty);

endmodule

bind dpq_dma_rd_fifo dpq_dma_rd_fifo_chk #(
    .DEPTH(DEPTH)
) u_chk (
    .clk  (clk),
    .rst_n(rst_n),
    .flush(flush),
    .push (push),
    .pop  (pop),
    .empty(empty),
    .full (full),
    .count(count)
);
`endif
