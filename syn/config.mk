# OpenROAD flow settings for Acadia-GNSS on ASAP7 (stock flow in $FLOW_HOME).
# Used by the repository Makefile's synth target as DESIGN_CONFIG. SYN_CFG selects the
# shipped configuration (main or small) through the ACG_CFG define, as the elab target does;
# SYN_UNIT selects what is synthesized: top (acg_top, the whole block) or one unit, built
# with the parameters acg_top gives it (a repeated unit once: lane 0, one front end). The
# sample buffer and the DMA are synthesized in a harness (syn/rtl) that adds what acg_top
# puts around them: their clock gates (the ASAP7 ICG cell) and, for the sample buffer,
# snapshot capture on its read port.

SYN_CFG  ?= main
SYN_UNIT ?= top
ACG_ROOT := $(abspath $(dir $(DESIGN_CONFIG))/..)
ACG_CFG_NAME := acg_pkg::ACG_CFG_$(shell echo $(SYN_CFG) | tr a-z A-Z)
ACG_LANES := $(if $(filter small,$(SYN_CFG)),1,2)

# Unit: top module and its parameters (VERILOG_TOP_PARAMS, a Tcl dict)
ACG_TOP_top      := acg_top
ACG_TOP_fe       := acg_fe
ACG_TOP_timebase := acg_timebase
ACG_TOP_sbuf     := acg_syn_sbuf
ACG_TOP_lane     := acg_lane
ACG_TOP_codegen  := acg_codegen
ACG_TOP_code_ram := acg_code_ram
ACG_TOP_chan     := acg_chan
ACG_TOP_sched    := acg_sched
ACG_TOP_trk      := acg_trk
ACG_TOP_lock     := acg_lock
ACG_TOP_jobq     := acg_jobq
ACG_TOP_dma      := acg_syn_dma
ACG_TOP_regs     := acg_regs
ACG_TOP_pwr_core := acg_pwr_core
ACG_TOP_acq      := acg_acq
ACG_TOP_acq_sec  := acg_acq_sec
ACG_TOP_acq_bin  := acg_acq_bin
ACG_TOP_acq_rot  := acg_acq_rot
ACG_TOP_acq_pi   := acg_acq_pi
ACG_TOP_acq_peak := acg_acq_peak
ACG_TOP_acq_rd   := acg_acq_rd
ACG_TOP_acq_code := acg_acq_code
ACG_TOP_acq_ctl  := acg_acq_ctl
ACG_TOP_acq_ho   := acg_acq_ho
ACG_TOP_acq_blk  := acg_acq_blk
ACG_TOP_acq_pi_sec := acg_acq_pi_sec
ACG_TOP_acq_dump := acg_acq_dump
ACG_TOP_acq_regs := acg_acq_regs
ACG_PAR_fe       := CFG $(ACG_CFG_NAME)
ACG_PAR_sbuf     := CFG $(ACG_CFG_NAME)
ACG_PAR_lane     := CFG $(ACG_CFG_NAME) LANE 0
# The lane's code generator alone, with the parameters acg_lane gives it (CFG, the default
# struct types)
ACG_PAR_codegen  := CFG $(ACG_CFG_NAME)
ACG_PAR_code_ram := CFG $(ACG_CFG_NAME) NUM_RD $(ACG_LANES)
ACG_PAR_chan     := CFG $(ACG_CFG_NAME)
ACG_PAR_sched    := CFG $(ACG_CFG_NAME)
ACG_PAR_trk      := CFG $(ACG_CFG_NAME) LOCK_PRESENT 0
ACG_PAR_lock     := CFG $(ACG_CFG_NAME)
ACG_PAR_jobq     := CFG $(ACG_CFG_NAME)
ACG_PAR_dma      := CFG $(ACG_CFG_NAME)
ACG_PAR_regs     := CFG $(ACG_CFG_NAME)
ACG_PAR_pwr_core := CFG $(ACG_CFG_NAME)
ACG_PAR_acq      := CFG $(ACG_CFG_NAME)
ACG_PAR_acq_sec  := CFG $(ACG_CFG_NAME)
ACG_PAR_acq_bin  := CFG $(ACG_CFG_NAME)
ACG_PAR_acq_rot  := CFG $(ACG_CFG_NAME)
ACG_PAR_acq_pi   := CFG $(ACG_CFG_NAME)
ACG_PAR_acq_peak := CFG $(ACG_CFG_NAME)
ACG_PAR_acq_rd   := CFG $(ACG_CFG_NAME)
ACG_PAR_acq_code := CFG $(ACG_CFG_NAME)
ACG_PAR_acq_ctl  := CFG $(ACG_CFG_NAME)
ACG_PAR_acq_ho   := CFG $(ACG_CFG_NAME)
ACG_PAR_acq_blk  := CFG $(ACG_CFG_NAME)
ACG_PAR_acq_pi_sec := CFG $(ACG_CFG_NAME)
ACG_PAR_acq_dump := CFG $(ACG_CFG_NAME)
ACG_PAR_acq_regs := CFG $(ACG_CFG_NAME)

ifeq ($(ACG_TOP_$(SYN_UNIT)),)
  $(error SYN_UNIT=$(SYN_UNIT) is not a unit of syn/config.mk)
endif

export PLATFORM        = asap7
export DESIGN_NAME     = $(ACG_TOP_$(SYN_UNIT))
export DESIGN_NICKNAME = acg_$(SYN_UNIT)_$(SYN_CFG)
ifneq ($(ACG_PAR_$(SYN_UNIT)),)
  export VERILOG_TOP_PARAMS = $(ACG_PAR_$(SYN_UNIT))
