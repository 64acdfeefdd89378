# Fixed-priority arbiter, N = 8 (the small configuration's channel count): unbounded proof.
[options]
mode prove
depth 2

[engines]
smtbmc boolector

[script]
read_slang -U SYNTHESIS -DFORMAL acg_arb_fixed.sv acg_fml_arb_fixed.sv --top acg_fml_arb_fixed
prep -top acg_fml_arb_fixed
select -assert-min 1 t:$check r:FLAVOR=assert %i

[files]
../../rtl/common/acg_arb_fixed.sv
acg_fml_arb_fixed.sv
