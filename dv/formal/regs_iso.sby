[options]
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
# structural check with the real key store behind the slot info lookup: the seed RAM's read data,
# the commit data and the key store's seed register lie outside the read data's input cone, while
# the owner and generation flops lie inside it
read_slang -D FORMAL -U SYNTHESIS --top fv_regs_store dpq_pkg.sv dpq_qcfg_if.sv dpq_bind_if.sv dpq_key_if.sv fakeram7_64x256.sv dpq_ram_1rw.sv dpq_keystore.sv dpq_regs.sv fv_regs_store.sv
hierarchy -top fv_regs_store
proc
flatten
opt_clean
select -assert-any w:*u_macro.rd_out o:rsp_data %ci* %i
select -assert-none w:*u_macro.rd_out w:req_data %u w:u_keystore.key_data %u o:rdata %ci* %i
select -assert-any w:u_keystore.owner o:rdata %ci* %i
select -assert-any w:u_keystore.generation o:rdata %ci* %i
design -reset

read_slang -D FORMAL -U SYNTHESIS --top fv_regs dpq_pkg.sv dpq_qcfg_if.sv dpq_bind_if.sv dpq_regs.sv dpq_regs_iso_chk.sv fv_regs.sv
prep -top fv_regs

[files]
../../rtl/dpq_pkg.sv
../../rtl/dpq_qcfg_if.sv
../../rtl/dpq_bind_if.sv
../../rtl/dpq_key_if.sv
../../rtl/macros/fakeram7_64x256.sv
../../rtl/dpq_ram_1rw.sv
../../rtl/dpq_keystore.sv
../../rtl/dpq_regs.sv
dpq_regs_iso_chk.sv
fv_regs.sv
fv_regs_store.sv
