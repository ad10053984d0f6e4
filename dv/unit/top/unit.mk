# gsn_top framing, acceptance and pacing, with every unit behind the framers

TOP_UNIT_GOLDEN := dv/unit/top/top_golden.py
TOP_UNIT_TB := dv/unit/top/tb_gsn_top_unit.sv
TOP_UNIT_CHECKERS = $(CHECKERS)

# Builds: name, width, height, disparities
TOP_UNIT_BUILDS := w32:32:24:8 w12:12:8:8

# Runs: build, scenario, generator seed, name suffix and plusargs, with - for
# none. Plusargs given here come before the generator's, so they win.
TOP_UNIT_RUNS := \
  w32:clean:11:-:- \
  w32:errors:12:-:- \
  w32:control:13:-:- \
  w32:skip:14:-:- \
  w32:clean:15:ready40:+ready=40+pace_check=0 \
  w32:errors:16:ready40:+ready=40 \
  w32:map:17:-:- \
  w32:map:18:slow:+b_delay=1000+ready=70 \
  w12:clean:21:-:- \
  w12:errors:22:-:- \
  w12:control:23:-:- \
  w12:skip:24:-:-

top_unit_field = $(word $(2),$(subst :, ,$(1)))
top_unit_size = $(call top_unit_field,$(filter $(1):%,$(TOP_UNIT_BUILDS)),$(2))
top_unit_suffix = $(if $(filter -,$(1)),,_$(1))
top_unit_plusargs = $(if $(filter -,$(1)),,$(subst +, +,$(1)))

