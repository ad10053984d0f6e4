# Commands of the router and the equivalence checker
# flow.mk and synth.mk come first.

PNR_EXE = $(shell command -v laypnr)
PNR_CORES ?= 2

# The virtual clock of the unit borders follows the clock tree from the
# floorplan on. The flow's own variable for this is not read when the router
# runs as the flow's OPENROAD_EXE, so a hook sets it.
PNR_TOOL_VARS = OPENROAD_EXE=$(PNR_EXE) POST_FLOORPLAN_TCL=$(CURDIR)/tools/pnr_floorplan.tcl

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
@rm -rf $(2)/flow && mkdir -p $(2)/flow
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
