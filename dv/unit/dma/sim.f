rtl/dpq_pkg.sv
rtl/dpq_dmacmd_if.sv
rtl/dpq_stream_if.sv
rtl/dpq_rec_if.sv
rtl/macros/fakeregfile_128x64.sv
rtl/dpq_ram_1r1w.sv
rtl/dpq_dma_rd_fifo.sv
rtl/dpq_dma_rd.sv
rtl/dpq_dma_wr.sv
rtl/dpq_dma_rd_fifo_chk.sv
rtl/dpq_dma_rd_chk.sv
rtl/dpq_dma_wr_chk.sv
dv/formal/dpq_dma_wr_iso_chk.sv
dv/unit/dma/tb_dma_pkg.sv
dv/unit/dma/tb_dma_mem.sv
dv/unit/dma/tb_dma_bench.sv
dv/unit/dma/tb_dma.sv
