`ifndef SYNTHESIS
module dpq_dsa_one_status_chk (
    input logic clk,
    input logic rst_n,
    input logic start,
    input logic done,
    input logic busy,
    input logic scrub_req,
    input logic scrub_busy
);

  typedef enum logic [1:0] {
    SCRUB_NONE,
    SCRUB_ASKED,
    SCRUB_RUNNING,
    SCRUB_OVER
  } scrub_e;

  // job from its start to its status, and the scrub seen since the start
  logic   open;
  scrub_e scrub;
  logic   past_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open <= 1'b0;
      scrub <= SCRUB_NONE;
      past_valid <= 1'b0;
    end else begin
      past_valid <= 1'b1;
      if (start) open <= 1'b1;
      else if (done) open <= 1'b0;
      if (start) begin
        scrub <= SCRUB_NONE;
      end else if (scrub_req) begin
        scrub <= scrub_busy ? SCRUB_RUNNING : SCRUB_ASKED;
      end else if (scrub == SCRUB_ASKED && scrub_busy) begin
        scrub <= SCRUB_RUNNING;
      end else if (scrub == SCRUB_RUNNING && !scrub_busy) begin
        scrub <= SCRUB_OVER;
      end
    end
  end

`ifdef FORMAL
  assert_done_started :
  assert property (@(posedge clk) !rst_n || !past_valid || !done || open);

  assert_busy_open :
  assert property (@(posedge clk) !rst_n || !past_valid || busy == open);

  assert_done_scrubbed :
  assert property (@(posedge clk) !rst_n || !past_valid || !done || scrub == SCRUB_OVER);
`else
  assert_done_started :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) done |-> open)
  else $error("status without a started job, or a second status for one job");

  assert_busy_open :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) past_valid |-> busy == open)
  else $error("busy differs from the job's span from start to status");

  assert_done_scrubbed :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) done |-> scrub == SCRUB_OVER)
  else $error("status before the scrub that follows the start has ended");
`endif

endmodule

bind dpq_dsa_seq dpq_dsa_one_status_chk u_one_status_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .start     (job.start),
    .done      (job.done),
    .busy      (job.busy),
    .scrub_req (scrub_req),
    .scrub_busy(scrub_busy)
);
`endif
