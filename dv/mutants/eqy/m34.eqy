# ports and registers are matched except suffix_q and left_q, which stay inside the partitions that
# read them; abc pdr proves each partition with no depth bound, from the unknown state before reset
[gold]
read_slang gold/rtl/dpq_pkg.sv gold/rtl/dpq_dsa_pkg.sv gold/rtl/dpq_dsa_ucode_pkg.sv gold/rtl/dpq_dsa_seed.sv --top dpq_dsa_seed
prep -top dpq_dsa_seed

[gate]
read_slang gate/rtl/dpq_pkg.sv gate/rtl/dpq_dsa_pkg.sv gate/rtl/dpq_dsa_ucode_pkg.sv gate/rtl/dpq_dsa_seed.sv --top dpq_dsa_seed
prep -top dpq_dsa_seed

[match *]
nodefault
gold-match clk
gold-match rst_n
gold-match clear
gold-match read_*
gold-match write_*
gold-nomatch suffix_q
gold-nomatch left_q
gold-match *_q

[strategy pdr]
use sby
engine abc pdr
