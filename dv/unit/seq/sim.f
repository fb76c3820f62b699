rtl/dpq_pkg.sv
rtl/dpq_cmd_if.sv
rtl/dpq_stream_if.sv
rtl/dpq_job_if.sv
rtl/dpq_dmacmd_if.sv
rtl/dpq_key_if.sv
rtl/dpq_bank_if.sv
rtl/dpq_spad_if.sv
rtl/dpq_ucode_pkg.sv
rtl/dpq_seed.sv
rtl/dpq_seq_route.sv
rtl/dpq_seq_decode.sv
rtl/dpq_seq_ctx.sv
rtl/dpq_seq_issue.sv
rtl/dpq_seq.sv
rtl/dpq_seq_chk.sv
dv/formal/dpq_seq_iso_chk.sv
rtl/dpq_keccak_pkg.sv
rtl/dpq_keccak_round.sv
rtl/dpq_keccak.sv
rtl/dpq_keccak_chk.sv
rtl/dpq_sampler.sv
rtl/dpq_sampler_chk.sv
rtl/dpq_poly_pkg.sv
rtl/dpq_poly_tables_pkg.sv
rtl/dpq_modmul.sv
rtl/dpq_butterfly.sv
rtl/dpq_poly.sv
rtl/dpq_poly_chk.sv
rtl/dpq_codec_pkg.sv
rtl/dpq_codec_lane.sv
rtl/dpq_codec_rspq.sv
rtl/dpq_codec.sv
rtl/dpq_codec_chk.sv
rtl/macros/fakeregfile_128x64.sv
rtl/dpq_ram_1r1w.sv
rtl/dpq_spad_fifo.sv
rtl/dpq_spad_bank.sv
rtl/dpq_spad_client.sv
rtl/dpq_spad.sv
rtl/dpq_spad_chk.sv
dv/unit/seq/tb_seq.sv
