[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
# structural check of the whole engine: s_axil_rdata reaches the DMA read data, the DRBG data, the
# RAM macros and the seed registers only through the public fields that the sequencer returns to the
# register file, so with those fields cut none of them lies in its input cone
read_slang -D FORMAL -U SYNTHESIS --top dpq_dsa_top -f rtl/dpq_dsa_top.f rtl/macros/fakeregfile_128x64.sv rtl/macros/fakeram7_64x256.sv
hierarchy -top dpq_dsa_top
proc
memory_collect
select -set before o:s_axil_rdata %ci*
select -assert-any i:m_axi_rdata @before %i
select -assert-any i:drbg_data @before %i
select -assert-any w:u_seq.u_seed.word_q @before %i
select -assert-any w:job.status @before %i
cutpoint w:job.init_done w:job.busy w:job.done w:job.status w:job.detail w:job.iterations
select -set after o:s_axil_rdata %ci*
select -set secret i:m_axi_rdata i:drbg_data %u w:*.u_macro.rdata_out %u c:*.u_macro.mem %u w:u_seq.u_seed.word_q %u
select -assert-any w:*.u_macro.rdata_out c:*.u_macro.mem %u
select -assert-none @secret @after %i
select -assert-any w:job.status @after %i
select -assert-any w:u_regs.code_q @after %i
select -assert-any i:s_axil_wdata @after %i
design -reset

read_slang -D FORMAL -U SYNTHESIS --top fv_dsa_regs_secret rtl/dpq_dsa_pkg.sv rtl/dpq_dsa_job_if.sv rtl/dpq_dsa_regs.sv dpq_dsa_regs_secret_chk.sv fv_dsa_regs_secret.sv
prep -top fv_dsa_regs_secret

[files]
rtl ../../rtl
dpq_dsa_regs_secret_chk.sv
fv_dsa_regs_secret.sv
