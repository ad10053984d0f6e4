# Commands of the router and the equivalence checker
# flow.mk and synth.mk come first.

PNR_EXE = $(shell command -v laypnr)
PNR_CORES ?= 2

# The port delays of a unit count from a clock pin of the unit. A hook after
# the clock tree moves that pin to the one the tree reaches last and repairs
# timing again.
PNR_TOOL_VARS = OPENROAD_EXE=$(PNR_EXE) POST_CTS_TCL=$(CURDIR)/tools/pnr_cts.tcl

PNR_FLOW = cd $(2)/flow && env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL \
  make -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/pnr/config.mk \
  GSN_UNIT=$(1) GSN_UNIT_DIR=$(abspath $(2)) WORK_HOME=$(abspath $(2))/flow \
  NUM_CORES=$(PNR_CORES) $(PNR_TOOL_VARS)

# $(call pnr_run,UNIT,DIR)
# The stock flow in DIR/flow, from the netlist in DIR/synth. The calling
# make's flags are kept from it, since its variables mean other things there.
define pnr_run
@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set" >&2; exit 1; }
@test -n "$(PNR_EXE)" || { echo "laypnr is not on PATH" >&2; exit 1; }
@echo "layout of $(1), log in $(2)/flow.log"
@rm -rf $(2)/flow $(2)/timing.txt $(2)/eq && mkdir -p $(2)/flow
@$(PNR_FLOW) finish > $(abspath $(2))/flow.log 2>&1 || \
  { tail -n 30 $(abspath $(2))/flow.log >&2; echo "$(1): layout failed, log in $(2)/flow.log" >&2; exit 1; }
endef

# $(call pnr_report,UNIT,DIR)
# Worst slack of each path group at both corners, in DIR/timing.txt
define pnr_report
@rm -f $(2)/timing.txt
@$(PNR_FLOW) GSN_TIMING_REPORT=$(abspath $(2))/timing.txt \
  run RUN_SCRIPT=$(CURDIR)/tools/pnr_report.tcl > $(abspath $(2))/report.log 2>&1 || \
  { tail -n 20 $(abspath $(2))/report.log >&2; echo "$(1): timing report failed, log in $(2)/report.log" >&2; exit 1; }
endef

# $(call pnr_check,TABLE,DIRS)
# A missing report or section, an unparsed line, a DRC violation, an
# unrouted net or a negative slack fails.
define pnr_check
@python3 tools/pnr_check.py --out $(1) $(2)
endef

# Equivalence of a routed netlist with the RTL
# The reference is the RTL at the layout size as word-level cells, with the
# macros as black boxes, so that they are compared at their pins. The stages
# of the unit's synthesis guide the search. The checker refuses inputs in
# its own folder and paths through links, so it runs in DIR/eq with its
# inputs copied to DIR/eq/in. Only its exit code 0 passes: "not equivalent",
# "no answer" (the budget spent or a stop) and a refused job all fail.
EQCHECK_TOOL := eqcheck
EQCHECK_BUDGET_S ?= 1800
EQCHECK_THREADS ?= 2

# $(call eqcheck_run,UNIT,FILE_LIST,DIR)
define eqcheck_run
@command -v $(EQCHECK_TOOL) > /dev/null || { echo "$(EQCHECK_TOOL) is not on PATH" >&2; exit 1; }
@test -f $(3)/flow/results/asap7/$(1)/base/6_final.v || { echo "$(1): no routed netlist in $(3)/flow" >&2; exit 1; }
@test -d $(3)/synth/stages || { echo "$(1): no synthesis stages in $(3)/synth" >&2; exit 1; }
@echo "equivalence of $(1), log in $(3)/eq/eqcheck.log"
@rm -rf $(3)/eq && mkdir -p $(3)/eq/in
@$(SYNTH_TOOL) ref --top $(1) $(addprefix --lib ,$(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS)) \
  $(addprefix --blackbox ,$(MACRO_CELLS)) -D GSN_MACROS -F $(2) \
  -o $(3)/eq/in/ref.v --findings $(3)/eq/in/findings.txt > $(3)/eq/ref.log 2>&1 || \
  { tail -n 20 $(3)/eq/ref.log >&2; echo "$(1): reference failed, log in $(3)/eq/ref.log" >&2; exit 1; }
@cp $(3)/flow/results/asap7/$(1)/base/6_final.v $(3)/eq/in/net.v
@cp -r $(3)/synth/stages $(3)/eq/in/stages
@python3 tools/eqcheck_job.py --top $(1) --budget $(EQCHECK_BUDGET_S) --threads $(EQCHECK_THREADS) \
  --findings $(3)/eq/in/findings.txt $(addprefix --lib ,$(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS)) \
  > $(3)/eq/job.yaml
@cd $(3)/eq && $(EQCHECK_TOOL) --config job.yaml > eqcheck.log 2>&1; status=$$?; \
  tail -n 5 eqcheck.log; \
  case $$status in \
    0) echo "$(1): equivalent" ;; \
    1) echo "$(1): NOT equivalent, log in $(3)/eq/eqcheck.log" >&2; exit 1 ;; \
    2) echo "$(1): no answer within $(EQCHECK_BUDGET_S) s or stopped, log in $(3)/eq/eqcheck.log" >&2; exit 1 ;; \
    *) echo "$(1): the check could not run (exit $$status), log in $(3)/eq/eqcheck.log" >&2; exit 1 ;; \
  esac
endef
