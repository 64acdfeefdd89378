# Acadia-GNSS timing constraints (ASAP7: times in picoseconds), for acg_top and for each unit
# synthesized on its own (syn/config.mk, SYN_UNIT). Three clocks, asynchronous to each other:
# sample 81.84 MHz, core 409.2 MHz, bus 400 MHz. Every port has an input or output delay of
# 20% of the period of its clock. Every timing exception below carries its reason.

set design [current_design]

set clk_smp_period  12220
set clk_core_period 2444
set clk_bus_period  2500
set io_pct          0.2

set period(clk_smp)  $clk_smp_period
set period(clk_core) $clk_core_period
set period(clk_bus)  $clk_bus_period

# ------------------------------------------------------------------------------------------
# Clocks: acg_top and the multi-clock units name their clock ports by domain; a unit with one
# clk_i runs on the core clock, except the sample-domain front end and time base.
# ------------------------------------------------------------------------------------------
set unit_clk clk_core
if {$design in {acg_fe acg_timebase}} {
  set unit_clk clk_smp
} elseif {$design in {acg_dma acg_syn_dma acg_regs}} {
  set unit_clk clk_bus
}
foreach {port clk} [list clk_smp_i clk_smp clk_core_i clk_core core_clk_i clk_core \
                        clk_bus_i clk_bus clk_i $unit_clk] {
  if {[llength [get_ports -quiet $port]]} {
    create_clock -name $clk -period $period($clk) [get_ports $port]
  }
}
set clocks [get_clocks *]

# ------------------------------------------------------------------------------------------
# Port delays: 20% of the period of the port's clock
# ------------------------------------------------------------------------------------------
proc acg_in {clk ports} {
  global period io_pct
  set p [get_ports -quiet $ports]
  if {[llength $p]} {
    set_input_delay [expr {$period($clk) * $io_pct}] -clock $clk $p
  }
}
proc acg_out {clk ports} {
  global period io_pct
  set p [get_ports -quiet $ports]
  if {[llength $p]} {
    set_output_delay [expr {$period($clk) * $io_pct}] -clock $clk $p
  }
}

if {$design eq "acg_top"} {
  # RF sample ports and the sample-domain reset request
  acg_in clk_smp {rf_valid_i* rf_i_i* rf_q_i* rst_smp_ni}
  # Time-capture strobe: asynchronous, given a delay against the clock of its synchronizer
  acg_in clk_smp {time_capture_i}
  # Core-domain reset request
  acg_in clk_core {rst_core_ni}
  # AXI4-Lite subordinate, AXI4 manager responses, bus-domain reset request, test mode
  acg_in clk_bus {axil_req_i* axi_rsp_i* rst_bus_ni test_mode_i}
  # QREQn: asynchronous, given a delay against the clock of its synchronizer
  acg_in clk_bus {qreqn_i}
  # AXI4-Lite responses, AXI4 manager requests, Q-Channel outputs, interrupts
  acg_out clk_bus {axil_rsp_o* axi_req_o* qacceptn_o qdeny_o qactive_o irq_o*}
} else {
  # A unit: every port on the unit's clock, then the ports of its other domains
  acg_in $unit_clk [all_inputs -no_clocks]
  acg_out $unit_clk [all_outputs]
  if {$design eq "acg_fe"} {
    # Core side: the sample-buffer word port and the spectrum-dump beat port
    acg_in clk_core {core_rst_ni word_ready_i spec_ready_i}
    acg_out clk_core {word_valid_o word_o* spec_valid_o spec_o*}
  } elseif {$design in {acg_dma acg_syn_dma}} {
    acg_in clk_core {rst_core_ni rec_i* cg_core_en_i}
    acg_out clk_core {rec_drop_evt_o stage_drop_o*}
  } elseif {$design eq "acg_syn_sbuf"} {
    # Snapshot capture's sample-domain inputs (the time base's capture value)
    acg_in clk_smp {rst_smp_ni cap_valid_i cap_time_i*}
  } elseif {$design eq "acg_regs"} {
    acg_in clk_smp {rst_smp_ni smp_reg_rsp_i* irq_evt_smp_i*}
    acg_out clk_smp {smp_reg_req_o*}
    acg_in clk_core {rst_core_ni core_reg_rsp_i* irq_evt_core_i*}
    acg_out clk_core {core_reg_req_o*}
    # Clock-gate enables: bit 0 on the sample clock, the last bit on the bus clock, the
    # others on the core clock (acg_regs_pkg CGB_*)
    set cg_last [expr {[llength [get_ports cg_en_o*]] - 1}]
    acg_out clk_core [get_ports cg_en_o*]
    acg_out clk_smp [get_ports {cg_en_o[0]}]
    acg_out clk_bus [get_ports "cg_en_o\[$cg_last\]"]
    # The DMA's core-side clock-gate enable (core-domain copy of its CG_EN bit)
    acg_out clk_core {cg_dma_core_o}
  }
}

