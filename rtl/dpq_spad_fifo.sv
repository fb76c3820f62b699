module dpq_spad_fifo
  import dpq_pkg::*;
#(
    parameter  int unsigned WIDTH   = 16,
    parameter  int unsigned DEPTH   = 4,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1),
    localparam int unsigned PTR_W   = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               push,
    input  logic [  WIDTH-1:0] push_data,
    input  logic [COUNT_W-1:0] push_wait,
    input  logic               pop,
    input  logic               other_pop,
    input  logic [NUM_CTX-1:0] part_scrub,
    output logic               head_valid,
    output logic               head_live,
    output logic [  WIDTH-1:0] head_data,
    output logic [COUNT_W-1:0] count,
    output logic               full
);

  logic [WIDTH-1:0] data[DEPTH];
  logic [DEPTH-1:0][COUNT_W-1:0] wait_count;
  logic [DEPTH-1:0] live;
  logic [DEPTH-1:0] entry_part;
  logic [PTR_W-1:0] head;
  logic [PTR_W-1:0] tail;

  assign full       = count == COUNT_W'(DEPTH);
  assign head_valid = (count != '0) && (wait_count[head] == '0);
  assign head_live  = live[head];
  assign head_data  = data[head];

  always_ff @(posedge clk) begin
    if (push) begin
      data[tail] <= push_data;
    end
  end

  // an entry dies when its partition, held in the top bit, is scrubbed, wherever it is queued
  for (genvar entry = 0; entry < DEPTH; entry++) begin : g_part
    assign entry_part[entry] = data[entry][WIDTH-1];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      live <= '0;
    end else begin
      for (int entry = 0; entry < DEPTH; entry++) begin
        if (push && (PTR_W'(entry) == tail)) begin
          live[entry] <= 1'b1;
        end else if (part_scrub[entry_part[entry]]) begin
          live[entry] <= 1'b0;
        end
      end
    end
  end

  // each entry counts the older entries of the other queue still waiting
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wait_count <= '0;
    end else begin
      for (int entry = 0; entry < DEPTH; entry++) begin
        if (push && (PTR_W'(entry) == tail)) begin
          wait_count[entry] <= push_wait;
        end else if (other_pop && (wait_count[entry] != '0)) begin
          wait_count[entry] <= wait_count[entry] - 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head  <= '0;
      tail  <= '0;
      count <= '0;
    end else begin
      if (push) begin
        tail <= (tail == PTR_W'(DEPTH - 1)) ? '0 : tail + 1'b1;
      end
      if (pop) begin
        head <= (head == PTR_W'(DEPTH - 1)) ? '0 : head + 1'b1;
      end
      count <= count + COUNT_W'(push) - COUNT_W'(pop);
    end
  end

endmodule
