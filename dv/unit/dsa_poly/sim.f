rtl/dpq_dsa_pkg.sv
rtl/dpq_dsa_cmd_if.sv
rtl/dpq_dsa_rd_if.sv
rtl/dpq_dsa_wr_if.sv
rtl/dpq_dsa_poly_tables_pkg.sv
rtl/dpq_dsa_modmul.sv
rtl/dpq_dsa_butterfly.sv
rtl/dpq_dsa_poly.sv
rtl/dpq_dsa_poly_chk.sv
rtl/dpq_dsa_modmul_chk.sv
dv/unit/dsa_poly/tb_dsa_poly.sv
