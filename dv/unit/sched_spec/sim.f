+incdir+dv/unit/sched
+incdir+dv/unit/sched_spec
rtl/dpq_pkg.sv
rtl/dpq_sched_pkg.sv
rtl/dpq_qcfg_if.sv
rtl/dpq_dmacmd_if.sv
rtl/dpq_stream_if.sv
rtl/dpq_key_if.sv
rtl/dpq_job_if.sv
rtl/dpq_cpl_if.sv
rtl/macros/fakeregfile_128x64.sv
rtl/dpq_ram_1r1w.sv
rtl/dpq_sched_deficit.sv
rtl/dpq_sched_order.sv
rtl/dpq_sched_deficit_chk.sv
rtl/dpq_sched_fetch.sv
rtl/dpq_sched.sv
rtl/dpq_sched_chk.sv
dv/unit/sched_spec/tb_sched_spec.sv
