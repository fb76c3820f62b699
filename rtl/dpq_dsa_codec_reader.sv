module dpq_dsa_codec_reader
  import dpq_dsa_pkg::*;
#(
    parameter  int unsigned DEPTH   = 8,
    localparam int unsigned INDEX_W = $clog2(DEPTH),
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic                                 start,
    input  logic                                 enable,
    input  logic                [DSA_SLOT_W-1:0] slot,
    input  logic                                 pop,
    output dsa_quad_t                            head,
    output logic                                 available,
    output logic                                 idle,
           dpq_dsa_rd_if.client                  rd
);

  localparam int unsigned ISSUE_W = DSA_QUAD_IDX_W + 1;
  localparam int unsigned FLIGHT_W = 2;

  logic                           req_valid_q;
  logic      [DSA_QUAD_IDX_W-1:0] req_quad_q;
  logic      [       ISSUE_W-1:0] issued_q;
  logic      [       COUNT_W-1:0] credits_q;
  logic      [      FLIGHT_W-1:0] flight_q;
  logic                           issue;
  logic                           taken;
  logic                           push;
  dsa_quad_t                      entries_q   [DEPTH];
  logic      [       INDEX_W-1:0] read_q;
  logic      [       INDEX_W-1:0] write_q;
  logic      [       COUNT_W-1:0] count_q;

  // Requests go out in quad order. A credit is held from the request until its response leaves
  // the queue, since responses cannot be held back.
  assign taken = req_valid_q && rd.req_ready;
  assign issue = enable && (issued_q != ISSUE_W'(DSA_QUADS)) && (credits_q != COUNT_W'(DEPTH)) &&
      (!req_valid_q || rd.req_ready);

  always_ff @(posedge clk) begin
    if (issue) begin
      req_quad_q <= issued_q[DSA_QUAD_IDX_W-1:0];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      req_valid_q <= 1'b0;
      issued_q <= '0;
      credits_q <= '0;
      flight_q <= '0;
    end else begin
      if (issue) begin
        req_valid_q <= 1'b1;
      end else if (rd.req_ready) begin
        req_valid_q <= 1'b0;
      end
      if (start) begin
        issued_q  <= '0;
        credits_q <= '0;
      end else begin
        issued_q  <= issued_q + ISSUE_W'(issue);
        credits_q <= credits_q + COUNT_W'(issue) - COUNT_W'(pop);
      end
      flight_q <= flight_q + FLIGHT_W'(taken) - FLIGHT_W'(rd.rsp_valid);
    end
  end

  assign rd.req_valid = rst_n && req_valid_q;
  assign rd.req_slot = slot;
  assign rd.req_quad = req_quad_q;

  // response queue, DEPTH a power of two so that the pointers wrap
  assign push = rd.rsp_valid && !start;

  always_ff @(posedge clk) begin
    if (push) begin
      entries_q[write_q] <= rd.rsp_data;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      read_q  <= '0;
      write_q <= '0;
      count_q <= '0;
    end else begin
      if (push) begin
        write_q <= write_q + 1'b1;
      end
      if (pop) begin
        read_q <= read_q + 1'b1;
      end
      count_q <= count_q + COUNT_W'(push) - COUNT_W'(pop);
    end
  end

  assign head = entries_q[read_q];
  assign available = count_q != '0;
  assign idle = !req_valid_q && (flight_q == '0);

endmodule
