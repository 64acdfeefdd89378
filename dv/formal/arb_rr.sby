# Round-robin arbiter, N = 5 (pointer range check included): unbounded proof.
[options]
mode prove
depth 12

[engines]
smtbmc boolector

[script]
read_slang -U SYNTHESIS -DFORMAL acg_arb_rr.sv acg_fml_reset_first.sv acg_fml_arb_rr.sv --top acg_fml_arb_rr
prep -top acg_fml_arb_rr
select -assert-min 1 t:$check r:FLAVOR=assert %i

[files]
../../rtl/common/acg_arb_rr.sv
acg_fml_reset_first.sv
acg_fml_arb_rr.sv