endif

# Sources: the file lists of the design (nested -f lists, comment lines skipped) followed by
# the ASAP7 RAM mapping; the macro simulation models are not synthesized (the Liberty views
# of the macros stand for them). A unit reads only the common cells and its own lists, so a
# change in one unit re-runs only that unit.
ACG_F_top      := rtl/top/acg_top.f
ACG_F_fe       := rtl/common/common.f rtl/fe/fe.f
ACG_F_timebase := $(ACG_F_fe)
ACG_F_sbuf     := rtl/common/common.f rtl/sbuf/sbuf.f syn/rtl/syn_sbuf.f
ACG_F_lane     := rtl/common/common.f rtl/codegen/codegen.f rtl/lane/lane.f
ACG_F_codegen  := rtl/common/common.f rtl/codegen/codegen.f
ACG_F_code_ram := rtl/common/common.f rtl/codegen/codegen.f
ACG_F_chan     := rtl/common/common.f rtl/chan/chan.f
ACG_F_sched    := rtl/common/common.f rtl/sched/sched.f
ACG_F_trk      := rtl/common/common.f rtl/trk/trk.f
ACG_F_lock     := rtl/common/common.f rtl/lock/lock.f
ACG_F_jobq     := rtl/common/common.f rtl/jobq/jobq.f
ACG_F_dma      := rtl/common/common.f rtl/dma/dma.f syn/rtl/syn_dma.f
ACG_F_regs     := rtl/common/common.f rtl/regs/regs.f
# The core-domain power controller (instantiated by acg_top beside the register block)
ACG_F_pwr_core := $(ACG_F_regs)
# The acquisition engine and its submodules (the main configuration's engine is synthesized
# also submodule by submodule, a repeated one once: one section, the bin mixer...).
ACG_F_acq      := rtl/common/common.f rtl/codegen/codegen.f rtl/acq/acq.f
ACG_F_acq_sec  := $(ACG_F_acq)
ACG_F_acq_bin  := $(ACG_F_acq)
ACG_F_acq_rot  := $(ACG_F_acq)
ACG_F_acq_pi   := $(ACG_F_acq)
ACG_F_acq_peak := $(ACG_F_acq)
ACG_F_acq_rd   := $(ACG_F_acq)
ACG_F_acq_code := $(ACG_F_acq)
ACG_F_acq_ctl  := $(ACG_F_acq)
ACG_F_acq_ho   := $(ACG_F_acq)
ACG_F_acq_blk  := $(ACG_F_acq)
ACG_F_acq_pi_sec := $(ACG_F_acq)
# The map dump with its record builder (acg_acq_map) and the engine's registers
ACG_F_acq_dump := $(ACG_F_acq)
ACG_F_acq_regs := $(ACG_F_acq)

# (The flow expands every variable once, also this function without an argument.)
acg_flist = $(if $(1),$(foreach w,$(filter-out -f,$(shell sed -e '/^[[:space:]]*\/\//d' \
  $(ACG_ROOT)/$(1))),$(if $(filter %.f,$(w)),$(call acg_flist,$(w)),$(ACG_ROOT)/$(w))))

export VERILOG_FILES       := $(foreach f,$(ACG_F_$(SYN_UNIT)) rtl/common/tech/asap7/asap7.f,\
                                $(call acg_flist,$(f)))
export VERILOG_INCLUDE_DIRS = $(ACG_ROOT)/rtl/common
export VERILOG_DEFINES      = -D ACG_CFG=$(ACG_CFG_NAME) \
                              -D ACG_ASAP7
export SDC_FILE             = $(ACG_ROOT)/syn/acg_top.sdc

# Frontend and synthesis (flow tool notes)
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc
# Technology mapping is timed against the fastest clock (core, 2.444 ns).
export ABC_CLOCK_PERIOD_IN_PS = 2444
# Keep each unit instance (and each lane's code generator) as hierarchy so that cells and
# paths can be attributed to units; constants still propagate across the kept boundaries.
export SYNTH_CANONICALIZE_TCL = $(ACG_ROOT)/syn/acg_keep_units.tcl
export SYNTH_OPT_HIER = 1
# No adder map: the generic adder mapping is used.
export ADDER_MAP_FILE :=

# Corners: slow (WC) for setup, fast (BC) for hold
export CORNER        = WC
export CORNERS       = WC BC
export WC_LIB_FILES  = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES  = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# RAM macros: every shape the ASAP7 RAM wrappers may choose (acg_asap7_pkg), single-port
# fakeram7 and fakeram, one-read one-write fakeregfile.
ACG_MACROS = fakeram7_64x21 fakeram7_64x25 fakeram7_64x28 fakeram7_64x256 fakeram7_128x64 \
             fakeram7_256x32 fakeram7_256x34 fakeram7_256x256 fakeram7_2048x39 \
             fakeram_256x128 fakeram_256x64 fakeram_32x46 fakeram_512x8 fakeram_64x20 \
             fakeram_64x22 \
             fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64
export ADDITIONAL_LEFS = $(foreach m,$(ACG_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(ACG_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)

# Floorplan, placement, clock tree, routing and final reports (make pnr; make synth uses
# its floorplan settings)
include $(ACG_ROOT)/syn/pnr.mk

# Per-unit cell and slack report after floorplan-stage timing repair
export POST_FLOORPLAN_TCL = $(ACG_ROOT)/syn/acg_unit_report.tcl
