rtl/dpq_pkg.sv
rtl/dpq_qcfg_if.sv
rtl/dpq_bind_if.sv
rtl/dpq_regs.sv
rtl/dpq_regs_chk.sv
dv/formal/dpq_regs_iso_chk.sv
dv/unit/regs/tb_regs.sv
