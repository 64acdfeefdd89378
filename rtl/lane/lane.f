// Correlator lane: the lane-local package first, then the lane modules. The code generator
// (rtl/codegen/codegen.f) is listed separately by the top level.
rtl/lane/acg_lane_pkg.sv
rtl/lane/acg_lane_epoch.sv
rtl/lane/acg_lane_wipe.sv
rtl/lane/acg_lane_mix.sv
rtl/lane/acg_lane_acc.sv
rtl/lane/acg_lane_load.sv
rtl/lane/acg_lane_ctx.sv
rtl/lane/acg_lane.sv
