module tb_axil_drv
  import tb_pkg::*;
#(
    parameter logic [63:0] SEED = 64'h2545_f491_4f6c_dd1d
) (
    input logic clk,
    input logic rst_n,
    input logic rst_n_next,

    output logic [17:0] awaddr,
    output logic [ 2:0] awprot,
    output logic        awvalid,
    input  logic        awready,
    output logic [31:0] wdata,
    output logic [ 3:0] wstrb,
    output logic        wvalid,
    input  logic        wready,
    input  logic [ 1:0] bresp,
    input  logic        bvalid,
    output logic        bready,
    output logic [17:0] araddr,
    output logic [ 2:0] arprot,
    output logic        arvalid,
    input  logic        arready,
    input  logic [31:0] rdata,
    input  logic [ 1:0] rresp,
    input  logic        rvalid,
    output logic        rready
);

  localparam int unsigned READY_PERCENT = 70;

  lite_t write_req;
  lite_t read_req;
  bit write_busy;
  bit read_busy;
  bit aw_done;
  bit w_done;
  longint unsigned write_start;
  longint unsigned read_start;
  logic [63:0] state = SEED;
  bit ready_draw;

  initial begin
    awvalid = 1'b0;
    wvalid  = 1'b0;
    bready  = 1'b0;
    arvalid = 1'b0;
    rready  = 1'b0;
    awaddr  = '0;
    awprot  = '0;
    wdata   = '0;
    wstrb   = '0;
    araddr  = '0;
    arprot  = '0;
  end

  function automatic void finish(lite_t req, logic [31:0] data, int unsigned resp);
    lite_result_t result;
    result.lost = 1'b0;
    result.data = data;
    result.resp = resp;
    lite_results[req.id] = result;
    trace($sformatf(
          "LITE %0d %s %05h %0d %08h %0d %08h",
          req.write ? write_start : read_start,
          req.write ? "W" : "R",
          req.addr,
          req.prot,
          req.data,
          resp,
          data
          ));
    checks++;
    if (resp != req.expect_resp)
      fail($sformatf(
           "%s %s %05h: response %0d, expected %0d",
           req.label,
           req.write ? "write" : "read",
           req.addr,
           resp,
           req.expect_resp
           ));
    else if (req.check_data && ((data ^ req.expect_data) & req.mask) != 0)
      fail($sformatf(
           "%s read %05h: %08h, expected %08h under mask %08h",
           req.label,
           req.addr,
           data,
           req.expect_data,
           req.mask
           ));
  endfunction

  // a timed access waits at the front of its queue until the cycle before it must land
  function automatic bit offer_now(lite_t req);
    return req.at_cycle == 0 || cycle + 1 >= req.at_cycle;
  endfunction

  function automatic void check_late(lite_t req);
    if (req.at_cycle != 0 && cycle + 1 != req.at_cycle)
      fail($sformatf(
           "%s %s %05h: offered in cycle %0d, too late to land in cycle %0d",
           req.label,
           req.write ? "write" : "read",
           req.addr,
           cycle,
           req.at_cycle
           ));
  endfunction

  function automatic void lose(lite_t req);
    lite_result_t result;
    result.lost = 1'b1;
    result.data = '0;
    result.resp = 0;
    lite_results[req.id] = result;
  endfunction

  always @(posedge clk) begin
    if (!rst_n && write_busy) begin
      lose(write_req);
      write_busy = 1'b0;
    end
    if (!rst_n && read_busy) begin
      lose(read_req);
      read_busy = 1'b0;
    end

    // write address, data and response
    if (write_busy) begin
      if (awvalid && awready) begin
        awvalid <= 1'b0;
        aw_done = 1'b1;
        if (write_req.first_cycle && cycle != write_start + 1)
          fail($sformatf(
               "%s write %05h: address taken %0d cycles after it was offered",
               write_req.label,
               write_req.addr,
               cycle - write_start
               ));
      end
      if (wvalid && wready) begin
        wvalid <= 1'b0;
        w_done = 1'b1;
        if (write_req.first_cycle && cycle != write_start + 1)
          fail($sformatf(
               "%s write %05h: data taken %0d cycles after it was offered",
               write_req.label,
               write_req.addr,
               cycle - write_start
               ));
      end
      if (bvalid && bready) begin
        if (!aw_done || !w_done)
          fail($sformatf(
               "%s write %05h: response before address and data", write_req.label, write_req.addr));
        finish(write_req, '0, bresp);
        write_busy = 1'b0;
      end
    end
    if (!write_busy && rst_n_next && lite_writes.size() > 0 && offer_now(lite_writes[0])) begin
      write_req = lite_writes.pop_front();
      check_late(write_req);
      write_busy = 1'b1;
      aw_done = 1'b0;
      w_done = 1'b0;
      write_start = cycle;
      awaddr  <= write_req.addr;
      awprot  <= write_req.prot;
      awvalid <= 1'b1;
      wdata   <= write_req.data;
      wstrb   <= write_req.strb;
      wvalid  <= 1'b1;
    end
    // a timed access keeps its response channel ready, so that the next one is not held up
    ready_draw = chance(state, READY_PERCENT);
    bready <= rst_n_next && (ready_draw || (write_busy && write_req.at_cycle != 0));

    // read address and data
    if (read_busy) begin
      if (arvalid && arready) begin
        arvalid <= 1'b0;
        if (read_req.first_cycle && cycle != read_start + 1)
          fail($sformatf(
               "%s read %05h: address taken %0d cycles after it was offered",
               read_req.label,
               read_req.addr,
               cycle - read_start
               ));
      end
      if (rvalid && rready) begin
        finish(read_req, rdata, rresp);
        if (rresp != 0 && rdata != 0)
          fail($sformatf(
               "%s read %05h: error response with data %08h", read_req.label, read_req.addr, rdata
               ));
        read_busy = 1'b0;
      end
    end
    if (!read_busy && rst_n_next && lite_reads.size() > 0 && offer_now(lite_reads[0])) begin
      read_req = lite_reads.pop_front();
      check_late(read_req);
      read_busy  = 1'b1;
      read_start = cycle;
      araddr  <= read_req.addr;
      arprot  <= read_req.prot;
      arvalid <= 1'b1;
    end
    ready_draw = chance(state, READY_PERCENT);
    rready <= rst_n_next && (ready_draw || (read_busy && read_req.at_cycle != 0));

    if (!rst_n_next) begin
      awvalid <= 1'b0;
      wvalid  <= 1'b0;
      arvalid <= 1'b0;
    end
  end

endmodule
