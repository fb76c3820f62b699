rtl/dpq_pkg.sv
rtl/dpq_dsa_pkg.sv
rtl/dpq_dsa_ucode_pkg.sv
rtl/dpq_cmd_if.sv
rtl/dpq_stream_if.sv
rtl/dpq_dsa_cmd_if.sv
rtl/dpq_dsa_dma_if.sv
rtl/dpq_dsa_job_if.sv
rtl/dpq_keccak_pkg.sv
rtl/dpq_keccak_round.sv
rtl/dpq_keccak.sv
rtl/dpq_keccak_chk.sv
rtl/dpq_dsa_seed.sv
rtl/dpq_dsa_seq_queue.sv
rtl/dpq_dsa_seq_decode.sv
rtl/dpq_dsa_seq_ctl.sv
rtl/dpq_dsa_seq_route.sv
rtl/dpq_dsa_seq.sv
rtl/dpq_dsa_seq_chk.sv
rtl/dpq_dsa_seq_queue_chk.sv
dv/unit/dsa_seq/tb_dsa_seq.sv
dv/formal/dpq_dsa_sig_gate_chk.sv
dv/formal/dpq_dsa_one_status_chk.sv
