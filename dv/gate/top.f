rtl/dpq_pkg.sv
dv/gate/dpq_top_gate.sv
rtl/macros/fakeregfile_128x64.sv
rtl/macros/fakeram7_64x256.sv
dv/tb/tb_pkg.sv
dv/tb/tb_axi_mem.sv
dv/tb/tb_axi_chk.sv
dv/tb/tb_axil_drv.sv
dv/tb/tb_drbg.sv
dv/tb/tb_top.sv
dv/tb/dpq_regs_dpi.c
