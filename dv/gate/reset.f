rtl/dpq_pkg.sv
dv/gate/dpq_top_gate.sv
rtl/macros/fakeregfile_128x64.sv
rtl/macros/fakeram7_64x256.sv
dv/gate/tb_gate_reset.sv
dv/tb/dpq_regs_dpi.c
