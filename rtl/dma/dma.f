rtl/dma/acg_dma_pkg.sv
rtl/dma/acg_dma_stage.sv
rtl/dma/acg_dma_core.sv
rtl/dma/acg_dma_ring.sv
rtl/dma/acg_dma_buf.sv
rtl/dma/acg_dma_aw.sv
rtl/dma/acg_dma_w.sv
rtl/dma/acg_dma_b.sv
rtl/dma/acg_dma_regs.sv
rtl/dma/acg_dma.sv