# ------------------------------------------------------------------------------------------
# Mode
# ------------------------------------------------------------------------------------------
# Functional mode: test_mode_i is tied low in operation (it bypasses the reset synchronizers
# and opens the clock gates for scan only), so its paths are not timed in this mode.
if {[llength [get_ports -quiet test_mode_i]]} {
  set_case_analysis 0 [get_ports test_mode_i]
}

# ------------------------------------------------------------------------------------------
# Clock-domain crossings
# ------------------------------------------------------------------------------------------
if {[llength $clocks] > 1} {
  # The three clocks come from independent sources and have no phase relation, so no
  # crossing can be timed as a synchronous transfer. -allow_paths keeps the crossing paths
  # visible to the bounds below (without it OpenSTA drops them before any exception);
  # every crossing is therefore covered by one set_max_delay per direction.
  set groups {}
  foreach c $clocks {
    lappend groups -group $c
  }
  set_clock_groups -asynchronous -allow_paths {*}$groups

  # Each crossing goes through a common cell: gray-coded async FIFO pointers into a
  # two-flop synchronizer, FIFO storage read in the destination domain only after the
  # pointer has crossed, register-bridge payload and response held stable while the request
  # or acknowledge level crosses, toggle and level signals into two-flop synchronizers. The
  # data path of each crossing (clock latency ignored, as -datapath_only) is bounded by one
  # period of the destination clock, and by no more than one source period, so that two
  # successive gray-code steps cannot overtake each other and held payload settles before
  # the synchronized level that qualifies it.
  foreach src $clocks {
    foreach dst $clocks {
      set s [get_name $src]
      set d [get_name $dst]
      if {$s eq $d} {
        continue
      }
      set bound [expr {min($period($s), $period($d))}]
      set_max_delay -ignore_clock_latency -from $src -to $dst $bound
      # No hold relation exists between asynchronous clocks; a synchronizer tolerates any
      # arrival time, so the crossing has no hold check.
      set_false_path -hold -from $src -to $dst
    }
  }
}

# ------------------------------------------------------------------------------------------
# Asynchronous inputs
# ------------------------------------------------------------------------------------------
# time_capture_i (tcap_i of the time base) comes from the SoC timebase with no relation to
# the sample clock; it drives only the two-flop synchronizer of the time base.
set p [get_ports -quiet {time_capture_i tcap_i}]
if {[llength $p]} {
  set_false_path -from $p
}
# QREQn is asynchronous by the AMBA Q-Channel protocol; it drives only the two-flop
# synchronizer of the Q-Channel controller (bus clock).
set p [get_ports -quiet qreqn_i]
if {[llength $p]} {
  set_false_path -from $p
}
# acg_top: the reset requests assert asynchronously by design and drive only the
# asynchronous clear of the reset synchronizers, whose two flops re-time the release.
set p [get_ports -quiet {rst_smp_ni rst_core_ni rst_bus_ni}]
if {$design eq "acg_top" && [llength $p]} {
  set_false_path -from $p
}
