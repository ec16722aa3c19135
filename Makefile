# =============================================================================
# Makefile : lint, elaboration, tests, mutants, synthesis and layout
# =============================================================================

SHELL           := /bin/bash
OUT             ?= build
JOBS            ?= $(shell nproc)
TEST_TIMEOUT    ?= 3600
LONG_TIMEOUT    ?= 14400
LONG_LIST       := dv/tests/long/list.txt
MUTANT_BASELINE ?=
BUILDS          := 6p 4p2
WAIVERS         := lint/verilator_waivers.vlt

# Yosys hangs in abc when TERM is unset or dumb, or TMPDIR is long.
export TMPDIR := /tmp
ifeq ($(filter-out dumb,$(TERM)),)
export TERM  := xterm
endif

.PHONY: ci lint elab test coverage long mutants formal synth pnr gls clean

# -----------------------------------------------------------------------------
# CI, in order, stopping at the first failure
# -----------------------------------------------------------------------------
ci:
	@for target in lint elab test mutants coverage formal; do \
	  start=$$SECONDS; \
	  $(MAKE) --no-print-directory $$target MUTANT_BASELINE=$(OUT)/test/results.txt \
	    || exit 1; \
	  echo "make $$target: $$((SECONDS - start)) s"; \
	done

# -----------------------------------------------------------------------------
# Lint
# -----------------------------------------------------------------------------
lint:
	@mkdir -p $(OUT)/lint; status=0; \
	for build in $(BUILDS); do \
	  log=$(OUT)/lint/$$build-verilator.log; \
	  if verilator --lint-only -Wall $(WAIVERS) -f rtl/bvr_$$build.f \
	       --top-module bvr_vrc_$$build > $$log 2>&1; then \
	    echo "lint $$build verilator: PASS"; \
	  else \
	    echo "lint $$build verilator: FAIL, $$(grep -c '^%' $$log) messages in $$log"; \
	    grep -m 20 '^%' $$log; status=1; \
	  fi; \
	  log=$(OUT)/lint/$$build-slang.log; \
	  if slang -q -Wextra -Werror -f rtl/bvr_$$build.f \
	       --top bvr_vrc_$$build > $$log 2>&1; then \
	    echo "lint $$build slang: PASS"; \
	  else \
	    echo "lint $$build slang: FAIL, $$(grep -c ': error:' $$log) messages in $$log"; \
	    grep -m 20 ': error:' $$log; status=1; \
	  fi; \
	done; exit $$status

# -----------------------------------------------------------------------------
# Elaboration
# -----------------------------------------------------------------------------
elab:
	@mkdir -p $(OUT)/elab; status=0; \
	for build in $(BUILDS); do \
	  verdict=$(OUT)/elab/$$build.verdict; rm -f $$verdict; \
	  BVR_BUILD=$$build BVR_TOP=bvr_vrc_$$build BVR_FLIST=rtl/bvr_$$build.f \
	  BVR_SCRATCH=$(OUT)/elab/$$build.scratch BVR_VERDICT=$$verdict \
	    yosys -qq -l $(OUT)/elab/$$build.log -c syn/elab.tcl > /dev/null 2>&1 \
	    || status=1; \
	  if [ -s $$verdict ]; then cat $$verdict; \
	  else echo "elab $$build: ERROR before the checks, see $(OUT)/elab/$$build.log"; \
	    grep -m 10 'ERROR' $(OUT)/elab/$$build.log; status=1; fi; \
	done; exit $$status

# -----------------------------------------------------------------------------
# Simulation
# -----------------------------------------------------------------------------
# The Python models regenerate the committed test inputs and check the
# compensator's fixed-point error against SciPy's lfilter. Tests run with
# coverage, and the unit testbenches are also built without it for the
# mutant runner to reuse.
test:
	@python3 dv/models/comp_lfilter.py
	@python3 dv/models/pwrest_model.py
	@if ! git rev-parse --is-inside-work-tree > /dev/null 2>&1; then \
	  echo "test: no git work tree, so the test inputs cannot be compared"; exit 1; fi
	@if ! git diff --quiet -- dv/tests/cases; then \
	  echo "test: the models no longer match the committed test inputs"; \
	  git diff --stat -- dv/tests/cases; exit 1; fi
	@python3 dv/run_tests.py --out $(OUT)/test --jobs $(JOBS) --timeout $(TEST_TIMEOUT) \
	  --results $(OUT)/test/results.txt --coverage $(OUT)/test/coverage --plain-units

