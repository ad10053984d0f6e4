# Census and cost unit test

CENSUS_BUILD := $(BUILD)/census
CENSUS_PYTHON ?= python3

CENSUS_SOURCES := \
	rtl/gsn_ram_sp.v rtl/gsn_ram_rowpick.v \
	rtl/gsn_ram_1r1w.v \
	rtl/gsn_census_ring.v \
	rtl/gsn_census_window.v \
	rtl/gsn_census.v \
	rtl/gsn_cost.v \
	rtl/gsn_cost_prefetch.v \
	dv/checkers/gsn_ram_sp_checker.sv \
	dv/checkers/gsn_ram_1r1w_checker.sv \
	dv/checkers/gsn_binds.sv \
	dv/checkers/gsn_census_checker.sv \
	dv/checkers/gsn_cost_checker.sv \
	dv/checkers/gsn_slot_checker.sv \
	dv/unit/cost/gsn_cost_harness.sv \
	dv/unit/census/gsn_census_tb.sv

CENSUS_GOLDEN := dv/unit/census/census_golden.py

# Name, width, height, disparities, seed, frames
CENSUS_CASES := \
	w32:32:12:16:11:7 \
	w24:24:11:8:23:7 \
	w12:12:8:8:37:7 \
	w640:640:9:32:5:3

define census_case
census_unit_$(1): $(CENSUS_SOURCES) $(CENSUS_GOLDEN) rtl/gsn_defs.vh
	@mkdir -p $(CENSUS_BUILD)/$(1)
	$(CENSUS_PYTHON) $(CENSUS_GOLDEN) stimulus --width $(2) --height $(3) --disp $(4) \
		--frames $(6) --seed $(5) \
		--pixels $(CENSUS_BUILD)/$(1)/pixels.hex --cfg $(CENSUS_BUILD)/$(1)/cfg.hex
	$$(call verilator_build,census/$(1)/obj,gsn_census_tb,-Irtl \
		-GIMG_WIDTH=$(2) -GIMG_HEIGHT=$(3) -GNUM_DISP=$(4) $(CENSUS_SOURCES))
	$(CENSUS_BUILD)/$(1)/obj/sim +verilator+rand+reset+2 +verilator+seed+$(5) \
		+pixels=$(CENSUS_BUILD)/$(1)/pixels.hex +cfg=$(CENSUS_BUILD)/$(1)/cfg.hex \
		+log=$(CENSUS_BUILD)/$(1)/sim.log +frames=$(6)
	$(CENSUS_PYTHON) $(CENSUS_GOLDEN) check --width $(2) --height $(3) --disp $(4) \
		--frames $(6) --seed $(5) --log $(CENSUS_BUILD)/$(1)/sim.log

.PHONY: census_unit_$(1)
census_unit_$(1): VERILATOR_OPT := -O1
TESTS += census_unit_$(1)
endef

census_add = $(eval $(call census_case,$(word 1,$(1)),$(word 2,$(1)),$(word 3,$(1)),$(word 4,$(1)),$(word 5,$(1)),$(word 6,$(1))))

$(foreach case,$(CENSUS_CASES),$(call census_add,$(subst :, ,$(case))))
