-f rtl/dpq_dsa_top.f
-f rtl/dpq_dsa_chk.f
dv/formal/dpq_dsa_regs_secret_chk.sv
dv/formal/dpq_dsa_sig_gate_chk.sv
dv/formal/dpq_dsa_one_status_chk.sv
rtl/macros/fakeregfile_128x64.sv
rtl/macros/fakeram7_64x256.sv
dv/tb/tb_pkg.sv
dv/tb_dsa/tb_dsa_pkg.sv
dv/tb/tb_axi_mem.sv
dv/tb/tb_drbg.sv
dv/tb_dsa/tb_dsa_axi_chk.sv
dv/tb_dsa/tb_dsa_lite.sv
dv/tb_dsa/tb_dsa_top.sv
