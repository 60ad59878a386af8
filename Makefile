# Samarkand-PAE checks

SHELL := /bin/bash
.SHELLFLAGS := -eu -o pipefail -c

BUILD := build
BUILDS := default small
PYTHON ?= python3
VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys
TEST_JOBS ?= 6
TEST_BUILD_JOBS ?= $(TEST_JOBS)
PYTEST_ARGS ?= -n $(TEST_JOBS) --dist loadgroup --durations=25
TARGET_CASES := dv/tests/test_targets.py dv/tests/test_migration.py -k "default and (test_targets or migration_target)"
MUTANT_JOBS ?= 6
FORMAL_JOBS ?= 4
MUTANT_BUDGET ?= 300

LINT_WAIVERS := scripts/lint_waivers.vlt
LATCH_WAIVERS := scripts/latch_waivers.txt
SIM_LIST := -F rtl/ram/sim/sim.f
CHECKER_LIST := -f rtl/checkers/checkers.f
CELL_LISTS := -F rtl/common/common.f -F rtl/ram/ram.f $(SIM_LIST) -F rtl/checkers/sk_common_chk.f

# Common cells at parameter corners, as top:NAME=VALUE,...
CELL_CASES := \
	sk_fifo:WIDTH=8,DEPTH=2 sk_fifo:WIDTH=33,DEPTH=5 sk_fifo:WIDTH=1,DEPTH=16 \
	sk_fifo_ram:WIDTH=8,DEPTH=3 sk_fifo_ram:WIDTH=64,DEPTH=256 sk_fifo_ram:WIDTH=512,DEPTH=512 \
	sk_reg_slice:WIDTH=1 sk_reg_slice:WIDTH=512 \
	sk_rr_arb:N=1 sk_rr_arb:N=2 sk_rr_arb:N=5 \
	sk_wrr_arb:N=1,WEIGHT_WIDTH=1 sk_wrr_arb:N=4,WEIGHT_WIDTH=4 sk_wrr_arb:N=7,WEIGHT_WIDTH=3 \
	sk_delay:STAGES=0 sk_delay:STAGES=1 sk_delay:WIDTH=1,STAGES=5 \
	sk_popcount:WIDTH=1 sk_popcount:WIDTH=32 sk_popcount:WIDTH=33 \
	sk_prefix_count:WIDTH=1 sk_prefix_count:WIDTH=5 sk_prefix_count:WIDTH=32 \
	sk_ram_sp:DEPTH=16,WIDTH=8 sk_ram_sp:DEPTH=100,WIDTH=40 sk_ram_sp:DEPTH=512,WIDTH=512 \
	sk_ram_sp:DEPTH=64,WIDTH=256 sk_ram_sp:DEPTH=3000,WIDTH=39 sk_ram_sp:DEPTH=100,WIDTH=100 \
	sk_ram_1r1w:DEPTH=16,WIDTH=8 sk_ram_1r1w:DEPTH=512,WIDTH=512 sk_ram_1r1w:DEPTH=128,WIDTH=64 \
	sk_ram_1r1w:DEPTH=200,WIDTH=46

# Share compiled Verilator run-time objects between test builds
ifneq ($(shell command -v ccache),)
export OBJCACHE ?= ccache
export CCACHE_DIR ?= $(CURDIR)/$(BUILD)/ccache
endif

# Sweep points, one parameter moved from the default build at a time
SWEEP_POINTS := LANES=64 LANES=128 LANES=256 MAX_HEAD_DIM=64 MAX_HEAD_DIM=128 \
	MAX_BURSTS=1 MAX_BURSTS=2 MAX_BURSTS=4 BTC_ENTRIES=16 BTC_ENTRIES=64
SWEEP_JOBS ?= 6
SWEEP_SIM_JOBS ?= 2
SEEDS ?= 10
FIRST_SEED ?= 1
REGRESS_BUILDS ?= default small
REGRESS_JOBS ?= 2
PROFILE ?= default

.PHONY: all lint lint-cells lint-builds lint-sweep lint-point elab elab-sweep elab-point elab-flat elab-hierarchy test test-builds test-small durations targets formal mutants model clean regress sweep coverage

