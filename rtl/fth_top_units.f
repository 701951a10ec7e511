rtl/pkg/fth_pkg.sv
rtl/pkg/fth_if_pkg.sv
rtl/mem/fth_mem_pkg.sv
rtl/mem/fth_secded_enc.sv
rtl/mem/fth_secded_dec.sv
rtl/mem/fth_ram_1r1w_cell.sv
rtl/mem/fth_ram_secded.sv
rtl/mem/fth_ram_grid.sv
rtl/mem/fth_ram_1r1w.sv
rtl/top/fth_csr_log.sv
rtl/top/fth_csr.sv
rtl/top/fth_dma_fifo.sv
rtl/top/fth_dma_rd.sv
rtl/top/fth_dma_wr.sv
rtl/top/fth_dma_fetch.sv
rtl/top/fth_dma_stat.sv
rtl/top/fth_dma.sv
