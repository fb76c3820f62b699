`ifndef SYNTHESIS
module dpq_dsa_seq_queue_chk
  import dpq_dsa_ucode_pkg::*;
#(
    parameter int unsigned DEPTH = 4,
    parameter int unsigned WIDTH = 8
) (
    input logic                                         clk,
    input logic                                         rst_n,
    input logic                                         flush,
    input logic                                         drop_sent,
    input logic                                         push,
    input logic                                         space,
    input logic                                         empty,
    input logic                                         out_valid,
    input logic   [                          WIDTH-1:0] out_payload,
    input logic                                         out_ready,
    input logic                                         done,
    input logic   [                          DEPTH-1:0] live,
    input logic   [                          DEPTH-1:0] sent,
    input usage_t [                          DEPTH-1:0] usage,
    input logic   [(DEPTH > 1 ? $clog2(DEPTH) : 1)-1:0] next,
    input logic   [                $clog2(DEPTH+1)-1:0] count
);

  // the command sent against every command of the unit still open
  logic overlap;
  always_comb begin
    overlap = 1'b0;
    for (int entry = 0; entry < DEPTH; entry++) begin
      if (sent[entry]) begin
        if ((read_mask(
                usage[next].reads
            ) & write_mask(
                usage[entry].writes
            )) != '0 || (write_mask(
                usage[next].writes
            ) & (read_mask(
                usage[entry].reads
            ) | write_mask(
                usage[entry].writes
            ))) != '0) begin
          overlap = 1'b1;
        end
      end
    end
  end

  // the issue logic pushes only into room, and a unit ends only what it was sent
  a_push_space :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) push |-> space)
  else $error("push into a full queue");

  a_done_sent :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  ) || (flush && drop_sent)) done |-> sent != '0)
  else $error("done with no command sent");

  a_count :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) count == $countones(
      live
  ) && empty == (live == '0))
  else $error("queue count differs from its entries");

  a_sent_live :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) (sent & ~live) == '0)
  else $error("an entry is sent but not held");

  // a command goes to its unit only clear of the unit's open ones, and holds until taken
  a_no_conflict :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) out_valid && out_ready |-> !overlap)
  else $error("command sent over one of its unit's open commands");

  a_hold :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  ) || flush) out_valid && !out_ready |=> flush || (out_valid && $stable(
      out_payload
  )))
  else $error("queue output withdrawn");

  c_full :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) !space);
  c_waits :
  cover property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) live != sent && !out_valid && !flush);

endmodule

bind dpq_dsa_seq_queue dpq_dsa_seq_queue_chk #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH)
) u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .flush(flush),
    .drop_sent(drop_sent),
    .push(push),
    .space(space),
    .empty(empty),
    .out_valid(out_valid),
    .out_payload(out_payload),
    .out_ready(out_ready),
    .done(done),
    .live(live_q),
    .sent(sent_q),
    .usage(usage_q),
    .next(next_q),
    .count(count_q)
);
`endif