all: lint test elab

lint: lint-cells lint-builds

lint-cells:
	@mkdir -p $(BUILD)/lint/cells
	@for case in $(CELL_CASES); do \
	  top=$${case%%:*}; \
	  parameters=$$(echo "$${case#*:}" | tr ',' '\n' | sed 's/^/-G/' | tr '\n' ' '); \
	  echo "lint: $$top $$parameters"; \
	  $(VERILATOR) --lint-only -Wall --assert --quiet --Mdir $(BUILD)/lint/cells \
	    --top-module $$top $$parameters $(LINT_WAIVERS) $(CELL_LISTS); \
	  $(SLANG) -Werror -q --top $$top $$parameters $(CELL_LISTS); \
	done

# Lint the shipped builds and every sweep point, SWEEP_JOBS at a time, one log each
lint-builds:
	@mkdir -p $(BUILD)/lint/sweep
	@started=$$(date +%s); \
	printf '%s\n' $(BUILDS) $(SWEEP_POINTS) | xargs -P $(SWEEP_JOBS) -I{} $(MAKE) -s --no-print-directory lint-point POINT={}; \
	echo "lint: $(words $(BUILDS)) builds and $(words $(SWEEP_POINTS)) sweep points in $$(( $$(date +%s) - started )) s"

lint-sweep:
	@$(MAKE) -s --no-print-directory lint-builds BUILDS=

# POINT is a shipped build (default, small) or a sweep point (NAME=VALUE on the default build)
lint-point:
	@test -n "$(POINT)" || { echo "lint-point: set POINT to a build or NAME=VALUE"; exit 1; }
	@mkdir -p $(BUILD)/lint/sweep
	@case "$(POINT)" in \
	  *=*) sources="-G$(POINT) -f rtl/build_default.f"; log=$(BUILD)/lint/sweep/$(POINT).log ;; \
	  *) sources="-f rtl/build_$(POINT).f"; log=$(BUILD)/lint/$(POINT).log ;; \
	esac; \
	if $(VERILATOR) --lint-only -Wall --assert --quiet --Mdir $(BUILD)/lint/points/$(POINT) --top-module sk_top \
	    $(LINT_WAIVERS) $$sources $(SIM_LIST) $(CHECKER_LIST) > $$log 2>&1 \
	  && $(SLANG) -Werror -q --top sk_top $$sources $(SIM_LIST) $(CHECKER_LIST) >> $$log 2>&1; then \
	  echo "lint: verilator and slang pass on $(POINT)"; \
	else \
	  echo "lint: $(POINT) FAILED:"; cat $$log; exit 1; \
	fi

# Elaborate the shipped builds flat and with their hierarchy kept, then every sweep point,
# SWEEP_JOBS at a time, the largest first
elab:
	@mkdir -p $(BUILD)/elab/sweep
	@test -f $(LATCH_WAIVERS) || { echo "elab: $(LATCH_WAIVERS) is missing"; exit 1; }
	@if awk '!/^#/ && NF == 1' $(LATCH_WAIVERS) | grep -q .; then \
	  echo "elab: every latch waiver needs a reason"; exit 1; \
	fi
	@started=$$(date +%s); \
	printf '%s\n' $(foreach build,$(BUILDS),hierarchy:$(build) $(build)) $(SWEEP_POINTS) \
	  | xargs -P $(SWEEP_JOBS) -I{} $(MAKE) -s --no-print-directory elab-point POINT={}; \
	echo "elab: $(words $(BUILDS)) builds flat and with their hierarchy kept, and $(words $(SWEEP_POINTS)) sweep points, in $$(( $$(date +%s) - started )) s"

elab-sweep:
	@$(MAKE) -s --no-print-directory elab BUILDS=

# POINT is a shipped build, hierarchy:BUILD for a shipped build with its hierarchy kept, or NAME=VALUE
elab-point: $(if $(filter hierarchy:%,$(POINT)),elab-hierarchy,elab-flat)

