# Synchronous FIFO, RAM storage (acg_ram_1r1w behavioral model), DEPTH = 3 in 4 RAM words:
# unbounded proof (abc pdr). SYNTHESIS is defined: the RAM wrapper's own checks drop out,
# the FIFO's stay (FORMAL), among them the RAM's same-address check.
[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DSYNTHESIS -DFORMAL -G DEPTH=3 -G RAM=1 -G RAM_WORDS=4 acg_ram_1r1w.sv acg_fifo_sync.sv acg_fml_reset_first.sv acg_fml_fifo_sync.sv --top acg_fml_fifo_sync
prep -top acg_fml_fifo_sync
memory_map
select -assert-min 1 t:$check r:FLAVOR=assert %i

[files]
../../rtl/common/acg_ram_1r1w.sv
../../rtl/common/acg_fifo_sync.sv
acg_fml_reset_first.sv
acg_fml_fifo_sync.sv
