`ifndef SYNTHESIS
module dpq_dsa_regs_chk
  import dpq_dsa_pkg::*;
#(
    parameter int unsigned MIN_LOOP_LIMIT = DSA_LOOP_LIMIT_FLOOR
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic                           awvalid,
    input logic                           awready,
    input logic                           wvalid,
    input logic                           wready,
    input logic                           bvalid,
    input logic                           bready,
    input logic     [                1:0] bresp,
    input logic                           arvalid,
    input logic                           arready,
    input logic                           rvalid,
    input logic                           rready,
    input logic     [                1:0] rresp,
    input logic     [DSA_AXIL_DATA_W-1:0] rdata,
    input logic                           irq,
    input logic                           irq_done,
    input logic                           irq_enable,
    input logic                           busy,
    input logic                           start,
    input logic                           abort,
    input dsa_job_t                       job,
    input logic                           done,
    input logic     [     DSA_ITER_W-1:0] loop_limit
);

  localparam int unsigned COUNT_W = 3;

  // the floor and the cap must leave a value to write
  initial begin
    assert (MIN_LOOP_LIMIT >= 1 && MIN_LOOP_LIMIT <= DSA_LOOP_LIMIT_CAP)
    else $error("MIN_LOOP_LIMIT %0d is outside 1 to %0d", MIN_LOOP_LIMIT, DSA_LOOP_LIMIT_CAP);
  end

  logic [COUNT_W-1:0] writes_open;
  logic [COUNT_W-1:0] data_open;
  logic [COUNT_W-1:0] reads_open;
  logic               aw_fire;
  logic               w_fire;
  logic               b_fire;
  logic               ar_fire;
  logic               r_fire;

  assign aw_fire = awvalid && awready;
  assign w_fire  = wvalid && wready;
  assign b_fire  = bvalid && bready;
  assign ar_fire = arvalid && arready;
  assign r_fire  = rvalid && rready;

  // transfers accepted and not yet answered
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      writes_open <= '0;
      data_open   <= '0;
      reads_open  <= '0;
    end else begin
      writes_open <= writes_open + COUNT_W'(aw_fire) - COUNT_W'(b_fire);
      data_open   <= data_open + COUNT_W'(w_fire) - COUNT_W'(b_fire);
      reads_open  <= reads_open + COUNT_W'(ar_fire) - COUNT_W'(r_fire);
    end
  end

  // nothing is accepted or offered in reset
  a_quiet_in_reset :
  assert property (@(posedge clk) !rst_n |-> !awready && !wready && !arready && !bvalid && !rvalid
      && !irq);

  // responses hold until taken
  a_b_hold :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) bvalid && !bready |=> bvalid && $stable(
      bresp
  ));
  a_r_hold :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) rvalid && !rready |=> rvalid && $stable(
      rresp
  ) && $stable(
      rdata
  ));

  // one response for each request
  a_b_after_aw_and_w :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) bvalid |-> writes_open != '0 && data_open != '0);
  a_r_after_ar :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) rvalid |-> reads_open != '0);
  a_writes_bounded :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) writes_open <= 2 && data_open <= 2);
  a_reads_bounded :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) reads_open <= 2);
  a_resp_codes :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) (!bvalid || bresp inside {DSA_AXI_RESP_OKAY, DSA_AXI_RESP_SLVERR}) &&
      (!rvalid || rresp inside {DSA_AXI_RESP_OKAY, DSA_AXI_RESP_SLVERR}));
  a_error_reads_zero :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) rvalid && rresp == DSA_AXI_RESP_SLVERR |-> rdata == '0);

  // interrupt line
  a_irq_level :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) irq == (irq_done && irq_enable));
  a_irq_set_by_done :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) busy && done |=> irq_done);
  a_irq_rises_after_done :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) $past(
      rst_n
  ) && $rose(
      irq_done
  ) |-> $past(
      busy && done
  ));

  // job pulses
  a_start_takes_busy :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) start |-> busy && $past(!busy));
  a_start_pulse :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) start |=> !start);
  a_abort_while_busy :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) abort |-> busy && !start);
  a_cfg_code :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) start |-> job.cfg_error inside {[DSA_CFG_OK : DSA_CFG_RANGE]});

  // the running job's registers never change
  a_job_stable :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) $past(
      rst_n
  ) && busy && $past(
      busy
  ) |-> $stable(
      job
  ));

  a_loop_limit_range :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) loop_limit >= DSA_ITER_W'(MIN_LOOP_LIMIT) && loop_limit <= DSA_ITER_W'(DSA_LOOP_LIMIT_CAP));

  c_same_cycle_read_write :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) b_fire && r_fire);
  c_slverr_write :
  cover property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) b_fire && bresp == DSA_AXI_RESP_SLVERR);
  c_start :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) start);
  c_abort :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) abort);

endmodule

bind dpq_dsa_regs dpq_dsa_regs_chk #(
    .MIN_LOOP_LIMIT(MIN_LOOP_LIMIT)
) u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .awvalid(s_axil_awvalid),
    .awready(s_axil_awready),
    .wvalid(s_axil_wvalid),
    .wready(s_axil_wready),
    .bvalid(s_axil_bvalid),
    .bready(s_axil_bready),
    .bresp(s_axil_bresp),
    .arvalid(s_axil_arvalid),
    .arready(s_axil_arready),
    .rvalid(s_axil_rvalid),
    .rready(s_axil_rready),
    .rresp(s_axil_rresp),
    .rdata(s_axil_rdata),
    .irq(irq),
    .irq_done(irq_done_q),
    .irq_enable(irq_enable_q),
    .busy(busy_q),
    .start(job.start),
    .abort(job.abort),
    .job(job.job),
    .done(job.done),
    .loop_limit(loop_limit_q)
);
`endif
