rtl/dpq_pkg.sv
rtl/dpq_keccak_pkg.sv
rtl/dpq_dsa_pkg.sv
rtl/dpq_dsa_ucode_pkg.sv
rtl/dpq_dsa_poly_tables_pkg.sv
rtl/dpq_stream_if.sv
rtl/dpq_cmd_if.sv
rtl/dpq_dsa_cmd_if.sv
rtl/dpq_dsa_rd_if.sv
rtl/dpq_dsa_wr_if.sv
rtl/dpq_dsa_dma_if.sv
rtl/dpq_dsa_job_if.sv
rtl/dpq_ram_1r1w.sv
rtl/dpq_keccak_round.sv
rtl/dpq_keccak.sv
rtl/dpq_dsa_regs.sv
rtl/dpq_dsa_dma_fifo.sv
rtl/dpq_dsa_dma_rd.sv
rtl/dpq_dsa_dma_pack.sv
rtl/dpq_dsa_dma_wr.sv
rtl/dpq_dsa_dma.sv
rtl/dpq_dsa_seed.sv
rtl/dpq_dsa_seq_decode.sv
rtl/dpq_dsa_seq_ctl.sv
rtl/dpq_dsa_seq_queue.sv
rtl/dpq_dsa_seq_route.sv
rtl/dpq_dsa_seq.sv
rtl/dpq_dsa_sampler_ball.sv
rtl/dpq_dsa_sampler.sv
rtl/dpq_dsa_modmul.sv
rtl/dpq_dsa_butterfly.sv
rtl/dpq_dsa_poly.sv
rtl/dpq_dsa_codec_decompose.sv
rtl/dpq_dsa_codec_lane.sv
rtl/dpq_dsa_codec_hints.sv
rtl/dpq_dsa_codec_pack.sv
rtl/dpq_dsa_codec_reader.sv
rtl/dpq_dsa_codec_skid.sv
rtl/dpq_dsa_codec_unpack.sv
rtl/dpq_dsa_codec.sv
rtl/dpq_dsa_spad.sv
rtl/dpq_dsa_top.sv
