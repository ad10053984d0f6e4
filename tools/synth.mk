# Commands of the synthesis tool for synthesis at the slow corner
# flow.mk comes first, for SYNTH_TOOL and MACRO_CELLS.

# Libraries
# The slow corner of the ASAP7 platform with RVT cells, as the layout flow
# takes it. The macros have one typical corner only, and their Liberty (in ns)
# is read after the cells, whose first file sets the units (ps).
SYNTH_LIB_DIR = $(FLOW_HOME)/platforms/asap7/lib/NLDM
SYNTH_CELL_LIBS = $(addprefix $(SYNTH_LIB_DIR)/asap7sc7p5t_, \
  AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz \
  OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib \
  SIMPLE_RVT_SS_nldm_211120.lib.gz)
SYNTH_MACRO_LIBS = $(MACRO_CELLS:%=$(SYNTH_LIB_DIR)/%.lib)

# The platform's own list: cells too small to route well, scan flops and
# clock gates.
SYNTH_DONT_USE := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

# $(call synth_run,TOP,FILE_LIST,SDC,DIR[,STAGES[,INSTANCES]])
# STAGES, when given, is the folder of the inner stages for the equivalence
# checker. INSTANCES of the top keep their hierarchy and the ports of their
# text, and the netlist is then written with them.
define synth_run
@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set" >&2; exit 1; }
@echo "synthesis of $(1) from $(2), log in $(4)/synth.log"
@rm -rf $(4) && mkdir -p $(4)
@$(SYNTH_TOOL) --run-record $(4)/run.json tools/synth.tcl \
  top=$(1) list=$(2) sdc=$(3) out=$(4) threads=$(NPROC) \
  defines=GSN_MACROS reset=rst_n \
  'libs=$(SYNTH_CELL_LIBS)' 'macro_libs=$(SYNTH_MACRO_LIBS)' \
  'dont_use=$(SYNTH_DONT_USE)' $(if $(5),stages=$(5)) $(if $(6),'keep=$(6)') \
  $(if $(GSN_UNIT_BUDGETS),sdc_dir=$(dir $(GSN_UNIT_BUDGETS))) > $(4)/synth.log 2>&1 || \
  { tail -n 30 $(4)/synth.log >&2; echo "$(1): synthesis failed, log in $(4)/synth.log" >&2; exit 1; }
endef

# $(call synth_report,TABLE,DIRS[,MARGIN])
# Prints a line per run and writes them to TABLE. A missed clock, or a run
# whose result cannot be read, fails; a missed run also shows its worst paths.
# MARGIN is the ps that the constraints held back, which count as slack.
define synth_report
@python3 tools/synth_report.py --out $(1) --macros '$(MACRO_CELLS)' $(if $(3),--margin $(3)) $(2)
endef

# Worst slack and port slacks of unit runs, for the border rounds
SYNTH_UNIT_SLACKS = python3 tools/unit_slacks.py
