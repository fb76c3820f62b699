rtl/dpq_pkg.sv
rtl/dpq_dsa_pkg.sv
rtl/dpq_stream_if.sv
rtl/dpq_dsa_dma_if.sv
rtl/macros/fakeregfile_128x64.sv
rtl/dpq_ram_1r1w.sv
rtl/dpq_dsa_dma_fifo.sv
rtl/dpq_dsa_dma_rd.sv
rtl/dpq_dsa_dma_pack.sv
rtl/dpq_dsa_dma_wr.sv
rtl/dpq_dsa_dma.sv
rtl/dpq_dsa_dma_fifo_chk.sv
rtl/dpq_dsa_dma_chk.sv
dv/unit/dsa_dma/tb_dsa_dma_pkg.sv
dv/unit/dsa_dma/tb_dsa_dma_mem.sv
dv/unit/dsa_dma/tb_dsa_dma_bench.sv
dv/unit/dsa_dma/tb_dsa_dma.sv
