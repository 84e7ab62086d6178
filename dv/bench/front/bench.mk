# Front-end unit benches, included by the top Makefile

FRONT_COMMON = +incdir+$(RTL_DIR)/include -F $(RTL_DIR)/jnd_lib.f
FRONT_TIMEBASE_SOURCES = $(FRONT_COMMON) $(RTL_DIR)/front/jnd_timebase.v \
	$(RTL_DIR)/checkers/jnd_timebase_chk.sv dv/bench/front/timebase_binds.sv \
	dv/bench/front/tb_timebase.sv
FRONT_COND_SOURCES = $(FRONT_COMMON) $(RTL_DIR)/front/jnd_cond.v \
	$(RTL_DIR)/checkers/jnd_cond_chk.sv dv/bench/front/cond_binds.sv dv/bench/front/tb_cond.sv
FRONT_CHAIN_SOURCES = $(FRONT_COMMON) $(RTL_DIR)/front/jnd_cond.v $(RTL_DIR)/front/jnd_blanker.v \
	$(RTL_DIR)/front/jnd_notch_section.v $(RTL_DIR)/front/jnd_notch.v $(RTL_DIR)/front/jnd_front.v \
	$(RTL_DIR)/checkers/jnd_cond_chk.sv $(RTL_DIR)/checkers/jnd_blanker_chk.sv \
	$(RTL_DIR)/checkers/jnd_notch_chk.sv $(RTL_DIR)/checkers/jnd_front_chk.sv \
	dv/bench/front/cond_binds.sv dv/bench/front/blanker_binds.sv $(RTL_DIR)/checkers/jnd_notch_binds.sv \
	dv/bench/front/tb_cond.sv
FRONT_MEAS_SOURCES = $(FRONT_COMMON) -F $(RTL_DIR)/jnd_macros.f $(RTL_DIR)/meas/jnd_meas.v \
	$(RTL_DIR)/checkers/jnd_meas_chk.sv $(RTL_DIR)/checkers/jnd_ram_1r1w_chk.sv \
	$(RTL_DIR)/checkers/jnd_ram_sp_chk.sv $(RTL_DIR)/checkers/jnd_lib_binds.sv \
	dv/bench/front/meas_binds.sv dv/bench/front/tb_meas.sv

.PHONY: bench_front_timebase bench_front_cond bench_front_meas
.PHONY: bench_front_timebase_random bench_front_cond_random bench_front_meas_random

bench_front_timebase:
	$(call run_bench,front_timebase_s$(SEED),tb_timebase,$(FRONT_TIMEBASE_SOURCES))

bench_front_cond:
	$(call run_bench,front_cond_s$(SEED),tb_cond,$(FRONT_COND_SOURCES))

bench_front_meas:
	$(call run_bench,front_meas_s$(SEED),tb_meas,$(FRONT_MEAS_SOURCES))

# The conditioning bench on one input of the whole front end,
# COND_INPUT=0 to 5 and COND_NUM_INPUTS=6 or 4
COND_INPUT ?= 4
COND_NUM_INPUTS ?= 6
.PHONY: bench_front_cond_chain

bench_front_cond_chain:
	$(call run_bench,front_cond_chain_i$(COND_INPUT)_n$(COND_NUM_INPUTS)_s$(SEED),tb_cond,\
	  $(FRONT_CHAIN_SOURCES) -GINPUT=$(COND_INPUT) -GNUM_INPUTS=$(COND_NUM_INPUTS))

# The same benches with every register of the unit started from a random value
# $(call run_front_random,NAME,TB,MODULE,SOURCES)
define run_front_random
	@mkdir -p $(BUILD)/sim/$(1)
	@echo "bench $(1): seed $(SEED), random start of $(3), RTL from $(RTL_DIR)"
	@TWO_STATE_MODULE=$(3) BUILD=$(BUILD) tools/sim.sh --top $(2) --seed $(SEED) --two-state $(SEED) \
	  -- $(4) 2>&1 | tee $(BUILD)/sim/$(1)/run.log
	@grep -q '^TEST PASSED' $(BUILD)/sim/$(1)/run.log || { echo "bench $(1): no pass line"; exit 1; }
endef

bench_front_timebase_random:
	$(call run_front_random,front_timebase_random_s$(SEED),tb_timebase,jnd_timebase,$(FRONT_TIMEBASE_SOURCES))

bench_front_cond_random:
	$(call run_front_random,front_cond_random_s$(SEED),tb_cond,jnd_cond,$(FRONT_COND_SOURCES))

bench_front_meas_random:
	$(call run_front_random,front_meas_random_s$(SEED),tb_meas,jnd_meas,$(FRONT_MEAS_SOURCES))

# The conditioning bench against the project model's conditioning
.PHONY: bench_front_cond_model

bench_front_cond_model:
	@mkdir -p $(BUILD)/sim/front_cond_model
	@echo "bench front_cond_model: seed $(SEED), $(SIM), RTL from $(RTL_DIR)"
	@if ! $(call sim_build,$(BUILD)/sim/front_cond_model,tb_cond,$(FRONT_COND_SOURCES)) \
	    > $(BUILD)/sim/front_cond_model/build.log 2>&1; then \
	  cat $(BUILD)/sim/front_cond_model/build.log; echo "SIM BUILD FAILED: front_cond_model"; exit 3; fi
	@$(call sim_run,$(BUILD)/sim/front_cond_model,tb_cond,$(FRONT_COND_SOURCES),$(SEED),\
	  +cond_dump=$(abspath $(BUILD))/sim/front_cond_model/dump.txt) \
	  > $(BUILD)/sim/front_cond_model/run.log 2>&1 || { tail -n 20 $(BUILD)/sim/front_cond_model/run.log; exit 1; }
	@grep -q '^TEST PASSED' $(BUILD)/sim/front_cond_model/run.log || { echo "bench front_cond_model: no pass line"; exit 1; }
	python3 dv/bench/front/cond_model_check.py $(BUILD)/sim/front_cond_model/dump.txt
