# Skid buffer: unbounded proof (abc pdr).
[options]
mode prove

[engines]
abc pdr

[script]
read_slang -U SYNTHESIS -DFORMAL acg_skid.sv acg_fml_reset_first.sv acg_fml_skid.sv --top acg_fml_skid
prep -top acg_fml_skid
select -assert-min 1 t:$check r:FLAVOR=assert %i

[files]
../../rtl/common/acg_skid.sv
acg_fml_reset_first.sv
acg_fml_skid.sv
