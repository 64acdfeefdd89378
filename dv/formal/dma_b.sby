# DMA B router: each response reaches only its ring; unbounded proof (smtbmc k-induction).
[options]
mode prove
depth 4

[engines]
smtbmc boolector

[script]
read_slang -U SYNTHESIS -DFORMAL acg_pkg.sv acg_dma_b.sv acg_fml_reset_first.sv acg_fml_dma_b.sv --top acg_fml_dma_b
prep -top acg_fml_dma_b
select -assert-min 1 t:$check r:FLAVOR=assert %i

[files]
../../rtl/common/acg_pkg.sv
../../rtl/dma/acg_dma_b.sv
acg_fml_reset_first.sv
acg_fml_dma_b.sv
