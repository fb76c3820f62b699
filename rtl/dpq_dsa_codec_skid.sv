module dpq_dsa_codec_skid #(
    parameter int unsigned WIDTH = 64
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             flush,
    input  logic             trim,
    input  logic             push,
    input  logic [WIDTH-1:0] push_data,
    output logic             space,
    output logic             empty,
    output logic             valid,
    output logic [WIDTH-1:0] data,
    input  logic             ready
);

  // Two entries, so that space depends on registers only. The head drives the port and a push
  // finding the head busy waits in the tail. Trim drops the tail and keeps an offered head.
  logic             head_valid_q;
  logic             tail_valid_q;
  logic [WIDTH-1:0] head_q;
  logic [WIDTH-1:0] tail_q;
  logic             pop;

  assign pop = head_valid_q && ready;

  always_ff @(posedge clk) begin
    if (pop) begin
      head_q <= tail_valid_q ? tail_q : push_data;
    end else if (push && !head_valid_q) begin
      head_q <= push_data;
    end
    if (push && head_valid_q && !pop) begin
      tail_q <= push_data;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      head_valid_q <= 1'b0;
      tail_valid_q <= 1'b0;
    end else if (trim) begin
      head_valid_q <= head_valid_q && !pop;
      tail_valid_q <= 1'b0;
    end else if (pop) begin
      head_valid_q <= tail_valid_q || push;
      tail_valid_q <= 1'b0;
    end else if (push) begin
      head_valid_q <= 1'b1;
      tail_valid_q <= head_valid_q;
    end
  end

  assign space = !tail_valid_q;
  assign empty = !head_valid_q;
  assign valid = head_valid_q;
  assign data  = head_q;

endmodule
