# Synchronous FIFO, flop storage, DEPTH = 3: unbounded proof (abc pdr).
[options]
mode prove

[engines]
abc pdr

[script]
read_slang -U SYNTHESIS -DFORMAL -G DEPTH=3 acg_fifo_sync.sv acg_fml_reset_first.sv acg_fml_fifo_sync.sv --top acg_fml_fifo_sync
prep -top acg_fml_fifo_sync
memory_map
select -assert-min 1 t:$check r:FLAVOR=assert %i

[files]
../../rtl/common/acg_fifo_sync.sv
acg_fml_reset_first.sv
acg_fml_fifo_sync.sv
