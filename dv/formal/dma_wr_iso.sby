[options]
mode bmc
depth 8

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -U SYNTHESIS --top fv_dma_wr dpq_pkg.sv dpq_dmacmd_if.sv dpq_stream_if.sv dpq_rec_if.sv dpq_dma_rd_fifo.sv dpq_dma_wr.sv dpq_dma_wr_iso_chk.sv fv_dma_wr.sv
prep -top fv_dma_wr

[files]
../../rtl/dpq_pkg.sv
../../rtl/dpq_dmacmd_if.sv
../../rtl/dpq_stream_if.sv
../../rtl/dpq_rec_if.sv
../../rtl/dpq_dma_rd_fifo.sv
../../rtl/dpq_dma_wr.sv
dpq_dma_wr_iso_chk.sv
fv_dma_wr.sv
