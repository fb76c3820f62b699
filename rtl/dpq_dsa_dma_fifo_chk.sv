`ifndef SYNTHESIS
module dpq_dsa_dma_fifo_chk #(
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

  a_no_overflow :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n) || flush) push |-> !full || pop);

  a_no_underflow :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n) || flush) pop |-> !empty);

  a_count_range :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) count <= ($clog2(
      DEPTH + 1
  ))'(DEPTH));

  c_full :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n) || flush) full);

endmodule

bind dpq_dsa_dma_fifo dpq_dsa_dma_fifo_chk #(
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
