-f rtl/dpq_top.f
-f rtl/dpq_chk.f
dv/formal/dpq_regs_iso_chk.sv
dv/formal/dpq_dma_wr_iso_chk.sv
dv/formal/dpq_seq_iso_chk.sv
rtl/macros/fakeregfile_128x64.sv
rtl/macros/fakeram7_64x256.sv
dv/tb/tb_pkg.sv
dv/tb/tb_axi_mem.sv
dv/tb/tb_axi_chk.sv
dv/tb/tb_axil_drv.sv
dv/tb/tb_drbg.sv
dv/tb/tb_top.sv
dv/tb/dpq_regs_dpi.c
