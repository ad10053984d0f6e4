# One top-level case on the synthesized layout-size netlist, in Verilator

# Cells inlined
# The standard cells are replaced by their logic before the build, so that
# Verilator reads plain assigns and registers instead of 387,000 module
# instances. Each gate's assign comes from the primitives of the platform's
# Verilog model and each flip-flop from its dff.v, and every cell kind is
# checked against its Liberty function first. The macros keep their
# simulation models. The reset testbench runs on the result in four states
# before the long build.
GATE_LEVEL_CASE ?= lag_layout_identity
GATE_LEVEL_DIR := $(GATE_DIR)/level
GATE_LEVEL_NETLIST := $(GATE_LEVEL_DIR)/netlist.v
GATE_LEVEL_MODELS = $(addprefix $(GATE_CELL_DIR)/,asap7sc7p5t_AO_RVT_TT_201020.v \
  asap7sc7p5t_INVBUF_RVT_TT_201020.v asap7sc7p5t_OA_RVT_TT_201020.v asap7sc7p5t_SIMPLE_RVT_TT_201020.v dff.v)
GATE_LEVEL_BUILD := gate/level_sim
GATE_LEVEL_WARNINGS := -Wno-fatal -Wno-lint -Wno-style -Wno-UNOPTFLAT -Wno-MULTIDRIVEN -Wno-TIMESCALEMOD

# The compiler's optimizer takes time that grows faster than the size of a
# function, so the code is split into small functions that it can optimize
# in reasonable time. The class header is precompiled once for all files.
GATE_LEVEL_SPLIT := --output-split 20000 --output-split-cfuncs 1000 --verilate-jobs 4

# Threads of the run
# Four threads ran the case about six times as fast on a quiet machine, but
# the testbench then samples the outputs in a race with the design's clock
# edge and drops or doubles words (the RTL shows the same on four threads),
# and on a loaded machine the threads mostly wait for each other. The run
# therefore stays on one thread.
GATE_LEVEL_THREADS ?= 1

# Wall-clock limits of the build and of the run, in seconds, and a progress
# line every so many cycles. The run's output is line-buffered so that the
# progress of a run stopped by its limit is in the log.
GATE_LEVEL_BUILD_LIMIT ?= 3600
GATE_LEVEL_RUN_LIMIT ?= 3600
GATE_LEVEL_PROGRESS ?= 10000

.PHONY: gate-level

# At -O2 the case runs about three times as fast as at -O0, and the small
# functions compile in little more time.
gate-level: VERILATOR_OPT := -O2

