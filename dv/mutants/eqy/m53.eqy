# the write lane's quad is compared only while wr.valid is high, the only cycles in which a write
# can be taken, so the sampler is wrapped with the quad unknown, and thus free, at other times
# ports and registers are matched except pop_count_q, fifo_count_q and state_q, which stay inside
# the partitions that read them; abc pdr proves each partition with no depth bound, from the
# unknown state before reset, and wr_valid joins the partition of wr_quad that it masks
[gold]
write_file gold_seen.sv <<END
module dsa_sampler_seen
  import dpq_dsa_pkg::*;
(
    input  logic                      clk,
    input  logic                      rst_n,
           dpq_dsa_cmd_if.unit        cmd,
           dpq_stream_if.snk          bytes,
    output logic                      squeeze_stop,
    output logic                      wr_valid,
    output logic [    DSA_SLOT_W-1:0] wr_slot,
    output logic [DSA_QUAD_IDX_W-1:0] wr_quad,
    output dsa_quad_t                 wr_data,
    input  logic                      wr_ready
);
  dpq_dsa_wr_if wr ();
  dpq_dsa_sampler u_sampler (
      .clk(clk),
      .rst_n(rst_n),
      .cmd(cmd),
      .bytes(bytes),
      .squeeze_stop(squeeze_stop),
      .wr(wr)
  );
  assign wr.ready = wr_ready;
  assign wr_valid = wr.valid;
  assign wr_slot = wr.slot;
  assign wr_quad = wr.valid ? wr.quad : 'x;
  assign wr_data = wr.data;
endmodule
END
read_slang gold/rtl/dpq_pkg.sv gold/rtl/dpq_dsa_pkg.sv gold/rtl/dpq_stream_if.sv gold/rtl/dpq_dsa_cmd_if.sv gold/rtl/dpq_dsa_wr_if.sv gold/rtl/dpq_dsa_sampler_ball.sv gold/rtl/dpq_dsa_sampler.sv gold_seen.sv --top dsa_sampler_seen --allow-toplevel-iface-ports
prep -top dsa_sampler_seen
flatten

[gate]
write_file gate_seen.sv <<END
module dsa_sampler_seen
  import dpq_dsa_pkg::*;
(
    input  logic                      clk,
    input  logic                      rst_n,
           dpq_dsa_cmd_if.unit        cmd,
           dpq_stream_if.snk          bytes,
    output logic                      squeeze_stop,
    output logic                      wr_valid,
    output logic [    DSA_SLOT_W-1:0] wr_slot,
    output logic [DSA_QUAD_IDX_W-1:0] wr_quad,
    output dsa_quad_t                 wr_data,
    input  logic                      wr_ready
);
  dpq_dsa_wr_if wr ();
  dpq_dsa_sampler u_sampler (
      .clk(clk),
      .rst_n(rst_n),
      .cmd(cmd),
      .bytes(bytes),
      .squeeze_stop(squeeze_stop),
      .wr(wr)
  );
  assign wr.ready = wr_ready;
  assign wr_valid = wr.valid;
  assign wr_slot = wr.slot;
  assign wr_quad = wr.valid ? wr.quad : 'x;
  assign wr_data = wr.data;
endmodule
END
read_slang gate/rtl/dpq_pkg.sv gate/rtl/dpq_dsa_pkg.sv gate/rtl/dpq_stream_if.sv gate/rtl/dpq_dsa_cmd_if.sv gate/rtl/dpq_dsa_wr_if.sv gate/rtl/dpq_dsa_sampler_ball.sv gate/rtl/dpq_dsa_sampler.sv gate_seen.sv --top dsa_sampler_seen --allow-toplevel-iface-ports
prep -top dsa_sampler_seen
flatten

[match *]
nodefault
gold-match clk
gold-match rst_n
gold-match cmd.*
gold-match bytes.*
gold-match wr_*
gold-match squeeze_stop
gold-nomatch u_sampler.pop_count_q
gold-nomatch u_sampler.fifo_count_q
gold-nomatch u_sampler.state_q
gold-match *_q

[partition *]
merge wr_quad wr_valid

[strategy pdr]
use sby
engine abc pdr
