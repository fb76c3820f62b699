rtl/dpq_pkg.sv
rtl/dpq_sched_pkg.sv
rtl/dpq_sched_deficit.sv
rtl/dpq_sched_deficit_chk.sv
dv/unit/deficit/tb_deficit.sv
