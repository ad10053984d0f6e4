# Commands of the simulator and the equivalence checker on the synthesized
# layout-size netlist (make synth-layout)
# The Makefile includes this after its synthesis section and dv/top.mk.

EQ_TOOL := eqcheck
GATE_DIR := $(BUILD)/gate
GATE_SYNTH := $(SYNTH_DIR)/layout
GATE_NETLIST := $(GATE_SYNTH)/netlist.v

# Four-state cell models of the platform, sequential tables included
GATE_CELL_DIR = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_CELL_MODELS = $(sort $(wildcard $(GATE_CELL_DIR)/asap7sc7p5t_*_RVT_*.v)) $(GATE_CELL_DIR)/empty.v

# The netlist must exist and be newer than every source it was built from,
# so that a stale netlist never passes for the current RTL.
define gate_netlist_check
@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set" >&2; exit 1; }
@test -f $(GATE_NETLIST) || { echo "$(GATE_NETLIST) is missing: run make synth-layout first" >&2; exit 1; }
@stale=$$(find rtl $(MODELS) syn/gsn.sdc -type f -newer $(GATE_NETLIST) | head -n 1); \
if [ -n "$$stale" ]; then echo "$$stale is newer than $(GATE_NETLIST): run make synth-layout" >&2; exit 1; fi
endef

# Reset from unknown values
# The testbench runs on the RTL first, so that a failure on the netlist alone
# points at synthesis, then on the netlist with the kit's cell models and no
# timing. Both runs start every register and RAM word at x.
GATE_RESET_SOURCES = --timescale 1ns/10ps $(call tb_defines,layout) +incdir+rtl dv/gate/tb_gate_reset.sv

.PHONY: gate-reset eqcheck-synth

gate-reset:
	$(gate_netlist_check)
	rm -rf $(GATE_DIR)/reset_rtl $(GATE_DIR)/reset
	$(call sim_run,gate/reset_rtl,tb_gate_reset,$(GATE_RESET_SOURCES) -DGSN_MACROS -F rtl/gsn.f -y $(MODELS),)
	$(call expect_line,$(GATE_DIR)/reset_rtl/run.log,GATE RESET PASS)
	$(call sim_run,gate/reset,tb_gate_reset,$(GATE_RESET_SOURCES) -nospecify $(GATE_NETLIST) \
	  $(GATE_CELL_MODELS) -y $(MODELS),)
	$(call expect_line,$(GATE_DIR)/reset/run.log,GATE RESET PASS)

# Equivalence of the netlist with the RTL
# The macros are library cells without a function on both sides, so they are
# compared at their pins, and the inner stages of the same synthesis run,
# which name them the same way, guide the search. The
# RTL leaves some values open (x in the findings, such as the census window's
# unused bits and RAM reads past a depth that is not a power of two), so an x
# of the reference may take any value. The checker refuses inputs in its
# working folder, so they sit one folder below.
# Both start from the reset, held for two cycles because most units take it
# through a register of gsn_top. Without it the checker found no relation
# between the registers. Only exit 0 passes: 1 is a difference, 2 no answer
# within the budget.
EQ_DIR := $(BUILD)/eqcheck/synth
EQ_BUDGET ?= 3000
GATE_COMMA := ,
GATE_SPACE := $(GATE_EMPTY) $(GATE_EMPTY)

eqcheck-synth:
	$(gate_netlist_check)
	@test -d $(GATE_SYNTH)/stages || { echo "$(GATE_SYNTH)/stages is missing: run make synth-layout" >&2; exit 1; }
	rm -rf $(EQ_DIR)
	mkdir -p $(EQ_DIR)/in
	$(SYNTH_TOOL) ref --top $(TOP) $(addprefix --lib ,$(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS)) \
	  --findings $(EQ_DIR)/in/findings.txt \
	  -o $(EQ_DIR)/in/ref.v -D GSN_MACROS -F rtl/gsn_pnr.f > $(EQ_DIR)/ref.log 2>&1 || \
	  { tail -n 20 $(EQ_DIR)/ref.log >&2; exit 1; }
	cp $(GATE_NETLIST) $(EQ_DIR)/in/netlist.v
	cp -r $(GATE_SYNTH)/stages $(EQ_DIR)/in/stages
	{ echo "input_paths:"; \
	  echo "  - ['in/ref.v', 'in/ref.v.boxes']"; \
	  echo "  - ['in/netlist.v', 'in/ref.v.boxes']"; \
	  echo "verilog_design1_top: '$(TOP)'"; \
	  echo "verilog_design2_top: '$(TOP)'"; \
	  echo "liberty_files: [$(subst $(GATE_SPACE),$(GATE_COMMA) ,$(strip $(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS)))]"; \
	  echo "mode: replace"; \
	  echo "golden_x: dont_care"; \
	  echo "coarse_cells: true"; \
	  echo "clock: ['clk']"; \
	  echo "reset: {rst_n: 0}"; \
	  echo "reset_cycles: 2"; \
	  echo "hints: ['in/stages']"; \
	  echo "threads: $(NPROC)"; \
	  echo "budget_wall_s: $(EQ_BUDGET)"; \
	  echo "report_json: report.json"; } > $(EQ_DIR)/job.yaml
	cd $(EQ_DIR) && { $(EQ_TOOL) --config job.yaml > eqcheck.log 2>&1; echo $$? > exit.txt; }
	@tail -n 5 $(EQ_DIR)/eqcheck.log
	@status=$$(cat $(EQ_DIR)/exit.txt); \
	if [ "$$status" != 0 ]; then echo "eqcheck-synth: exit $$status, not proven (log in $(EQ_DIR)/eqcheck.log)" >&2; exit 1; fi; \
	echo "eqcheck-synth: the synthesized layout-size netlist is equivalent to the RTL"