# The row events are compared on nets inside the events unit, which the
# netlist does not have, so the case's check of them is turned off here.
gate-level:
	$(gate_netlist_check)
	rm -rf $(GATE_LEVEL_DIR) $(BUILD)/$(GATE_LEVEL_BUILD) $(BUILD)/gate/level_reset
	mkdir -p $(GATE_LEVEL_DIR)
	python3 dv/gate/inline_cells.py --models $(GATE_LEVEL_MODELS) --liberty $(SYNTH_CELL_LIBS) \
	  --netlist $(GATE_NETLIST) --out $(GATE_LEVEL_NETLIST)
	$(call sim_run,gate/level_reset,tb_gate_reset,$(GATE_RESET_SOURCES) $(GATE_LEVEL_NETLIST) -y $(MODELS),)
	$(call expect_line,$(BUILD)/gate/level_reset/run.log,GATE RESET PASS)
	@start=$$(date +%s); \
	timeout $(GATE_LEVEL_BUILD_LIMIT) env $(call verilator_build,$(GATE_LEVEL_BUILD),tb_gsn_top,$(call tb_defines,layout) \
	  -DGSN_NETLIST +incdir+rtl $(GATE_LEVEL_WARNINGS) $(GATE_LEVEL_SPLIT) $(if $(filter-out 1,$(GATE_LEVEL_THREADS)),--threads $(GATE_LEVEL_THREADS)) $(TB_SOURCES) $(GATE_LEVEL_NETLIST) \
	  -y $(MODELS)) || { status=$$?; echo "gate-level: build failed or passed $(GATE_LEVEL_BUILD_LIMIT) s (exit $$status)" >&2; exit 1; }; \
	echo "gate-level: build took $$(( $$(date +%s) - start )) s"
	python3 $(TB_OWN_CASES) $(GATE_LEVEL_CASE) $(GATE_LEVEL_DIR)/case
	echo "check_events 0" >> $(GATE_LEVEL_DIR)/case/case.cfg
	@start=$$(date +%s); status=0; \
	timeout $(GATE_LEVEL_RUN_LIMIT) stdbuf -oL $(BUILD)/$(GATE_LEVEL_BUILD)/sim $(VERILATOR_RUN_FLAGS) +case=$(GATE_LEVEL_DIR)/case \
	  +name=$(GATE_LEVEL_CASE) +progress=$(GATE_LEVEL_PROGRESS) > $(GATE_LEVEL_DIR)/run.log 2>&1 || status=$$?; \
	echo "gate-level: $(GATE_LEVEL_CASE) ran $$(( $$(date +%s) - start )) s, exit $$status"; \
	tail -n 8 $(GATE_LEVEL_DIR)/run.log; \
	if [ $$status = 124 ]; then echo "gate-level: the run passed $(GATE_LEVEL_RUN_LIMIT) s" >&2; exit 1; fi; \
	if [ $$status != 0 ]; then touch $(GATE_LEVEL_DIR)/sim_failed; fi
	python3 dv/tests/cases/check_case.py $(GATE_LEVEL_DIR)/case
	$(call expect_line,$(GATE_LEVEL_DIR)/run.log,TB PASS $(GATE_LEVEL_CASE))
	test ! -e $(GATE_LEVEL_DIR)/sim_failed

# The same case on the RTL with the macro models
# It reads the RAMs through the same models as the netlist, so a failure of
# the netlist alone points at synthesis or at the netlist's simulation.
GATE_LEVEL_RTL_BUILD := gate/level_rtl_sim
GATE_LEVEL_RTL_DIR := $(GATE_DIR)/level_rtl

.PHONY: gate-level-rtl

gate-level-rtl: VERILATOR_OPT := -O1

gate-level-rtl:
	rm -rf $(GATE_LEVEL_RTL_DIR) $(BUILD)/$(GATE_LEVEL_RTL_BUILD)
	mkdir -p $(GATE_LEVEL_RTL_DIR)
	$(call verilator_build,$(GATE_LEVEL_RTL_BUILD),tb_gsn_top,$(call tb_sources,layout) -DGSN_MACROS -y $(MODELS))
	python3 $(TB_OWN_CASES) $(GATE_LEVEL_CASE) $(GATE_LEVEL_RTL_DIR)/case
	@start=$$(date +%s); status=0; \
	timeout $(GATE_LEVEL_RUN_LIMIT) $(BUILD)/$(GATE_LEVEL_RTL_BUILD)/sim $(VERILATOR_RUN_FLAGS) \
	  +case=$(GATE_LEVEL_RTL_DIR)/case +name=$(GATE_LEVEL_CASE) +progress=$(GATE_LEVEL_PROGRESS) \
	  > $(GATE_LEVEL_RTL_DIR)/run.log 2>&1 || status=$$?; \
	echo "gate-level-rtl: $(GATE_LEVEL_CASE) ran $$(( $$(date +%s) - start )) s, exit $$status"; \
	tail -n 3 $(GATE_LEVEL_RTL_DIR)/run.log; \
	if [ $$status != 0 ]; then touch $(GATE_LEVEL_RTL_DIR)/sim_failed; fi
	python3 dv/tests/cases/check_case.py $(GATE_LEVEL_RTL_DIR)/case
	$(call expect_line,$(GATE_LEVEL_RTL_DIR)/run.log,TB PASS $(GATE_LEVEL_CASE))
	test ! -e $(GATE_LEVEL_RTL_DIR)/sim_failed
