# Commands of the router for the times at the unit borders
# flow.mk and synth.mk come first.

BORDER_PLATFORM = $(FLOW_HOME)/platforms/asap7
BORDER_LEFS = $(BORDER_PLATFORM)/lef/asap7_tech_1x_201209.lef \
  $(BORDER_PLATFORM)/lef/asap7sc7p5t_28_R_1x_220121a.lef \
  $(MACRO_CELLS:%=$(BORDER_PLATFORM)/lef/%.lef)

# $(call border_times,NETLIST,TOP,SDC,TABLE)
# The router reads the netlist of a synthesis that kept the top's units, at
# the slow corner with the synthesis libraries, buffers it before placement
# and writes the table of border nets (tools/border_times.tcl).
define border_times
@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set" >&2; exit 1; }
@test -n "$(PNR_EXE)" || { echo "laypnr is not on PATH" >&2; exit 1; }
@test -f $(1) || { echo "$(1) is missing" >&2; exit 1; }
@echo "border times of $(2), log in $(basename $(4)).log"
@rm -f $(4)
@GSN_BORDER_LEFS='$(BORDER_LEFS)' GSN_BORDER_LIBS='$(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS)' \
  GSN_BORDER_NETLIST=$(1) GSN_BORDER_TOP=$(2) GSN_BORDER_SDC=$(3) \
  GSN_BORDER_DONT_USE='$(SYNTH_DONT_USE)' GSN_BORDER_OUT=$(4).part \
  $(PNR_EXE) -no_init -no_splash -threads $(PNR_CORES) -exit tools/border_times.tcl \
  > $(basename $(4)).log 2>&1 || \
  { rm -f $(4).part; tail -n 20 $(basename $(4)).log >&2; echo "$(2): border times failed, log in $(basename $(4)).log" >&2; exit 1; }
@mv $(4).part $(4)
endef

# $(call unit_ports,NETLIST,UNIT,SDC,TABLE,OUT)
# The router reads one unit's netlist with its layout constraints and the
# budgets of TABLE, buffers it before placement and writes the worst setup
# slack through every port bit (tools/unit_ports.tcl).
define unit_ports
@test -n "$(PNR_EXE)" || { echo "laypnr is not on PATH" >&2; exit 1; }
@test -f $(1) || { echo "$(1) is missing" >&2; exit 1; }
@rm -f $(5)
@GSN_PORTS_LEFS='$(BORDER_LEFS)' GSN_PORTS_LIBS='$(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS)' \
  GSN_PORTS_NETLIST=$(1) GSN_PORTS_TOP=$(2) GSN_PORTS_SDC=$(3) GSN_BORDER_BUDGETS=$(4) \
  GSN_PORTS_DONT_USE='$(SYNTH_DONT_USE)' GSN_PORTS_OUT=$(5).part \
  $(PNR_EXE) -no_init -no_splash -threads 1 -exit tools/unit_ports.tcl \
  > $(basename $(5)).log 2>&1 || \
  { rm -f $(5).part; tail -n 20 $(basename $(5)).log >&2; echo "$(2): port slacks failed, log in $(basename $(5)).log" >&2; exit 1; }
@mv $(5).part $(5)
endef

# $(call layout_ports,UNIT,DIR)
# The router loads the unit's finished layout with the SDC that the flow wrote
# and the extracted parasitics, and writes the worst setup slack at WC through
# every port bit to DIR/layout_ports.tsv (tools/layout_ports.tcl).
define layout_ports
@test -n "$(PNR_EXE)" || { echo "laypnr is not on PATH" >&2; exit 1; }
@test -f $(2)/flow/results/asap7/$(1)/base/6_final.odb || { echo "$(1): no finished layout in $(2)/flow" >&2; exit 1; }
@rm -f $(2)/layout_ports.tsv
@$(PNR_FLOW) GSN_PORTS_OUT=$(abspath $(2))/layout_ports.tsv.part \
  run RUN_SCRIPT=$(CURDIR)/tools/layout_ports.tcl > $(abspath $(2))/layout_ports.log 2>&1 || \
  { rm -f $(2)/layout_ports.tsv.part; tail -n 20 $(abspath $(2))/layout_ports.log >&2; \
    echo "$(1): layout port slacks failed, log in $(2)/layout_ports.log" >&2; exit 1; }
@mv $(2)/layout_ports.tsv.part $(2)/layout_ports.tsv
endef
