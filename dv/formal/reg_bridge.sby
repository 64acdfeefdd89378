# Register bridge, two free clocks (at most two destination edges between two source edges)
# and free resets (multiclock): unbounded proof (abc pdr).
[options]
mode prove
multiclock on

[engines]
abc pdr

[script]
read_slang -U SYNTHESIS -DFORMAL acg_pkg.sv acg_sync_2ff.sv acg_reg_bridge.sv acg_fml_reset_first.sv acg_fml_reg_bridge.sv --top acg_fml_reg_bridge
prep -top acg_fml_reg_bridge
select -assert-min 1 t:$check r:FLAVOR=assert %i

[files]
../../rtl/common/acg_pkg.sv
../../rtl/common/acg_sync_2ff.sv
../../rtl/common/acg_reg_bridge.sv
acg_fml_reset_first.sv
acg_fml_reg_bridge.sv