define top_unit_build
TEST_BUILDS += $(BUILD)/top/$(1)/sim
$(BUILD)/top/$(1)/sim: rtl/gsn.f $(wildcard rtl/*.v rtl/*.vh) $(TOP_UNIT_CHECKERS) $(TOP_UNIT_TB)
	$$(call verilator_build,top/$(1),tb_gsn_top_unit,+define+GSN_IMG_WIDTH=$(2) +define+GSN_IMG_HEIGHT=$(3) \
	  +define+GSN_NUM_DISP=$(4) -F rtl/gsn.f $(TOP_UNIT_CHECKERS) $(TOP_UNIT_TB))
endef

# $(call top_unit_run,BUILD,SCENARIO,SEED,SUFFIX,PLUSARGS)
define top_unit_run
TESTS += top_$(1)_$(2)$(4)
top_$(1)_$(2)$(4): $(BUILD)/top/$(1)/sim
	@mkdir -p $(BUILD)/top/$(1)_$(2)$(4)
	python3 $(TOP_UNIT_GOLDEN) --scenario $(2) --seed $(3) --width $(call top_unit_size,$(1),2) \
	  --height $(call top_unit_size,$(1),3) --disp $(call top_unit_size,$(1),4) \
	  --out $(BUILD)/top/$(1)_$(2)$(4)
	$(BUILD)/top/$(1)/sim $(VERILATOR_RUN_FLAGS) +dir=$(BUILD)/top/$(1)_$(2)$(4) $(5) \
	  $$$$(cat $(BUILD)/top/$(1)_$(2)$(4)/plusargs) 2>&1 | tee $(BUILD)/top/$(1)_$(2)$(4)/run.log
	$$(call expect_line,$(BUILD)/top/$(1)_$(2)$(4)/run.log,tb_gsn_top_unit: PASS)
endef

# Four-state runs of the same cases, built by the simulator itself
# $(call top_unit_run_4state,BUILD,SCENARIO,SEED,SUFFIX,PLUSARGS)
define top_unit_run_4state
TESTS += top_$(1)_$(2)$(4)_4state
top_$(1)_$(2)$(4)_4state:
	@mkdir -p $(BUILD)/top/$(1)_$(2)$(4)_4state
	python3 $(TOP_UNIT_GOLDEN) --scenario $(2) --seed $(3) --width $(call top_unit_size,$(1),2) \
	  --height $(call top_unit_size,$(1),3) --disp $(call top_unit_size,$(1),4) \
	  --out $(BUILD)/top/$(1)_$(2)$(4)_4state
	$$(call sim_run,top/$(1)_$(2)$(4)_4state,tb_gsn_top_unit,+define+GSN_IMG_WIDTH=$(call top_unit_size,$(1),2) \
	  +define+GSN_IMG_HEIGHT=$(call top_unit_size,$(1),3) +define+GSN_NUM_DISP=$(call top_unit_size,$(1),4) \
	  -F rtl/gsn.f $(TOP_UNIT_CHECKERS) $(TOP_UNIT_TB),+dir=$(BUILD)/top/$(1)_$(2)$(4)_4state $(5) \
	  $$$$(cat $(BUILD)/top/$(1)_$(2)$(4)_4state/plusargs))
	$$(call expect_line,$(BUILD)/top/$(1)_$(2)$(4)_4state/run.log,tb_gsn_top_unit: PASS)
endef

$(foreach build,$(TOP_UNIT_BUILDS),$(eval $(call top_unit_build,$(call top_unit_field,$(build),1),$(call top_unit_field,$(build),2),$(call top_unit_field,$(build),3),$(call top_unit_field,$(build),4))))

$(foreach run,$(TOP_UNIT_RUNS),$(eval $(call top_unit_run,$(call top_unit_field,$(run),1),$(call top_unit_field,$(run),2),$(call top_unit_field,$(run),3),$(call top_unit_suffix,$(call top_unit_field,$(run),4)),$(call top_unit_plusargs,$(call top_unit_field,$(run),5)))))

$(foreach run,$(TOP_UNIT_RUNS),$(eval $(call top_unit_run_4state,$(call top_unit_field,$(run),1),$(call top_unit_field,$(run),2),$(call top_unit_field,$(run),3),$(call top_unit_suffix,$(call top_unit_field,$(run),4)),$(call top_unit_plusargs,$(call top_unit_field,$(run),5)))))

# Pacing of full-size frames on a stub datapath: row events, reach look-ahead,
# target engine and pacer of gsn_top, with the words of gsn_refine replayed
# from a model of the datapath timing
PACE_GOLDEN := dv/unit/top/pace_golden.py
PACE_TB := dv/unit/top/tb_gsn_top_pace.sv
PACE_SIZE := --width 1920 --height 1200 --disp 128

# Runs: name, line period, maps of the frames, extra blanking between frames,
# rectifier cycles a pixel, extra cycles before line 1 of each frame, and
# optionally the line periods of an output hold from row 300 of frame 0.
# identity_rows and stall_rows repeat identity_p3968 and stall, since the stub
# hands refined words on column by column as the engine does.
PACE_RUNS := \
  identity_p3968:3968:identity,identity:0:1:0 \
  identity_p6600:6600:identity,identity:0:1:0 \
  identity_rows:3968:identity,identity:0:1:0 \
  identity_gap49:3968:identity,identity:0:1:49 \
  down4_seam:3968:identity,down4:14656:1:0 \
  down4_seam_p6666:6666:identity,down4:800:1:0 \
  up4:3968:up4,up4:0:1:0 \
  split:3968:split,split:0:1:0 \
  stall:3968:stall,stall:0:1:0 \
  stall_p6600:6600:stall,stall:0:1:0 \
  stall_rows:3968:stall,stall:0:1:0 \
  identity_p6666:6666:identity,identity:0:1:0 \
  step2:3968:step2,step2:15872:1:0 \
  mag3:3968:mag3,mag3:0:1:0 \
  stall31:3968:stall31,stall31:0:1:0 \
  crowd:3968:crowd,crowd:0:1:0 \
  bottom_late:3968:bottom_late,bottom_late:0:1:0 \
  bottom_stalls:3968:bottom_stalls,bottom_stalls:0:1:0 \
  hold_p3968:3968:identity,identity:0:1:0:10 \
  hold_p5000:5000:identity,identity:0:1:0:10 \
  hold_p6666:6666:identity,identity:0:1:0:10

TEST_BUILDS += $(BUILD)/pace/sim
$(BUILD)/pace/sim: rtl/gsn.f $(wildcard rtl/*.v rtl/*.vh) $(CHECKERS) $(PACE_TB)
	$(call verilator_build,pace,tb_gsn_top_pace,+define+GSN_IMG_WIDTH=1920 +define+GSN_IMG_HEIGHT=1200 \
	  +define+GSN_NUM_DISP=128 -F rtl/gsn.f $(CHECKERS) $(PACE_TB))

# $(call pace_run,NAME,PERIOD,MAPS,BLANK,RECT,GAP,HOLD)
define pace_run
TESTS += pace_$(1)
pace_$(1): $(BUILD)/pace/sim
	@mkdir -p $(BUILD)/pace/$(1)
	python3 $(PACE_GOLDEN) generate $(PACE_SIZE) --period $(2) --maps $(3) --blank $(4) \
	  --rect-cycles $(5) --gap $(6) $(if $(7),--hold-lines $(7)) --out $(BUILD)/pace/$(1)
	$(BUILD)/pace/sim $(VERILATOR_RUN_FLAGS) +dir=$(BUILD)/pace/$(1) $$$$(cat $(BUILD)/pace/$(1)/plusargs) \
	  2>&1 | tee $(BUILD)/pace/$(1)/run.log
	$$(call expect_line,$(BUILD)/pace/$(1)/run.log,tb_gsn_top_pace: PASS)
	python3 $(PACE_GOLDEN) check $(PACE_SIZE) --period $(2) --maps $(3) --blank $(4) \
	  --rect-cycles $(5) --gap $(6) $(if $(7),--hold-lines $(7)) --out $(BUILD)/pace/$(1) | tee $(BUILD)/pace/$(1)/check.log
	$$(call expect_line,$(BUILD)/pace/$(1)/check.log,pace_golden: PASS)
endef

$(foreach run,$(PACE_RUNS),$(eval $(call pace_run,$(call top_unit_field,$(run),1),$(call top_unit_field,$(run),2),$(call top_unit_field,$(run),3),$(call top_unit_field,$(run),4),$(call top_unit_field,$(run),5),$(call top_unit_field,$(run),6),$(call top_unit_field,$(run),7))))