# List latches by output wire, and keep only those a waiver line names
elab-flat:
	@test -n "$(POINT)" || { echo "elab-point: set POINT to a build, hierarchy:BUILD or NAME=VALUE"; exit 1; }
	@mkdir -p $(BUILD)/elab/sweep
	@test -f $(LATCH_WAIVERS) || { echo "elab: $(LATCH_WAIVERS) is missing"; exit 1; }
	@case "$(POINT)" in \
	  *=*) sources="-G$(POINT) -f rtl/build_default.f"; out=$(BUILD)/elab/sweep/$(POINT) ;; \
	  *) sources="-f rtl/build_$(POINT).f"; out=$(BUILD)/elab/$(POINT) ;; \
	esac; \
	started=$$(date +%s); \
	TMPDIR=/tmp $(YOSYS) -q -l $$out.log -p " \
	  read_slang --top sk_top $$sources $(SIM_LIST); \
	  hierarchy -top sk_top; \
	  proc; \
	  tee -q -o $$out.latches select -list t:\$$dlatch t:\$$adlatch %u t:\$$dlatchsr %u %co:+[Q] w:* %i; \
	  check -assert; \
	  tee -q -o $$out.stat stat" > /dev/null \
	  || { echo "elab: yosys failed on $(POINT), see $$out.log:"; \
	       grep -E -A2 '^(Warning|ERROR)' $$out.log | head -60; exit 1; }; \
	awk '!/^#/ && NF > 1 { print $$1 }' $(LATCH_WAIVERS) > $$out.waived; \
	latches=$$(grep -v -F -f $$out.waived $$out.latches | grep -c . || true); \
	cells=$$(awk '$$2 == "cells" { print $$1; exit }' $$out.stat); \
	if [ "$$latches" -ne 0 ]; then \
	  echo "elab: $(POINT) has latches without a waiver:"; \
	  grep -v -F -f $$out.waived $$out.latches; \
	  exit 1; \
	fi; \
	echo "elab: $(POINT) has $$cells cells, no unwaived latch, loop, undriven or multiply driven net ($$(( $$(date +%s) - started )) s)"

# Keep the hierarchy as synthesis does
# A modport output that a module never drives has no driver in the flat netlist, but with the
# hierarchy kept it is an output port that meets the real driver in the parent.
HIERARCHY_BUILD = $(patsubst hierarchy:%,%,$(POINT))

elab-hierarchy:
	@test -n "$(POINT)" || { echo "elab-hierarchy: set POINT to a shipped build"; exit 1; }
	@test -f rtl/build_$(HIERARCHY_BUILD).f || { echo "elab: rtl/build_$(HIERARCHY_BUILD).f is missing"; exit 1; }
	@mkdir -p $(BUILD)/elab/hierarchy
	@out=$(BUILD)/elab/hierarchy/$(HIERARCHY_BUILD); \
	started=$$(date +%s); \
	TMPDIR=/tmp $(YOSYS) -q -l $$out.log -p " \
	  read_slang --keep-hierarchy --top sk_top -f rtl/build_$(HIERARCHY_BUILD).f $(SIM_LIST); \
	  hierarchy -check -top sk_top; \
	  proc; \
	  check -assert; \
	  tee -q -o $$out.stat stat" > /dev/null 2>&1 \
	  || { echo "elab: $(HIERARCHY_BUILD) with its hierarchy kept FAILED, see $$out.log:"; \
	       grep -E -A2 '^(Warning|ERROR)' $$out.log | head -60; exit 1; }; \
	modules=$$(grep '^=== ' $$out.stat | grep -c -v 'design hierarchy' || true); \
	echo "elab: $(HIERARCHY_BUILD) with its hierarchy kept has $$modules modules, no undriven or multiply driven net ($$(( $$(date +%s) - started )) s)"

# Build both shipped designs once, because every top-level item shares them
test-builds:
	@printf '%s\n' $(BUILDS) | SK_BUILD_DIR=$${SK_BUILD_DIR:-$(BUILD)/sim} SK_BUILD_JOBS=$${SK_BUILD_JOBS:-$(TEST_BUILD_JOBS)} \
	  xargs -P 2 -I{} $(PYTHON) dv/tb/sk_tb/runner.py {}

