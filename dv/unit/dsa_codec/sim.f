rtl/dpq_pkg.sv
rtl/dpq_dsa_pkg.sv
rtl/dpq_stream_if.sv
rtl/dpq_dsa_cmd_if.sv
rtl/dpq_dsa_rd_if.sv
rtl/dpq_dsa_wr_if.sv
rtl/dpq_dsa_codec_decompose.sv
rtl/dpq_dsa_codec_lane.sv
rtl/dpq_dsa_codec_reader.sv
rtl/dpq_dsa_codec_unpack.sv
rtl/dpq_dsa_codec_pack.sv
rtl/dpq_dsa_codec_skid.sv
rtl/dpq_dsa_codec_hints.sv
rtl/dpq_dsa_codec.sv
rtl/dpq_dsa_codec_chk.sv
dv/unit/dsa_codec/tb_dsa_codec.sv
