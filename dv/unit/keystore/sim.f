rtl/dpq_pkg.sv
rtl/dpq_bind_if.sv
rtl/dpq_key_if.sv
rtl/macros/fakeram7_64x256.sv
rtl/dpq_ram_1rw.sv
rtl/dpq_keystore.sv
rtl/dpq_keystore_chk.sv
dv/formal/dpq_keystore_iso_chk.sv
dv/unit/keystore/tb_keystore.sv
