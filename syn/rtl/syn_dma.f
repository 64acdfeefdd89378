// Synthesis harness of the dma unit (make synth): the results DMA with its two clock gates.
// Needs rtl/common/common.f and rtl/dma/dma.f before it.
rtl/regs/acg_regs_pkg.sv
syn/rtl/acg_syn_dma.sv
