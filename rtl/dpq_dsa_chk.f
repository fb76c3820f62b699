rtl/dpq_keccak_chk.sv
rtl/dpq_dsa_regs_chk.sv
rtl/dpq_dsa_dma_fifo_chk.sv
rtl/dpq_dsa_dma_chk.sv
rtl/dpq_dsa_seq_chk.sv
rtl/dpq_dsa_seq_queue_chk.sv
rtl/dpq_dsa_sampler_chk.sv
rtl/dpq_dsa_modmul_chk.sv
rtl/dpq_dsa_poly_chk.sv
rtl/dpq_dsa_codec_chk.sv
rtl/dpq_dsa_spad_chk.sv
