[options]
mode bmc
depth 10

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -U SYNTHESIS --top fv_seq dpq_pkg.sv dpq_cmd_if.sv dpq_stream_if.sv dpq_job_if.sv dpq_dmacmd_if.sv dpq_key_if.sv dpq_ucode_pkg.sv dpq_seed.sv dpq_seq_route.sv dpq_seq_decode.sv dpq_seq_ctx.sv dpq_seq_issue.sv dpq_seq.sv dpq_seq_iso_chk.sv fv_seq.sv
hierarchy -top fv_seq
proc
flatten
cutpoint w:dut.g_ctx[0].u_ctx.u_decode.instr w:dut.g_ctx[1].u_ctx.u_decode.instr
prep -top fv_seq

[files]
../../rtl/dpq_pkg.sv
../../rtl/dpq_cmd_if.sv
../../rtl/dpq_stream_if.sv
../../rtl/dpq_job_if.sv
../../rtl/dpq_dmacmd_if.sv
../../rtl/dpq_key_if.sv
../../rtl/dpq_ucode_pkg.sv
../../rtl/dpq_seed.sv
../../rtl/dpq_seq_route.sv
../../rtl/dpq_seq_decode.sv
../../rtl/dpq_seq_ctx.sv
../../rtl/dpq_seq_issue.sv
../../rtl/dpq_seq.sv
dpq_seq_iso_chk.sv
fv_seq.sv
