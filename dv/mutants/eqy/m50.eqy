# the whole unit is one partition, proved by induction of depth 1
[gold]
read_slang gold/rtl/dpq_pkg.sv gold/rtl/dpq_dsa_pkg.sv gold/rtl/dpq_stream_if.sv gold/rtl/dpq_dsa_cmd_if.sv gold/rtl/dpq_dsa_wr_if.sv gold/rtl/dpq_dsa_sampler_ball.sv gold/rtl/dpq_dsa_sampler.sv --top dpq_dsa_sampler --allow-toplevel-iface-ports
prep -top dpq_dsa_sampler

[gate]
read_slang gate/rtl/dpq_pkg.sv gate/rtl/dpq_dsa_pkg.sv gate/rtl/dpq_stream_if.sv gate/rtl/dpq_dsa_cmd_if.sv gate/rtl/dpq_dsa_wr_if.sv gate/rtl/dpq_dsa_sampler_ball.sv gate/rtl/dpq_dsa_sampler.sv --top dpq_dsa_sampler --allow-toplevel-iface-ports
prep -top dpq_dsa_sampler

[partition *]
merge *

[strategy smt]
use sby
engine smtbmc bitwuzla
depth 1
