# OpenROAD hook after floorplan-stage timing repair (POST_FLOORPLAN_TCL): writes
# $REPORTS_DIR/acg_units.rpt with, per unit, the cells, flops and RAM macros, and per unit
# and path group the setup endpoints, worst slack and total negative slack.
# In acg_top the unit is found from the instance path (the unit instances are kept as
# hierarchy in synthesis); a unit synthesized alone is one unit, apart from a lane's code
# generator. Top-level ports count for acg_top itself, or for the unit synthesized alone.
# Path groups: one per capture clock, and "cdc" for the crossing paths bounded by
# set_max_delay. Only data endpoints are counted: recovery and removal
# checks (group "asynchronous") are left out because resets are not yet buffered before
# placement. Slacks are in ps, the worst over the analysis corners; with ideal clocks the
# slow corner (WC) decides every setup slack.

# The flow sources this file inside a procedure: shared tables are global by their full name.
array set ::acg_unit_name {
  acg_fe fe acg_timebase timebase acg_sbuf sbuf acg_syn_sbuf sbuf acg_lane lane
  acg_code_ram code_ram acg_chan chan acg_sched sched acg_trk trk acg_lock lock acg_jobq jobq
  acg_dma dma acg_syn_dma dma acg_regs regs acg_pwr_core pwr_core
  acg_acq acq acg_acq_sec acq_sec acg_acq_bin acq_bin acg_acq_pi acq_pi acg_acq_peak acq_peak
  acg_acq_rd acq_rd acg_acq_code acq_code acg_acq_ctl acq_ctl acg_acq_ho acq_ho
  acg_acq_blk acq_blk acg_acq_rot acq_rot acg_acq_pi_sec acq_pi_sec acg_acq_dump acq_dump
  acg_acq_regs acq_regs
}

proc acg_unit_of {name} {
  set n [string map {\\ ""} $name]
  set design $::env(DESIGN_NAME)
  if {$design ne "acg_top"} {
    if {$design eq "acg_lane" && [regexp {^u_codegen/} $n]} {
      return codegen
    }
    return $::acg_unit_name($design)
  }
  if {[regexp {^g_lane\[[0-9]+\]\.u_lane/u_codegen/} $n]} {
    return codegen
  }
  foreach {re unit} {
    {^u_code_ram/}                  code_ram
    {^g_lane\[[0-9]+\]\.u_lane/}    lane
    {^g_fe\[[0-9]+\]\.u_fe/}        fe
    {^u_timebase/}                  timebase
    {^u_sbuf/}                      sbuf
    {^u_chan/}                      chan
    {^u_sched/}                     sched
    {^u_trk/}                       trk
    {^u_lock/}                      lock
    {^u_acq/}                       acq
    {^u_jobq/}                      jobq
    {^u_dma/}                       dma
    {^u_regs/}                      regs
    {^u_smp_demux/}                 regs
    {^u_core_demux/}                regs
    {^u_rst_[a-z]+/}                common
    {^u_snap/}                      sbuf
    {^u_pwr_core/}                  pwr_core
    {^g_cg_[a-z]+\[[0-9]+\]\.u_cg/} common
    {^u_cg_[a-z_]+/}                common
  } {
    if {[regexp $re $n]} {
      return $unit
    }
  }
  # A top-level port (no hierarchy divider) or a cell of acg_top itself
  if {[string first / $n] < 0} {
    return top
  }
  return other
}

set acg_units {fe timebase sbuf codegen code_ram lane chan sched trk lock jobq dma regs pwr_core
  acq acq_sec acq_bin acq_pi acq_pi_sec acq_peak acq_rd acq_code acq_ctl acq_ho acq_blk acq_rot
  acq_dump acq_regs common top other}
set acg_groups {clk_smp clk_core clk_bus cdc}
foreach u $acg_units {
  set acg_cells($u) 0
  set acg_flops($u) 0
  set acg_macros($u) 0
  foreach g $acg_groups {
    set acg_ends($u,$g) 0
    set acg_worst($u,$g) 1e30
    set acg_tns($u,$g) 0.0
  }
}

foreach inst [[ord::get_db_block] getInsts] {
  set u [acg_unit_of [$inst getName]]
  set master [$inst getMaster]
  incr acg_cells($u)
  if {[$master getType] eq "BLOCK"} {
    incr acg_macros($u)
  } elseif {[regexp {^(DFF|ASYNC_DFF|SDF)} [$master getName]]} {
    incr acg_flops($u)
  }
}

# Path groups of this design (a unit has only the clocks of its ports)
set acg_sta_groups {}
foreach g $acg_groups {
  set sta_group [expr {$g eq "cdc" ? "path delay" : $g}]
  if {$sta_group in [sta::path_group_names]} {
    lappend acg_sta_groups $g $sta_group
  }
}
foreach pin [sta::endpoints] {
  set u [acg_unit_of [get_full_name $pin]]
  foreach {g sta_group} $acg_sta_groups {
    set s [sta::endpoint_slack $pin $sta_group max]
    if {$s > 1e29} {
      continue
    }
    incr acg_ends($u,$g)
    if {$s < $acg_worst($u,$g)} {
      set acg_worst($u,$g) $s
    }
    if {$s < 0} {
      set acg_tns($u,$g) [expr {$acg_tns($u,$g) + $s}]
    }
  }
}

set fh [open $::env(REPORTS_DIR)/acg_units.rpt w]
puts $fh "# acg_units: floorplan stage, setup, data endpoints, ps"
foreach u $acg_units {
  puts $fh [format "unit %s cells %d flops %d macros %d" $u $acg_cells($u) $acg_flops($u) \
    $acg_macros($u)]
}
foreach u $acg_units {
  foreach g $acg_groups {
    if {$acg_ends($u,$g) == 0} {
      continue
    }
    puts $fh [format "slack %s %s endpoints %d worst %.1f tns %.1f" $u $g $acg_ends($u,$g) \
      $acg_worst($u,$g) $acg_tns($u,$g)]
  }
}
close $fh
puts "acg_unit_report: wrote $::env(REPORTS_DIR)/acg_units.rpt"
