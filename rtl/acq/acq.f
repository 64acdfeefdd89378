// Group-correlator acquisition engine. Needs rtl/common/common.f and the code-generator
// package and feeder (rtl/codegen/codegen.f) before it.
rtl/acq/acg_acq_pkg.sv
