module tb_drbg
  import tb_pkg::*;
#(
    parameter logic [63:0] SEED = 64'h6a09_e667_f3bc_c908
) (
    input  logic        clk,
    input  logic        rst_n,
    output logic        valid,
    output logic [63:0] data,
    input  logic        ready
);

  localparam int unsigned MODE_NONE = 0;
  localparam int unsigned MODE_FIXED = 1;
  localparam int unsigned MODE_RANDOM = 2;

  int unsigned wait_cycles;
  logic [63:0] state;
  logic [63:0] applied_seed;
  int unsigned applied_epoch;

  function automatic int unsigned gap(bit first);
    case (drbg_mode)
      MODE_FIXED: return first ? drbg_gap_first : drbg_gap_next;
      MODE_RANDOM: return pick(state, drbg_gap_first, drbg_gap_next);
      default: return 0;
    endcase
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      state = SEED ^ seed;
      applied_seed = seed;
      applied_epoch = drbg_epoch;
      drbg_words.delete();
      valid <= 1'b0;
      data  <= '0;
      wait_cycles = gap(1'b1);
    end else begin
      if (applied_seed != seed) begin
        state = SEED ^ seed;
        applied_seed = seed;
      end
      // a new stall pattern starts over with its first gap
      if (applied_epoch != drbg_epoch) begin
        applied_epoch = drbg_epoch;
        if (!valid) wait_cycles = gap(1'b1);
      end
      if (valid && ready) begin
        trace($sformatf("DRBG %016h", data));
        void'(drbg_words.pop_front());
        drbg_taken++;
        wait_cycles = gap(1'b0);
      end
      if (!valid || ready) begin
        if (wait_cycles > 0) begin
          wait_cycles--;
          valid <= 1'b0;
        end else if (drbg_words.size() > 0) begin
          valid <= 1'b1;
          data  <= drbg_words[0];
        end else begin
          valid <= 1'b0;
        end
      end
    end
  end

  a_ready_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(ready))
  else fail("drbg_ready unknown outside reset");

endmodule
