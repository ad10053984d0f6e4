# Commands for timing gsn_top whole from the unit layouts
# flow.mk, synth.mk and pnr.mk come first.

# $(call pnr_top_netlist,TOP,FILE_LIST,SDC,UNITS,DIR)
# The top at the slow corner with every unit a black box, in DIR/synth. A box
# that is given parameters is written as UNIT__HASH, because the timer refuses
# parameters on an instance, and the timing script maps it back to UNIT.
define pnr_top_netlist
@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set" >&2; exit 1; }
@echo "netlist of $(1) with its units as black boxes, log in $(5)/synth/synth.log"
@rm -rf $(5) && mkdir -p $(5)/synth $(5)/flow
@$(SYNTH_TOOL) --top $(1) $(addprefix --lib ,$(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS)) \
  $(foreach pattern,$(SYNTH_DONT_USE),--dont-use '$(pattern)') --threads $(NPROC) \
  --same-polarity --reset rst_n --sdc $(3) -D GSN_MACROS $(addprefix --blackbox ,$(4)) \
  --boxes-by-parameters -F $(2) -o $(5)/synth/netlist.v > $(5)/synth/synth.log 2>&1 || \
  { tail -n 30 $(5)/synth/synth.log >&2; echo "$(1): synthesis failed, log in $(5)/synth/synth.log" >&2; exit 1; }
endef

# $(call pnr_top_timing,TOP,SDC,DIR[,STANDINS])
# The router's timer under the flow's run target, so that both corners read
# the Liberty files of the unit layouts. STANDINS=1 lets a unit without a
# layout be timed from its synthesized netlist, for development only.
define pnr_top_timing
@echo "timing of $(1) from the unit layouts, log in $(3)/timing.log"
@$(call PNR_FLOW,$(1),$(3)) GSN_TOP_NETLIST=$(abspath $(3))/synth/netlist.v \
  GSN_TOP_UNITS=$(abspath $(PNR_DIR)) GSN_TOP_SDC=$(abspath $(2)) GSN_TOP_OUT=$(abspath $(3)) \
  GSN_TOP_STANDINS=$(if $(4),1,0) run RUN_SCRIPT=$(CURDIR)/tools/pnr_top_timing.tcl \
  > $(abspath $(3))/timing.log 2>&1 || \
  { tail -n 20 $(abspath $(3))/timing.log >&2; echo "$(1): timing failed, log in $(3)/timing.log" >&2; exit 1; }
endef

# $(call pnr_top_check,DIR)
# The latency that balances the units' clocks, the worst setup and hold slack
# at both corners over all paths, over those that cross a unit border and over
# those at the chip's pins, and the borders that the worst paths cross, in
# DIR/timing.txt. A negative slack, a missing report or a line that it cannot
# read fails.
define pnr_top_check
@python3 tools/pnr_top_check.py $(1)
endef
