# One top-level case on the synthesized layout-size netlist, in Verilator

# The netlist runs with the platform's two-state cell models. The gates come
# from its Verilog models and the flip-flops from dff.v, its replacement of
# the sequential tables that Verilator does not take. The macros take their
# simulation models.
GATE_LEVEL_CASE ?= lag_layout_identity
GATE_LEVEL_DIR := $(GATE_DIR)/level
GATE_LEVEL_CELLS = $(addprefix $(GATE_CELL_DIR)/,asap7sc7p5t_AO_RVT_TT_201020.v \
  asap7sc7p5t_INVBUF_RVT_TT_201020.v asap7sc7p5t_OA_RVT_TT_201020.v asap7sc7p5t_SIMPLE_RVT_TT_201020.v dff.v)
GATE_LEVEL_BUILD := gate/level_sim
GATE_LEVEL_WARNINGS := -Wno-fatal -Wno-lint -Wno-style -Wno-UNOPTFLAT -Wno-MULTIDRIVEN -Wno-TIMESCALEMOD \
  -Wno-SPECIFYIGN

.PHONY: gate-level

# The C++ of some 400,000 cell instances compiles for long at -O2.
gate-level: VERILATOR_OPT := -O1

gate-level:
	$(gate_netlist_check)
	rm -rf $(GATE_LEVEL_DIR) $(BUILD)/$(GATE_LEVEL_BUILD)
	mkdir -p $(GATE_LEVEL_DIR)
	@start=$$(date +%s); \
	$(call verilator_build,$(GATE_LEVEL_BUILD),tb_gsn_top,$(call tb_defines,layout) -DGSN_NETLIST +incdir+rtl \
	  $(GATE_LEVEL_WARNINGS) $(TB_SOURCES) $(GATE_NETLIST) $(GATE_LEVEL_CELLS) -y $(MODELS)); \
	echo "gate-level: build took $$(( $$(date +%s) - start )) s"
	python3 $(TB_OWN_CASES) $(GATE_LEVEL_CASE) $(GATE_LEVEL_DIR)/case
	@start=$$(date +%s); \
	$(BUILD)/$(GATE_LEVEL_BUILD)/sim $(VERILATOR_RUN_FLAGS) +case=$(GATE_LEVEL_DIR)/case +name=$(GATE_LEVEL_CASE) \
	  > $(GATE_LEVEL_DIR)/run.log 2>&1 || touch $(GATE_LEVEL_DIR)/sim_failed; \
	echo "gate-level: $(GATE_LEVEL_CASE) ran $$(( $$(date +%s) - start )) s"; \
	tail -n 8 $(GATE_LEVEL_DIR)/run.log
	python3 dv/tests/cases/check_case.py $(GATE_LEVEL_DIR)/case
	$(call expect_line,$(GATE_LEVEL_DIR)/run.log,TB PASS $(GATE_LEVEL_CASE))
	test ! -e $(GATE_LEVEL_DIR)/sim_failed
