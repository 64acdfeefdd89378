# Acadia-GNSS build: lint, test and elab on both shipped configurations; synth and pnr run the
# OpenROAD flow on one configuration; formal runs the SymbiYosys proofs of dv/formal.
# Run from the repository root. Tools: Verilator, slang, Verible, Yosys (read_slang), python3;
# for synth the OpenROAD flow scripts in FLOW_HOME; for formal sby with boolector and abc.

SHELL    := /bin/bash
PYTHON   ?= python3
CFGS     := main small
TOP      := acg_top
TOP_F    := rtl/top/acg_top.f
SV_FILES := $(shell find rtl dv -name '*.sv' -o -name '*.svh' | sort)
JOBS     ?= $(shell nproc)

.PHONY: all lint lint-verilator lint-slang lint-format test test-long perf elab synth pnr formal \
        gl mutants clean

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
# ACG_SUITE picks the cases (dv/tests/conftest.py): ci (make test, the CI's test command: every
# unit case, and the top-level cases but those of _LONG_CASES), long (only _LONG_CASES) or full
# (every case). JOBS: pytest workers (CI: JOBS=2 on a two-core machine). Each pass lists its
# 25 longest cases (the build pass in its log).
PYTEST := $(PYTHON) -m pytest -p no:cacheprovider -q -n $(JOBS) --maxschedchunk 1 --durations=25

# $(call run_suite,suite,log name)
define run_suite
	@mkdir -p build
	@echo "$(2): building the testbench models (log in build/$(2)_build.log)"
	@ACG_SUITE=$(1) ACG_BUILD_ONLY=1 $(PYTEST) dv/tests > build/$(2)_build.log 2>&1 \
	  || { tail -n 80 build/$(2)_build.log; echo "$(2): a testbench build failed"; exit 1; }
	ACG_SUITE=$(1) $(PYTEST) dv/tests
endef

.PHONY: test-full perf-quick coverage coverage-report test-seeds

test:
	$(call run_suite,ci,test)

# The cases that make test leaves out (dv/tests/conftest.py, _LONG_CASES): the long main-
# configuration whole-block cases, each feature keeping a case in make test.
test-long:
	$(call run_suite,long,test_long)

# The randomized cases (dv/tests/conftest.py, _SEED_CASES) with N new seeds drawn from a fixed
# base (dv/tests/acg_seeds.py; the list is printed): one build-only pass, then one pytest run
# per seed with ACG_SEED set, JOBS seeds at a time; one line per failing (case, seed) and a
# summary; any failure fails. make test-seeds N=20 (or SEEDS=20).
SEEDS ?= $(N)
test-seeds:
	$(PYTHON) dv/tests/acg_seeds.py "$(SEEDS)" --jobs $(JOBS)

# Everything: every case of make test and make test-long in one run, then make perf-quick.
test-full:
	$(call run_suite,full,test_full)
	$(MAKE) perf-quick

# Coverage: the cases of make test-full (COV_SUITE=full; ci or long for a part) and
# make perf-quick on coverage models (ACG_COVERAGE=1, dv/tests/acg_runner.py: line, branch,
# toggle and user points, one data file a run in build/coverage), then the report of
# coverage-report. Fails when a test fails or the report fails, after the report.
COV_SUITE ?= full
COV_DIR   := build/coverage

