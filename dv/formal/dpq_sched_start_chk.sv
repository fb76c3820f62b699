`ifndef SYNTHESIS
module dpq_sched_start_chk
  import dpq_pkg::*;
#(
    parameter int unsigned NUM_QUEUES = 16
) (
    input logic                                   clk,
    input logic                                   rst_n,
    input logic [NUM_QUEUES-1:0]                  enable,
    input logic [NUM_QUEUES-1:0]                  force_disable,
    input logic [NUM_QUEUES-1:0][RING_LOG2_W-1:0] ring_log2,
    input logic [NUM_QUEUES-1:0][      IDX_W-1:0] doorbell,
    input logic [NUM_QUEUES-1:0][   WEIGHT_W-1:0] weight,
    input logic [NUM_QUEUES-1:0]                  restart,
    input logic [NUM_QUEUES-1:0][      IDX_W-1:0] head,
    input logic [NUM_QUEUES-1:0]                  halted,
    input logic [NUM_QUEUES-1:0][      IDX_W-1:0] cpl_index,
    input logic                                   job_valid,
    input logic [   QUEUE_W-1:0]                  job_queue
);

  logic [NUM_QUEUES-1:0][IDX_W-1:0] mask;
  logic [NUM_QUEUES-1:0] quiet;
  logic [NUM_QUEUES-1:0] backlogged;
  logic [NUM_QUEUES-1:0] backlogged_q;
  logic [NUM_QUEUES-1:0] quiet_q;
  logic [NUM_QUEUES-1:0] restart_q;
  logic [NUM_QUEUES-1:0][IDX_W-1:0] head_q;
  logic [NUM_QUEUES-1:0] turn;
  logic [NUM_QUEUES-1:0] started;
  logic [NUM_QUEUES-1:0] dispatched;

  // a queue waits from the doorbell that makes it backlogged, with no job in flight and no
  // descriptor posted, until its head descriptor is taken; the other queues' jobs and head
  // moves meanwhile are counted. The bound is that of equal weights, so a wait during which
  // the weights differed is not judged.
  logic [NUM_QUEUES-1:0] waiting;
  logic [NUM_QUEUES-1:0] uneven_seen;
  logic uneven;
  logic [NUM_QUEUES-1:0][NUM_QUEUES-1:0] jobs_seen;
  logic [NUM_QUEUES-1:0][NUM_QUEUES-1:0] turns_seen;

  function automatic logic [IDX_W-1:0] index_mask(logic [RING_LOG2_W-1:0] log2);
    return IDX_W'((32'd2 << log2) - 32'd1);
  endfunction

  for (genvar queue = 0; queue < NUM_QUEUES; queue++) begin : g_queue
    assign mask[queue] = index_mask(ring_log2[queue]);
    assign backlogged[queue] = enable[queue] && !force_disable[queue] && !halted[queue]
        && ((doorbell[queue] & mask[queue]) != head[queue]);
    assign quiet[queue] = (head[queue] == (cpl_index[queue] & mask[queue]))
        && (head[queue] == (doorbell[queue] & mask[queue]));
    assign turn[queue] = (head[queue] != head_q[queue]) && !restart_q[queue];
    assign started[queue] = backlogged[queue] && !backlogged_q[queue] && quiet_q[queue];
    assign dispatched[queue] = job_valid && (job_queue == QUEUE_W'(queue));
  end

  always_comb begin
    uneven = 1'b0;
    for (int queue = 1; queue < NUM_QUEUES; queue++) begin
      if (weight[queue] != weight[0]) uneven = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      backlogged_q <= '0;
      quiet_q <= '0;
      restart_q <= '0;
      head_q <= '0;
      waiting <= '0;
      uneven_seen <= '0;
      jobs_seen <= '0;
      turns_seen <= '0;
    end else begin
      backlogged_q <= backlogged;
      restart_q <= restart;
      head_q <= head;
      quiet_q <= quiet;
      for (int queue = 0; queue < NUM_QUEUES; queue++) begin
        if (started[queue]) begin
          waiting[queue] <= 1'b1;
          uneven_seen[queue] <= uneven;
          jobs_seen[queue] <= '0;
          turns_seen[queue] <= '0;
        end else if (waiting[queue] && (turn[queue] || !backlogged[queue])) begin
          waiting[queue] <= 1'b0;
        end else if (waiting[queue]) begin
          uneven_seen[queue] <= uneven_seen[queue] | uneven;
          jobs_seen[queue]   <= jobs_seen[queue] | dispatched;
          turns_seen[queue]  <= turns_seen[queue] | turn;
        end
      end
    end
  end

`ifdef FORMAL
  for (genvar queue = 0; queue < NUM_QUEUES; queue++) begin : g_formal
    assert_one_job_each :
    assert property (@(posedge clk) !rst_n || !waiting[queue] || turn[queue]
        || ((jobs_seen[queue] & dispatched) == '0));

    assert_one_turn_each :
    assert property (@(posedge clk) !rst_n || !waiting[queue] || turn[queue]
        || ((turns_seen[queue] & turn) == '0));
  end
`else
  for (genvar queue = 0; queue < NUM_QUEUES; queue++) begin : g_sim
    assert_one_job_each :
    assert property (@(posedge clk) disable iff (!$sampled(
        rst_n
    )) waiting[queue] && !uneven_seen[queue] && !uneven &&
        !turn[queue] |-> (jobs_seen[queue] & dispatched) == '0);

    assert_one_turn_each :
    assert property (@(posedge clk) disable iff (!$sampled(
        rst_n
    )) waiting[queue] && !uneven_seen[queue] && !uneven &&
        !turn[queue] |-> (turns_seen[queue] & turn) == '0);
  end
`endif

endmodule

bind dpq_sched dpq_sched_start_chk #(
    .NUM_QUEUES(NUM_QUEUES)
) u_start_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .enable       (qcfg.enable),
    .force_disable(qcfg.force_disable),
    .ring_log2    (qcfg.ring_log2),
    .doorbell     (qcfg.doorbell),
    .weight       (qcfg.weight),
    .restart      (qcfg.restart),
    .head         (qcfg.head),
    .halted       (qcfg.halted),
    .cpl_index    (qcfg.cpl_index),
    .job_valid    (job.valid),
    .job_queue    (job.job.queue)
);
`endif
