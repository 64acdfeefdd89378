# OpenROAD hook after the flow's final report (POST_FINAL_REPORT_TCL): writes
# $REPORTS_DIR/acg_pnr.rpt, read by syn/acg_pnr_report.py, with
#   slack <scene> <group> <setup|hold> endpoints <n> worst <ps> tns <ps>
# for each analysis corner (scene WC, BC) and each path group of the design: one per capture
# clock, "asynchronous" (recovery and removal of the reset flops), "cdc" (the crossings
# bounded by set_max_delay); then the cells (physical-only cells: fillers, taps and
# decaps left out), their area and the core utilization, and the total power per corner.
# The flow has run parasitic extraction (or its global-route estimate) and propagated the
# clocks before this hook. Times are in ps; a group without endpoints prints none.

set fh [open $::env(REPORTS_DIR)/acg_pnr.rpt w]
puts $fh "# acg_pnr: final stage, propagated clocks, ps, um2, W"

# A flow-wide figure of seconds in ps
proc acg_ps {t} {
  return [expr {$t * 1e12}]
}

set acg_groups {}
foreach g [sta::path_group_names] {
  if {$g in {unconstrained {gated clock}}} {
    continue
  }
  lappend acg_groups $g
}
foreach scene $::env(CORNERS) {
  foreach g $acg_groups {
    set name [expr {$g eq "path delay" ? "cdc" : $g}]
    foreach {check delay} {setup max hold min} {
      set paths [find_timing_paths -path_group [list $g] -scenes $scene -path_delay $delay \
        -group_path_count 1000000 -endpoint_path_count 1 -sort_by_slack]
      set n [llength $paths]
      if {$n == 0} {
        puts $fh "slack $scene $name $check endpoints 0 worst none tns none"
        continue
      }
      set worst [acg_ps [[lindex $paths 0] slack]]
      set tns 0.0
      foreach p $paths {
        set s [acg_ps [$p slack]]
        if {$s < 0} {
          set tns [expr {$tns + $s}]
        }
      }
      puts $fh [format "slack %s %s %s endpoints %d worst %.1f tns %.1f" $scene $name $check \
        $n $worst $tns]
    }
  }
}

# Cells and area: every instance with a logic function (standard cells, buffers and clock
# tree cells inserted by the flow, RAM macros), not the physical-only cells.
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set cells 0
set macros 0
set area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set type [$master getType]
  if {[regexp {^(CORE_SPACER|CORE_WELLTAP|CORE_ANTENNACELL|ENDCAP)} $type] ||
      [regexp {^(FILLER|DECAP|TAPCELL)} [$master getName]]} {
    continue
  }
  incr cells
  if {$type eq "BLOCK"} {
    incr macros
  }
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
}
set core [$block getCoreArea]
set core_area [expr {double([$core dx]) * [$core dy] / $dbu / $dbu}]
set die [$block getDieArea]
set die_area [expr {double([$die dx]) * [$die dy] / $dbu / $dbu}]
puts $fh [format "cells %d macros %d area %.1f core %.1f die %.1f utilization %.1f" $cells \
  $macros $area $core_area $die_area [expr {100.0 * $area / $core_area}]]

# Total power per corner (default switching activity of the flow)
foreach scene $::env(CORNERS) {
  set tmp $::env(REPORTS_DIR)/acg_power_$scene.json
  report_power -scene $scene -format json > $tmp
  set jf [open $tmp r]
  set json [read $jf]
  close $jf
  file delete $tmp
  if {![regexp {"Total":\s*\{[^\}]*"total":\s*([-+0-9.eE]+)} $json -> total]} {
    error "acg_pnr_report: no total power in the power report of $scene"
  }
  puts $fh [format "power %s total %.4e" $scene $total]
}
close $fh
puts "acg_pnr_report: wrote $::env(REPORTS_DIR)/acg_pnr.rpt"
