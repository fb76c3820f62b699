rtl/dpq_pkg.sv
rtl/dpq_bank_if.sv
rtl/dpq_spad_if.sv
rtl/macros/fakeregfile_128x64.sv
rtl/dpq_ram_1r1w.sv
rtl/dpq_spad_fifo.sv
rtl/dpq_spad_bank.sv
rtl/dpq_spad_client.sv
rtl/dpq_spad.sv
rtl/dpq_spad_chk.sv
dv/formal/dpq_spad_iso_chk.sv
dv/unit/spad/tb_spad.sv
