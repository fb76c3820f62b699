# ports and registers are matched except rej_q and state_q, which stay inside the partitions that
# read them; abc pdr proves each partition with no depth bound, from the unknown state before reset
# bytes.ready joins the partition of beats_left_q, which counts a beat only when it is taken
[gold]
read_slang gold/rtl/dpq_pkg.sv gold/rtl/dpq_dsa_pkg.sv gold/rtl/dpq_stream_if.sv gold/rtl/dpq_dsa_cmd_if.sv gold/rtl/dpq_dsa_wr_if.sv gold/rtl/dpq_dsa_sampler_ball.sv gold/rtl/dpq_dsa_sampler.sv --top dpq_dsa_sampler --allow-toplevel-iface-ports
prep -top dpq_dsa_sampler

[gate]
read_slang gate/rtl/dpq_pkg.sv gate/rtl/dpq_dsa_pkg.sv gate/rtl/dpq_stream_if.sv gate/rtl/dpq_dsa_cmd_if.sv gate/rtl/dpq_dsa_wr_if.sv gate/rtl/dpq_dsa_sampler_ball.sv gate/rtl/dpq_dsa_sampler.sv --top dpq_dsa_sampler --allow-toplevel-iface-ports
prep -top dpq_dsa_sampler

[match *]
nodefault
gold-match clk
gold-match rst_n
gold-match cmd.*
gold-match bytes.*
gold-match wr.*
gold-match squeeze_stop
gold-nomatch rej_q
gold-nomatch state_q
gold-match *_q

[partition *]
merge beats_left_q bytes.ready

[strategy pdr]
use sby
engine abc pdr
