# ports and registers (names ending in _q) are matched, and each partition between them is proved
# by sat induction of depth 1, or by abc pdr with no depth bound where that does not close
[gold]
read_slang gold/rtl/dpq_dsa_pkg.sv gold/rtl/dpq_dsa_cmd_if.sv gold/rtl/dpq_dsa_rd_if.sv gold/rtl/dpq_dsa_wr_if.sv gold/rtl/dpq_dsa_poly_tables_pkg.sv gold/rtl/dpq_dsa_modmul.sv gold/rtl/dpq_dsa_butterfly.sv gold/rtl/dpq_dsa_poly.sv --top dpq_dsa_poly --allow-toplevel-iface-ports --no-implicit-memories
prep -top dpq_dsa_poly

[gate]
read_slang gate/rtl/dpq_dsa_pkg.sv gate/rtl/dpq_dsa_cmd_if.sv gate/rtl/dpq_dsa_rd_if.sv gate/rtl/dpq_dsa_wr_if.sv gate/rtl/dpq_dsa_poly_tables_pkg.sv gate/rtl/dpq_dsa_modmul.sv gate/rtl/dpq_dsa_butterfly.sv gate/rtl/dpq_dsa_poly.sv --top dpq_dsa_poly --allow-toplevel-iface-ports --no-implicit-memories
prep -top dpq_dsa_poly

[match *]
nodefault
gold-match clk
gold-match rst_n
gold-match cmd.*
gold-match rd_a.*
gold-match rd_b.*
gold-match rd_c.*
gold-match wr_a.*
gold-match wr_b.*
gold-match *_q

[strategy sat]
use sat
depth 1

[strategy pdr]
use sby
engine abc pdr
