# Yosys hook after the flow reads the design (SYNTH_CANONICALIZE_TCL): keep each unit
# instance of acg_top, and the code generator of each lane (also when a lane is synthesized
# alone), as its own hierarchy so that the unit report can attribute cells and timing
# endpoints to units. The slang frontend names the modules after their instance path, hence
# the match on the name; the names hold '[' and ']', so the attribute is set by exact name
# rather than by a selection pattern.
# Module name: <module>$acg_top.<unit instance path>, or acg_codegen$acg_lane.u_codegen
set acg_unit_re {^\\?acg_[a-z0-9_]+\$acg_(top\.((g_[a-z0-9_]+\[[0-9]+\]\.)?u_[a-z0-9_]+}
append acg_unit_re {|g_lane\[[0-9]+\]\.u_lane\.u_codegen)|lane\.u_codegen)$}
set acg_kept 0
foreach acg_mod [tee -q -s result.string select -list-mod *] {
  if {[regexp $acg_unit_re $acg_mod]} {
    rtlil::set_attr -mod -uint $acg_mod keep_hierarchy 1
    incr acg_kept
  }
}
if {$acg_kept == 0 && $::env(DESIGN_NAME) in {acg_top acg_lane}} {
  error "acg_keep_units: no unit instance found under $::env(DESIGN_NAME)"
}
puts "acg_keep_units: $acg_kept unit modules kept"