# -----------------------------------------------------------------------------
# Coverage of the data written by make test
# -----------------------------------------------------------------------------
coverage:
	@python3 dv/coverage/report.py --data $(OUT)/test/coverage \
	  --results $(OUT)/test/results.txt --out $(OUT)/coverage

# Long runs outside CI
long:
	@python3 dv/run_tests.py --out $(OUT)/long --jobs $(JOBS) --timeout $(LONG_TIMEOUT) \
	  --list $(LONG_LIST)

# -----------------------------------------------------------------------------
# Formal proofs
# -----------------------------------------------------------------------------
FORMAL_TIMEOUT ?= 900

formal:
	@OUT=$(OUT) JOBS=$(JOBS) FORMAL_TIMEOUT=$(FORMAL_TIMEOUT) dv/formal/run.sh

# -----------------------------------------------------------------------------
# Mutants
# -----------------------------------------------------------------------------
mutants:
	@OUT=$(OUT) JOBS=$(JOBS) MUTANT_TIMEOUT=$(TEST_TIMEOUT) MUTANT_BASELINE=$(MUTANT_BASELINE) \
	  dv/mutants/run.sh

# -----------------------------------------------------------------------------
# Synthesis and slow-corner timing
# -----------------------------------------------------------------------------
# The OpenROAD flow runs in $(OUT)/synth/<build>, outside the source tree.
SYNTH_CORES ?= 4
SYNTH_FLOW   = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
               DESIGN_CONFIG=$(CURDIR)/syn/config.mk NUM_CORES=$(SYNTH_CORES)

synth:
	@test -n "$(FLOW_HOME)" || { echo "synth: FLOW_HOME is not set"; exit 1; }
	@status=0; \
	for build in $(BUILDS); do \
	  dir=$(OUT)/synth/$$build; mkdir -p $$dir; rm -f $$dir/verdict.txt; \
	  results=$$dir/results/asap7/bvr_vrc_$$build/base; \
	  if ! (cd $$dir && $(SYNTH_FLOW) BUILD=$$build synth) > $$dir/flow.log 2>&1; then \
	    echo "synth $$build: FAIL, flow stopped, see $$dir/flow.log"; \
	    status=1; continue; \
	  fi; \
	  libs=$$(cd $$dir && $(SYNTH_FLOW) BUILD=$$build print-LIB_FILES | \
	          sed -n 's/^LIB_FILES: //p'); \
	  BVR_BUILD=$$build BVR_TOP=bvr_vrc_$$build BVR_LIBS="$$libs" \
	  BVR_NETLIST=$$results/1_2_yosys.v BVR_SDC=$(CURDIR)/syn/constraints.sdc \
	  BVR_REPORT=$$dir/timing.txt BVR_VERDICT=$$dir/verdict.txt \
	    sta -no_init -no_splash -exit syn/sta.tcl > $$dir/sta.log 2>&1; \
	  if [ -s $$dir/verdict.txt ]; then \
	    cat $$dir/verdict.txt; grep -q ': PASS$$' $$dir/verdict.txt || status=1; \
	  else \
	    echo "synth $$build: FAIL, no timing figures, see $$dir/sta.log"; status=1; \
	  fi; \
	done; exit $$status

# -----------------------------------------------------------------------------
# Layout, unit by unit
# -----------------------------------------------------------------------------
# Each unit of bvr_top is laid out alone in $(OUT)/pnr/<unit>-<build>, from
# the same config and SDC, and syn/pnr_report.py checks the reports of all.
# The flow is incremental, so a rerun starts again only where the RTL or the
# constraints changed. The largest units are started first, and each run
# writes flow.status, so that the reports of an earlier run never stand in
# for a run that stopped.
PNR_UNITS ?= pwrest dtopt dpwm regs protect seq comp frontend sync reset_sync
PNR_JOBS  ?= 2
PNR_CORES ?= $(shell cores=$$(( $$(nproc) / $(PNR_JOBS) )); echo $$(( cores > 0 ? cores : 1 )))
PNR_FLOW   = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
             DESIGN_CONFIG=$(CURDIR)/syn/config.mk NUM_CORES=$(PNR_CORES)

