# Jundiai-GNSS build, checks and benches

SHELL := /bin/bash
.SHELLFLAGS := -eu -o pipefail -c
.DEFAULT_GOAL := help

BUILD ?= build
RTL_DIR ?= rtl
SEED ?= 1
JOBS ?= $(shell nproc)
TOP := jnd_top
BUILDS := default no_notch no_codeless minimal four_input
# Builds that the elaboration check reads
ELAB_BUILDS := default four_input
PNR_TOP ?= jnd_timebase
FILTER ?=
EXCLUDE ?=

# Units whose mutants run in CI
MUTANT_UNITS := timebase cond front meas code engine loop host codeless blanker notch_section acq_regs acq_cache acq_prod acq_snap acq_code lib host_seq dma_queue codeless_front engine_intake

include tools/tools.mk
include dv/bench/front/bench.mk

LINT_EXTRA_LISTS = -F $(RTL_DIR)/jnd_macros.f -F $(RTL_DIR)/jnd_checkers.f

.PHONY: help lint test elab formal coverage coverage_builds coverage_runs synth pnr lec pnr_report mutants figures check_tools print-%

help:
	@echo "Targets:"
	@echo "  lint       Verilator -Wall and slang on each shipped build ($(BUILDS))"
	@echo "  test       every test of dv/tests.list but those tagged figures (FILTER=REGEX to pick some,"
	@echo "             EXCLUDE=REGEX to leave some out, LEAVE_COVERED=1 for the set of CI, JOBS=N)"
	@echo "  elab       synthesis' lint mode on $(ELAB_BUILDS): no latch, loop, undriven or multiply driven net"
	@echo "  formal     every SymbiYosys job in dv/formal"
	@echo "  coverage   line and branch coverage per unit under Verilator, and the checkers' cover points"
	@echo "  coverage_builds, coverage_runs"
	@echo "             the builds of coverage alone, then the runs against them"
	@echo "  figures    the tests that measure the stated targets, and their figures"
	@echo "  synth      full-size synthesis of $(TOP) with timing reports in $(BUILD)/synth"
	@echo "  gate_test  top-level case GATE_CASE=$(GATE_CASE) on the synthesized netlist GATE_NETLIST"
	@echo "  gate_reset reset of the synthesized netlist from X, every control output known after it"
	@echo "  pnr        layout of one unit, PNR_TOP=$(PNR_TOP) (outside CI; units: $(PNR_UNITS))"
	@echo "  lec        equivalence of the routed netlist of PNR_TOP with its RTL"
	@echo "  pnr_report cells, area, slack per corner, routing and equivalence of every laid-out unit"
	@echo "  mutants    mutant runs for MUTANT_UNITS (now: '$(MUTANT_UNITS)')"
	@echo "  check_tools  fails unless every tool that CI runs is installed"
	@echo "  bench_lib_ram_sp bench_lib_ram_1r1w bench_lib_sync bench_lib_shape_errors"
	@echo "             library wrapper benches (SEED=N, SIM as in tools/README.rst)"
	@echo "Settings: BUILD=$(BUILD) RTL_DIR=$(RTL_DIR) SIM=$(SIM) SEED=$(SEED) JOBS=$(JOBS)"

print-%:
	@echo '$($*)'

