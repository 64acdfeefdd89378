# Layout settings of the stock OpenROAD flow on ASAP7 (included by syn/config.mk). make pnr
# runs the flow from synthesis to the final reports on one unit of the smallest
# configuration; make synth uses the floorplan settings below for its floorplan-stage timing.
# Synthesis, the corners (WC for setup, BC for hold), the RAM macros and the SDC are set in
# syn/config.mk, shared by both targets.

# Floorplan. Core utilization 40%: the units are dense in flops and wide buses (register
# map, job queue entries), and the ASAP7 lower metals (M2, M3) congest first; 40% leaves
# room for the buffers that timing repair, the clock tree and hold repair insert after
# placement without growing the die, and for the RAM macros' halos and pin access. Square
# core, 2 um margin to the die edge for the pin placer.
# A unit whose RAM macro is taller than that core (the smallest configuration's sample buffer:
# one fakeram7_2048x39, 20.3 x 166.6 um, in a core of about 115 um at 40%) gets a fixed square
# core instead (ACG_CORE_SIDE_<unit>, um): the macro, its halos and 15 um of the pin placer's
# and power grid's margin; the flow takes either the utilization or the areas, not both.
ACG_CORE_SIDE_sbuf := 190
ACG_CORE_SIDE = $(ACG_CORE_SIDE_$(SYN_UNIT))
ifeq ($(ACG_CORE_SIDE),)
export CORE_UTILIZATION  = 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN       = 2
else
export CORE_AREA = 2 2 $(ACG_CORE_SIDE) $(ACG_CORE_SIDE)
export DIE_AREA  = 0 0 $(shell echo $$(( $(ACG_CORE_SIDE) + 2 ))) \
                   $(shell echo $$(( $(ACG_CORE_SIDE) + 2 )))
endif

# RAM macros (sample buffer bank, job-queue payload): placed by the flow's macro placer,
# which groups them with the logic of their wrapper from the kept hierarchy and keeps their
# pins facing the core; a 2 um halo on each side keeps standard cells out of the macro
# edges, where the router needs the space to reach the macro pins on M4 and the power grid
# its straps around the macro.
export MACRO_PLACE_HALO = 2 2

# Placement density 0.55: a little above the core utilization, so that the placer keeps
# connected cells close (shorter wires on the 2.444 ns core paths) while leaving whitespace
# spread over the core for the inserted buffers and for routing (the platform default is
# 0.60; the lower value trades some wire length for routing room on M2/M3).
export PLACE_DENSITY = 0.55

# Final reports of make pnr: per clock and corner the worst and total negative setup and
# hold slack, cells, area, utilization and power, in $REPORTS_DIR/acg_pnr.rpt, read by
# syn/acg_pnr_report.py with the router's DRC and antenna reports.
export POST_FINAL_REPORT_TCL = $(ACG_ROOT)/syn/acg_pnr_report.tcl