# Run every item in parallel, the longest first. On the small build only the cases listed in
# dv/tests/conftest.py run, and make test-small runs the rest.
test:
	@mkdir -p $(BUILD)/test
	@rm -f $${SK_BUILD_DIR:-$(BUILD)/sim}/figures.txt
	@$(MAKE) --no-print-directory test-builds || echo "test: a shipped build failed, so its items will fail"
	status=0; SK_BUILD_DIR=$${SK_BUILD_DIR:-$(BUILD)/sim} SK_BUILD_JOBS=$${SK_BUILD_JOBS:-2} SK_SMALL_CASES=ci \
	  $(PYTHON) -m pytest -q dv --junitxml=$(BUILD)/test/junit.xml $(PYTEST_ARGS) || status=$$?; \
	  cat $${SK_BUILD_DIR:-$(BUILD)/sim}/figures.txt 2>/dev/null || true; exit $$status

# Every top-level case on the small build, including those make test leaves out
test-small:
	@mkdir -p $(BUILD)/test
	SK_BUILD_DIR=$${SK_BUILD_DIR:-$(BUILD)/sim} SK_BUILD_JOBS=$${SK_BUILD_JOBS:-$(TEST_BUILD_JOBS)} \
	  $(PYTHON) -m pytest -q dv/tests -k "small-" --junitxml=$(BUILD)/test/small.xml $(PYTEST_ARGS)

# Record the item times of the last make test, which set the order in which items start
durations:
	$(PYTHON) scripts/durations.py $(BUILD)/test/junit.xml dv/durations.txt

# Measure the requirements' targets on the default build alone
targets:
	@mkdir -p $(BUILD)/test
	@rm -f $${SK_BUILD_DIR:-$(BUILD)/sim}/figures.txt
	status=0; SK_BUILD_DIR=$${SK_BUILD_DIR:-$(BUILD)/sim} SK_BUILD_JOBS=$${SK_BUILD_JOBS:-$(TEST_BUILD_JOBS)} \
	  $(PYTHON) -m pytest -q $(TARGET_CASES) -n $(TEST_JOBS) --junitxml=$(BUILD)/test/targets.xml || status=$$?; \
	  cat $${SK_BUILD_DIR:-$(BUILD)/sim}/figures.txt 2>/dev/null || true; exit $$status

# Prove the bound properties at small sizes, failing on any proof that is not a pass
formal:
	$(PYTHON) dv/formal/run_formal.py --jobs $(FORMAL_JOBS)

# Run the rows whose recorded times fit the budget and every cited equivalence proof, or
# with an empty budget every row, sending unit-test survivors to the top-level selection
mutants:
	$(PYTHON) scripts/mutants.py run --jobs $(MUTANT_JOBS) \
	  $(if $(MUTANT_BUDGET),--budget $(MUTANT_BUDGET),--top)

# Regression items outside CI: random mix seeds and the long cases of the other top-level files,
# which are collected only when SK_REGRESS_SEEDS is set. Then the count of passing and failing items.
# SEEDS mix seeds from FIRST_SEED run on every build of REGRESS_BUILDS. PROFILE=hostile runs the
# mix's hostile profile instead of the default one, for example make regress PROFILE=hostile
# SEEDS=20 FIRST_SEED=101 REGRESS_SELECT=test_mix, and its items are named hostile-BUILD-seedN.
# REGRESS_SELECT narrows the items with a pytest -k expression.
regress:
	@mkdir -p $(BUILD)/regress
	SK_BUILD_DIR=$${SK_BUILD_DIR:-$(BUILD)/sim} SK_BUILD_JOBS=$${SK_BUILD_JOBS:-2} \
	  SK_REGRESS_SEEDS=$(SEEDS) SK_REGRESS_FIRST=$(FIRST_SEED) SK_REGRESS_BUILDS="$(REGRESS_BUILDS)" SK_REGRESS_PROFILE=$(PROFILE) \
	  $(PYTHON) -m pytest -q dv/tests -k "_regress$(if $(REGRESS_SELECT), and ($(REGRESS_SELECT)))" -p no:cacheprovider -n $(REGRESS_JOBS) \
	  --junitxml=$(BUILD)/regress/junit.xml || true
	@$(PYTHON) -c "import sys, xml.etree.ElementTree as tree; \
	cases = tree.parse('$(BUILD)/regress/junit.xml').getroot().iter('testcase'); \
	results = [(case.get('name'), case.find('failure') is None and case.find('error') is None and case.find('skipped') is None) for case in cases]; \
	failed = [name for name, ok in results if not ok]; \
	print(f'regress: {len(results) - len(failed)} items passed, {len(failed)} failed'); \
	[print(f'regress: failed {name}') for name in failed]; \
	sys.exit(1 if failed or not results else 0)"

