rtl/dpq_dsa_pkg.sv
rtl/dpq_dsa_job_if.sv
rtl/dpq_dsa_regs.sv
rtl/dpq_dsa_regs_chk.sv
dv/unit/dsa_regs/tb_dsa_regs.sv
dv/formal/dpq_dsa_regs_secret_chk.sv
