# Cost unit tests with the temporal bonus and the previous-map client

COST_BUILD ?= $(BUILD)
COST_PYTHON ?= python3
COST_GOLDEN := dv/unit/cost/cost_case.py

COST_SOURCES := \
	rtl/gsn_ram_sp.v rtl/gsn_ram_rowpick.v rtl/gsn_ram_1r1w.v \
	rtl/gsn_cost_prefetch.v rtl/gsn_cost.v \
	dv/checkers/gsn_ram_sp_checker.sv dv/checkers/gsn_ram_1r1w_checker.sv \
	dv/checkers/gsn_cost_checker.sv dv/checkers/gsn_slot_checker.sv dv/checkers/gsn_binds.sv \
	dv/unit/cost/gsn_cost_harness.sv dv/unit/cost/tb_gsn_cost.sv

# Name, scenario, width, height, disparities, seed, percent of cycles with
# a request taken, percent of cycles without a beat
COST_CASES := \
	mixed:mixed:40:11:16:3:60:20 \
	cancel:cancel:40:11:16:17:60:20 \
	d128:mixed:160:6:128:5:60:20 \
	rate:rate:256:8:128:7:75:20 \
	underrun:underrun:64:24:16:11:60:20 \
	reset:reset:48:12:8:13:60:20 \
	race:race:128:16:16:19:90:85

define cost_case
cost_temporal_$(1): $(COST_SOURCES) $(COST_GOLDEN) rtl/gsn_defs.vh
	@mkdir -p $(COST_BUILD)/$$@
	$(COST_PYTHON) $(COST_GOLDEN) stimulus --scenario $(2) --width $(3) --height $(4) \
		--disp $(5) --seed $(6) --script $(COST_BUILD)/$$@/frames.txt \
		--pixels $(COST_BUILD)/$$@/pixels.hex --memory $(COST_BUILD)/$$@/memory.txt
	$(call verilator_build,$$@,tb_gsn_cost,-Irtl -GIMG_WIDTH=$(3) -GIMG_HEIGHT=$(4) \
		-GNUM_DISP=$(5) $(COST_SOURCES))
	$(BUILD)/$$@/sim +verilator+seed+$(6) +verilator+rand+reset+2 \
		+script=$(COST_BUILD)/$$@/frames.txt +pixels=$(COST_BUILD)/$$@/pixels.hex \
		+memory=$(COST_BUILD)/$$@/memory.txt +log=$(COST_BUILD)/$$@/sim.log +ready=$(7) +beat_gaps=$(8) \
		2>&1 | tee $(COST_BUILD)/$$@/run.log
	$(COST_PYTHON) $(COST_GOLDEN) check --scenario $(2) --width $(3) --height $(4) \
		--disp $(5) --seed $(6) --log $(COST_BUILD)/$$@/sim.log

.PHONY: cost_temporal_$(1)
TESTS += cost_temporal_$(1)
endef

cost_add = $(eval $(call cost_case,$(word 1,$(1)),$(word 2,$(1)),$(word 3,$(1)),$(word 4,$(1)),$(word 5,$(1)),$(word 6,$(1)),$(word 7,$(1)),$(word 8,$(1))))

$(foreach case,$(COST_CASES),$(call cost_add,$(subst :, ,$(case))))

# The mixed case once more in four states, with the ring on the macro models
COST_4STATE := $(BUILD)/cost_temporal_mixed_4state

cost_temporal_mixed_4state: $(COST_SOURCES) $(COST_GOLDEN) rtl/gsn_defs.vh
	@mkdir -p $(COST_4STATE)
	$(COST_PYTHON) $(COST_GOLDEN) stimulus --scenario mixed --width 40 --height 11 --disp 16 \
		--seed 3 --script $(COST_4STATE)/frames.txt --pixels $(COST_4STATE)/pixels.hex \
		--memory $(COST_4STATE)/memory.txt
	$(call sim_run,$@,tb_gsn_cost,+incdir+rtl -DGSN_MACROS -y $(MODELS) -GIMG_WIDTH=40 \
		-GIMG_HEIGHT=11 -GNUM_DISP=16 $(COST_SOURCES),+script=$(COST_4STATE)/frames.txt \
		+pixels=$(COST_4STATE)/pixels.hex +memory=$(COST_4STATE)/memory.txt \
		+log=$(COST_4STATE)/sim.log +ready=60)
	$(COST_PYTHON) $(COST_GOLDEN) check --scenario mixed --width 40 --height 11 --disp 16 \
		--seed 3 --log $(COST_4STATE)/sim.log

.PHONY: cost_temporal_mixed_4state
TESTS += cost_temporal_mixed_4state