pnr:
	@test -n "$(FLOW_HOME)" || { echo "pnr: FLOW_HOME is not set"; exit 1; }
	@for unit in $(PNR_UNITS); do for build in $(BUILDS); do \
	  echo "$$unit $$build"; done; done | \
	xargs -P $(PNR_JOBS) -L 1 sh -c ' \
	  dir=$(OUT)/pnr/$$0-$$1; mkdir -p $$dir; rm -f $$dir/flow.status; \
	  if (cd $$dir && $(PNR_FLOW) UNIT=$$0 BUILD=$$1 finish) > $$dir/flow.log 2>&1; \
	  then echo done > $$dir/flow.status; echo "pnr $$0 $$1: flow done"; \
	  else echo stopped > $$dir/flow.status; \
	    echo "pnr $$0 $$1: flow stopped, see $$dir/flow.log"; fi'
	@python3 syn/pnr_report.py --out $(OUT)/pnr --units $(PNR_UNITS) --builds $(BUILDS)

# -----------------------------------------------------------------------------
# Gate-level checks
# -----------------------------------------------------------------------------
# Both take the netlists of make synth. Verilator runs one regulation test
# against the plant, and Icarus checks that every output is known after a
# reset from X. Verilator takes the flops from dv/tb/gls_flops.v, because it
# races the PDK's sequential UDP tables.
GLS_CELL_DIR   = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GLS_CELLS      = $(wildcard $(GLS_CELL_DIR)/*RVT*.v) $(GLS_CELL_DIR)/empty.v
GLS_LOGIC      = $(filter-out %SEQ_RVT_TT_220101.v,$(GLS_CELLS)) dv/tb/gls_flops.v
GLS_RAILS_6p  := 1
GLS_RAILS_4p2 := 2
GLS_TIMEOUT   ?= 10800
GLS_VERILATOR_FLAGS = --cc --exe --main --timing -O2 --x-initial unique --x-assign unique \
                      --timescale 1ns/1ps --output-groups 0 -Wno-fatal -Wno-lint -Wno-style

gls:
	@test -n "$(FLOW_HOME)" || { echo "gls: FLOW_HOME is not set"; exit 1; }
	@status=0; \
	for build in $(BUILDS); do \
	  dir=$(OUT)/gls/$$build; mkdir -p $$dir; \
	  netlist=$(OUT)/synth/$$build/results/asap7/bvr_vrc_$$build/base/1_2_yosys.v; \
	  if [ ! -s $$netlist ]; then \
	    echo "gls $$build: FAIL, no netlist $$netlist, run make synth first"; \
	    status=1; continue; fi; \
	  rails=$$([ $$build = 6p ] && echo $(GLS_RAILS_6p) || echo $(GLS_RAILS_4p2)); \
	  defines="-DBVR_RAILS=$$rails -DBVR_GLS_TOP=bvr_vrc_$$build"; \
	  if iverilog -g2012 -o $$dir/reset.vvp $$defines -DBVR_GLS -s tb_gls_reset \
	       $(GLS_CELLS) $$netlist dv/tb/tb_gls_reset.sv > $$dir/reset-build.log 2>&1 && \
	     timeout $(TEST_TIMEOUT) vvp -n $$dir/reset.vvp > $$dir/reset.log 2>&1 && \
	     grep -q '^TEST gls_reset PASSED' $$dir/reset.log && \
	     ! grep -q 'CHECK FAILED\|%Error\|%Fatal' $$dir/reset.log; then \
	    echo "gls $$build reset from X: PASS, $$(grep '^gls_reset:' $$dir/reset.log)"; \
	  else \
	    echo "gls $$build reset from X: FAIL, see $$dir/reset.log"; status=1; fi; \
	  if verilator $(GLS_VERILATOR_FLAGS) -j $(JOBS) -Mdir $$dir/obj $$defines -DBVR_GLS \
	       --top-module tb_top -Irtl/include -Idv/tb -Idv/models -Idv/tests \
	       $(GLS_LOGIC) $$netlist dv/tb/tb_top.sv > $$dir/build.log 2>&1 && \
	     $(MAKE) -s -C $$dir/obj -f Vtb_top.mk -j $(JOBS) OPT_FAST=-O1 >> $$dir/build.log 2>&1 && \
	     timeout $(GLS_TIMEOUT) $$dir/obj/Vtb_top +TEST=gls_regulate +SEED=1 \
	       +verilator+rand+reset+2 +verilator+seed+1 > $$dir/regulate.log 2>&1 && \
	     grep -q '^TEST gls_regulate PASSED' $$dir/regulate.log && \
	     ! grep -q 'CHECK FAILED\|%Error\|%Fatal' $$dir/regulate.log; then \
	    echo "gls $$build gls_regulate: PASS"; \
	  else \
	    echo "gls $$build gls_regulate: FAIL, see $$dir/build.log and $$dir/regulate.log"; \
	    status=1; fi; \
	done; exit $$status

clean:
	rm -rf $(OUT)
