module tb_dsa_lite
  import tb_pkg::*;
  import tb_dsa_pkg::*;
#(
    parameter logic [63:0] SEED = 64'h3c6e_f372_fe94_f82b
) (
    input logic clk,
    input logic rst_n,
    input logic rst_n_next,

    output logic [11:0] awaddr,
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
    output logic [11:0] araddr,
    output logic [ 2:0] arprot,
    output logic        arvalid,
    input  logic        arready,
    input  logic [31:0] rdata,
    input  logic [ 1:0] rresp,
    input  logic        rvalid,
    output logic        rready
);

  reg_req_t write_req;
  reg_req_t read_req;
  bit write_busy;
  bit read_busy;
  bit aw_done;
  bit w_done;
  longint unsigned aw_cycle;
  longint unsigned w_cycle;
  longint unsigned read_landed;
  logic [63:0] state = SEED;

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

  function automatic void finish(reg_req_t req, logic [31:0] data, int unsigned resp,
                                 longint unsigned landed, bit lost);
    reg_result_t result;
    result.lost = lost;
    result.data = data;
    result.resp = resp;
    result.landed = landed;
    reg_results[req.id] = result;
  endfunction

  // a request is offered in the cycle before its due cycle, so that it lands in that cycle
  function automatic bit ready_to_offer(reg_req_t req);
    return req.due == 0 || cycle + 1 >= req.due;
  endfunction

  always @(posedge clk) begin
    if (!rst_n && write_busy) begin
      finish(write_req, '0, 0, 0, 1'b1);
      write_busy = 1'b0;
    end
    if (!rst_n && read_busy) begin
      finish(read_req, '0, 0, 0, 1'b1);
      read_busy = 1'b0;
    end

    // write address, data and response
    if (write_busy) begin
      if (awvalid && awready) begin
        awvalid <= 1'b0;
        aw_done  = 1'b1;
        aw_cycle = cycle;
      end
      if (wvalid && wready) begin
        wvalid <= 1'b0;
        w_done  = 1'b1;
        w_cycle = cycle;
      end
      if (bvalid && bready) begin
        if (!aw_done || !w_done)
          fail($sformatf("register write %03h: response before address and data", write_req.addr));
        finish(write_req, '0, bresp, aw_cycle > w_cycle ? aw_cycle : w_cycle, 1'b0);
        write_busy = 1'b0;
      end
    end
    if (!write_busy && rst_n_next && reg_writes.size() > 0 && ready_to_offer(reg_writes[0])) begin
      write_req = reg_writes.pop_front();
      write_busy = 1'b1;
      aw_done = 1'b0;
      w_done = 1'b0;
      awaddr  <= write_req.addr;
      awprot  <= 3'(next_random(state));
      awvalid <= 1'b1;
      wdata   <= write_req.data;
      wstrb   <= write_req.strb;
      wvalid  <= 1'b1;
    end
    bready <= rst_n_next && chance(state, reg_ready_percent);

    // read address and data
    if (read_busy) begin
      if (arvalid && arready) begin
        arvalid <= 1'b0;
        read_landed = cycle;
      end
      if (rvalid && rready) begin
        if (rresp != 0 && rdata != 0)
          fail($sformatf("register read %03h: error response with data %08h", read_req.addr, rdata
               ));
        finish(read_req, rdata, rresp, read_landed, 1'b0);
        read_busy = 1'b0;
      end
    end
    if (!read_busy && rst_n_next && reg_reads.size() > 0 && ready_to_offer(reg_reads[0])) begin
      read_req  = reg_reads.pop_front();
      read_busy = 1'b1;
      araddr  <= read_req.addr;
      arprot  <= 3'(next_random(state));
      arvalid <= 1'b1;
    end
    rready <= rst_n_next && chance(state, reg_ready_percent);

    if (!rst_n_next) begin
      awvalid <= 1'b0;
      wvalid  <= 1'b0;
      arvalid <= 1'b0;
    end
  end

endmodule