# The merge of the data files of build/coverage with verilator_coverage (merged.dat, sources
# annotated with their counts in annotated/), then the per-unit table and the test plan's
# cover points (dv/cov/acg_cov_report.py): fails on a missing or unparsed data file, a unit
# with no data, a unit under 90% line or branch coverage, a cover point missed or not written.
define cov_report
ls $(COV_DIR)/*.dat > /dev/null 2>&1 || { echo "coverage: no data in $(COV_DIR)"; exit 1; }; \
verilator_coverage --write $(COV_DIR)/merged.dat $$(ls $(COV_DIR)/*.dat | grep -v merged.dat) \
  && rm -rf $(COV_DIR)/annotated \
  && verilator_coverage --annotate $(COV_DIR)/annotated $(COV_DIR)/merged.dat > /dev/null \
  && $(PYTHON) dv/cov/acg_cov_report.py --merged $(COV_DIR)/merged.dat --runs $(COV_DIR) \
       --plan doc/testplan.rst
endef

coverage:
	@rm -rf $(COV_DIR)
	@mkdir -p build
	@echo "coverage: building the coverage models (log in build/coverage_build.log)"
	@ACG_COVERAGE=1 ACG_SUITE=$(COV_SUITE) ACG_BUILD_ONLY=1 $(PYTEST) dv/tests \
	  > build/coverage_build.log 2>&1 \
	  || { tail -n 80 build/coverage_build.log; echo "coverage: a model build failed"; exit 1; }
	@t=0; ACG_COVERAGE=1 ACG_SUITE=$(COV_SUITE) $(PYTEST) dv/tests || t=1; \
	if [ "$(COV_SUITE)" = full ]; then \
	  ACG_COVERAGE=1 $(PYTHON) -m pytest -p no:cacheprovider -q dv/tests/perf_top_load_quick.py \
	    || t=1; \
	fi; \
	( $(cov_report) ) || t=1; \
	if [ $$t -ne 0 ]; then echo "coverage: FAIL (a test or the report failed)"; fi; exit $$t

coverage-report:
	@$(cov_report)

# Long performance runs that make test does not collect (file names not starting with test_):
# the 1 ms-epoch tracking-capacity run at the top level on both configurations.
# PERF_WORKERS: model worker processes per case (default 3).
perf:
	$(PYTHON) -m pytest -p no:cacheprovider -q -n 2 dv/tests/perf_top_load.py

# The same 1 ms-epoch capacity check shortened (smallest configuration, three epochs of stream
# per channel instead of four, the same checks); part of make test-full.
perf-quick:
	$(PYTHON) -m pytest -p no:cacheprovider -q dv/tests/perf_top_load_quick.py

# Gate-level simulation of the smallest configuration: make synth SYN_CFG=small SYN_UNITS=top
# (stops at 1_synth; skipped by the flow when its netlist is up to date), then
# dv/gl/test_gl.py: the netlist in Icarus Verilog with the ASAP7 cell models and the
# project's RAM macro models, from X with the resets asserted and released (every control
# output known) and register access through AXI4-Lite in the three clock domains. A missing
# netlist, model or tool fails. GL_NETLIST: another netlist of the same configuration.
GL_NETLIST ?= $(CURDIR)/build/syn/small/results/asap7/acg_top_small/base/1_2_yosys.v

gl:
	$(MAKE) synth SYN_CFG=small SYN_UNITS=top
	GL_NETLIST=$(GL_NETLIST) $(PYTHON) -m pytest -p no:cacheprovider -q --durations=5 \
	  dv/gl/test_gl.py

# Synthesis and floorplan-stage timing with the stock OpenROAD flow (platform asap7), then
# the per-unit report. SYN_CFG=main (default) synthesizes each unit on its own (a repeated
# unit once; SYN_UNITS=top for acg_top whole) to floorplan-stage timing; SYN_CFG=small
# synthesizes acg_top whole and reports cells, flops and macros per unit (SYN_STAGE=1_synth).
# The flow works in build/syn/<cfg>; make -j2 synth runs two flows at a time. SYN_CORES:
# threads per OpenROAD step.
SYN_CFG     ?= main
SYN_UNITS_MAIN := fe timebase sbuf lane code_ram chan sched trk lock jobq dma regs pwr_core \
                  acq_sec acq_rot acq_pi_sec acq_pi acq_peak acq_rd acq_code acq_ctl acq_ho \
                  acq_blk acq_dump acq_regs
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

# Layout with the stock OpenROAD flow (platform asap7) of one unit of the smallest
# configuration (UNIT: a unit of syn/config.mk, or top for acg_top whole), from synthesis to
# the final reports (floorplan, placement, clock tree, global and detailed routing), then
# the figures of syn/acg_pnr_report.py, which fails on a missing report or an unparsed line.
# The flow works in build/pnr/<cfg>; PNR_CORES: threads per OpenROAD step.
PNR_CFG   := $(if $(filter file,$(origin SYN_CFG)),small,$(SYN_CFG))
PNR_CORES ?= 4
PNR_WORK  := $(CURDIR)/build/pnr/$(PNR_CFG)
pnr_dir    = $(PNR_WORK)/$(1)/asap7/acg_$(UNIT)_$(PNR_CFG)/base

pnr:
	@test -d "$(FLOW_HOME)" || { echo "pnr: FLOW_HOME is not set to the OpenROAD flow"; exit 1; }
	@test -n "$(UNIT)" || { echo "pnr: UNIT=<unit of syn/config.mk> is required"; exit 1; }
	@test "$(PNR_CFG)" = small || \
	  { echo "pnr: lays out the smallest configuration (SYN_CFG=small)"; exit 1; }
	$(MAKE) -C $(FLOW_HOME) DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(PNR_WORK) \
	  SYN_CFG=$(PNR_CFG) SYN_UNIT=$(UNIT) NUM_CORES=$(PNR_CORES) \
	  $(call pnr_dir,logs)/6_report.log
	$(PYTHON) syn/acg_pnr_report.py --cfg $(PNR_CFG) --unit $(UNIT) \
	  $(call pnr_dir,reports) $(call pnr_dir,logs)

# SymbiYosys proofs, one .sby per proof in dv/formal (build/formal/<proof>, log <proof>.log),
# run from dv/formal (the .sby file lists are relative to it). One line per proof: name, kind
# (bmc depth N, or unbounded for mode prove), result, seconds.
# Any result but PASS (FAIL, UNKNOWN: bound reached undecided, ERROR, TIMEOUT) fails the
# target; a failure prints its counterexample trace or error. FORMAL_TIMEOUT: seconds a proof
# (the register-bridge proof took 433 to 682 s on a loaded machine; 1,800 leaves it margin).
FORMAL_SBY     := $(sort $(wildcard dv/formal/*.sby))
FORMAL_TIMEOUT ?= 1800

formal:
	@test -n "$(FORMAL_SBY)" || { echo "formal: no .sby file in dv/formal"; exit 1; }
	@mkdir -p build/formal
	@fail=0; t0=$$(date +%s); \
	for f in $(FORMAL_SBY); do \
	  n=$$(basename $$f .sby); \
	  if grep -q '^mode prove' $$f; then k=unbounded; \
	  else k="bmc depth $$(awk '$$1 == "depth" {print $$2}' $$f)"; fi; \
	  s=$$(date +%s); rm -rf build/formal/$$n; \
	  (cd dv/formal && timeout $(FORMAL_TIMEOUT) sby -f -d ../../build/formal/$$n $$n.sby) \
	    > build/formal/$$n.log 2>&1; \
	  rc=$$?; r=$$(awk '{print $$1; exit}' build/formal/$$n/status 2>/dev/null); \
	  if [ $$rc -eq 124 ]; then r=TIMEOUT; elif [ -z "$$r" ]; then r=ERROR; fi; \
	  if [ $$rc -ne 0 ] && [ "$$r" = PASS ]; then r=ERROR; fi; \
	  printf 'formal: %-14s %-14s %-8s %5ds\n' $$n "$$k" $$r $$(( $$(date +%s) - s )); \
	  if [ "$$r" != PASS ]; then \
	    fail=1; \
	    grep -E 'counterexample trace|failed (assertion|cover)|ERROR' build/formal/$$n.log \
	      | sed 's|\.\./\.\./build|build|g; s/^/  /'; \
	    echo "  log: build/formal/$$n.log"; \
	  fi; \
	done; \
	echo "formal: $(words $(FORMAL_SBY)) proofs, $$(( $$(date +%s) - t0 )) s"; \
	exit $$fail

# Mutation run: the deliberate one-line RTL faults of dv/mutants/mutants.tsv, each written into
# a copy of rtl/ and dv/ (build/mutants/<id>) and run against its test in its configuration,
# after that test has passed on the unmutated tree. One line per mutant (KILLED, SURVIVED,
# WAIVED or ERROR) and the totals; fails on a survivor, an error (old text not found, a build
# error, a wall-clock time-out), a failing unmutated test or more than two waivers. MUT_JOBS:
# mutants at a time (default 2); MUT_IDS: a comma-separated list of ids; MUT_TIMEOUT: seconds a
# mutant (default 3600). Logs in build/mutants/logs.
mutants:
	$(PYTHON) dv/mutants/acg_mutants.py run

clean:
	rm -rf build
