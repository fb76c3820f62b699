[options]
mode prove
depth 8

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -U SYNTHESIS --top fv_sched dpq_pkg.sv dpq_sched_pkg.sv dpq_qcfg_if.sv dpq_dmacmd_if.sv dpq_stream_if.sv dpq_key_if.sv dpq_job_if.sv dpq_cpl_if.sv fakeregfile_128x64.sv dpq_ram_1r1w.sv dpq_sched_deficit.sv dpq_sched_order.sv dpq_sched_fetch.sv dpq_sched.sv dpq_sched_start_chk.sv fv_sched.sv
cutpoint w:dut.fetching w:dut.fetch_outstanding w:dut.done_valid w:dut.done_queue w:dut.done_keep w:dut.done_error w:dut.done_head w:dut.done_held w:dut.in_debt w:dut.deficit_busy w:dut.deficit_updated w:dut.held_read w:dut.u_order.tree_found w:dut.u_order.tree_pick
prep -top fv_sched

[files]
../../rtl/dpq_pkg.sv
../../rtl/dpq_sched_pkg.sv
../../rtl/dpq_qcfg_if.sv
../../rtl/dpq_dmacmd_if.sv
../../rtl/dpq_stream_if.sv
../../rtl/dpq_key_if.sv
../../rtl/dpq_job_if.sv
../../rtl/dpq_cpl_if.sv
../../rtl/macros/fakeregfile_128x64.sv
../../rtl/dpq_ram_1r1w.sv
../../rtl/dpq_sched_deficit.sv
../../rtl/dpq_sched_order.sv
../../rtl/dpq_sched_fetch.sv
../../rtl/dpq_sched.sv
dpq_sched_start_chk.sv
fv_sched.sv
