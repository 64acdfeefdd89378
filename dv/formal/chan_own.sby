# Channel ownership arbiter, smallest configuration (8 channels): unbounded proof (abc pdr).
[options]
mode prove

[engines]
abc pdr

[script]
read_slang -U SYNTHESIS -DFORMAL acg_pkg.sv acg_arb_fixed.sv acg_chan_pkg.sv acg_chan_own.sv acg_fml_reset_first.sv acg_fml_chan_own.sv --top acg_fml_chan_own
prep -top acg_fml_chan_own
select -assert-min 1 t:$check r:FLAVOR=assert %i

[files]
../../rtl/common/acg_pkg.sv
../../rtl/common/acg_arb_fixed.sv
../../rtl/chan/acg_chan_pkg.sv
../../rtl/chan/acg_chan_own.sv
acg_fml_reset_first.sv
acg_fml_chan_own.sv
