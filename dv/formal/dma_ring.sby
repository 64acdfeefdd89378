# DMA ring engine, smallest configuration: ordering rule and stop on error, bounded (abc bmc3;
# abc pdr does not close within the time limit).
[options]
mode bmc
depth 15

[engines]
abc bmc3

[script]
read_slang -U SYNTHESIS -DFORMAL acg_pkg.sv acg_fifo_sync.sv acg_dma_pkg.sv acg_dma_ring.sv acg_fml_reset_first.sv acg_fml_dma_ring.sv --top acg_fml_dma_ring
prep -top acg_fml_dma_ring
memory_map
select -assert-min 1 t:$check r:FLAVOR=assert %i

[files]
../../rtl/common/acg_pkg.sv
../../rtl/common/acg_fifo_sync.sv
../../rtl/dma/acg_dma_pkg.sv
../../rtl/dma/acg_dma_ring.sv
acg_fml_reset_first.sv
acg_fml_dma_ring.sv
