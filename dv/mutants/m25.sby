# Removed mutant m25 (dv/mutants/mutants.tsv): in acg_pwr_core, smallest configuration, a
# duty-cycle idle without a quiesce request since its park decision leaves IDLE only at k = G
# of its period (harness acg_mut_pwr_gap). Unbounded proof (k-induction); run by make mutants
# for the m25 row, from dv/mutants.
[options]
mode prove
depth 8

[engines]
smtbmc boolector

[script]
read_slang -DSYNTHESIS acg_pkg.sv acg_reg_resp.sv acg_pwr_core.sv acg_fml_reset_first.sv acg_mut_pwr_gap.sv --top acg_mut_pwr_gap
prep -top acg_mut_pwr_gap
select -assert-min 1 t:$check r:FLAVOR=assert %i

[files]
../../rtl/common/acg_pkg.sv
../../rtl/common/acg_reg_resp.sv
../../rtl/regs/acg_pwr_core.sv
../formal/acg_fml_reset_first.sv
acg_mut_pwr_gap.sv
