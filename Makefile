# Gossan-SGM build, lint and tests

SHELL := /bin/bash
.SHELLFLAGS := -eu -o pipefail -c
.DELETE_ON_ERROR:
.SUFFIXES:
MAKEFLAGS += --no-builtin-rules
.DEFAULT_GOAL := help

BUILD := build
NPROC := $(shell nproc)
SEED ?= 1
TOP := gsn_top

# Sources
# Both simulators look up a checker that another checker places in
# dv/checkers by its module name, so a unit's file list needs only the
# checkers it binds.
MODELS := syn/models
CHECKERS := $(sort $(wildcard dv/checkers/*_checker.sv)) dv/checkers/gsn_binds.sv
CHECKER_LIBRARY := -y dv/checkers
WAIVERS := rtl/lint.vlt

include tools/flow.mk
include tools/synth.mk
include tools/pnr.mk
include tools/border.mk

# Verilator
VERILATOR := verilator
VERILATOR_LANGUAGE := --default-language 1364-2005 +1800-2017ext+sv
# C++ optimization: a build whose tests run for seconds compiles faster at -O1
# than its tests lose by it (VERILATOR_OPT set for that build). The level goes
# to the code that runs every cycle and to the run-time library. The code that
# runs once (constructors, initial blocks and the table of coverage points)
# stays at Verilator's -O0, because one function of it takes minutes at -O1
# in a coverage build.
VERILATOR_OPT ?= -O2
VERILATOR_BUILD_FLAGS = --cc --exe --main --timing --assert -O3 --x-assign unique --x-initial unique \
  $(VERILATOR_LANGUAGE) $(WAIVERS) $(CHECKER_LIBRARY)
VERILATOR_RUN_FLAGS = +verilator+seed+$(SEED) +verilator+rand+reset+2

# Coverage
# With COVERAGE=1 the builds named by COVERAGE_BUILDS count lines, branches and
# the cover points of the checkers, and every run of them writes its own file to
# COVERAGE_DATA (see dv/verilator_build.sh). make coverage merges them. These
# are the top-level builds of the error, control and corner cases and the unit
# builds of the units whose error and corner paths the top level reaches least,
# among them the refinement build whose frames take every vote slot.
# The other builds stay plain, because the instrumentation costs a build 70%
# more compile time at 64 columns and 120% more at 1920. Their RTL runs
# instrumented in the builds above, and the merged report was the same with and
# without the data of the proof-size, quality, stub-datapath, gsn_top unit and
# rectifier rate builds, so those are plain too.
# A change of COVERAGE rebuilds the shared builds, through COVERAGE_STAMP.
COVERAGE ?= 0
COVERAGE_BUILDS := tb_sim_small tb_sim_odd tb_sim_short tb_sim_tall \
  rect/sampler_% rect/unit_% rect/pair% rect/ahead_% rect/floor_% dma_% cost_temporal_% ram_macros \
  refine/w16_h19
COVERAGE_FLAGS := --coverage-line --coverage-user
COVERAGE_DIR := $(BUILD)/coverage
COVERAGE_DATA := $(COVERAGE_DIR)/data
COVERAGE_STAMP := $(BUILD)/coverage_setting.txt
unexport GSN_COVERAGE_DATA GSN_COVERAGE_BUILDS GSN_COVERAGE_FLAGS GSN_BUILD_ROOT GSN_O0_BUILDS
$(shell mkdir -p $(BUILD) && { echo $(COVERAGE) | cmp -s - $(COVERAGE_STAMP) || echo $(COVERAGE) > $(COVERAGE_STAMP); })

# Builds go through dv/verilator_build.sh, which compiles the C++ under this
# make's job server, copies in the run-time library from VERILATOR_RUNTIME, or
# its twin for coverage builds, and keeps only the binary. The library is
# built once per test run.
VERILATOR_SCRIPT := dv/verilator_build.sh
VERILATOR_RUNTIME ?= $(BUILD)/verilator_runtime

$(VERILATOR_RUNTIME)/flags.txt: $(VERILATOR_SCRIPT)
	MAKE="$(MAKE)" VERILATOR="$(VERILATOR)" VERILATOR_OPT="$(VERILATOR_OPT)" bash $(VERILATOR_SCRIPT) \
	  --runtime $(VERILATOR_RUNTIME) \
	  -- $(VERILATOR_BUILD_FLAGS)

$(VERILATOR_RUNTIME)_coverage/flags.txt: $(VERILATOR_SCRIPT)
	MAKE="$(MAKE)" VERILATOR="$(VERILATOR)" VERILATOR_OPT="$(VERILATOR_OPT)" bash $(VERILATOR_SCRIPT) \
	  --runtime $(VERILATOR_RUNTIME)_coverage \
	  -- $(VERILATOR_BUILD_FLAGS) $(COVERAGE_FLAGS)

# $(call verilator_build,NAME,TOP,SOURCES)
# The script picks the coverage builds itself, because some callers name the
# build by $@, which is only known when the recipe runs. It also compiles the
# builds of VERILATOR_O0_BUILDS at -O0, because some unit makefiles expand this
# call when they are read, before a target's own VERILATOR_OPT is known.
# These are unit tests that build their own testbench and run it for about a
# second. The run-time library stays at VERILATOR_OPT, because it is copied in.
# A DMA build took a third of its -O2 time. The refinement builds are left at
# -O2, because their cases ran four to seven times slower at -O0, which cost
# more than the build saved.
VERILATOR_O0_BUILDS := dma_write dma_read ram_macros ram_behav ram_collision cost_temporal_%
verilator_build = MAKE="$(MAKE)" VERILATOR="$(VERILATOR)" VERILATOR_OPT="$(VERILATOR_OPT)" \
  GSN_BUILD_ROOT="$(BUILD)" GSN_O0_BUILDS="$(VERILATOR_O0_BUILDS)" \
  $(if $(filter 1,$(COVERAGE)),GSN_COVERAGE_BUILDS="$(COVERAGE_BUILDS)" \
  GSN_COVERAGE_FLAGS="$(COVERAGE_FLAGS)" GSN_COVERAGE_DATA="$(abspath $(COVERAGE_DATA))") \
  bash $(VERILATOR_SCRIPT) $(BUILD)/$(1) $(2) $(VERILATOR_RUNTIME) -- $(VERILATOR_BUILD_FLAGS) $(3)

# $(call verilator_run,NAME,PLUSARGS)
verilator_run = $(BUILD)/$(1)/sim $(VERILATOR_RUN_FLAGS) $(2) 2>&1 | tee $(BUILD)/$(1)/run.log

# $(call expect_line,LOG,TEXT)
expect_line = grep -qF -- '$(2)' $(1) || { echo "$(1) has no line with '$(2)'" >&2; exit 1; }

# slang
# Its waivers, each below its reason:
# Unused nets, ports and parameters are left to Verilator, which takes a
# waiver for one signal in lint.vlt. slang can only waive a rule everywhere.
# Plain parameters are signed integers, so every compare of a register with
# one, and every sized localparam set from one, would be flagged. Verilator
# checks the widths of both.
# Operands of unlike widths are extended to the width of their expression,
# which Verilator checks where the result is assigned.
SLANG := slang
SLANG_WAIVERS := -Wno-unused -Wunused-def -Wno-sign-compare -Wno-sign-conversion \
  -Wno-arith-op-mismatch
SLANG_KEYWORDS := 1364-2005+$(CURDIR)/rtl/*.v,$(CURDIR)/rtl/*.vh,$(CURDIR)/$(MODELS)/*.v
SLANG_FLAGS := --std 1800-2017 --map-keyword-version '$(SLANG_KEYWORDS)' \
  -Weverything -Werror $(SLANG_WAIVERS) -q

.PHONY: help all lint lint-sources test coverage elab formal formal-long formal-sva mutants synth synth-units \
  synth-unit-list synth-layout \
  pnr pnr-check eqcheck clean

help:
	@echo "make lint      Verilator and slang on the full, layout and proof builds"
	@echo "make test      every test of TESTS but the release tests (ONLY=patterns picks any, SEED=n,"
	@echo "               COVERAGE=1 for coverage-instrumented builds)"
	@echo "make test-long the release tests of dv/release_tests.mk"
	@echo "make coverage  line, branch and cover-point report of the last make test COVERAGE=1"
	@echo "make elab      synthesis elaboration check at full size with macros"
	@echo "make synth     synthesis at full size with macros, slow corner"
	@echo "make synth-units, synth-layout   each unit alone at full size; the layout size"
	@echo "make border-budgets, border-check   the unit border budgets from a flat run at the layout"
	@echo "               size into syn/border_budgets.tsv; the committed table against a fresh run"
	@echo "make gate-reset, gate-level, gate-level-rtl, eqcheck-synth   the layout-size netlist from unknown values,"
	@echo "               one top-level case on it and on the RTL with the macro models, and its equivalence with the RTL"
	@echo "make all       lint, test and elab"
	@echo "make pnr       layout of every unit at the layout size (PNR_UNITS=names picks units)"
	@echo "make pnr-check the table of the unit layouts; fails on a miss or a report it cannot read"
	@echo "make pnr-top-timing   gsn_top timed whole from the unit layouts; pnr-top-timing-dev lets"
	@echo "               synthesized netlists stand in for missing layouts and never passes"
	@echo "make eqcheck   equivalence of each routed unit netlist with the RTL"
	@echo "make formal, formal-long, formal-sva, mutants, clean"

all: lint test elab

# Lint
# A build is full, pnr or proof, with _macros for the macro bodies.
LINT_DIR := $(BUILD)/lint
LINT_BUILDS := full full_macros pnr_macros proof
lint_list = rtl/gsn_$(firstword $(subst _, ,$(1))).f
lint_macros = $(if $(findstring _macros,$(1)),-DGSN_MACROS -y $(MODELS))

lint: lint-sources $(addprefix lint-verilator-,$(LINT_BUILDS)) $(addprefix lint-slang-,$(LINT_BUILDS))

# Every RTL file is in gsn.f, and every file there is in rtl/
lint-sources:
	@listed=$$(grep -v -e '^//' -e '^[+-]' -e '^ *$$' rtl/gsn.f | sort); \
	present=$$(cd rtl && ls *.v | sort); \
	if [ "$$listed" != "$$present" ]; then \
	  echo "rtl/gsn.f does not list exactly the files of rtl/ (< listed, > present)" >&2; \
	  diff <(echo "$$listed") <(echo "$$present") >&2; \
	  exit 1; \
	fi

lint-verilator-%:
	@mkdir -p $(LINT_DIR)
	$(VERILATOR) --lint-only -Wall $(VERILATOR_LANGUAGE) $(WAIVERS) $(call lint_macros,$*) \
	  -F $(call lint_list,$*) --top-module $(TOP) 2>&1 | tee $(LINT_DIR)/verilator_$*.log

lint-slang-%:
	@mkdir -p $(LINT_DIR)
	$(SLANG) $(SLANG_FLAGS) $(call lint_macros,$*) \
	  -F $(call lint_list,$*) --top $(TOP) 2>&1 | tee $(LINT_DIR)/slang_$*.log

# Elaboration
elab:
	$(call elab_check,$(TOP),rtl/gsn_full.f,$(BUILD)/elab)

# Tests
# Every dv/unit/*/unit.mk and dv/top.mk adds its test targets to TESTS, and
# may add to TEST_BUILDS what several of its tests share. A test target exits
# 0 when the test passes and keeps its files in $(BUILD)/<test name>.
TESTS :=
TEST_BUILDS :=
KNOWN_FAILING :=
RELEASE_TESTS :=
-include dv/known_issues.mk
-include dv/release_tests.mk
-include dv/model/unit.mk
-include $(sort $(wildcard dv/unit/*/unit.mk))
-include dv/top.mk
-include dv/top_quality.mk

# The gsn_top unit cases run for one or two seconds each, so their builds
# take -O1.
$(BUILD)/top/%/sim: VERILATOR_OPT := -O1

.PHONY: $(TESTS)

TEST_DIR := $(BUILD)/tests
TEST_TIMEOUT ?= 600
BUILD_TIMEOUT ?= 1800
# make test runs every test but those of RELEASE_TESTS, which make test-long
# runs before a release. ONLY picks from both.
SUITE ?= ci
SUITE_TESTS := $(if $(filter long,$(SUITE)),$(filter $(RELEASE_TESTS),$(TESTS)),$(filter-out $(RELEASE_TESTS),$(TESTS)))
SELECTED_TESTS := $(if $(ONLY),$(filter $(ONLY),$(TESTS)),$(SUITE_TESTS))

# A test needs TEST_NEEDS_<name> when its makefile sets it, and otherwise the
# shared builds of its unit, which sit in $(BUILD)/<first word of its name>.
test_needs = $(if $(filter undefined,$(origin TEST_NEEDS_$(1))), \
  $(filter $(BUILD)/$(firstword $(subst _, ,$(1)))/%,$(TEST_BUILDS)),$(TEST_NEEDS_$(1)))
SELECTED_BUILDS := $(sort $(foreach name,$(SELECTED_TESTS),$(call test_needs,$(name))))
$(foreach build,$(filter %/sim,$(TEST_BUILDS)),$(if $(filter $(COVERAGE_BUILDS),$(patsubst \
  $(BUILD)/%/sim,%,$(build))),$(eval $(build): $(COVERAGE_STAMP))))

# Start order
# The tests on the 1920-column builds run for minutes, so they and their builds
# go to a make of their own, which starts at once and runs them in the order of
# TEST_FIRST, longest first. A second make runs the rest at the same time, and
# both take their jobs from this make's job server. One make going through its
# targets in order would start the later builds first whenever it waits for a
# job, and the long tests would start last.
TEST_FIRST_BUILDS := $(BUILD)/tb_sim_lag/sim $(BUILD)/tb_sim_band/sim $(BUILD)/tb_sim_full/sim \
  $(BUILD)/pace/sim
TEST_FIRST := tb_lag_shift_down_future tb_seam_down4_no_blank tb_lag_band_step_future \
  tb_seam_down5_p6666 tb_lag_identity_slow tb_seam_future tb_lag_split_future tb_lag_stall_future \
  tb_lag_shift_up_future tb_temporal_seam_future tb_seam_period_change tb_seam_short_blank_future \
  tb_lag_reach_step2 tb_lag_line1_gap tb_lag_identity tb_full_width_future tb_full_width \
  pace_down4_seam pace_down4_seam_p6666 pace_identity_p6600 pace_stall_p6600 pace_identity_p3968 \
  pace_identity_rows pace_identity_gap49 pace_up4 pace_split pace_stall pace_stall_rows
LONG_TESTS := $(foreach name,$(SELECTED_TESTS),$(if $(filter $(TEST_FIRST_BUILDS),$(call test_needs,$(name))),$(name)))
SHORT_TESTS := $(filter-out $(LONG_TESTS),$(SELECTED_TESTS))
ORDERED_LONG_TESTS := $(foreach name,$(TEST_FIRST),$(filter $(name),$(LONG_TESTS))) \
  $(filter-out $(TEST_FIRST),$(LONG_TESTS))

# No build may be needed by both makes, or both would build it.
TEST_BOTH_BUILDS := $(filter $(sort $(foreach name,$(LONG_TESTS),$(call test_needs,$(name)))), \
  $(sort $(foreach name,$(SHORT_TESTS),$(call test_needs,$(name)))))
ifneq ($(strip $(TEST_BOTH_BUILDS)),)
$(error Builds needed by long and short tests alike: $(TEST_BOTH_BUILDS))
endif

# Shared builds
# Every shared build runs once, from this make, before the tests that need it
# and while other tests run. Its output goes to its own log, and a test whose
# build failed fails without running. The tests take the shared builds as they
# are (-o), so none is built twice.
TEST_BUILD_DIR := $(TEST_DIR)/builds
build_name = $(subst /,.,$(patsubst $(BUILD)/%,%,$(1)))
build_stamp = $(TEST_BUILD_DIR)/$(call build_name,$(1)).status
build_log = $(TEST_BUILD_DIR)/$(call build_name,$(1)).log

# $(call test_build_rule,BUILD)
define test_build_rule
$(call build_stamp,$(1)):
	@echo "build $(1)"
	@TIMEFORMAT='%R %U %S'; \
	if { time timeout $(BUILD_TIMEOUT) $$(MAKE) --no-print-directory $(1) > $(call build_log,$(1)) 2>&1; } \
	  2> $(patsubst %.status,%.time,$(call build_stamp,$(1))); then \
	  echo pass > $$@; \
	else \
	  status=$$$$?; echo fail > $$@; \
	  if [ $$$$status -eq 124 ]; then echo "timed out after $(BUILD_TIMEOUT) s" >> $(call build_log,$(1)); fi; \
	fi
endef

# The run-time library is built before any test starts, so that the first
# builds find it and the start order above holds. It is only a saving, so a
# failure here makes every build compile its own and fails nothing.
$(TEST_BUILD_DIR)/runtime.status:
	@mkdir -p $(TEST_BUILD_DIR)
	@if $(MAKE) --no-print-directory $(VERILATOR_RUNTIME)/flags.txt \
	  $(if $(filter 1,$(COVERAGE)),$(VERILATOR_RUNTIME)_coverage/flags.txt) > $(TEST_BUILD_DIR)/runtime.log 2>&1; then \
	  echo pass > $@; \
	else \
	  echo fail > $@; rm -rf $(VERILATOR_RUNTIME) $(VERILATOR_RUNTIME)_coverage; \
	  echo "Verilator's run-time library did not build, so every build compiles its own," \
	    "log in $(TEST_BUILD_DIR)/runtime.log"; \
	fi

$(foreach build,$(SELECTED_BUILDS),$(eval $(call test_build_rule,$(build))))
$(foreach name,$(SELECTED_TESTS),$(eval $(TEST_DIR)/$(name).status: \
  $(foreach build,$(call test_needs,$(name)),$(call build_stamp,$(build)))))

# The selected tests, one a line, a known issue marked as such
.PHONY: test-list
test-list:
	@$(foreach name,$(SELECTED_TESTS),echo "$(name)$(if $(filter $(name),$(KNOWN_FAILING)), known)";)

# The summary runs even when the runs stop early, for example on a full disk,
# and a test without a status counts as failed. A pattern of ONLY that names
# no test fails the run, so a misspelt name is never skipped.
test:
	@$(foreach pattern,$(ONLY),$(if $(filter $(pattern),$(TESTS)),,echo "test: ONLY=$(pattern) names no test" >&2; exit 1;))
	@rm -rf $(TEST_DIR) $(if $(filter 1,$(COVERAGE)),$(COVERAGE_DATA))
	@mkdir -p $(TEST_BUILD_DIR)
	@if [ -z "$(strip $(SELECTED_TESTS))" ]; then echo "test: no tests" >&2; exit 1; fi
	@$(MAKE) --no-print-directory $(TEST_BUILD_DIR)/runtime.status
	@$(MAKE) --no-print-directory test-first test-rest
	@$(test_summary)

.PHONY: test-long
test-long:
	@$(MAKE) --no-print-directory test SUITE=long

# Each exits 0 even when a run stopped early, so that the other goes on.
.PHONY: test-first test-rest
test-first:
	@$(if $(strip $(LONG_TESTS)),$(MAKE) --no-print-directory $(ORDERED_LONG_TESTS:%=$(TEST_DIR)/%.status) \
	  || echo "test: the long test runs stopped early (make exited with $$?)")

test-rest:
	@$(if $(strip $(SHORT_TESTS)),$(MAKE) --no-print-directory $(SHORT_TESTS:%=$(TEST_DIR)/%.status) \
	  || echo "test: the short test runs stopped early (make exited with $$?)")

$(TEST_DIR)/%.status:
	@echo "run  $*"
	@failed_builds=""; \
	for stamp in $(filter $(TEST_BUILD_DIR)/%,$^); do \
	  if [ "$$(cat $$stamp 2>/dev/null)" != pass ]; then failed_builds="$$failed_builds $${stamp%.status}.log"; fi; \
	done; \
	if [ -n "$$failed_builds" ]; then \
	  echo "$*: not run, because a build it needs failed (log in$$failed_builds)" > $(TEST_DIR)/$*.log; \
	  echo fail > $@; \
	elif TIMEFORMAT='%R %U %S'; { time GSN_TEST_NAME=$* timeout $(TEST_TIMEOUT) $(MAKE) --no-print-directory \
	  $(addprefix -o ,$(TEST_BUILDS)) $* > $(TEST_DIR)/$*.log 2>&1; } 2> $(TEST_DIR)/$*.time; then \
	  echo pass > $@; \
	else \
	  status=$$?; echo fail > $@; \
	  if [ $$status -eq 124 ]; then echo "$*: timed out after $(TEST_TIMEOUT) s" >> $(TEST_DIR)/$*.log; fi; \
	fi

# A known issue still runs, and fails no build. One that passes is named, so
# that it can come off the list.
define test_summary
passed=0; failed=0; known_failed=0; unexpected=0; \
for stamp in $(foreach build,$(SELECTED_BUILDS),$(call build_stamp,$(build))); do \
  if [ "$$(cat $$stamp 2>/dev/null)" != pass ]; then \
    unexpected=$$((unexpected + 1)); echo "FAIL build $$(basename $${stamp%.status}), log in $${stamp%.status}.log"; \
    tail -n 25 $${stamp%.status}.log 2>/dev/null | sed 's/^/     /'; \
  fi; \
done; \
for name in $(SELECTED_TESTS); do \
  status=$$(cat $(TEST_DIR)/$$name.status 2>/dev/null || echo none); \
  known=no; \
  if [[ " $(strip $(KNOWN_FAILING)) " == *" $$name "* ]]; then known=yes; fi; \
  if [ "$$status" = pass ] && [ $$known = yes ]; then \
    passed=$$((passed + 1)); echo "PASS $$name, a known issue that now passes"; \
  elif [ "$$status" = pass ]; then \
    passed=$$((passed + 1)); echo "PASS $$name"; \
  elif [ "$$status" = fail ] && [ $$known = yes ]; then \
    known_failed=$$((known_failed + 1)); echo "FAIL $$name, a known issue"; \
  else \
    failed=$$((failed + 1)); unexpected=$$((unexpected + 1)); \
    if [ "$$status" = none ]; then \
      echo "FAIL $$name, which did not finish, log in $(TEST_DIR)/$$name.log"; \
    else \
      echo "FAIL $$name, log in $(TEST_DIR)/$$name.log"; \
    fi; \
    tail -n 25 $(TEST_DIR)/$$name.log 2>/dev/null | sed 's/^/     /'; \
  fi; \
done; \
for name in $(KNOWN_FAILING); do \
  if [[ " $(strip $(TESTS)) " != *" $$name "* ]]; then \
    unexpected=$$((unexpected + 1)); echo "KNOWN_FAILING names no test: $$name"; \
  fi; \
done; \
for name in $(RELEASE_TESTS); do \
  if [[ " $(strip $(TESTS)) " != *" $$name "* ]]; then \
    unexpected=$$((unexpected + 1)); echo "RELEASE_TESTS names no test: $$name"; \
  fi; \
done; \
echo "$$known_failed known issues ran and failed, as dv/known_issues.mk lists"; \
echo "$$passed passed, $$failed failed"; \
$(test_times); \
[ $$unexpected -eq 0 ]
endef

# Wall and user time of the builds and tests, from their .time files, and the
# ten that took the most user time. The last stage reads the whole list,
# because a reader that stops early (head) can kill sort with SIGPIPE, which
# pipefail turns into a failed test step.
define test_times
for file in $(TEST_BUILD_DIR)/*.time $(TEST_DIR)/*.time; do \
  [ -s "$$file" ] && echo "$$(basename $${file%.time}) $$(tail -n 1 $$file)"; \
done 2>/dev/null | awk '{ user = $$3 + $$4; total += user; print user, $$2, $$1 } \
  END { printf "%.0f s of user and system time in builds and tests\n", total > "/dev/stderr" }' \
  | sort -rn | awk 'NR <= 10 { printf "  %7.0f s user, %6.0f s wall  %s\n", $$1, $$2, $$3 }'
endef

# Coverage report
# The data of the last make test COVERAGE=1 is merged and held to 90% of the
# lines and branches of the files of rtl/gsn.f, to COVERAGE_UNIT_FLOOR in every
# one of them, and to the cover points of dv/coverage/cover_plan.txt.
COVERAGE_UNIT_FLOOR ?= 85

coverage:
	python3 dv/coverage/report.py --data $(COVERAGE_DATA) --work $(COVERAGE_DIR) \
	  --exclusions dv/coverage/exclusions.txt --plan dv/coverage/cover_plan.txt \
	  --unit-floor $(COVERAGE_UNIT_FLOOR)

# Synthesis
# Full size and layout size at the slow corner, and every unit of gsn_top
# alone at full size, each in its own folder under $(SYNTH_DIR). A missed clock
# fails the target.
SYNTH_DIR := $(BUILD)/synth
SYNTH_UNITS := gsn_regs gsn_top_accept gsn_top_framer gsn_top_events gsn_top_seq \
  gsn_top_queue gsn_rect gsn_census gsn_cost gsn_agg gsn_select gsn_lrc gsn_refine \
  gsn_top_pacer gsn_top_target gsn_dma gsn_top_glue

# The full-size build holds SYNTH_MARGIN ps of the period back from
# synthesis (syn/gsn_synth.sdc), and its slack is reported against the clock.
SYNTH_MARGIN := 100

synth: export GSN_SYNTH_MARGIN := $(SYNTH_MARGIN)
synth:
	$(call synth_run,$(TOP),rtl/gsn_full.f,syn/gsn_synth.sdc,$(SYNTH_DIR)/full)
	$(call synth_report,$(SYNTH_DIR)/full.txt,$(SYNTH_DIR)/full,$(SYNTH_MARGIN))

synth-layout:
	$(call synth_run,$(TOP),rtl/gsn_pnr.f,syn/gsn.sdc,$(SYNTH_DIR)/layout,$(SYNTH_DIR)/layout/stages)
	$(call synth_report,$(SYNTH_DIR)/layout.txt,$(SYNTH_DIR)/layout)

synth-units: synth-unit-list $(SYNTH_UNITS:%=synth-unit-%)
	$(call synth_report,$(SYNTH_DIR)/units.txt,$(SYNTH_UNITS:%=$(SYNTH_DIR)/units/%))

# SYNTH_UNITS names exactly the modules that gsn_top instantiates
synth-unit-list:
	@listed=$$(printf '%s\n' $(SYNTH_UNITS) | sort); \
	found=$$(grep -oE '^\s*gsn_[a-z0-9_]+\s+(#|u_)' rtl/gsn_top.v | awk '{print $$1}' | sort -u); \
	if [ "$$listed" != "$$found" ]; then \
	  echo "SYNTH_UNITS does not list exactly the units of gsn_top (< listed, > instantiated)" >&2; \
	  diff <(echo "$$listed") <(echo "$$found") >&2; \
	  exit 1; \
	fi

synth-unit-%:
	$(call synth_run,$*,rtl/gsn_full.f,syn/gsn_unit.sdc,$(SYNTH_DIR)/units/$*)

# Gate level and equivalence of the layout-size netlist
include tools/gate.mk
include dv/gate/gate.mk

# Formal proofs
# FORMAL_RUNS is the set that CI runs, FORMAL_JOBS at a time, within
# FORMAL_BUDGET seconds on two cores. Each task passes only when SymbiYosys
# reports PASS within FORMAL_TIMEOUT seconds, so a failed, undecided, stopped
# or crashed proof, a missing tool and a time-out fail the target. The longest
# tasks start first. The cover tasks of FORMAL_LONG_RUNS take three minutes
# or more each and show only that the checked events happen, so they run in
# formal-long.
FORMAL_DIR := $(BUILD)/formal
# lag:target alone takes about 270 s of processor time since it checks U16,
# the later of U and Lo and the late-row fields. The whole set took 450 s on
# two cores here and ran past 600 s on a slower CI machine, so the limits
# leave room for a machine at half this one's speed.
FORMAL_TIMEOUT ?= 1200
FORMAL_BUDGET ?= 1500
FORMAL_LONG_TIMEOUT ?= 2400
FORMAL_JOBS ?= 2
FORMAL_TOOLS := sby yosys yosys-smtbmc yices-smt2 bitwuzla yosys-abc
FORMAL_RUNS := engine:ports lag:target pacer:drain_entry dma:cover engine:source engine:deadline census:cover \
  dma:prove dma:cover_read pacer:drain_wait census:prove rlc:cover pacer:drain events:prove agg:word \
  pacer:prove pacer:drain_words pacer:drain_lead agg:skew rlc:prove4 pacer:cover events:cover \
  events:framer_cover events:framer rlc:prove agg:timing
# The cover tasks that take three minutes or more
FORMAL_LONG_RUNS := agg:cover engine:cover lag:cover pacer:drain_cover pacer:full_cover

.PHONY: formal formal-long formal-tools

formal-tools:
	@for tool in $(FORMAL_TOOLS); do \
	  command -v $$tool > /dev/null || { echo "formal: $$tool is not on PATH" >&2; exit 1; }; \
	done
	@yosys -q -p 'help read_slang' > /dev/null 2>&1 || { echo "formal: yosys has no read_slang" >&2; exit 1; }

formal: formal-tools
	@mkdir -p $(FORMAL_DIR)
	@start=$$(date +%s); rc=0; \
	echo $(FORMAL_RUNS) | tr ' ' '\n' | tr ':' ' ' | \
	  timeout $(FORMAL_BUDGET) xargs -P $(FORMAL_JOBS) -L 1 bash -c \
	  'formal/run_task.sh $$0 $$1 $(CURDIR)/$(FORMAL_DIR) $(FORMAL_TIMEOUT)' || rc=$$?; \
	seconds=$$(( $$(date +%s) - start )); \
	if [ $$rc -eq 124 ]; then echo "FAIL formal: over the budget of $(FORMAL_BUDGET) s"; fi; \
	echo "formal: $$seconds s of wall time, $(FORMAL_JOBS) tasks at a time"; \
	[ $$rc -eq 0 ]

formal-long: formal-tools
	@mkdir -p $(FORMAL_DIR)
	@rc=0; \
	echo $(FORMAL_LONG_RUNS) | tr ' ' '\n' | tr ':' ' ' | \
	  xargs -P $(FORMAL_JOBS) -L 1 bash -c \
	  'formal/run_task.sh $$0 $$1 $(CURDIR)/$(FORMAL_DIR) $(FORMAL_LONG_TIMEOUT)' || rc=$$?; \
	[ $$rc -eq 0 ]

# SVA twins of the proofs in the four-state simulator
# Two top-level cases run with every checker bound: the proof size with the
# output paced at the sensor rate, and a small frame with the map written.
# Each twin prints the cycles it checked at the end of the run, and the run
# fails when a twin is missing or saw no traffic.
FORMAL_SVA_DIR := $(BUILD)/formal_sva
FORMAL_SVA_TWINS := engine pacer census agg framer

.PHONY: formal-sva formal-sva-proof formal-sva-map

formal-sva: formal-sva-proof formal-sva-map

formal-sva-proof:
	rm -rf $(FORMAL_SVA_DIR)/proof
	mkdir -p $(FORMAL_SVA_DIR)/proof
	python3 $(TB_OWN_CASES) lag_proof_identity $(FORMAL_SVA_DIR)/proof/case
	$(call sva_run,formal_sva/proof,tb_gsn_top,$(call tb_sources,proof),+case=$(FORMAL_SVA_DIR)/proof/case +name=lag_proof_identity +drain_assumptions)
	$(call expect_line,$(FORMAL_SVA_DIR)/proof/run.log,TB PASS lag_proof_identity)
	grep -qE 'drain assumptions asserted at [1-9]' $(FORMAL_SVA_DIR)/proof/run.log || \
	  { echo "formal-sva: the drain assumptions were not asserted at any floor" >&2; exit 1; }
	python3 formal/check_twins.py $(FORMAL_SVA_DIR)/proof/run.log $(FORMAL_SVA_TWINS)

formal-sva-map:
	rm -rf $(FORMAL_SVA_DIR)/map
	mkdir -p $(FORMAL_SVA_DIR)/map
	python3 $(TB_MAKE_CASE) map $(FORMAL_SVA_DIR)/map/case
	$(call sva_run,formal_sva/map,tb_gsn_top,$(call tb_sources,small),+case=$(FORMAL_SVA_DIR)/map/case +name=map)
	$(call expect_line,$(FORMAL_SVA_DIR)/map/run.log,TB PASS map)
	python3 formal/check_twins.py $(FORMAL_SVA_DIR)/map/run.log $(FORMAL_SVA_TWINS) dma

# Mutants
# Every row of dv/mutants/mutants.tsv whose unit is named in enabled.txt runs
# against its test on a copy of the tree. The equivalence proofs of the rows in
# dv/mutants/equivalent.tsv took about 55 minutes together in their last runs,
# so they run on their own (make mutant-proofs) and not with every mutant run.
MUTANT_JOBS ?= 4

mutants:
	MAKE="$(MAKE)" python3 dv/mutants/run.py --jobs $(MUTANT_JOBS)

-include formal/mutants/mutants.mk

# Layout
# Every unit of gsn_top is synthesized alone at the layout size and laid out
# from that netlist in its own folder under $(PNR_DIR), with pnr/config.mk and
# pnr/gsn_unit_layout.sdc. PNR_UNITS picks units, smallest first by default.
# The commands are in tools/pnr.mk.
PNR_DIR := $(BUILD)/pnr
PNR_UNITS ?= gsn_top_glue gsn_top_accept gsn_top_seq gsn_top_target gsn_top_framer gsn_top_pacer \
  gsn_regs gsn_top_queue gsn_rect gsn_dma gsn_lrc gsn_census gsn_refine gsn_top_events \
  gsn_select gsn_agg gsn_cost

pnr: synth-unit-list $(PNR_UNITS:%=pnr-unit-%)

pnr-synth-%:
	$(call synth_run,$*,rtl/gsn_pnr.f,syn/gsn_unit.sdc,$(PNR_DIR)/$*/synth,$(PNR_DIR)/$*/synth/stages)

pnr-unit-%: pnr-synth-%
	$(call pnr_run,$*,$(PNR_DIR)/$*)
	$(call pnr_report,$*,$(PNR_DIR)/$*)

pnr-report-%:
	$(call pnr_report,$*,$(PNR_DIR)/$*)

pnr-check:
	$(call pnr_check,$(PNR_DIR)/table.txt,$(PNR_UNITS:%=$(PNR_DIR)/%))

# Timing of gsn_top whole
# The top is synthesized with its units as black boxes, and its timing reads
# every unit's routed netlist and parasitics under that netlist, with the
# clock propagated through each unit's own tree and gsn.sdc at the chip's
# ports. A unit without a layout fails pnr-top-timing. pnr-top-timing-dev
# takes the unit's synthesized netlist instead (make pnr-synth-UNIT), for
# work on the script, and so never passes. The commands are in
# tools/pnr_top.mk.
include tools/pnr_top.mk

.PHONY: pnr-top-timing pnr-top-timing-dev

pnr-top-timing: synth-unit-list
	$(call pnr_top_netlist,$(TOP),rtl/gsn_pnr.f,syn/gsn.sdc,$(SYNTH_UNITS),$(PNR_DIR)/top)
	$(call pnr_top_timing,$(TOP),syn/gsn.sdc,$(PNR_DIR)/top)
	$(call pnr_top_check,$(PNR_DIR)/top)

pnr-top-timing-dev: synth-unit-list
	$(call pnr_top_netlist,$(TOP),rtl/gsn_pnr.f,syn/gsn.sdc,$(SYNTH_UNITS),$(PNR_DIR)/top_dev)
	$(call pnr_top_timing,$(TOP),syn/gsn.sdc,$(PNR_DIR)/top_dev,standins)
	$(call pnr_top_check,$(PNR_DIR)/top_dev)

# Unit border budgets
# The top is synthesized at the layout size with every unit instance whole,
# and the router times the nets between them. syn/border_budgets.py turns the
# times into the max delay of every unit port bit, which the unit SDCs of
# synthesis and layout apply. make border-budgets writes the committed table,
# and make border-check compares it with a fresh run (both need the full
# synthesis, so neither runs in CI).
BORDER_DIR := $(BUILD)/border
BORDER_TABLE := syn/border_budgets.tsv
BORDER_INSTANCES = $(shell grep -oP '^\s*(?:\x29|gsn_\w+)\s+\Ku_\w+(?=\s*\x28)' rtl/gsn_top.v)
BORDER_ROUNDS ?= 3
BORDER_JOBS ?= 2
BORDER_GENERATE = python3 syn/border_rounds.py --times $(BORDER_DIR)/times.tsv --top rtl/gsn_top.v \
  --units '$(SYNTH_UNITS)' --work $(BORDER_DIR)/rounds --rounds $(BORDER_ROUNDS) --jobs $(BORDER_JOBS) \
  --make '$(MAKE)' --read '$(SYNTH_UNIT_SLACKS)'

# A layout round moves the committed table once more by the port slacks of
# the unit layouts in $(PNR_DIR), which must have been made with it, and keeps
# those slacks in BORDER_LAYOUT_SLACKS once the table is committed.
BORDER_LAYOUT_DIR := $(BORDER_DIR)/layout
BORDER_LAYOUT_SLACKS := syn/border_layout_slacks.tsv
BORDER_LAYOUT_STEP := $(shell grep -l '^\# Balanced by the port slacks of the routed unit layouts' $(BORDER_TABLE))

.PHONY: border-times border-budgets border-check border-layout-round

border-times:
	$(call synth_run,$(TOP),rtl/gsn_pnr.f,syn/gsn.sdc,$(BORDER_DIR)/synth,,$(BORDER_INSTANCES))
	$(call border_times,$(BORDER_DIR)/synth/netlist.v,$(TOP),syn/gsn.sdc,$(BORDER_DIR)/times.tsv)

# One unit of a round, with the table that GSN_UNIT_BUDGETS names
border-unit-%: pnr-synth-%
	@test -n "$(GSN_UNIT_BUDGETS)" || { echo "GSN_UNIT_BUDGETS is not set" >&2; exit 1; }
	$(call unit_ports,$(PNR_DIR)/$*/synth/netlist.v,$*,pnr/gsn_unit_layout.sdc,$(GSN_UNIT_BUDGETS),$(PNR_DIR)/$*/ports.tsv)

border-budgets: border-times synth-unit-list
	$(BORDER_GENERATE) --out $(BORDER_TABLE)

# A table with a layout round is checked by running the synthesis rounds
# again and moving their table by the kept layout slacks, which must name that
# table as the one the layouts were made with.
border-check: border-times synth-unit-list
	$(BORDER_GENERATE) --out $(BORDER_DIR)/budgets.tsv $(if $(BORDER_LAYOUT_STEP),--layout-slacks $(BORDER_LAYOUT_SLACKS))
	diff $(BORDER_TABLE) $(BORDER_DIR)/budgets.tsv || \
	  { echo "$(BORDER_TABLE) differs from a fresh run (> fresh): make border-budgets" >&2; exit 1; }

# Port slacks of one unit layout at WC
border-layout-ports-%:
	$(call layout_ports,$*,$(PNR_DIR)/$*)

border-layout-round: synth-unit-list $(SYNTH_UNITS:%=border-layout-ports-%)
	@mkdir -p $(BORDER_LAYOUT_DIR)
	$(SYNTH_UNIT_SLACKS) --ports $(BORDER_LAYOUT_DIR)/ports.tsv --layout-delays $(BORDER_LAYOUT_DIR)/delays.tsv \
	  $(SYNTH_UNITS:%=$(PNR_DIR)/%)
	python3 syn/border_rounds.py --times $(BORDER_DIR)/times.tsv --top rtl/gsn_top.v --units '$(SYNTH_UNITS)' \
	  --work $(BORDER_DIR)/rounds --base $(BORDER_TABLE) --layout-ports $(BORDER_LAYOUT_DIR)/ports.tsv \
	  --layout-delays $(BORDER_LAYOUT_DIR)/delays.tsv --record $(BORDER_LAYOUT_DIR)/layout_slacks.tsv \
	  --out $(BORDER_LAYOUT_DIR)/budgets.tsv

# Equivalence of each unit's routed netlist with its RTL
eqcheck: $(PNR_UNITS:%=eqcheck-unit-%)

eqcheck-unit-%:
	$(call eqcheck_run,$*,rtl/gsn_pnr.f,$(PNR_DIR)/$*)

clean:
	rm -rf $(BUILD)
