module dpq_dsa_seq_queue
  import dpq_dsa_ucode_pkg::*;
#(
    parameter int unsigned DEPTH = 4,
    parameter int unsigned WIDTH = 8
) (
    input logic clk,
    input logic rst_n,

    // abort: drop what was not sent; with drop_sent, drop the rest too
    input logic flush,
    input logic drop_sent,

    // issue side
    input  logic                   push,
    input  logic       [WIDTH-1:0] push_payload,
    input  usage_t                 push_usage,
    output logic                   space,
    output logic                   empty,
    output resources_t             reads,
    output resources_t             writes,

    // unit side, one command sent at a time in order and ended in order
    input  logic             enable,
    output logic             out_valid,
    output logic [WIDTH-1:0] out_payload,
    input  logic             out_ready,
    input  logic             done
);

  localparam int unsigned INDEX_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

  logic       [  DEPTH-1:0][WIDTH-1:0] payload_q;
  usage_t     [  DEPTH-1:0]            usage_q;
  logic       [  DEPTH-1:0]            live_q;
  logic       [  DEPTH-1:0]            sent_q;
  logic       [INDEX_W-1:0]            head_q;
  logic       [INDEX_W-1:0]            next_q;
  logic       [INDEX_W-1:0]            tail_q;
  logic       [COUNT_W-1:0]            count_q;

  resources_t                          sent_reads;
  resources_t                          sent_writes;
  resources_t                          next_reads;
  resources_t                          next_writes;
  logic                                conflict;
  logic                                fire;

  function automatic logic [INDEX_W-1:0] step(logic [INDEX_W-1:0] index);
    return (index == INDEX_W'(DEPTH - 1)) ? '0 : index + 1'b1;
  endfunction

  // resources of every entry, and of the entries already in the unit
  always_comb begin
    reads = '0;
    writes = '0;
    sent_reads = '0;
    sent_writes = '0;
    for (int entry = 0; entry < DEPTH; entry++) begin
      if (live_q[entry]) begin
        reads  = reads | read_mask(usage_q[entry].reads);
        writes = writes | write_mask(usage_q[entry].writes);
      end
      if (sent_q[entry]) begin
        sent_reads  = sent_reads | read_mask(usage_q[entry].reads);
        sent_writes = sent_writes | write_mask(usage_q[entry].writes);
      end
    end
  end

  // a command waits in the queue while it conflicts with one of its own unit that has not ended
  assign next_reads = read_mask(usage_q[next_q].reads);
  assign next_writes = write_mask(usage_q[next_q].writes);
  assign conflict = ((next_reads & sent_writes) | (next_writes & (sent_reads | sent_writes))) != '0;

  assign space = count_q != COUNT_W'(DEPTH);
  assign empty = count_q == '0;
  assign out_valid = rst_n && !flush && live_q[next_q] && !sent_q[next_q] && enable && !conflict;
  assign out_payload = payload_q[next_q];
  assign fire = out_valid && out_ready;

  always_ff @(posedge clk) begin
    if (!rst_n || (flush && drop_sent)) begin
      live_q  <= '0;
      sent_q  <= '0;
      head_q  <= '0;
      next_q  <= '0;
      tail_q  <= '0;
      count_q <= '0;
    end else if (flush) begin
      // entries not yet sent are dropped, sent ones still wait for their done
      live_q  <= sent_q;
      tail_q  <= next_q;
      count_q <= COUNT_W'($countones(sent_q)) - COUNT_W'(done);
      if (done) begin
        live_q[head_q] <= 1'b0;
        sent_q[head_q] <= 1'b0;
        head_q <= step(head_q);
      end
    end else begin
      if (done) begin
        live_q[head_q] <= 1'b0;
        sent_q[head_q] <= 1'b0;
        head_q <= step(head_q);
      end
      if (fire) begin
        sent_q[next_q] <= 1'b1;
        next_q <= step(next_q);
      end
      if (push) begin
        live_q[tail_q] <= 1'b1;
        tail_q <= step(tail_q);
      end
      count_q <= count_q + COUNT_W'(push) - COUNT_W'(done);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      payload_q <= '0;
      usage_q   <= '0;
    end else if (push && !flush) begin
      payload_q[tail_q] <= push_payload;
      usage_q[tail_q]   <= push_usage;
    end
  end

endmodule