# Build every sweep point and compare its outputs with the default build's
sweep:
	@mkdir -p $(BUILD)/sweep
	SK_SWEEP=1 SK_BUILD_DIR=$${SK_BUILD_DIR:-$(BUILD)/sim} SK_BUILD_JOBS=$${SK_BUILD_JOBS:-1} \
	  $(PYTHON) -m pytest -q -rA dv/tests/test_sweep.py -p no:cacheprovider -n $(SWEEP_SIM_JOBS) \
	  $(if $(SWEEP_SELECT),-k "$(SWEEP_SELECT)") --junitxml=$(BUILD)/sweep/junit.xml

# Line, toggle and functional coverage of the top-level suite on instrumented builds, kept apart
# from the normal builds. The builds are names of dv/tb/sk_tb/runner.py: default, small, or lanes64
# (LANES=64 with every other parameter at the default, so that every head dimension is allowed).
COVERAGE_JOBS ?= 3
COVERAGE_DIR ?= $(BUILD)/coverage
COVERAGE_SELECT ?=
COVERAGE_BUILDS ?= small lanes64

coverage:
	@mkdir -p $(COVERAGE_DIR)/sim
	@rm -rf $(COVERAGE_DIR)/sim/*_cov/runs $(COVERAGE_DIR)/merged.dat $(COVERAGE_DIR)/bins.json $(COVERAGE_DIR)/report.txt
	@started=$$(date +%s); \
	export SK_COVERAGE=1 SK_BUILD_DIR=$(abspath $(COVERAGE_DIR))/sim; \
	for build in $(COVERAGE_BUILDS); do SK_BUILD_JOBS=$(COVERAGE_JOBS) $(PYTHON) dv/tb/sk_tb/runner.py $$build; done; \
	echo "coverage: builds ready after $$(( $$(date +%s) - started )) s"; \
	keys="$(if $(COVERAGE_SELECT),($(COVERAGE_SELECT)))"; \
	for build in $(filter-out $(COVERAGE_BUILDS),$(BUILDS)); do keys="$$keys$${keys:+ and }not $$build-"; done; \
	status=0; SK_BUILD_JOBS=1 SK_CASE_BUILDS="$(COVERAGE_BUILDS)" $(PYTHON) -m pytest -q dv/tests -n $(COVERAGE_JOBS) --dist loadgroup \
	  -p no:cacheprovider $${keys:+-k "$$keys"} --junitxml=$(COVERAGE_DIR)/junit.xml || status=$$?; \
	echo "coverage: suite finished with status $$status after $$(( $$(date +%s) - started )) s"; \
	$(PYTHON) dv/coverage/merge.py --builds $(COVERAGE_DIR)/sim --out $(COVERAGE_DIR); \
	$(PYTHON) dv/coverage/report.py $(COVERAGE_DIR); \
	echo "coverage: finished in $$(( $$(date +%s) - started )) s"; \
	exit $$status

model:
	$(MAKE) -C dv/murphi

clean:
	rm -rf $(BUILD)

# Synthesis on ASAP7 at 360 MHz, one run per unit, then the whole top
# Small designs first, so that a run cut short still covers most of the table
SYNTH_UNITS := sk_fp32_add sk_fp32_mul sk_fp32_max sk_bf16_mul sk_bf16_round sk_exp2 \
	sk_log2 sk_recip sk_fp8_to_bf16 sk_fp8_quant sk_fp32_add_tree \
	sk_regs sk_queue_mgr sk_finalize sk_bt_walker sk_softmax sk_comp_decoder sk_page_decoder \
	sk_append_copy sk_qo_store sk_kv_fetch sk_score_array sk_value_array
SYNTH_JOBS ?= 2
SYNTH_BUILD ?= $(BUILD)/synth
export SYNTH_BUILD
# The top at the default build, which fits a 24 GB machine: about two hours and 15 GB at its peak
SYNTH_TOP_PARAMS ?= LANES=512 MAX_HEAD_DIM=256 MAX_BURSTS=8 BTC_ENTRIES=256

.PHONY: synth synth-units layout gls pnr

synth-units:
	@mkdir -p $(SYNTH_BUILD)
	@rm -f $(SYNTH_BUILD)/units.failed
	@started=$$(date +%s); \
	printf '%s\n' $(SYNTH_UNITS) | xargs -P $(SYNTH_JOBS) -I{} \
	  sh -c 'syn/run.sh {} > $(SYNTH_BUILD)/{}.log 2>&1 \
	    && echo "synth-units: {} done" \
	    || { echo "synth-units: {} FAILED, see $(SYNTH_BUILD)/{}.log"; echo {} >> $(SYNTH_BUILD)/units.failed; }'; \
	echo "synth-units: finished in $$(( $$(date +%s) - started )) s"; \
	summaries=""; \
	for unit in $(SYNTH_UNITS); do \
	  test -f $(SYNTH_BUILD)/$$unit/summary.json && summaries="$$summaries $(SYNTH_BUILD)/$$unit/summary.json"; \
	done; \
	test -n "$$summaries" && $(PYTHON) syn/summary.py table $$summaries | tee $(SYNTH_BUILD)/units.txt; \
	if [ -s $(SYNTH_BUILD)/units.failed ]; then \
	  echo "synth-units: runs that did not finish: $$(tr '\n' ' ' < $(SYNTH_BUILD)/units.failed)"; \
	  exit 1; \
	fi

synth:
	@mkdir -p $(SYNTH_BUILD)
	@echo "synth: sk_top at $(SYNTH_TOP_PARAMS), see Top-level size in doc/synthesis.rst"
	syn/run.sh sk_top $(SYNTH_TOP_PARAMS) | tee $(SYNTH_BUILD)/top.txt

# Layout with the stock flow, outside the per-landing checks
# The default is the smallest unit, sk_regs. syn/layout.sh sizes the die from the pin count
# and the cell area, see Die size and pins in doc/synthesis.rst. sk_regs is laid out whole.
# Every other unit has more than 40,000 cells at its default parameters, so it is laid out
# at the parameters of the smallest build that it takes, as is sk_top.
LAYOUT_DESIGN ?= sk_regs
LAYOUT_PARAMS_sk_regs :=
LAYOUT_PARAMS_sk_queue_mgr := MAX_HEAD_DIM=64
LAYOUT_PARAMS_sk_bt_walker := BTC_ENTRIES=16
LAYOUT_PARAMS_sk_kv_fetch := MAX_BURSTS=1 MAX_HEAD_DIM=64
LAYOUT_PARAMS_sk_page_decoder := MAX_HEAD_DIM=64
LAYOUT_PARAMS_sk_qo_store := LANES=64 MAX_HEAD_DIM=64
LAYOUT_PARAMS_sk_score_array := LANES=64 MAX_HEAD_DIM=64
LAYOUT_PARAMS_sk_softmax := LANES=64
LAYOUT_PARAMS_sk_value_array := LANES=64 MAX_HEAD_DIM=64
LAYOUT_PARAMS_sk_finalize := LANES=64 MAX_HEAD_DIM=64
LAYOUT_PARAMS_sk_append_copy := MAX_HEAD_DIM=64
LAYOUT_PARAMS_sk_top := LANES=64 MAX_HEAD_DIM=64 MAX_BURSTS=1 BTC_ENTRIES=16
LAYOUT_PARAMS ?= $(LAYOUT_PARAMS_$(LAYOUT_DESIGN))
LAYOUT_BUILD ?= $(BUILD)/layout
export LAYOUT_BUILD

layout:
	@mkdir -p $(LAYOUT_BUILD)
	syn/layout.sh $(LAYOUT_DESIGN) $(LAYOUT_PARAMS) | tee $(LAYOUT_BUILD)/$(LAYOUT_DESIGN).txt

# Gate-level simulation of the synthesized top, outside CI
# GLS_NETLIST defaults to the netlist that make synth writes for the smallest build. GLS_STEPS
# takes reset (X from reset on the cone of the control outputs) and test (one top-level case,
# on that cone or on the whole netlist). GLS_RAM_RANDOM=1 starts the case with random RAM words,
# and GLS_FLOP_RANDOM=1 with random flop states (dv/gls/sk_gls_flops.v in place of the platform flops).
GLS_NETLIST ?= $(SYNTH_BUILD)/sk_top_LANES64_MAX_HEAD_DIM64_MAX_BURSTS1_BTC_ENTRIES16/results/asap7/sk_top/base/1_2_yosys.v
GLS_BUILD ?= small
GLS_DIR ?= $(BUILD)/gls
GLS_STEPS ?= reset test
GLS_CASE ?= test_registers.access_in_first_cycle_after_reset
GLS_CASE_NETLIST ?= cone
GLS_MEMORY_LIMIT ?= 6
GLS_RAM_RANDOM ?=
GLS_FLOP_RANDOM ?=

gls:
	@test -n "$${FLOW_HOME:-}" || { echo "gls: FLOW_HOME must point to OpenROAD-flow-scripts"; exit 1; }
	@test -f "$(GLS_NETLIST)" || { echo "gls: netlist $(GLS_NETLIST) not found, run make synth first"; exit 1; }
	$(PYTHON) dv/gls/run_gls.py --netlist $(GLS_NETLIST) --build $(GLS_BUILD) --out $(GLS_DIR) \
	  --steps "$(GLS_STEPS)" --case $(GLS_CASE) --case-netlist $(GLS_CASE_NETLIST) --memory-limit $(GLS_MEMORY_LIMIT) \
	  $(if $(GLS_RAM_RANDOM),--ram-random) $(if $(GLS_FLOP_RANDOM),--flop-random)

# Release sign-off outside CI: every unit laid out to the end, PNR_JOBS at a time with
# NUM_CORES threads each, then the smallest build synthesized (reused when its sources are
# unchanged) and simulated at gate level. Every step runs, and the target fails at the end
# when any of them failed. The page decoder holds the compressed decoder, and sk_top is
# covered unit by unit, see Layout in doc/synthesis.rst.
PNR_DESIGNS ?= sk_regs sk_bt_walker sk_queue_mgr sk_qo_store sk_softmax sk_kv_fetch sk_finalize \
	sk_score_array sk_page_decoder sk_append_copy sk_value_array
PNR_JOBS ?= 2
PNR_GLS_PARAMS := $(LAYOUT_PARAMS_sk_top)

pnr:
	@mkdir -p $(LAYOUT_BUILD)
	@rm -f $(LAYOUT_BUILD)/pnr.failed
	@started=$$(date +%s); \
	printf '%s\n' $(PNR_DESIGNS) | xargs -P $(PNR_JOBS) -I{} \
	  sh -c '$(MAKE) --no-print-directory layout LAYOUT_DESIGN={} > $(LAYOUT_BUILD)/{}.log 2>&1 \
	    && echo "pnr: {} laid out, every check met" \
	    || { echo "pnr: {} FAILED, see $(LAYOUT_BUILD)/{}.log"; echo {} >> $(LAYOUT_BUILD)/pnr.failed; }'; \
	echo "pnr: layouts finished in $$(( $$(date +%s) - started )) s"
	@echo "pnr: synthesizing sk_top at $(PNR_GLS_PARAMS) for the gate-level checks"
	@$(MAKE) --no-print-directory synth SYNTH_TOP_PARAMS="$(PNR_GLS_PARAMS)" || echo synth >> $(LAYOUT_BUILD)/pnr.failed
	@$(MAKE) --no-print-directory gls || echo gls >> $(LAYOUT_BUILD)/pnr.failed
	@if [ -s $(LAYOUT_BUILD)/pnr.failed ]; then \
	  echo "pnr: FAILED: $$(tr '\n' ' ' < $(LAYOUT_BUILD)/pnr.failed)"; \
	  exit 1; \
	fi
	@echo "pnr: every layout of $(PNR_DESIGNS) and the gate-level checks passed"
