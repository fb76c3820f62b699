rtl/dpq_pkg.sv
rtl/dpq_dsa_pkg.sv
rtl/dpq_keccak_pkg.sv
rtl/dpq_cmd_if.sv
rtl/dpq_stream_if.sv
rtl/dpq_dsa_cmd_if.sv
rtl/dpq_dsa_wr_if.sv
rtl/dpq_keccak_round.sv
rtl/dpq_keccak.sv
rtl/dpq_keccak_chk.sv
rtl/dpq_dsa_sampler_ball.sv
rtl/dpq_dsa_sampler.sv
rtl/dpq_dsa_sampler_chk.sv
dv/unit/dsa_sampler/tb_dsa_sampler.sv
