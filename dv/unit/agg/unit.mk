# Aggregation unit tests
# Every scenario runs at five disparity counts in Verilator and at two in the
# four-state simulator. The fault tests show that each checker rule fails a
# run that breaks it.

AGG_DIR := dv/unit/agg
AGG_TEST := $(AGG_DIR)/agg_test.py
AGG_PYTHON ?= python3
AGG_BUILD := $(BUILD)/agg
AGG_LATENCY := 6

AGG_FILES := rtl/gsn_defs.vh rtl/gsn_agg.v rtl/gsn_agg_path.v rtl/gsn_agg_sum.v rtl/gsn_ram_sp.v rtl/gsn_ram_rowpick.v \
  dv/checkers/gsn_agg_checker.sv dv/checkers/gsn_formal_agg_checker.sv $(AGG_DIR)/tb_gsn_agg.sv
AGG_SOURCES := +incdir+rtl $(filter-out %.vh,$(AGG_FILES))

# The pitch scenario sends pairs back to back and requires the A rows to
# start exactly 4W enabled cycles apart at the output.
AGG_SCENARIOS := random extremes ties invalid bubbles path_en freeze narrow path_mix tall \
  tall_stalls pitch
AGG_FAULTS := none bound bound_upper_left bound_upper bound_upper_right ram_clash ram_unwritten \
  ram_unread ram_overwrite skew_stale path_late sum lost order hold cadence out_cadence \
  alternate invalid_cost

# Disparities and image width of each size
AGG_SIZES := 128:40 64:32 32:24 16:16 8:24
AGG_FOUR_STATE := 128:40 8:24

agg_sim = $(AGG_BUILD)/d$(1)/sim
agg_disp = $(word 1,$(subst :, ,$(1)))
agg_width = $(word 2,$(subst :, ,$(1)))
agg_name = agg_d$(1)$(if $(filter 4state,$(2)),_4state)

$(AGG_BUILD)/d%/sim: $(AGG_FILES)
	@mkdir -p $(AGG_BUILD)
	$(call verilator_build,agg/d$*,tb_gsn_agg,-GNUM_DISP=$* $(AGG_SOURCES)) \
	  > $(AGG_BUILD)/d$*.build.log 2>&1 || { tail -n 30 $(AGG_BUILD)/d$*.build.log; exit 1; }

# $(call agg_run_KIND,DISP,BASE) runs the stimulus BASE.stim into BASE.out
agg_run_verilator = $(call agg_sim,$(1)) $(VERILATOR_RUN_FLAGS) +stim=$(2).stim +out=$(2).out
agg_run_4state = $(call sim_run,agg/d$(1)_4state_run,tb_gsn_agg,-GNUM_DISP=$(1) \
  $(AGG_SOURCES),+stim=$(2).stim +out=$(2).out)

# $(call agg_scenarios,DISP,WIDTH,KIND) with KIND verilator or 4state
# A failed scenario fails the test once the other scenarios have run.
define agg_scenarios
$(call agg_name,$(1),$(3)): $(if $(filter verilator,$(3)),$(call agg_sim,$(1)),$(AGG_FILES))
	@mkdir -p $(AGG_BUILD)/d$(1)_$(3)
	@status=0; \
	for scenario in $(AGG_SCENARIOS); do \
	  base=$(AGG_BUILD)/d$(1)_$(3)/$$$$scenario; \
	  $(AGG_PYTHON) $(AGG_TEST) stimulus --scenario $$$$scenario --disp $(1) --width $(2) \
	    --seed $(SEED) --stim $$$$base.stim; \
	  code=0; \
	  { $(call agg_run_$(3),$(1),$$$$base); } > $$$$base.log 2>&1 || code=$$$$?; \
	  if [ $$$$code -ne 0 ]; then \
	    echo "d$(1)_$$$$scenario: the simulation exited with $$$$code, see $$$$base.log"; \
	    tail -n 5 $$$$base.log; status=1; \
	  fi; \
	  pitch=0; if [ $$$$scenario = pitch ]; then pitch=$$$$((4 * $(2))); fi; \
	  $(AGG_PYTHON) $(AGG_TEST) check --stim $$$$base.stim --out $$$$base.out \
	    --log $$$$base.log --disp $(1) --latency $(AGG_LATENCY) --label d$(1)_$$$$scenario \
	    --pitch $$$$pitch || status=1; \
	done; \
	exit $$$$status

TESTS += $(call agg_name,$(1),$(3))
endef

$(foreach size,$(AGG_SIZES),$(eval $(call agg_scenarios,$(call agg_disp,$(size)),$(call \
  agg_width,$(size)),verilator)))
$(foreach size,$(AGG_FOUR_STATE),$(eval $(call agg_scenarios,$(call agg_disp,$(size)),$(call \
  agg_width,$(size)),4state)))
TEST_BUILDS += $(foreach size,$(AGG_SIZES),$(call agg_sim,$(call agg_disp,$(size))))

# Checker faults, on the smallest build
agg_faults: $(call agg_sim,8)
	@mkdir -p $(AGG_BUILD)/faults
	@status=0; \
	for fault in $(AGG_FAULTS); do \
	  base=$(AGG_BUILD)/faults/$$fault; \
	  $(AGG_PYTHON) $(AGG_TEST) fault --fault $$fault --disp 8 --width 24 --seed $(SEED) \
	    --latency $(AGG_LATENCY) --stim $$base.stim --plusargs $$base.plusargs; \
	  code=0; \
	  $(call agg_sim,8) $(VERILATOR_RUN_FLAGS) +stim=$$base.stim +out=$$base.out \
	    $$(cat $$base.plusargs) > $$base.log 2>&1 || code=$$?; \
	  $(AGG_PYTHON) $(AGG_TEST) expect --fault $$fault --log $$base.log --exit $$code \
	    || status=1; \
	done; \
	exit $$status

TESTS += agg_faults
