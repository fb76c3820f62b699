rtl/macros/fakeregfile_128x64.sv
rtl/macros/fakeram7_64x256.sv
rtl/dpq_ram_1r1w.sv
rtl/dpq_ram_1rw.sv
dv/unit/ram/tb_ram_1r1w_bench.sv
dv/unit/ram/tb_ram_1rw_bench.sv
dv/unit/ram/tb_ram.sv
