[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -U SYNTHESIS --top fv_dsa_seq dpq_pkg.sv dpq_dsa_pkg.sv dpq_dsa_ucode_pkg.sv dpq_stream_if.sv dpq_cmd_if.sv dpq_dsa_cmd_if.sv dpq_dsa_dma_if.sv dpq_dsa_job_if.sv dpq_dsa_seed.sv dpq_dsa_seq_decode.sv dpq_dsa_seq_ctl.sv dpq_dsa_seq_queue.sv dpq_dsa_seq_route.sv dpq_dsa_seq.sv dpq_dsa_sig_gate_chk.sv fv_dsa_seq.sv
hierarchy -top fv_dsa_seq
proc
# the seed store's read port, the command queues and the issue condition are cut, so any
# instruction may issue in any cycle; the microcode table is kept and its ROM mapped to logic
cutpoint w:dut.u_seed.read_valid w:dut.u_seed.read_data w:dut.u_seed.read_nbytes
cutpoint w:dut.u_seed.read_final w:dut.u_seed.read_end w:dut.u_ctl.can_issue
cutpoint w:dut.u_*_queue.space w:dut.u_*_queue.empty w:dut.u_*_queue.reads w:dut.u_*_queue.writes
cutpoint w:dut.u_*_queue.out_valid w:dut.u_*_queue.out_payload
memory_map
prep -top fv_dsa_seq

[files]
../../rtl/dpq_pkg.sv
../../rtl/dpq_dsa_pkg.sv
../../rtl/dpq_dsa_ucode_pkg.sv
../../rtl/dpq_stream_if.sv
../../rtl/dpq_cmd_if.sv
../../rtl/dpq_dsa_cmd_if.sv
../../rtl/dpq_dsa_dma_if.sv
../../rtl/dpq_dsa_job_if.sv
../../rtl/dpq_dsa_seed.sv
../../rtl/dpq_dsa_seq_decode.sv
../../rtl/dpq_dsa_seq_ctl.sv
../../rtl/dpq_dsa_seq_queue.sv
../../rtl/dpq_dsa_seq_route.sv
../../rtl/dpq_dsa_seq.sv
dpq_dsa_sig_gate_chk.sv
fv_dsa_seq.sv
