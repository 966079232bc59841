rtl/pkg/rpk_pkg.sv
rtl/if/rpk_spad_if.sv
rtl/if/rpk_dma_if.sv
rtl/dma/rpk_dma_pkg.sv
rtl/dma/rpk_dma_fifo.sv
rtl/dma/rpk_dma_burst.sv
rtl/dma/rpk_dma_load.sv
rtl/dma/rpk_dma_store.sv
rtl/dma/rpk_dma_write.sv
rtl/dma/rpk_dma.sv
dv/checkers/rpk_dma_fifo_checker.sv
dv/checkers/rpk_dma_checker.sv
dv/unit/dma/rpk_dma_axi_mem.sv
dv/unit/dma/rpk_dma_tb.sv
