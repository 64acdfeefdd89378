# Asynchronous FIFO, DEPTH = 4, two free clocks (multiclock): unbounded proof (abc pdr).
[options]
mode prove
multiclock on

[engines]
abc pdr

[script]
read_slang -U SYNTHESIS -DFORMAL acg_sync_2ff.sv acg_fifo_async.sv acg_fml_reset_first.sv acg_fml_fifo_async.sv --top acg_fml_fifo_async
prep -top acg_fml_fifo_async
memory_map
select -assert-min 1 t:$check r:FLAVOR=assert %i

[files]
../../rtl/common/acg_sync_2ff.sv
../../rtl/common/acg_fifo_async.sv
acg_fml_reset_first.sv
acg_fml_fifo_async.sv
