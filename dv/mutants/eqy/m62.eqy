# the whole unit is one partition, proved by induction of depth 1
[gold]
read_slang gold/rtl/dpq_pkg.sv gold/rtl/dpq_dsa_pkg.sv gold/rtl/dpq_dsa_codec_decompose.sv --top dpq_dsa_codec_decompose
prep -top dpq_dsa_codec_decompose

[gate]
read_slang gate/rtl/dpq_pkg.sv gate/rtl/dpq_dsa_pkg.sv gate/rtl/dpq_dsa_codec_decompose.sv --top dpq_dsa_codec_decompose
prep -top dpq_dsa_codec_decompose

[partition *]
merge *

[strategy smt]
use sby
engine smtbmc bitwuzla
depth 1
