rtl/dpq_dsa_pkg.sv
rtl/dpq_dsa_rd_if.sv
rtl/dpq_dsa_wr_if.sv
rtl/macros/fakeregfile_128x64.sv
rtl/dpq_ram_1r1w.sv
rtl/dpq_dsa_spad.sv
rtl/dpq_dsa_spad_chk.sv
dv/unit/dsa_spad/tb_dsa_spad.sv
