`ifndef SYNTHESIS
module dpq_regs_chk
  import dpq_pkg::*;
#(
    parameter int unsigned NUM_QUEUES = 16
) (
    input logic                                    clk,
    input logic                                    rst_n,
    input logic                                    awvalid,
    input logic                                    awready,
    input logic                                    wvalid,
    input logic                                    wready,
    input logic                                    bvalid,
    input logic                                    bready,
    input logic [            1:0]                  bresp,
    input logic                                    arvalid,
    input logic                                    arready,
    input logic                                    rvalid,
    input logic                                    rready,
    input logic [            1:0]                  rresp,
    input logic [AXIL_DATA_W-1:0]                  rdata,
    input logic [ NUM_QUEUES-1:0]                  done_pulse,
    input logic [ NUM_QUEUES-1:0]                  error_pulse,
    input logic [ NUM_QUEUES-1:0][            1:0] irq_status,
    input logic [ NUM_QUEUES-1:0]                  restart,
    input logic [ NUM_QUEUES-1:0][RING_LOG2_W-1:0] ring_log2,
    input logic [ NUM_QUEUES-1:0][      IDX_W-1:0] doorbell,
    input logic [ NUM_QUEUES-1:0]                  halted,
    input logic [ NUM_QUEUES-1:0]                  busy,
    input logic                                    bind_valid,
    input logic                                    bind_ready,
    input logic [ KEY_SLOT_W-1:0]                  bind_slot,
    input logic [    QUEUE_W-1:0]                  bind_queue,
    input logic                                    bind_attach
);

  localparam int unsigned COUNT_W = 3;

  logic [COUNT_W-1:0] writes_open;
  logic [COUNT_W-1:0] data_open;
  logic [COUNT_W-1:0] reads_open;
  logic aw_fire;
  logic w_fire;
  logic b_fire;
  logic ar_fire;
  logic r_fire;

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
  assert property (@(posedge clk) !rst_n |-> !awready && !wready && !arready && !bvalid && !rvalid);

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
  )) (!bvalid || bresp inside {AXI_RESP_OKAY, AXI_RESP_SLVERR}) &&
      (!rvalid || rresp inside {AXI_RESP_OKAY, AXI_RESP_SLVERR}));
  a_error_reads_zero :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) rvalid && rresp == AXI_RESP_SLVERR |-> rdata == '0);

  // interrupt status bits are set by their pulses only
  for (genvar queue = 0; queue < NUM_QUEUES; queue++) begin : g_irq
    a_done_sets :
    assert property (@(posedge clk) disable iff (!$sampled(
        rst_n
    )) done_pulse[queue] |=> irq_status[queue][IRQ_DONE_BIT]);
    a_error_sets :
    assert property (@(posedge clk) disable iff (!$sampled(
        rst_n
    )) error_pulse[queue] |=> irq_status[queue][IRQ_ERROR_BIT]);
    a_done_rises :
    assert property (@(posedge clk) disable iff (!$sampled(
        rst_n
    )) $past(
        rst_n
    ) && $rose(
        irq_status[queue][IRQ_DONE_BIT]
    ) |-> $past(
        done_pulse[queue]
    ));
    a_error_rises :
    assert property (@(posedge clk) disable iff (!$sampled(
        rst_n
    )) $past(
        rst_n
    ) && $rose(
        irq_status[queue][IRQ_ERROR_BIT]
    ) |-> $past(
        error_pulse[queue]
    ));
  end

  // a restart reaches only a halted, idle queue
  a_restart_halted :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) restart != '0 |-> $past(
      restart & ~(halted & ~busy)
  ) == '0);
  a_restart_onehot :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) $onehot0(restart));

  // the producer index has no bit above bit n, also right after a size change
  for (genvar queue = 0; queue < NUM_QUEUES; queue++) begin : g_index
    a_doorbell_in_ring :
    assert property (@(posedge clk) disable iff (!$sampled(
        rst_n
    )) (doorbell[queue] & ~IDX_W'((32'd2 << ring_log2[queue]) - 32'd1)) == '0);
  end

  // slot command handshake
  a_bind_hold :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) bind_valid && !bind_ready |=> bind_valid && $stable(
      bind_slot
  ) && $stable(
      bind_queue
  ) && $stable(
      bind_attach
  ));

  c_same_cycle_read_write :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) b_fire && r_fire);
  c_slverr_write :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) b_fire && bresp == AXI_RESP_SLVERR);
  c_slverr_read :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) r_fire && rresp == AXI_RESP_SLVERR);

endmodule

bind dpq_regs dpq_regs_chk #(
    .NUM_QUEUES(NUM_QUEUES)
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
    .done_pulse(qcfg.done_pulse),
    .error_pulse(qcfg.error_pulse),
    .irq_status(irq_status_q),
    .restart(restart_q),
    .ring_log2(ring_log2_q),
    .doorbell(doorbell_q),
    .halted(qcfg.halted),
    .busy(qcfg.busy),
    .bind_valid(binding.valid),
    .bind_ready(binding.ready),
    .bind_slot(binding.slot),
    .bind_queue(binding.queue),
    .bind_attach(binding.attach)
);
`endif
