# One top-level case on the synthesized layout-size netlist, in Verilator

# Yosys reads the cells' functions from the platform's Liberty, the same
# libraries synthesis mapped to, and writes the netlist flat, so that
# Verilator sees gates and flip-flops rather than some 400,000 cell
# instances. The macros stay black boxes there and take their simulation
# models in the build.
GATE_LEVEL_CASE ?= lag_layout_identity
GATE_LEVEL_DIR := $(GATE_DIR)/level
GATE_FLAT := $(GATE_LEVEL_DIR)/flat.v
GATE_LEVEL_BUILD := gate/level_sim
GATE_LEVEL_WARNINGS := -Wno-fatal -Wno-lint -Wno-style -Wno-UNOPTFLAT -Wno-MULTIDRIVEN

.PHONY: gate-level

gate-level:
	$(gate_netlist_check)
	rm -rf $(GATE_LEVEL_DIR) $(BUILD)/$(GATE_LEVEL_BUILD)
	mkdir -p $(GATE_LEVEL_DIR)
	TMPDIR=/tmp yosys -q -l $(GATE_LEVEL_DIR)/flatten.log \
	  -p 'read_liberty -ignore_miss_func $(SYNTH_CELL_LIBS)' \
	  -p 'read_liberty -lib $(SYNTH_MACRO_LIBS)' \
	  -p 'read_verilog $(GATE_NETLIST)' \
	  -p 'hierarchy -check -top $(TOP)' \
	  -p 'flatten' \
	  -p 'opt_clean' \
	  -p 'tee -o $(GATE_LEVEL_DIR)/stat.txt stat' \
	  -p 'write_verilog -noattr $(GATE_FLAT)'
	@start=$$(date +%s); \
	$(call verilator_build,$(GATE_LEVEL_BUILD),tb_gsn_top,$(call tb_defines,layout) -DGSN_NETLIST +incdir+rtl \
	  $(GATE_LEVEL_WARNINGS) $(TB_SOURCES) $(GATE_FLAT) -y $(MODELS)); \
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