# Lint
# The builds run side by side, each with Verilator and then slang, and the
# results print in the order of BUILDS
lint:
	@mkdir -p $(BUILD)/lint
	@out=$(BUILD)/lint; rm -f $$out/*.status; \
	for build in $(BUILDS); do \
	  ( list=$(RTL_DIR)/jnd_$$build.f; \
	    if [ ! -f $$list ]; then echo "lint $$build: $$list is missing" > $$out/$$build.result; echo 1 > $$out/$$build.status; exit 0; fi; \
	    extra="$(LINT_EXTRA_LISTS)"; \
	    if grep -q 'jnd_notch\.f' $$list; then extra="$$extra -F $(RTL_DIR)/jnd_checkers_notch.f"; fi; \
	    if grep -q 'jnd_codeless.f' $$list; then extra="$$extra -F $(RTL_DIR)/jnd_codeless_checkers.f"; fi; \
	    status=0; : > $$out/$$build.result; \
	    if verilator --lint-only -Wall --top-module $(TOP) -F $$list $$extra \
	        > $$out/$$build.verilator.log 2>&1; then \
	      echo "lint $$build: verilator PASS" >> $$out/$$build.result; \
	    else \
	      grep -v '^- ' $$out/$$build.verilator.log >> $$out/$$build.result || true; \
	      echo "lint $$build: verilator FAIL" >> $$out/$$build.result; status=1; \
	    fi; \
	    if slang --top $(TOP) -Wextra -Werror --error-limit 0 -F $$list $$extra \
	        > $$out/$$build.slang.log 2>&1; then \
	      echo "lint $$build: slang PASS" >> $$out/$$build.result; \
	    else \
	      cat $$out/$$build.slang.log >> $$out/$$build.result; \
	      echo "lint $$build: slang FAIL" >> $$out/$$build.result; status=1; \
	    fi; \
	    echo $$status > $$out/$$build.status ) & \
	done; \
	wait; \
	status=0; \
	for build in $(BUILDS); do \
	  cat $$out/$$build.result 2>/dev/null || echo "lint $$build: no result"; \
	  [ "$$(cat $$out/$$build.status 2>/dev/null)" = 0 ] || status=1; \
	done; \
	exit $$status

# Tests: every test of the list but those tagged figures. LEAVE_COVERED=1 also
# leaves out the tests that the coverage runs take under Verilator, as CI does,
# but for the random-start tests and those tagged four_state.
LEAVE_COVERED ?=
test:
	@python3 dv/run_tests.py --list dv/tests.list --known dv/known_issues.txt --build $(BUILD) \
	  --jobs $(JOBS) $(if $(FILTER),--filter '$(FILTER)') $(if $(EXCLUDE),--exclude '$(EXCLUDE)') \
	  $(if $(LEAVE_COVERED),--leave-covered '$(COVERAGE_FILTER)')

# Measured targets: runs the tests that measure them, those tagged figures
# among them, and prints their figures
FIGURE_TESTS := top_64ch_epoch|top_64ch_stress|top_dump_nco|top_dump_nco_dd|loop_sched|loop_jitter|loop_dd_bandwidth|loop_dd_envelope_sweep|codegen_mc_streams|top_dme_snr|top_codeless_jitter|acq_unit_32k|top_acq_dr15_32k
figures:
	@mkdir -p $(BUILD); status=0; \
	python3 dv/run_tests.py --list dv/tests.list --known dv/known_issues.txt --build $(BUILD) \
	  --jobs $(JOBS) --figures --filter '^($(FIGURE_TESTS))$$' > $(BUILD)/figures.log || status=$$?; \
	grep -h -E '^FIGURE|^sched: |^jitter: aggregate|^worst next-word' $(BUILD)/tests/*.log || true; \
	tail -n 1 $(BUILD)/figures.log; exit $$status

# Elaboration check
elab:
	$(elab_recipe)

# Line and branch coverage: every top-level case and the unit benches, under
# Verilator. Left out are fft_checker_probe, which breaks the port rules on
# purpose, front_cond_first_window, whose 2^27 cycles take longer than its time
# limit under Verilator, and the tests tagged figures. A copy of a test that
# only sets SIM=verilator is run as that test.
COVERAGE_FILTER ?= ^(?!front_cond_first_window$$)(?!fft_checker_probe$$)(top_|lib_ram_|lib_sync_|front_|engine_|codegen_|loop_|host_|fft_|acq_|codeless_)
coverage:
	$(coverage_recipe)

coverage_builds:
	$(coverage_build_recipe)

coverage_runs:
	$(coverage_run_recipe)

# Proofs: every SymbiYosys job of dv/formal at once, each under a wall-clock
# limit. A job passes only when SymbiYosys reports PASS.
# engine_context took 1,531 s with the other CI steps running beside it on a
# loaded machine, so the limit leaves room for that
FORMAL_TIMEOUT ?= 3600
formal:
	@mkdir -p $(BUILD)/formal
	@jobs="$$(ls dv/formal/*.sby 2>/dev/null || true)"; \
	if [ -z "$$jobs" ]; then echo "formal: no SymbiYosys jobs in dv/formal"; echo "0 passed, 1 failed"; exit 1; fi; \
	out=$(abspath $(BUILD))/formal; \
	rm -f $$out/*.exit $$out/*.seconds; \
	for job in $$jobs; do \
	  name=$$(basename $$job .sby); \
	  ( begin=$$(date +%s); status=0; cd dv/formal; \
	    timeout $(FORMAL_TIMEOUT) sby -f -d $$out/$$name $$name.sby > $$out/$$name.log 2>&1 || status=$$?; \
	    echo $$status > $$out/$$name.exit; echo $$(( $$(date +%s) - begin )) > $$out/$$name.seconds ) & \
	done; \
	wait; \
	passed=0; failed=0; \
	for job in $$jobs; do \
	  name=$$(basename $$job .sby); \
	  seconds=$$(cat $$out/$$name.seconds); \
	  if [ "$$(cat $$out/$$name.exit)" = 0 ] && grep -q '^PASS' $$out/$$name/status 2>/dev/null; then \
	    echo "PASS $$name $${seconds}s"; passed=$$((passed + 1)); \
	  else \
	    tail -n 20 $$out/$$name.log; echo "FAIL $$name $${seconds}s (exit $$(cat $$out/$$name.exit))"; \
	    failed=$$((failed + 1)); \
	  fi; \
	done; \
	echo "$$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]

# Synthesis and layout
synth:
	$(call synth_recipe,$(TOP),$(RTL_DIR)/jnd_default.f,$(BUILD)/synth)

# Layout, unit by unit. The time base and the measurement latch, the host and
# the DMA, and the engine and the code RAMs sit side by side in jnd_top, so each
# is laid out alone. The front end is laid out with its four chains.
PNR_UNITS := jnd_timebase jnd_meas jnd_front jnd_corr_engine jnd_code_ram jnd_loop \
	jnd_acq jnd_host jnd_dma jnd_codeless
PNR_PARAMETERS_jnd_acq := LOG2N_MAX=15
PNR_PARAMETERS = $(PNR_PARAMETERS_$(PNR_TOP))
# The acquisition engine is too large to prove whole, so each of its parts keeps
# its own module through layout and is proved alone, and the top with the parts
# as black boxes
PNR_PARTS_jnd_acq := jnd_acq_regs jnd_acq_ctl jnd_acq_snap jnd_acq_code jnd_acq_feed \
	jnd_acq_fft_frame jnd_acq_fft_bf jnd_acq_fft_tw jnd_acq_prod jnd_acq_cache jnd_acq_accum \
	jnd_acq_handoff jnd_acq_record
PNR_PARTS = $(PNR_PARTS_$(PNR_TOP))
PNR_JOBS ?= 4

pnr:
	$(pnr_recipe)

# Gate-level checks of the netlist that synth writes. Neither runs synthesis
# itself, so a missing netlist fails.
GATE_NETLIST ?= $(BUILD)/synth/$(TOP).v
GATE_CASE ?= top_e5b_track

.PHONY: gate_test gate_reset

gate_test:
	$(call gate_test_recipe,$(GATE_CASE),$(GATE_NETLIST))

gate_reset:
	$(call gate_reset_recipe,$(GATE_NETLIST))

lec:
	$(lec_recipe)

pnr_report:
	@python3 syn/pnr_report.py --work $(BUILD)/pnr $(PNR_UNITS)

# Mutants
mutants:
	@if [ -z "$(strip $(MUTANT_UNITS))" ]; then \
	  echo "mutants: MUTANT_UNITS is empty, so there is nothing to run"; exit 1; fi
	@BUILD=$(BUILD) JOBS=$(JOBS) dv/mutants/run.sh $(MUTANT_UNITS)

# Library wrapper benches
LIB_BENCH_SOURCES = -F $(RTL_DIR)/jnd_lib.f -F $(RTL_DIR)/jnd_macros.f \
	$(RTL_DIR)/checkers/jnd_ram_sp_chk.sv $(RTL_DIR)/checkers/jnd_ram_1r1w_chk.sv \
	$(RTL_DIR)/checkers/jnd_lib_binds.sv

# $(call run_bench,NAME,TOP,SOURCES)
define run_bench
	@mkdir -p $(BUILD)/sim/$(1)
	@echo "bench $(1): seed $(SEED), $(SIM), RTL from $(RTL_DIR)"
	@if ! $(call sim_build,$(BUILD)/sim/$(1),$(2),$(3)) > $(BUILD)/sim/$(1)/build.log 2>&1; then \
	  cat $(BUILD)/sim/$(1)/build.log; echo "SIM BUILD FAILED: $(1)"; exit 3; fi
	@$(call sim_run,$(BUILD)/sim/$(1),$(2),$(3),$(SEED),+seed=$(SEED)) 2>&1 | tee $(BUILD)/sim/$(1)/run.log
	@grep -q '^TEST PASSED' $(BUILD)/sim/$(1)/run.log || { echo "bench $(1): no pass line"; exit 1; }
endef

.PHONY: bench_lib_ram_sp bench_lib_ram_1r1w bench_lib_sync bench_lib_shape_errors

bench_lib_ram_sp:
	$(call run_bench,lib_ram_sp_s$(SEED),tb_ram_sp,$(LIB_BENCH_SOURCES) dv/bench/lib/ram_sp_exerciser.sv dv/bench/lib/tb_ram_sp.sv)

bench_lib_ram_1r1w:
	$(call run_bench,lib_ram_1r1w_s$(SEED),tb_ram_1r1w,$(LIB_BENCH_SOURCES) dv/bench/lib/ram_1r1w_exerciser.sv dv/bench/lib/tb_ram_1r1w.sv)

bench_lib_sync:
	$(call run_bench,lib_sync_s$(SEED),tb_sync,-F $(RTL_DIR)/jnd_lib.f dv/bench/lib/tb_sync.sv)

# Each unsupported shape must stop elaboration with the wrapper's own message
SHAPE_ERROR_CASES := 0 1 2 3

bench_lib_shape_errors:
	@mkdir -p $(BUILD)/sim/lib_shape_errors
	@status=0; \
	for shape in $(SHAPE_ERROR_CASES); do \
	  log=$(BUILD)/sim/lib_shape_errors/case$$shape.log; \
	  if $(call sim_build,$(BUILD)/sim/lib_shape_errors/case$$shape,tb_ram_shape_error,$(LIB_BENCH_SOURCES) -GSHAPE=$$shape dv/bench/lib/tb_ram_shape_error.sv) > $$log 2>&1; then \
	    echo "shape case $$shape: elaborated, but must be refused"; status=1; \
	  elif grep -q 'is not supported' $$log; then \
	    echo "shape case $$shape: refused as expected"; \
	  else \
	    cat $$log; echo "shape case $$shape: failed without the wrapper's message"; status=1; \
	  fi; \
	done; \
	if [ $$status -eq 0 ]; then echo "TEST PASSED"; else echo "TEST FAILED"; fi; \
	exit $$status
