# Acadia-GNSS build: lint, test and elab on both shipped configurations; synth runs the
# OpenROAD flow on one configuration.
# Run from the repository root. Tools: Verilator, slang, Verible, Yosys (read_slang), python3;
# for synth the OpenROAD flow scripts in FLOW_HOME.

SHELL    := /bin/bash
PYTHON   ?= python3
CFGS     := main small
TOP      := acg_top
TOP_F    := rtl/top/acg_top.f
SV_FILES := $(shell find rtl dv -name '*.sv' -o -name '*.svh' | sort)
JOBS     ?= $(shell nproc)

.PHONY: all lint lint-verilator lint-slang lint-format test test-long perf elab synth clean

all: lint elab test

lint: lint-verilator lint-slang lint-format

lint-verilator:
	@for c in $(CFGS); do \
	  echo "verilator -Wall: $$c"; \
	  verilator --lint-only -Wall -Irtl/common lint/verilator.vlt -f $(TOP_F) \
	    --top-module $(TOP) -DACG_CFG=acg_pkg::ACG_CFG_$${c^^} || exit 1; \
	done

lint-slang:
	@for c in $(CFGS); do \
	  echo "slang: $$c"; \
	  slang -q $$(cat lint/slang.flags | grep -v '^#') -Irtl/common -f $(TOP_F) \
	    --top $(TOP) -DACG_CFG=acg_pkg::ACG_CFG_$${c^^} || exit 1; \
	done

lint-format:
	@echo "verible format check: $(words $(SV_FILES)) files"
	@verible-verilog-format --flagfile lint/verible.flags --verify --inplace $(SV_FILES)

elab:
	@mkdir -p build/elab
	@for c in $(CFGS); do \
	  echo "yosys elab: $$c"; \
	  yosys -q -l build/elab/elab_$$c.log \
	    -p "read_slang -DACG_CFG=acg_pkg::ACG_CFG_$${c^^} -Irtl/common -f $(TOP_F) --top $(TOP); script lint/elab.ys" \
	    || exit 1; \
	done

# Two passes: the first builds every testbench model side by side (each case builds its model
# and is skipped), the second runs the cases, longest first, one at a time per worker.
PYTEST := $(PYTHON) -m pytest -p no:cacheprovider -q -n $(JOBS) --maxschedchunk 1

test:
	@mkdir -p build
	@echo "test: building the testbench models (log in build/test_build.log)"
	@ACG_BUILD_ONLY=1 $(PYTEST) dv/tests > build/test_build.log 2>&1 \
	  || { tail -n 80 build/test_build.log; echo "test: a testbench build failed"; exit 1; }
	$(PYTEST) dv/tests

# The long whole-block cases of the main configuration (dv/tests/conftest.py, _LONG_CASES),
# in the same two passes; make test does not run them.
test-long:
	@mkdir -p build
	@echo "test-long: building the testbench models (log in build/test_long_build.log)"
	@ACG_TEST_LONG=1 ACG_BUILD_ONLY=1 $(PYTEST) dv/tests > build/test_long_build.log 2>&1 \
	  || { tail -n 80 build/test_long_build.log; echo "test-long: a testbench build failed"; exit 1; }
	ACG_TEST_LONG=1 $(PYTEST) dv/tests

# Long performance runs that make test does not collect (file names not starting with test_):
# the 1 ms-epoch tracking-capacity run at the top level on both configurations.
# PERF_WORKERS: model worker processes per case (default 3).
perf:
	$(PYTHON) -m pytest -p no:cacheprovider -q -n 2 dv/tests/perf_top_load.py

# Synthesis and floorplan-stage timing with the stock OpenROAD flow (platform asap7), then
# the per-unit report. SYN_CFG=main (default) synthesizes each unit on its own (a repeated
# unit once; SYN_UNITS=top for acg_top whole) to floorplan-stage timing; SYN_CFG=small
# synthesizes acg_top whole and reports cells, flops and macros per unit (SYN_STAGE=1_synth).
# The flow works in build/syn/<cfg>; make -j2 synth runs two flows at a time. SYN_CORES:
# threads per OpenROAD step.
SYN_CFG     ?= main
SYN_UNITS_MAIN := fe timebase sbuf lane code_ram chan sched trk lock jobq dma regs pwr_core \
                  acq_sec acq_rot acq_pi_sec acq_pi acq_peak acq_rd acq_code acq_ctl acq_ho \
                  acq_blk
SYN_UNITS   ?= $(if $(filter small,$(SYN_CFG)),top,$(SYN_UNITS_MAIN))
SYN_STAGE   ?= $(if $(filter small,$(SYN_CFG)),1_synth,2_1_floorplan)
SYN_CORES   ?= 3
SYN_WORK    := $(CURDIR)/build/syn/$(SYN_CFG)
syn_design   = $(if $(filter top,$(1)),acg_top,acg_$(1))
syn_dir      = $(SYN_WORK)/$(2)/asap7/$(call syn_design,$(1))_$(SYN_CFG)/base

synth: $(addprefix synth-unit-,$(SYN_UNITS))
	$(PYTHON) syn/acg_syn_report.py --cfg $(SYN_CFG) \
	  $(if $(filter 1_synth,$(SYN_STAGE)),--area-only) \
	  $(foreach u,$(SYN_UNITS),$(u)=$(call syn_dir,$(u),reports))

synth-unit-%:
	@test -d "$(FLOW_HOME)" || { echo "synth: FLOW_HOME is not set to the OpenROAD flow"; exit 1; }
	@case "$(SYN_CFG)" in main|small) ;; *) echo "synth: SYN_CFG must be main or small"; exit 1;; esac
	$(MAKE) -C $(FLOW_HOME) DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(SYN_WORK) \
	  SYN_CFG=$(SYN_CFG) SYN_UNIT=$* NUM_CORES=$(SYN_CORES) \
	  $(call syn_dir,$*,results)/$(SYN_STAGE).odb

clean:
	rm -rf build
