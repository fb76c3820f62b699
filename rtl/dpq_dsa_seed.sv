module dpq_dsa_seed
  import dpq_dsa_ucode_pkg::*;
#(
    parameter int unsigned WRITE_PORTS = 3
) (
    input logic clk,
    input logic rst_n,
    input logic clear,

    // one run of words, then an optional two-byte suffix beat
    input  logic                            read_start,
    input  seed_word_t                      read_word,
    input  logic       [  SEED_COUNT_W-1:0] read_words,
    input  logic                            read_suffix,
    input  logic       [              15:0] read_suffix_data,
    input  logic                            read_last,
    output logic                            read_valid,
    input  logic                            read_ready,
    output logic       [      STREAM_W-1:0] read_data,
    output logic       [STREAM_BYTES_W-1:0] read_nbytes,
    output logic                            read_final,
    output logic                            read_end,

    // stream writes, one word each
    input logic       [WRITE_PORTS-1:0]               write_valid,
    input seed_word_t [WRITE_PORTS-1:0]               write_word,
    input logic       [WRITE_PORTS-1:0][STREAM_W-1:0] write_data
);

  localparam logic [STREAM_BYTES_W-1:0] FULL_BEAT = STREAM_BYTES_W'(8);
  localparam logic [STREAM_BYTES_W-1:0] SUFFIX_BEAT = STREAM_BYTES_W'(2);

  logic       [  SEED_WORDS-1:0][STREAM_W-1:0] word_q;

  logic                                        active_q;
  seed_word_t                                  at_q;
  logic       [SEED_COUNT_W-1:0]               left_q;
  logic                                        suffix_q;
  logic       [            15:0]               suffix_data_q;
  logic                                        last_q;
  logic                                        in_words;
  logic                                        fire;

  assign in_words   = left_q != '0;
  assign read_valid = rst_n && active_q;
  always_comb begin
    read_data = {{(STREAM_W - 16) {1'b0}}, suffix_data_q};
    for (int word = 0; word < SEED_WORDS; word++) begin
      if (in_words && at_q == SEED_WORD_W'(word)) read_data = word_q[word];
    end
  end
  assign read_nbytes = in_words ? FULL_BEAT : SUFFIX_BEAT;
  assign read_final = in_words ? (left_q == SEED_COUNT_W'(1) && !suffix_q) : 1'b1;
  assign read_end = read_final && last_q;
  assign fire = read_valid && read_ready;

  // reader
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      active_q <= 1'b0;
      at_q <= '0;
      left_q <= '0;
      suffix_q <= 1'b0;
      suffix_data_q <= '0;
      last_q <= 1'b0;
    end else if (read_start) begin
      active_q <= 1'b1;
      at_q <= read_word;
      left_q <= read_words;
      suffix_q <= read_suffix;
      suffix_data_q <= read_suffix_data;
      last_q <= read_last;
    end else if (fire) begin
      if (read_final) active_q <= 1'b0;
      if (in_words) begin
        at_q   <= at_q + 1'b1;
        left_q <= left_q - 1'b1;
      end else begin
        suffix_q <= 1'b0;
      end
    end
  end

  // words
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      word_q <= '0;
    end else begin
      for (int word = 0; word < SEED_WORDS; word++) begin
        for (int port = 0; port < WRITE_PORTS; port++) begin
          if (write_valid[port] && write_word[port] == SEED_WORD_W'(word)) begin
            word_q[word] <= write_data[port];
          end
        end
      end
    end
  end

endmodule
