rtl/dpq_pkg.sv
rtl/dpq_dmacmd_if.sv
rtl/dpq_stream_if.sv
rtl/dpq_rec_if.sv
rtl/dpq_cpl_if.sv
rtl/dpq_qcfg_if.sv
rtl/dpq_dma_rd_fifo.sv
rtl/dpq_dma_wr.sv
rtl/dpq_cpl.sv
rtl/dpq_dma_rd_fifo_chk.sv
rtl/dpq_dma_wr_chk.sv
dv/formal/dpq_dma_wr_iso_chk.sv
rtl/dpq_cpl_chk.sv
dv/formal/dpq_cpl_order_chk.sv
dv/unit/dma/tb_dma_pkg.sv
dv/unit/dma/tb_dma_mem.sv
dv/unit/cpl/tb_cpl_bench.sv
dv/unit/cpl/tb_cpl.sv
