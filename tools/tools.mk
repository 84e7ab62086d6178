# Commands of the simulator, synthesis and layout tools

PLATFORM_DIR ?= $(FLOW_HOME)/platforms/asap7
ASAP7_LIB_DIR := $(PLATFORM_DIR)/lib/NLDM

# Macros that the RAM wrappers may instantiate, by their model files
MACRO_NAMES := $(basename $(notdir $(wildcard $(RTL_DIR)/lib/sim/*.v)))
MACRO_MODELS := $(addprefix $(RTL_DIR)/lib/sim/,$(addsuffix .v,$(MACRO_NAMES)))

# Slow-corner RVT cells first, since the first file sets the time unit, and the
# macros' files, which count in nanoseconds, last
SYNTH_CELL_LIBS := \
	$(ASAP7_LIB_DIR)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
	$(ASAP7_LIB_DIR)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
	$(ASAP7_LIB_DIR)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
	$(ASAP7_LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
	$(ASAP7_LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
SYNTH_MACRO_LIBS := $(addprefix $(ASAP7_LIB_DIR)/,$(addsuffix .lib,$(MACRO_NAMES)))

# Tools used by the targets, checked before each run
SYNTH_TOOL := gatesyn
PNR_TOOL := laypnr

need_tool = command -v $(1) >/dev/null || { echo "error: $(1) is not on PATH"; exit 1; }

# Tools that CI runs: lint, the simulator, the elaboration check, coverage, the
# proofs and the mutant proofs
CI_TOOLS = verilator verilator_coverage slang $(if $(filter verilator,$(SIM)),,$(SIM)) $(SYNTH_TOOL) \
	sby eqy yosys yosys-abc yices-smt2 flock timeout

check_tools:
	@status=0; for tool in $(CI_TOOLS); do \
	  command -v $$tool >/dev/null || { echo "error: $$tool is not installed on this machine"; status=1; }; \
	done; exit $$status

# Simulation
#   $(call sim_build,WORK_DIR,TOP,SOURCES)       compile only
#   $(call sim_run,WORK_DIR,TOP,SOURCES,SEED,PLUSARGS)
SIM ?= poppy
SIM_TIMESCALE := 1ns/1ps

ifeq ($(SIM),poppy)
sim_build = ($(call need_tool,poppy) && poppy elab --timescale $(SIM_TIMESCALE) --top $(2) $(3))
sim_run = poppy sim --timescale $(SIM_TIMESCALE) --top $(2) --seed $(4) $(3) $(5)
else ifeq ($(SIM),verilator)
# SIM_JOBS limits the compile jobs of one build. SIM_COVERAGE_DIR, when set, adds line
# and user coverage in a build folder of its own and writes one data file per run there.
# SIM_COVERAGE_BUILD, set by the coverage target, holds one build per top and sources,
# made by the first run that needs it and never rebuilt within the coverage run, so
# only its binary is kept.
# SIM_BUILD_ONLY stops every bench after its build, and a bench whose build another
# run has under way stops at once.
SIM_JOBS ?= $(shell nproc)
SIM_COVERAGE_DIR ?=
SIM_COVERAGE_BUILD ?=
# Verilator's makefile compiles through ccache where it is installed, as in sim.sh
OBJCACHE ?= $(if $(shell command -v ccache),ccache)
export OBJCACHE
sim_key = $(shell printf '%s\n' $(1) $(2) | sha1sum | cut -c1-12)
sim_object = $(if $(SIM_COVERAGE_BUILD),$(SIM_COVERAGE_BUILD)/obj_$(2)_$(call sim_key,$(2),$(3)),$(1)/verilator$(if $(SIM_COVERAGE_DIR),_coverage))
sim_verilate = verilator --binary --timing --assert \
	-Wno-fatal -Wno-lint -Wno-style -Werror-USERERROR --timescale $(SIM_TIMESCALE) \
	$(if $(SIM_COVERAGE_DIR),--coverage-line --coverage-user) $(if $(SIM_COVERAGE_BUILD),--output-split-cfuncs 2000) \
	-j $(SIM_JOBS) \
	--x-assign unique --x-initial unique -Mdir $(call sim_object,$(1),$(2),$(3)) --top-module $(2) -o sim $(3)
sim_build = ($(call need_tool,verilator) && mkdir -p $(1) $(SIM_COVERAGE_DIR) && \
	$(if $(SIM_COVERAGE_BUILD),mkdir -p $(SIM_COVERAGE_BUILD) && \
	  { [ -z "$${SIM_BUILD_NOTE:-}" ] || echo $(call sim_object,$(1),$(2),$(3)) >> "$$SIM_BUILD_NOTE"; } && \
	  ($(if $(SIM_BUILD_ONLY),{ flock -n 9 || exit 0; },flock 9) && { test -f $(call sim_object,$(1),$(2),$(3)).built || \
	    { $(call sim_verilate,$(1),$(2),$(3)) && find $(call sim_object,$(1),$(2),$(3)) -mindepth 1 ! -name sim -delete && \
	      touch $(call sim_object,$(1),$(2),$(3)).built; }; }) \
	  9>$(call sim_object,$(1),$(2),$(3)).lock,$(call sim_verilate,$(1),$(2),$(3))))
sim_run = $(if $(SIM_BUILD_ONLY),{ echo "built and not run"; exit 3; },$(call sim_object,$(1),$(2),$(3))/sim \
	+verilator+seed+$(4) +verilator+rand+reset+2 \
	$(if $(SIM_COVERAGE_DIR),+verilator+coverage+file+$$(mktemp --suffix=.dat -p $(abspath $(SIM_COVERAGE_DIR)) $(2)_XXXXXXXX)) $(5))
else
$(error SIM=$(SIM) is not supported, use poppy or verilator)
endif

# Line and branch coverage: the tests of COVERAGE_FILTER under Verilator with
# coverage on, their data merged, annotated sources and the summary per unit.
# Every test has a build step, which makes its bench's build once and stops,
# and its run waits for that build alone, so the runs of one bench go ahead
# while other benches build, and a test's wall-clock limit covers its run and
# not a build. COVERAGE_BUILD_JOBS build steps go at once, each with
# COVERAGE_SIM_JOBS compile jobs, beside JOBS runs. Every run gets a data
# folder of its own, and the summary fails a run that passed without writing
# data. The runs start in falling order of their times in make test's results
# (COVERAGE_ORDER) where it finds them. coverage_builds and coverage_runs do
# the two halves one after the other.
COVERAGE_WORK = $(BUILD)/coverage
COVERAGE_BUILD_JOBS ?= 1
COVERAGE_SIM_JOBS ?= $(JOBS)
COVERAGE_ORDER ?= $(BUILD)/tests/results.tsv
# The builds take over ten gigabytes, so they are deleted at the end unless
# COVERAGE_KEEP is set
COVERAGE_KEEP ?=

# $(call coverage_pass,PASS,EXTRA_LIST_OPTIONS)
define coverage_pass
	python3 dv/coverage/coverage_list.py --list dv/tests.list --filter '$(COVERAGE_FILTER)' \
	  --data $(abspath $(COVERAGE_WORK))/data $(2) > $(COVERAGE_WORK)/$(1).list || true; \
	SIM=verilator SIM_JOBS=$(COVERAGE_SIM_JOBS) SIM_COVERAGE_BUILD=$(abspath $(COVERAGE_WORK))/sim \
	  python3 dv/run_tests.py --list $(COVERAGE_WORK)/$(1).list --known dv/known_issues.txt \
	  --build $(COVERAGE_WORK)/tests --jobs $(JOBS) --build-jobs $(COVERAGE_BUILD_JOBS) \
	  > $(COVERAGE_WORK)/$(1).log 2>&1 || true; \
	grep '^error' $(COVERAGE_WORK)/$(1).log || true
endef

coverage_order = $(if $(wildcard $(COVERAGE_ORDER)),--order $(COVERAGE_ORDER))

define coverage_report
	@data=$$(find $(COVERAGE_WORK)/data -name '*.dat' -size +0 | sort); \
	echo "coverage: $$(echo "$$data" | grep -c . || true) data files"; \
	rm -f $(COVERAGE_WORK)/merged.dat; \
	if [ -n "$$data" ] && verilator_coverage --write $(COVERAGE_WORK)/merged.dat $$data \
	    > $(COVERAGE_WORK)/merge.log 2>&1; then \
	  verilator_coverage --annotate $(COVERAGE_WORK)/annotated $(COVERAGE_WORK)/merged.dat \
	    > $(COVERAGE_WORK)/annotate.log 2>&1 || cat $(COVERAGE_WORK)/annotate.log; \
	else \
	  cat $(COVERAGE_WORK)/merge.log 2>/dev/null || true; \
	fi; \
	status=0; \
	python3 dv/coverage/coverage_summary.py $(COVERAGE_WORK)/merged.dat \
	  --runs $(COVERAGE_WORK)/tests/tests/results.tsv --run-data $(COVERAGE_WORK)/data \
	  --known dv/known_issues.txt --misses $(COVERAGE_WORK)/missed.txt || status=$$?; \
	echo "coverage: annotated sources in $(COVERAGE_WORK)/annotated"; \
	if [ -z "$(COVERAGE_KEEP)" ]; then rm -rf $(COVERAGE_WORK)/sim; fi; \
	exit $$status
endef

define coverage_recipe
	@$(call need_tool,verilator)
	@$(call need_tool,verilator_coverage)
	@rm -rf $(COVERAGE_WORK) && mkdir -p $(COVERAGE_WORK)/data $(COVERAGE_WORK)/sim
	@start=$$(date +%s); \
	$(call coverage_pass,tests,--with-builds $(coverage_order)); \
	rm -rf $(COVERAGE_WORK)/data/build_pass; \
	echo "coverage: builds and runs done in $$(( $$(date +%s) - start )) s"
	$(coverage_report)
endef

define coverage_build_recipe
	@$(call need_tool,verilator)
	@rm -rf $(COVERAGE_WORK) && mkdir -p $(COVERAGE_WORK)/data $(COVERAGE_WORK)/sim
	@start=$$(date +%s); \
	$(call coverage_pass,builds,--build-only); \
	rm -rf $(COVERAGE_WORK)/data/build_pass; \
	echo "coverage: build pass done in $$(( $$(date +%s) - start )) s"
endef

define coverage_run_recipe
	@$(call need_tool,verilator)
	@$(call need_tool,verilator_coverage)
	@mkdir -p $(COVERAGE_WORK)/data $(COVERAGE_WORK)/sim
	@start=$$(date +%s); \
	$(call coverage_pass,tests,$(coverage_order)); \
	echo "coverage: run pass done in $$(( $$(date +%s) - start )) s"
	$(coverage_report)
endef

# Elaboration check: the whole default build through synthesis' lint mode,
# with the macros as black boxes. Any warning counts as a finding.
define elab_recipe
	@$(call need_tool,$(SYNTH_TOOL))
	@mkdir -p $(BUILD)/elab
	@status=0; \
	for build in $(ELAB_BUILDS); do \
	  list=$(RTL_DIR)/jnd_$$build.f; \
	  if [ ! -f $$list ]; then echo "elab $$build: $$list is missing"; status=1; continue; fi; \
	  echo "elab: $(TOP) from $$list"; \
	  run=0; \
	  gatesyn --no-guess lint --top $(TOP) --rules chip --no-latches \
	    $(foreach model,$(MACRO_MODELS),--ours $(model) --blackbox $(basename $(notdir $(model)))) \
	    -F $$list > $(BUILD)/elab/elab_$$build.log 2>&1 || run=$$?; \
	  cat $(BUILD)/elab/elab_$$build.log; \
	  if [ $$run -ne 0 ]; then echo "elab $$build: FAIL (exit $$run)"; status=1; \
	  elif grep -E -q '^(Warning|ERROR):' $(BUILD)/elab/elab_$$build.log; then \
	    echo "elab $$build: FAIL (findings above)"; status=1; \
	  else echo "elab $$build: PASS"; fi; \
	done; \
	[ $$status -eq 0 ] && echo "elab: PASS" || { echo "elab: FAIL"; exit 1; }
endef

# Full-size synthesis of the top with a timing report
#   $(call synth_recipe,TOP,FILE_LIST,OUT_DIR)
define synth_recipe
	@$(call need_tool,$(SYNTH_TOOL))
	@test -f $(2) || { echo "synth: $(2) is missing"; exit 1; }
	@mkdir -p $(3)
	@echo "synth: $(1) from $(2) into $(3)"
	@status=0; \
	gatesyn --no-guess tools/synth.tcl -top $(1) -list $(2) -sdc syn/constraints.sdc \
	  -out $(3) -threads $(JOBS) -libs "$(SYNTH_CELL_LIBS)" -macro-libs "$(SYNTH_MACRO_LIBS)" \
	  > $(3)/synth.log 2>&1 || status=$$?; \
	grep -E '^(Warning|ERROR)|FLOW-04[0-2]|worst setup slack' $(3)/synth.log || true; \
	if [ -f $(3)/timing_endpoints.rpt ]; then head -n 25 $(3)/timing_endpoints.rpt; fi; \
	if [ $$status -ne 0 ]; then echo "synth: FAIL (exit $$status, see $(3)/synth.log)"; exit 1; fi; \
	echo "synth: PASS"
endef

# Layout of one unit under OpenROAD-flow-scripts, with our synthesis netlist
# and the layout tool in place of openroad. Synthesis keeps its stages for the
# equivalence check. A negative slack in synthesis does not stop the layout,
# because the routed timing signs the unit off.
PNR_WORK = $(abspath $(BUILD))/pnr/$(PNR_TOP)
# laypnr's macro placer narrows the halos where room is short, which left
# 0.8 um between two rows of RAM pins on the DMA. These options keep the halo
# in full on every side and stop the run rather than narrow it.
PNR_MACRO_PLACER_OPTIONS := -use_full_halo -keep_gaps
PNR_RESULTS = $(PNR_WORK)/results/asap7/jundiai_$(PNR_TOP)/base
# Synthesis of a unit laid out whole
define pnr_unit_synth
	@status=0; \
	gatesyn --no-guess tools/synth.tcl -top $(PNR_TOP) -list $(RTL_DIR)/jnd_default.f \
	  -parameters "$(PNR_PARAMETERS)" -sdc syn/constraints.sdc -out $(PNR_WORK)/synth \
	  -stages $(PNR_WORK)/synth/stages -threads $(PNR_JOBS) \
	  -libs "$(SYNTH_CELL_LIBS)" -macro-libs "$(SYNTH_MACRO_LIBS)" \
	  > $(PNR_WORK)/synth/synth.log 2>&1 || status=$$?; \
	grep -E '^(Warning|ERROR)|FLOW-04[0-2]|worst setup slack' $(PNR_WORK)/synth/synth.log || true; \
	if [ $$status -ne 0 ] && ! { [ $$status -eq 1 ] && grep -q '^setup is missed' $(PNR_WORK)/synth/synth.log; }; then \
	  tail -n 20 $(PNR_WORK)/synth/synth.log; echo "pnr: synthesis failed (exit $$status)"; exit 1; fi
endef

# Synthesis of a unit laid out by parts. The top is built first with the parts
# as black boxes, each set of parameters a box of its own (name__hash), and the
# reference writer tells the parameters behind each such name. Every box is
# then built alone with its own stages, so that its routed netlist can be
# proved against its RTL, and the netlists are joined under the boxes' names.
# A missed setup only warns here too.
#   $(call pnr_synth,TOP,OUT_DIR,OPTIONS,GATESYN_OPTIONS)
pnr_synth = mkdir -p $(2) && status=0; \
	gatesyn --no-guess $(4) tools/synth.tcl -top $(1) -list $(RTL_DIR)/jnd_default.f -sdc syn/constraints.sdc \
	  -out $(2) -stages $(2)/stages -threads $(PNR_JOBS) $(3) \
	  -libs "$(SYNTH_CELL_LIBS)" -macro-libs "$(SYNTH_MACRO_LIBS)" < /dev/null > $(2)/synth.log 2>&1 || status=$$?; \
	grep -E '^ERROR|worst setup slack' $(2)/synth.log || true; \
	if [ $$status -ne 0 ] && ! { [ $$status -eq 1 ] && grep -q '^setup is missed' $(2)/synth.log; }; then \
	  tail -n 20 $(2)/synth.log; echo "pnr: synthesis of $(1) failed (exit $$status)"; exit 1; fi
PARTS_WORK = $(PNR_WORK)/synth
define pnr_parts_synth
	@echo "pnr: $(PNR_TOP) by parts: $(PNR_PARTS)"
	@$(call pnr_synth,$(PNR_TOP),$(PARTS_WORK)/top,-parameters "$(PNR_PARAMETERS)" -blackbox "$(PNR_PARTS)",--allow GUESS-236)
	@mkdir -p $(PARTS_WORK)/boxes && gatesyn --no-guess ref --top $(PNR_TOP) $(addprefix --lib ,$(SYNTH_CELL_LIBS)) \
	  $(addprefix --blackbox ,$(MACRO_NAMES) $(PNR_PARTS)) --boxes-by-parameters $(addprefix -G ,$(PNR_PARAMETERS)) \
	  --findings $(PARTS_WORK)/boxes/findings.txt -o $(PARTS_WORK)/boxes/reference.v \
	  -F $(RTL_DIR)/jnd_default.f -F $(RTL_DIR)/jnd_macros.f < /dev/null > $(PARTS_WORK)/boxes/reference.log 2>&1 || \
	  { tail -n 20 $(PARTS_WORK)/boxes/reference.log; echo "pnr: the boxes of $(PNR_TOP) were not written"; exit 1; }
	@python3 tools/parts.py variants $(PARTS_WORK)/top/$(PNR_TOP).v $(PARTS_WORK)/boxes/reference.v.boxes \
	  $(PNR_PARTS) > $(PARTS_WORK)/parts.txt
	@echo "pnr: $$(wc -l < $(PARTS_WORK)/parts.txt) parts to build"
	@while read -r name module parameters; do \
	  echo "pnr: part $$name: $$module $$parameters"; \
	  $(call pnr_synth,$$module,$(PARTS_WORK)/$$name,-parameters "$$parameters"); \
	done < $(PARTS_WORK)/parts.txt
	@python3 tools/parts.py join $(PARTS_WORK)/$(PNR_TOP).v $(PARTS_WORK)/top/$(PNR_TOP).v \
	  $$(awk '{printf "%s=$(PARTS_WORK)/%s/%s.v ", $$1, $$1, $$2}' $(PARTS_WORK)/parts.txt)
endef

define pnr_recipe
	@$(call need_tool,$(SYNTH_TOOL))
	@$(call need_tool,$(PNR_TOOL))
	@test -n "$(FLOW_HOME)" || { echo "pnr: FLOW_HOME is not set"; exit 1; }
	@rm -rf $(PNR_WORK) && mkdir -p $(PNR_WORK)/synth
	@date +%s > $(PNR_WORK)/start_time
	@echo "pnr: $(PNR_TOP) $(PNR_PARAMETERS) into $(PNR_WORK), $(PNR_JOBS) threads"
$(if $(strip $(PNR_PARTS)),$(pnr_parts_synth),$(pnr_unit_synth))
	@status=0; \
	$(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath syn/config.mk) \
	  WORK_HOME=$(PNR_WORK) PNR_TOP=$(PNR_TOP) NUM_CORES=$(PNR_JOBS) \
	  PNR_MACRO_PLACER_OPTIONS="$(PNR_MACRO_PLACER_OPTIONS)" \
	  $(if $(strip $(PNR_PARTS)),PNR_PARTS="$(PNR_PARTS)" POST_SYNTH_TCL=$(abspath tools/keep_module_ports.tcl)) \
	  OPENROAD_EXE=$$(command -v $(PNR_TOOL)) \
	  SYNTH_NETLIST_FILES=$(PNR_WORK)/synth/$(PNR_TOP).v \
	  VERILOG_FILES=$(PNR_WORK)/synth/$(PNR_TOP).v > $(PNR_WORK)/flow.log 2>&1 || status=$$?; \
	echo $$(( $$(date +%s) - $$(cat $(PNR_WORK)/start_time) )) > $(PNR_WORK)/run_seconds; \
	if [ $$status -ne 0 ]; then tail -n 40 $(PNR_WORK)/flow.log; \
	  echo "pnr: $(PNR_TOP) failed (exit $$status, see $(PNR_WORK)/flow.log)"; exit 1; fi; \
	sed -n '/^Log  *Elapsed/,/^Total/p' $(PNR_WORK)/flow.log | tail -n 1; \
	echo "pnr: $(PNR_TOP) done in $$(cat $(PNR_WORK)/run_seconds) s"
endef

# Equivalence of the routed netlist of PNR_TOP with its RTL, the macros compared
# at their pins as black boxes. eqcheck refuses inputs in its working folder and
# paths through links, so the inputs are copied one folder below it. The stage
# netlists get the box declarations added, since eqcheck drops every stage
# that instantiates a macro it cannot find, and the check of the loop had not
# ended after 20 minutes without them. Each stage is one gzip member, and
# eqcheck refuses bytes behind it, so stage_boxes.py writes the boxes inside.
# Where the reference has x, undriven nets or case pragmas, the findings call
# for golden_x: dont_care, and the recipe says so when it sets it.
EQ_TOOL := eqcheck
LEC_WORK = $(PNR_WORK)/lec
LEC_WALL_SECONDS ?= 3600
# Job keys left to the tool's defaults unless set
LEC_THREADS ?=
LEC_RSS_GB ?=
LEC_SEARCH ?=
define lec_eqcheck_recipe
	@$(call need_tool,$(SYNTH_TOOL))
	@$(call need_tool,$(EQ_TOOL))
	@test -s $(PNR_RESULTS)/6_final.v || { echo "lec: $(PNR_TOP) has no routed netlist, run make pnr first"; exit 1; }
	@test -d $(PNR_WORK)/synth/stages || { echo "lec: $(PNR_TOP) has no synthesis stages"; exit 1; }
	@rm -rf $(LEC_WORK) && mkdir -p $(LEC_WORK)/in
	@date +%s > $(LEC_WORK)/start_time
	@gatesyn --no-guess ref --top $(PNR_TOP) $(addprefix --lib ,$(SYNTH_CELL_LIBS)) \
	  $(addprefix --blackbox ,$(MACRO_NAMES)) $(addprefix -G ,$(PNR_PARAMETERS)) \
	  --findings $(LEC_WORK)/in/findings.txt -o $(LEC_WORK)/in/reference.v \
	  -F $(RTL_DIR)/jnd_default.f -F $(RTL_DIR)/jnd_macros.f > $(LEC_WORK)/reference.log 2>&1 || \
	  { tail -n 20 $(LEC_WORK)/reference.log; echo "lec: the reference of $(PNR_TOP) was not written"; exit 1; }
	@cp $(PNR_RESULTS)/6_final.v $(LEC_WORK)/in/routed.v
	@cp -r $(PNR_WORK)/synth/stages $(LEC_WORK)/in/stages
	@python3 tools/stage_boxes.py $(LEC_WORK)/in/reference.v.boxes $(LEC_WORK)/in/stages/*.v
	@x_kinds=$$(grep -E -o '^(x|z|undriven|full_case|parallel_case) ' $(LEC_WORK)/in/findings.txt | awk '{print $$1}' | sort -u | paste -s -d ' ' || true); \
	libs=""; for lib in $(SYNTH_CELL_LIBS); do libs="$$libs$${libs:+, }'$$lib'"; done; \
	{ echo "input_paths:"; \
	  echo "  - ['in/reference.v', 'in/reference.v.boxes']"; \
	  echo "  - ['in/routed.v', 'in/reference.v.boxes']"; \
	  echo "verilog_design1_top: '$(PNR_TOP)'"; \
	  echo "verilog_design2_top: '$(PNR_TOP)'"; \
	  echo "liberty_files: [$$libs]"; \
	  echo "mode: replace"; \
	  if [ -n "$$x_kinds" ]; then echo "golden_x: dont_care"; else echo "golden_x: free"; fi; \
	  echo "coarse_cells: true"; \
	  echo "clock: ['clk']"; \
	  echo "hints: ['in/stages']"; \
	  echo "budget_wall_s: $(LEC_WALL_SECONDS)"; \
	  $(if $(LEC_THREADS),echo "threads: $(LEC_THREADS)";) \
	  $(if $(LEC_RSS_GB),echo "budget_rss_gb: $(LEC_RSS_GB)";) \
	  $(if $(LEC_SEARCH),echo "search: $(LEC_SEARCH)";) \
	  echo "report_json: 'report.json'"; \
	} > $(LEC_WORK)/job.yaml; \
	if [ -n "$$x_kinds" ]; then echo "lec: the reference has $$x_kinds, so golden_x is dont_care"; fi
	@echo "lec: $(PNR_TOP), routed netlist against the RTL in $(LEC_WORK)"
	@status=0; \
	(cd $(LEC_WORK) && $(EQ_TOOL) --config job.yaml > eqcheck.log 2>&1) || status=$$?; \
	echo $$(( $$(date +%s) - $$(cat $(LEC_WORK)/start_time) )) > $(LEC_WORK)/run_seconds; \
	grep -E 'Verdict|error' $(LEC_WORK)/eqcheck.log | tail -n 5 || true; \
	if [ $$status -eq 0 ]; then echo "pass" > $(LEC_WORK)/verdict; \
	else echo "fail (exit $$status)" > $(LEC_WORK)/verdict; fi; \
	echo "lec: $(PNR_TOP) $$(cat $(LEC_WORK)/verdict) in $$(cat $(LEC_WORK)/run_seconds) s"; \
	[ $$status -eq 0 ]
endef

# Open stand-in for eqcheck (LEC_ENGINE=open), for a unit on which eqcheck
# gives no answer within the machine. Yosys writes the RTL and the routed
# netlist as AIGER with the macros turned inside out at their pins, and ABC
# proves the two sequentially equal from the state with every register at 0.
# Each step runs under a memory limit of LEC_OPEN_MEMORY_KB. Only the line
# "Networks are equivalent" with exit 0 passes.
LEC_ENGINE ?= eqcheck
LEC_OPEN_MEMORY_KB ?= 7500000
# dsec gave no answer on the acquisition engine after 40 minutes of processor
# time. The newer signal correspondence (&scorr) refines its classes in about
# 12 minutes and leaves the rest of the miter to dprove.
LEC_OPEN_ABC = miter rtl.aig netlist.aig; print_stats; &get; &scorr -v; &put; print_stats; dprove -v -r -m
LEC_OPEN_SETTINGS = LEC_TOP=$(PNR_TOP) LEC_MACRO_MODELS="$(abspath $(MACRO_MODELS))" \
	LEC_FILE_LIST=$(abspath $(RTL_DIR))/jnd_default.f LEC_PARAMETERS="$(PNR_PARAMETERS)" \
	LEC_LIBS="$(SYNTH_CELL_LIBS)" LEC_NETLIST=$(PNR_RESULTS)/6_final.v
# $(call lec_open_side,SIDE)
lec_open_side = (ulimit -v $(LEC_OPEN_MEMORY_KB); $(LEC_OPEN_SETTINGS) LEC_SIDE=$(1) LEC_OUT=$(LEC_WORK)/$(1).aig \
	timeout $(LEC_WALL_SECONDS) yosys -q -l $(LEC_WORK)/$(1).log -c $(abspath syn/lec_aiger.tcl) \
	> /dev/null 2>&1; echo $$? > $(LEC_WORK)/$(1).exit)
define lec_open_recipe
	@$(call need_tool,yosys)
	@$(call need_tool,yosys-abc)
	@test -s $(PNR_RESULTS)/6_final.v || { echo "lec: $(PNR_TOP) has no routed netlist, run make pnr first"; exit 1; }
	@rm -rf $(LEC_WORK) && mkdir -p $(LEC_WORK)
	@date +%s > $(LEC_WORK)/start_time
	@echo "lec: $(PNR_TOP), routed netlist against the RTL with Yosys and ABC in $(LEC_WORK)"
	@$(call lec_open_side,rtl) & $(call lec_open_side,netlist) & wait; \
	for side in rtl netlist; do \
	  if [ "$$(cat $(LEC_WORK)/$$side.exit)" != 0 ] || [ ! -s $(LEC_WORK)/$$side.aig ]; then \
	    grep -E '^ERROR' $(LEC_WORK)/$$side.log | tail -n 5 || true; \
	    echo "fail ($$side side not written)" > $(LEC_WORK)/verdict; fi; \
	done
	@status=0; \
	if [ ! -f $(LEC_WORK)/verdict ]; then \
	  (cd $(LEC_WORK) && ulimit -v $(LEC_OPEN_MEMORY_KB) && \
	    timeout $(LEC_WALL_SECONDS) stdbuf -oL yosys-abc -c "$(LEC_OPEN_ABC)" > abc.log 2>&1) || status=$$?; \
	  grep -E 'Networks are|UNDECIDED|Time' $(LEC_WORK)/abc.log | tail -n 3 || true; \
	  if [ $$status -eq 0 ] && grep -q 'Networks are equivalent' $(LEC_WORK)/abc.log; then echo "pass" > $(LEC_WORK)/verdict; \
	  else echo "fail (exit $$status)" > $(LEC_WORK)/verdict; fi; \
	fi; \
	echo $$(( $$(date +%s) - $$(cat $(LEC_WORK)/start_time) )) > $(LEC_WORK)/run_seconds; \
	echo "lec: $(PNR_TOP) $$(cat $(LEC_WORK)/verdict) in $$(cat $(LEC_WORK)/run_seconds) s"; \
	[ "$$(cat $(LEC_WORK)/verdict)" = pass ]
endef

# Equivalence of a unit laid out by parts. Each part's routed module is proved
# against the RTL of its module, with its parameters and its own stages, and the
# top against its RTL with every part as a black box, so each part is also
# compared at its pins there. The router can leave a part input that nothing
# reads on a net it no longer drives, which eqcheck refuses at a box pin, so
# the top job takes the modules of such parts in whole instead. LEC_PART_JOBS parts are checked at a time, each
# under a memory budget that keeps them together near 10 GB, and the unit
# passes only if every job exits 0.
LEC_PART_JOBS ?= 2
LEC_PART_RSS_GB = $(or $(LEC_RSS_GB),5)
LEC_PART_THREADS = $(or $(LEC_THREADS),2)
#   $(call lec_part_job,JOB,MODULE,REFERENCE_OPTIONS,CUT_OPTIONS,STAGES)
lec_part_job = job=$(LEC_WORK)/$(1); mkdir -p $$job/in; start=$$(date +%s); \
	gatesyn --no-guess ref --top $(2) $(addprefix --lib ,$(SYNTH_CELL_LIBS)) \
	  $(addprefix --blackbox ,$(MACRO_NAMES)) $(3) \
	  --findings $$job/in/findings.txt -o $$job/in/reference.v \
	  -F $(RTL_DIR)/jnd_default.f -F $(RTL_DIR)/jnd_macros.f < /dev/null > $$job/reference.log 2>&1 || \
	  { tail -n 20 $$job/reference.log; echo "lec: the reference of $(1) was not written"; exit 1; }; \
	cells=$$(python3 tools/parts.py cut $(PNR_RESULTS)/6_final.v $$job/in/routed.v $(4)) || exit 1; \
	cp -r $(5) $$job/in/stages && python3 tools/stage_boxes.py $$job/in/reference.v.boxes $$job/in/stages/*.v || exit 1; \
	x_kinds=$$(grep -E -o '^(x|z|undriven|full_case|parallel_case) ' $$job/in/findings.txt | awk '{print $$1}' | sort -u | paste -s -d ' ' || true); \
	libs=""; for lib in $(SYNTH_CELL_LIBS); do libs="$$libs$${libs:+, }'$$lib'"; done; \
	{ echo "input_paths:"; \
	  echo "  - ['in/reference.v', 'in/reference.v.boxes']"; \
	  echo "  - ['in/routed.v', 'in/reference.v.boxes']"; \
	  echo "verilog_design1_top: '$(2)'"; \
	  echo "verilog_design2_top: '$(2)'"; \
	  echo "liberty_files: [$$libs]"; \
	  echo "mode: replace"; \
	  if [ -n "$$x_kinds" ]; then echo "golden_x: dont_care"; else echo "golden_x: free"; fi; \
	  echo "coarse_cells: true"; \
	  echo "clock: ['clk']"; \
	  echo "hints: ['in/stages']"; \
	  echo "budget_wall_s: $(LEC_WALL_SECONDS)"; \
	  echo "budget_rss_gb: $(LEC_PART_RSS_GB)"; \
	  echo "threads: $(LEC_PART_THREADS)"; \
	  $(if $(LEC_SEARCH),echo "search: $(LEC_SEARCH)";) \
	  echo "report_json: 'report.json'"; \
	} > $$job/job.yaml; \
	status=0; (cd $$job && $(call gate_timed,usage) $(EQ_TOOL) --config job.yaml < /dev/null > eqcheck.log 2>&1) || status=$$?; \
	seconds=$$(( $$(date +%s) - start )); \
	peak=$$({ grep -o '"peak_rss_mb": *[0-9.]*' $$job/report.json | cut -d: -f2; \
	  grep -h -o '^gate-usage:.*' $$job/usage | awk -F: '{print $$3 / 1024}'; } 2>/dev/null | \
	  sort -g | tail -n 1 | awk '{printf "%.2f", $$1 / 1024}'); \
	if [ $$status -eq 0 ]; then verdict=pass; else verdict="fail (exit $$status)"; fi; \
	printf '%s\t%s\t%s\t%s\t%s\t%s\n' $(1) $$cells "$$verdict" $$seconds "$${peak:-unknown}" "$${x_kinds:+golden_x dont_care}" \
	  >> $(LEC_WORK)/parts.tsv; \
	echo "lec: $(1), $$cells cells: $$verdict in $$seconds s, peak $${peak:-unknown} GB$${x_kinds:+, golden_x dont_care for $$x_kinds}"
define lec_parts_recipe
	@$(call need_tool,$(SYNTH_TOOL))
	@$(call need_tool,$(EQ_TOOL))
	@test -s $(PNR_RESULTS)/6_final.v || { echo "lec: $(PNR_TOP) has no routed netlist, run make pnr first"; exit 1; }
	@test -s $(PARTS_WORK)/parts.txt && test -d $(PARTS_WORK)/top/stages || \
	  { echo "lec: $(PNR_TOP) has no synthesis stages of its parts"; exit 1; }
	@rm -rf $(LEC_WORK) && mkdir -p $(LEC_WORK)
	@date +%s > $(LEC_WORK)/start_time
	@echo "lec: $(PNR_TOP) by parts, routed netlist against the RTL in $(LEC_WORK)"
	@printf 'job\tcells\tverdict\tseconds\tpeak_gb\tnote\n' > $(LEC_WORK)/parts.tsv
	@inline=$$(python3 tools/parts.py orphans $(PNR_RESULTS)/6_final.v $(PARTS_WORK)/parts.txt --top $(PNR_TOP)); \
	if [ -n "$$inline" ]; then echo "lec: the top holds $$inline, which have inputs without a source in the routed top"; fi; \
	$(call lec_part_job,top,$(PNR_TOP),$$(for part in $(PNR_PARTS); do echo " $$inline " | grep -q " $$part " || printf -- '--blackbox %s ' $$part; done) --boxes-by-parameters $(addprefix -G ,$(PNR_PARAMETERS)),--top $(PNR_TOP) $$(awk -v inline=" $$inline " 'index(inline, " " $$2 " ") == 0 {printf "--box %s ", $$1}' $(PARTS_WORK)/parts.txt),$(PARTS_WORK)/top/stages)
	@running=0; while read -r name module parameters; do \
	  ( $(call lec_part_job,$$name,$$module,$$(for value in $$parameters; do printf -- '-G %s ' $$value; done),--top $$name --rename $$module,$(PARTS_WORK)/$$name/stages) ) & \
	  running=$$((running + 1)); \
	  if [ $$running -ge $(LEC_PART_JOBS) ]; then wait -n || true; running=$$((running - 1)); fi; \
	done < $(PARTS_WORK)/parts.txt; wait
	@echo $$(( $$(date +%s) - $$(cat $(LEC_WORK)/start_time) )) > $(LEC_WORK)/run_seconds; \
	expected=$$(( $$(wc -l < $(PARTS_WORK)/parts.txt) + 1 )); \
	jobs=$$(( $$(wc -l < $(LEC_WORK)/parts.tsv) - 1 )); \
	failed=$$(awk -F'\t' 'NR > 1 && $$3 != "pass" {print $$1}' $(LEC_WORK)/parts.tsv | paste -s -d ' '); \
	if [ -z "$$failed" ] && [ $$jobs -eq $$expected ]; then echo "pass" > $(LEC_WORK)/verdict; \
	else echo "fail ($${failed:-jobs missing})" > $(LEC_WORK)/verdict; fi; \
	echo "lec: $(PNR_TOP) $$(cat $(LEC_WORK)/verdict), $$jobs of $$expected jobs in $$(cat $(LEC_WORK)/run_seconds) s"; \
	[ "$$(cat $(LEC_WORK)/verdict)" = pass ]
endef

lec_recipe = $(if $(filter open,$(LEC_ENGINE)),$(lec_open_recipe),$(if $(strip $(PNR_PARTS)),$(lec_parts_recipe),$(lec_eqcheck_recipe)))

# Gate-level runs of the synthesized netlist, in Poppy from X, on the PDK's
# functional cell models with the specify blocks off. The netlist holds only
# RVT cells, whose functions are the same at every corner.
GATE_CELL_DIR := $(PLATFORM_DIR)/verilog/stdcell
GATE_CELL_MODELS := $(addprefix $(GATE_CELL_DIR)/, \
	asap7sc7p5t_AO_RVT_TT_201020.v asap7sc7p5t_INVBUF_RVT_TT_201020.v asap7sc7p5t_OA_RVT_TT_201020.v \
	asap7sc7p5t_SEQ_RVT_TT_220101.v asap7sc7p5t_SIMPLE_RVT_TT_201020.v)
GATE_TEST_TIMEOUT ?= 10800
GATE_RESET_TIMEOUT ?= 1800
GATE_WORK = $(abspath $(BUILD))/gate

# Wall-clock time and peak memory of one command, when GNU time is there
gate_timed = $$([ -x /usr/bin/time ] && echo "/usr/bin/time -f gate-usage:%e:%M -o $(1)")
gate_usage = if [ -s $(1) ]; then awk -F: '/^gate-usage/ {printf "%s: %.0f s, peak memory %.2f GB\n", "$(2)", $$2, $$3 / 1048576}' $(1); fi

#   $(call gate_test_recipe,CASE,NETLIST)
define gate_test_recipe
	@$(call need_tool,poppy)
	@$(call need_tool,timeout)
	@test -n "$(FLOW_HOME)" || { echo "gate_test: FLOW_HOME is not set"; exit 1; }
	@test -f $(2) || { echo "gate_test: netlist $(2) is missing (make synth writes it)"; exit 1; }
	@mkdir -p $(GATE_WORK)
	@echo "gate_test: case $(1) on $(2)"
	@status=0; rm -f $(GATE_WORK)/test.usage; \
	SIM=poppy BUILD=$(BUILD) GATE_CELL_MODELS="$(GATE_CELL_MODELS)" \
	  timeout --kill-after=60 $(GATE_TEST_TIMEOUT) $(call gate_timed,$(GATE_WORK)/test.usage) \
	  dv/gate/run_case.sh $(1) $(abspath $(2)) || status=$$?; \
	$(call gate_usage,$(GATE_WORK)/test.usage,gate_test); \
	if [ $$status -eq 124 ] || [ $$status -eq 137 ]; then echo "gate_test: time limit of $(GATE_TEST_TIMEOUT) s reached"; fi; \
	if [ $$status -ne 0 ]; then echo "gate_test: FAIL (exit $$status)"; exit 1; fi; \
	echo "gate_test: PASS"
endef

#   $(call gate_reset_recipe,NETLIST)
define gate_reset_recipe
	@$(call need_tool,poppy)
	@$(call need_tool,timeout)
	@test -n "$(FLOW_HOME)" || { echo "gate_reset: FLOW_HOME is not set"; exit 1; }
	@test -f $(1) || { echo "gate_reset: netlist $(1) is missing (make synth writes it)"; exit 1; }
	@for model in $(GATE_CELL_MODELS); do test -f $$model || { echo "gate_reset: $$model is missing"; exit 1; }; done
	@rm -rf $(GATE_WORK)/reset && mkdir -p $(GATE_WORK)/reset
	@echo "gate_reset: reset from X on $(1)"
	@python3 dv/gate/port_table.py $(1) dv/gate/outputs.txt $(GATE_WORK)/reset/gate_outputs.svh
	@status=0; \
	(cd $(GATE_WORK)/reset && SIM=poppy timeout --kill-after=60 $(GATE_RESET_TIMEOUT) \
	  $(call gate_timed,$(GATE_WORK)/reset/usage) $(abspath tools/sim.sh) --top tb_gate_reset --seed 1 --gate \
	  --build $(GATE_WORK)/reset/sim -- --timescale 1ns/1ps $(GATE_CELL_MODELS) -F $(abspath $(RTL_DIR))/jnd_macros.f \
	  $(abspath $(1)) +incdir+$(GATE_WORK)/reset +incdir+$(abspath $(RTL_DIR))/include $(abspath dv/gate/tb_gate_reset.sv)) \
	  > $(GATE_WORK)/reset/run.log 2>&1 || status=$$?; \
	grep -E '^(ERROR|FATAL|reset:|power-up:)|TEST (PASSED|FAILED)|error' $(GATE_WORK)/reset/run.log | head -n 40 || true; \
	$(call gate_usage,$(GATE_WORK)/reset/usage,gate_reset); \
	if [ $$status -eq 124 ] || [ $$status -eq 137 ]; then echo "gate_reset: time limit of $(GATE_RESET_TIMEOUT) s reached"; fi; \
	if [ $$status -ne 0 ] || ! grep -q '^TEST PASSED' $(GATE_WORK)/reset/run.log; then \
	  echo "gate_reset: FAIL (exit $$status, log in $(GATE_WORK)/reset/run.log)"; exit 1; fi; \
	echo "gate_reset: PASS"
endef
