# Commands of the synthesis tool and the simulator

SYNTH_TOOL := gatesyn
SIM_TOOL := poppy

MACRO_MODELS := $(sort $(wildcard syn/models/*.v))
MACRO_CELLS := $(notdir $(basename $(filter syn/models/fake%,$(MACRO_MODELS))))

# Elaboration check
# $(call elab_check,TOP,FILE_LIST,DIR)
# The macros stay black boxes. Their models are read as trusted sources, so
# only their ports count.
define elab_check
mkdir -p $(3) && \
$(SYNTH_TOOL) --no-guess --run-record $(3)/elab.run.json \
  lint --top $(1) --rules chip --no-latches --portable --threads $(NPROC) \
  -D GSN_MACROS \
  $(addprefix --ours ,$(MACRO_MODELS)) \
  $(addprefix --blackbox ,$(MACRO_CELLS)) \
  --elab $(3)/elab.v \
  -F $(2) 2>&1 | tee $(3)/elab.log
endef

# Four-state simulation
# $(call sim_run,NAME,TOP,SOURCES,PLUSARGS)
# Sources take the words that simulators share (-F, -y, -D, +incdir+).
define sim_run
mkdir -p $(BUILD)/$(1) && \
$(SIM_TOOL) sim --top $(2) --seed $(SEED) $(CHECKER_LIBRARY) $(3) $(4) 2>&1 | tee $(BUILD)/$(1)/run.log
endef

# SVA twins in the four-state simulator
# $(call sva_run,NAME,TOP,SOURCES,PLUSARGS)
# The same as sim_run, with a failed assertion ending the run with exit 1 and
# the run's end written to a status file.
define sva_run
mkdir -p $(BUILD)/$(1) && \
$(SIM_TOOL) sim --top $(2) --seed $(SEED) --error-exit 1 --status $(BUILD)/$(1)/status --status-ended \
  $(CHECKER_LIBRARY) $(3) $(4) 2>&1 | tee $(BUILD)/$(1)/run.log
endef

.PHONY: tool-versions
tool-versions:
	@$(SYNTH_TOOL) --version | head -n 1
	@laypnr -version 2>&1 | head -n 1
	@$(SIM_TOOL) --version | head -n 1
	@eqcheck --version 2>&1 | head -n 1

.PHONY: tool-check
tool-check:
	@for tool in $(SYNTH_TOOL) $(SIM_TOOL); do \
	  command -v $$tool > /dev/null || { echo "$$tool is not on PATH" >&2; exit 1; }; \
	done
