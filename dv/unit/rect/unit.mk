# Rectifier unit tests
# The sampler runs alone against the model at three sizes. The whole unit
# runs with a source model, a sequencer model and random freezes, on the
# identity map, on coordinates forced from a file, and on grids served by a
# memory model with up to 400 cycles of read latency. Three runs are repeated
# in the four-state simulator.

RECT_DIR := dv/unit/rect
RECT_PYTHON ?= python3
RECT_BUILD := $(BUILD)/rect
RECT_SAMPLES := 20000

RECT_RAM_CHECKERS := dv/checkers/gsn_ram_sp_checker.sv dv/checkers/gsn_ram_1r1w_checker.sv \
  dv/checkers/gsn_binds.sv
RECT_SAMPLER_FILES := rtl/gsn_defs.vh rtl/gsn_rect_sampler.v rtl/gsn_ram_sp.v rtl/gsn_ram_rowpick.v \
  $(RECT_RAM_CHECKERS) $(RECT_DIR)/tb_rect_sampler.sv
RECT_UNIT_FILES := rtl/gsn_defs.vh rtl/gsn_rect.v rtl/gsn_rect_coord.v rtl/gsn_rect_sampler.v \
  rtl/gsn_rect_writer.v rtl/gsn_rect_grid.v rtl/gsn_rect_reach.v rtl/gsn_rect_bound.v rtl/gsn_rect_span.v rtl/gsn_ram_1r1w.v rtl/gsn_ram_sp.v rtl/gsn_ram_rowpick.v dv/checkers/gsn_rect_checker.sv $(RECT_RAM_CHECKERS) \
  $(RECT_DIR)/tb_rect_memory.sv $(RECT_DIR)/tb_rect.sv
rect_sources = +incdir+rtl $(filter-out %.vh,$(1))

# Sampler
# $(call rect_sampler,WIDTH,HEIGHT,SEED)
define rect_sampler
TEST_BUILDS += $(RECT_BUILD)/sampler_$(1)x$(2)/sim
TESTS += rect_sampler_$(1)x$(2)

$(RECT_BUILD)/sampler_$(1)x$(2)/sim: $(RECT_SAMPLER_FILES)
	@mkdir -p $(RECT_BUILD)
	$$(call verilator_build,rect/sampler_$(1)x$(2),tb_rect_sampler,-GIMG_WIDTH=$(1) \
	  -GIMG_HEIGHT=$(2) -GSAMPLES=$(RECT_SAMPLES) $(call rect_sources,$(RECT_SAMPLER_FILES))) \
	  > $(RECT_BUILD)/sampler_$(1)x$(2).build.log 2>&1 \
	  || { tail -n 30 $(RECT_BUILD)/sampler_$(1)x$(2).build.log; exit 1; }

rect_sampler_$(1)x$(2): $(RECT_BUILD)/sampler_$(1)x$(2)/sim
	rm -rf $(BUILD)/$$@
	mkdir -p $(BUILD)/$$@
	$(RECT_PYTHON) $(RECT_DIR)/rect_sampler.py generate --width $(1) --height $(2) --seed $(3) \
	  --count $(RECT_SAMPLES) --cache $(BUILD)/$$@/cache.hex --vectors $(BUILD)/$$@/vectors.hex
	$(RECT_BUILD)/sampler_$(1)x$(2)/sim $(VERILATOR_RUN_FLAGS) +cache=$(BUILD)/$$@/cache.hex \
	  +vectors=$(BUILD)/$$@/vectors.hex +results=$(BUILD)/$$@/results.txt \
	  +reads=$(BUILD)/$$@/reads.txt 2>&1 | tee $(BUILD)/$$@/run.log
	$(RECT_PYTHON) $(RECT_DIR)/rect_sampler.py check --width $(1) --height $(2) \
	  --cache $(BUILD)/$$@/cache.hex --vectors $(BUILD)/$$@/vectors.hex \
	  --results $(BUILD)/$$@/results.txt --reads $(BUILD)/$$@/reads.txt
endef

$(eval $(call rect_sampler,24,40,11))
$(eval $(call rect_sampler,12,8,12))
$(eval $(call rect_sampler,1920,1200,13))

TESTS += rect_sampler_4state

rect_sampler_4state: $(RECT_SAMPLER_FILES)
	rm -rf $(BUILD)/$@
	mkdir -p $(BUILD)/$@
	$(RECT_PYTHON) $(RECT_DIR)/rect_sampler.py generate --width 24 --height 40 --seed 14 \
	  --count 4000 --cache $(BUILD)/$@/cache.hex --vectors $(BUILD)/$@/vectors.hex
	$(call sim_run,$@,tb_rect_sampler,-GIMG_WIDTH=24 -GIMG_HEIGHT=40 -GSAMPLES=4000 \
	  $(call rect_sources,$(RECT_SAMPLER_FILES)),+cache=$(BUILD)/$@/cache.hex \
	  +vectors=$(BUILD)/$@/vectors.hex +results=$(BUILD)/$@/results.txt \
	  +reads=$(BUILD)/$@/reads.txt)
	$(RECT_PYTHON) $(RECT_DIR)/rect_sampler.py check --width 24 --height 40 \
	  --cache $(BUILD)/$@/cache.hex --vectors $(BUILD)/$@/vectors.hex \
	  --results $(BUILD)/$@/results.txt --reads $(BUILD)/$@/reads.txt

# Whole unit
# $(call rect_unit_build,WIDTH,HEIGHT,FRAMES)
define rect_unit_build
TEST_BUILDS += $(RECT_BUILD)/unit_$(1)x$(2)/sim

$(RECT_BUILD)/unit_$(1)x$(2)/sim: $(RECT_UNIT_FILES)
	@mkdir -p $(RECT_BUILD)
	$$(call verilator_build,rect/unit_$(1)x$(2),tb_rect,-GIMG_WIDTH=$(1) -GIMG_HEIGHT=$(2) \
	  -GFRAMES=$(3) $(call rect_sources,$(RECT_UNIT_FILES))) \
	  > $(RECT_BUILD)/unit_$(1)x$(2).build.log 2>&1 \
	  || { tail -n 30 $(RECT_BUILD)/unit_$(1)x$(2).build.log; exit 1; }
endef

$(eval $(call rect_unit_build,16,20,8))
$(eval $(call rect_unit_build,64,70,3))
$(eval $(call rect_unit_build,16,80,3))
$(eval $(call rect_unit_build,12,8,20))
$(eval $(call rect_unit_build,640,70,2))

# $(call rect_unit_run,NAME,WIDTH,HEIGHT,FRAMES,SEED,PLUSARGS[,COORD_KIND])
# The coordinate file is always written, and runs with +force_map=1 read it.
define rect_unit_run
TESTS += $(1)

$(1): $(RECT_BUILD)/unit_$(2)x$(3)/sim
	rm -rf $(BUILD)/$(1)
	mkdir -p $(BUILD)/$(1)
	$(RECT_PYTHON) $(RECT_DIR)/rect_unit.py generate --width $(2) --height $(3) --frames $(4) \
	  --seed $(5) $(if $(7),--kind $(7)) --source $(BUILD)/$(1)/source.hex \
	  --coords $(BUILD)/$(1)/coords.hex
	$(RECT_BUILD)/unit_$(2)x$(3)/sim $(VERILATOR_RUN_FLAGS) $(6) \
	  +source=$(BUILD)/$(1)/source.hex +coords=$(BUILD)/$(1)/coords.hex \
	  +results=$(BUILD)/$(1)/results.txt +events=$(BUILD)/$(1)/events.txt 2>&1 | tee $(BUILD)/$(1)/run.log
	$(RECT_PYTHON) $(RECT_DIR)/rect_unit.py check --width $(2) --height $(3) --frames $(4) \
	  --source $(BUILD)/$(1)/source.hex \
	  $(if $(findstring force_map=1,$(6)),--coords $(BUILD)/$(1)/coords.hex) \
	  --results $(BUILD)/$(1)/results.txt
endef

$(eval $(call rect_unit_run,rect_identity,16,20,8,21,+source_mode=2))
$(eval $(call rect_unit_run,rect_sensor,64,70,3,22,+source_mode=0 +freeze=0 +expect_ready=1))
$(eval $(call rect_unit_run,rect_burst,16,20,8,23,+source_mode=1 +start_delay=3000))
$(eval $(call rect_unit_run,rect_forced,16,80,3,24,+source_mode=1 +force_map=1 +start_delay=2000))
$(eval $(call rect_unit_run,rect_proof_size,12,8,20,25,+source_mode=1 +force_map=1 \
  +start_delay=200))
$(eval $(call rect_unit_run,rect_reset,16,20,8,26,+source_mode=2 +start_delay=300 \
  +reset_cycle=3000))
$(eval $(call rect_unit_run,rect_layout_width,640,70,2,27,+source_mode=1 +force_map=1))

# Rows streaming behind their newest source row
# A row starts once a pixel of its reach row is in, and samples wait for the
# pixels of that row still to come. At sensor pace, with and without gaps, on
# the identity map and on rows read right to left. The identity runs bound the
# cycles from E(Rc(y)) to the row's first pixel (at least W before) and last
# pixel, and the whole-row run measures the same with the start of whole rows.
$(eval $(call rect_unit_run,rect_stream_sensor,64,70,3,53,+source_mode=0 +freeze=0 \
  +expect_stalls=1 +first_max=-64 +last_max=32))
$(eval $(call rect_unit_run,rect_stream_whole,64,70,3,53,+source_mode=0 +freeze=0 \
  +whole_rows=1 +last_max=96))
$(eval $(call rect_unit_run,rect_stream_gaps,64,70,3,54,+source_mode=2 +freeze=0 \
  +expect_stalls=1))
$(eval $(call rect_unit_run,rect_stream_gaps_frozen,64,70,3,55,+source_mode=2 +expect_stalls=1))
$(eval $(call rect_unit_run,rect_stream_mirror,64,70,3,56,+source_mode=0 +freeze=0 +force_map=1 \
  +expect_stalls=1,mirror))
$(eval $(call rect_unit_run,rect_stream_mirror_gaps,16,80,3,57,+source_mode=2 +force_map=1 \
  +expect_stalls=1,mirror))

TESTS += rect_forced_4state

rect_forced_4state: $(RECT_UNIT_FILES)
	rm -rf $(BUILD)/$@
	mkdir -p $(BUILD)/$@
	$(RECT_PYTHON) $(RECT_DIR)/rect_unit.py generate --width 16 --height 80 --frames 3 \
	  --seed 28 --source $(BUILD)/$@/source.hex --coords $(BUILD)/$@/coords.hex
	$(call sim_run,$@,tb_rect,-GIMG_WIDTH=16 -GIMG_HEIGHT=80 -GFRAMES=3 \
	  $(call rect_sources,$(RECT_UNIT_FILES)),+source_mode=1 +force_map=1 +start_delay=500 \
	  +source=$(BUILD)/$@/source.hex +coords=$(BUILD)/$@/coords.hex \
	  +results=$(BUILD)/$@/results.txt +events=$(BUILD)/$@/events.txt)
	$(RECT_PYTHON) $(RECT_DIR)/rect_unit.py check --width 16 --height 80 --frames 3 \
	  --source $(BUILD)/$@/source.hex --coords $(BUILD)/$@/coords.hex \
	  --results $(BUILD)/$@/results.txt

# Grid rectification
# $(call rect_grid_run,NAME,WIDTH,HEIGHT,FRAMES,SEED,KIND,UNDERRUNS,PLUSARGS)
# UNDERRUNS is 0 where no grid row may be late and 1 where some must be. With
# +write_rule=1 the check accepts rows that lost source rows where the write
# rule of the specification allows it.
define rect_grid_run
TESTS += $(1)

$(1): $(RECT_BUILD)/unit_$(2)x$(3)/sim
	rm -rf $(BUILD)/$(1)
	mkdir -p $(BUILD)/$(1)
	$(RECT_PYTHON) $(RECT_DIR)/rect_grid.py generate --width $(2) --height $(3) --frames $(4) \
	  --seed $(5) --kind $(6) $(if $(findstring rect_odd=0,$(8)),--plain-odd) --source $(BUILD)/$(1)/source.hex --memory $(BUILD)/$(1)/memory.txt \
	  --grids $(BUILD)/$(1)/grids.npy
	$(RECT_BUILD)/unit_$(2)x$(3)/sim $(VERILATOR_RUN_FLAGS) +grid=1 $(8) \
	  +source=$(BUILD)/$(1)/source.hex +memory=$(BUILD)/$(1)/memory.txt \
	  +results=$(BUILD)/$(1)/results.txt +events=$(BUILD)/$(1)/events.txt 2>&1 | tee $(BUILD)/$(1)/run.log
	$(RECT_PYTHON) $(RECT_DIR)/rect_grid.py check --width $(2) --height $(3) --frames $(4) \
	  --source $(BUILD)/$(1)/source.hex --grids $(BUILD)/$(1)/grids.npy \
	  --results $(BUILD)/$(1)/results.txt --events $(BUILD)/$(1)/events.txt --expect-underruns $(7) \
	  $(if $(findstring write_rule=1,$(8)),--write-rule)
endef

$(eval $(call rect_grid_run,rect_grid_identity,64,70,3,31,identity,0,+source_mode=0 +accept_lead=800))
# Grids at a read latency of 400 with the first pixel right after acceptance.
# Row 0 starts once its own grid rows are in, so no row is an underrun.
$(eval $(call rect_grid_run,rect_grid_latency400,640,70,2,58,roll,0,+source_mode=0 +lat_min=400 \
  +lat_max=400 +expect_stalls=1))
$(eval $(call rect_unit_build,64,200,2))

RECT_GRID_PACE := +source_mode=0 +accept_lead=800
$(eval $(call rect_grid_run,rect_grid_up4,64,70,3,32,up4,0,$(RECT_GRID_PACE)))
$(eval $(call rect_grid_run,rect_grid_down4,64,70,3,33,down4,0,$(RECT_GRID_PACE)))
$(eval $(call rect_grid_run,rect_grid_roll,64,70,3,34,roll,0,$(RECT_GRID_PACE)))
$(eval $(call rect_grid_run,rect_grid_span,64,200,2,35,span,0,$(RECT_GRID_PACE)))
# Rows read one column right of their own from the newest source row, so the
# lead is 2 and the first sample reads column 1, whose word comes with column
# 3. With a pixel every 6 cycles the walk must begin only once that word is
# in, or the first sample waits in the sampler.
$(eval $(call rect_grid_run,rect_grid_first_word,64,70,3,66,right1,0,$(RECT_GRID_PACE) \
  +pixel_gap=5 +expect_stalls=1 +first_no_wait=1))
$(eval $(call rect_grid_run,rect_grid_uout,64,70,3,36,uout,0,+source_mode=2 +accept_lead=800))
$(eval $(call rect_grid_run,rect_grid_jitter,64,70,3,37,jitter,0,+source_mode=1 +accept_lead=800 \
  +lat_min=300 +req_ready=30 +beat_rate=50))
$(eval $(call rect_grid_run,rect_grid_delayed,64,70,3,38,jitter,1,+source_mode=0 +hold_rows=3))
$(eval $(call rect_grid_run,rect_grid_cancel,64,70,3,39,roll,0,+source_mode=0 +accept_lead=800 \
  +cancel_frame=1 +cancel_delay=100 +lat_min=200))
$(eval $(call rect_grid_run,rect_grid_cancel_late,64,70,3,48,roll,0,+source_mode=0 +accept_lead=800 \
  +cancel_frame=1 +cancel_delay=900 +lat_max=300))
$(eval $(call rect_grid_run,rect_grid_reset,64,70,3,40,down4,0,+source_mode=0 +accept_lead=800 \
  +reset_accept=150))
$(eval $(call rect_grid_run,rect_grid_lead,64,200,2,41,roll,0,+source_mode=0 +freeze=0 \
  +accept_lead=800 +ahead_ready=90))
$(eval $(call rect_grid_run,rect_grid_late_row,64,200,2,42,jitter,1,+source_mode=0 +accept_lead=800 \
  +stall_after=3 +stall_cycle=40000))

TESTS += rect_grid_4state

rect_grid_4state: $(RECT_UNIT_FILES)
	rm -rf $(BUILD)/$@
	mkdir -p $(BUILD)/$@
	$(RECT_PYTHON) $(RECT_DIR)/rect_grid.py generate --width 64 --height 70 --frames 2 --seed 43 \
	  --kind roll --source $(BUILD)/$@/source.hex --memory $(BUILD)/$@/memory.txt \
	  --grids $(BUILD)/$@/grids.npy
	$(call sim_run,$@,tb_rect,-GIMG_WIDTH=64 -GIMG_HEIGHT=70 -GFRAMES=2 \
	  $(call rect_sources,$(RECT_UNIT_FILES)),+grid=1 +source_mode=0 +accept_lead=800 \
	  +cancel_frame=1 +lat_min=200 +source=$(BUILD)/$@/source.hex +memory=$(BUILD)/$@/memory.txt \
	  +results=$(BUILD)/$@/results.txt +events=$(BUILD)/$@/events.txt)
	$(RECT_PYTHON) $(RECT_DIR)/rect_grid.py check --width 64 --height 70 --frames 2 \
	  --source $(BUILD)/$@/source.hex --grids $(BUILD)/$@/grids.npy \
	  --results $(BUILD)/$@/results.txt --events $(BUILD)/$@/events.txt --expect-underruns 0
# The grid memory stalls after one burst until long after frame 2 is accepted.
# Frame 0 then keeps bursts out past its last row, and frame 2 is cancelled
# or, accepted as the engine does, finds two frames held in the grid unit.
$(eval $(call rect_grid_run,rect_grid_stall_cancel,16,20,8,49,jitter,1,+source_mode=0 \
  +accept_lead=800 +stall_after=1 +stall_cycle=20000 +cancel_frame=2 +lat_max=200))
$(eval $(call rect_grid_run,rect_grid_stall_evict,16,20,8,50,jitter,1,+source_mode=0 \
  +accept_lead=800 +stall_after=1 +stall_cycle=20000 +accept_free=1 +lat_max=200))
# At 640 x 100 a frame takes ten bursts, so the stalled reads reach the 16
# allowed before frame 1 is fetched, and frame 3 is accepted while frames 1
# and 2 are held.
$(eval $(call rect_unit_build,640,100,4))
$(eval $(call rect_grid_run,rect_grid_stall_evict_wide,640,100,4,52,jitter,1,+source_mode=0 \
  +accept_lead=800 +stall_after=0 +stall_cycle=540000 +accept_free=1 +lat_max=200))
$(eval $(call rect_grid_run,rect_grid_mixed,16,20,8,44,roll,0,+source_mode=1 +accept_lead=800 \
  +rect_odd=0))
$(eval $(call rect_grid_run,rect_grid_wide,640,70,2,45,roll,0,+source_mode=1 +accept_lead=1500 \
  +req_ready=40))
$(eval $(call rect_grid_run,rect_grid_small,12,8,20,46,jitter,0,+source_mode=1 +accept_lead=600 \
  +lat_max=300))
$(eval $(call rect_grid_run,rect_grid_small_late,12,8,20,47,jitter,1,+source_mode=1 +lat_min=100 \
  +lat_max=400 +beat_rate=30))

# Both eyes with their own grids, one of them held
# A row that is an underrun on the held eye alone must leave both rectifiers
# in lockstep. Each eye is checked against the model with its own events.
RECT_PAIR_FILES := $(filter-out $(RECT_DIR)/tb_rect.sv,$(RECT_UNIT_FILES)) $(RECT_DIR)/tb_rect_pair.sv
TEST_BUILDS += $(RECT_BUILD)/pair/sim

$(RECT_BUILD)/pair/sim: $(RECT_PAIR_FILES)
	@mkdir -p $(RECT_BUILD)
	$(call verilator_build,rect/pair,tb_rect_pair,$(call rect_sources,$(RECT_PAIR_FILES))) \
	  > $(RECT_BUILD)/pair.build.log 2>&1 || { tail -n 30 $(RECT_BUILD)/pair.build.log; exit 1; }

# $(call rect_pair_run,NAME,LEFT_SEED LEFT_KIND LEFT_UNDERRUNS,RIGHT_SEED RIGHT_KIND RIGHT_UNDERRUNS,PLUSARGS)
# UNDERRUNS is 0 where no grid row of the eye may be late and 1 where some must be.
define rect_pair_run
TESTS += $(1)
TEST_NEEDS_$(1) := $(RECT_BUILD)/pair/sim

$(1): $(RECT_BUILD)/pair/sim
	rm -rf $(BUILD)/$(1)
	mkdir -p $(BUILD)/$(1)
	$(foreach eye,0 1,$(RECT_PYTHON) $(RECT_DIR)/rect_grid.py generate --width 64 --height 40 \
	  --frames 3 --seed $(word 1,$(if $(filter 0,$(eye)),$(2),$(3))) \
	  --kind $(word 2,$(if $(filter 0,$(eye)),$(2),$(3))) \
	  $(if $(findstring rect_odd=0,$(4)),--plain-odd) --source $(BUILD)/$(1)/source$(eye).hex \
	  --memory $(BUILD)/$(1)/memory$(eye).txt --grids $(BUILD)/$(1)/grids$(eye).npy;)
	$(RECT_BUILD)/pair/sim $(VERILATOR_RUN_FLAGS) $(4) \
	  $(foreach eye,0 1,+source$(eye)=$(BUILD)/$(1)/source$(eye).hex \
	    +memory$(eye)=$(BUILD)/$(1)/memory$(eye).txt +results$(eye)=$(BUILD)/$(1)/results$(eye).txt \
	    +events$(eye)=$(BUILD)/$(1)/events$(eye).txt) 2>&1 | tee $(BUILD)/$(1)/run.log
	$(foreach eye,0 1,$(RECT_PYTHON) $(RECT_DIR)/rect_grid.py check --width 64 --height 40 \
	  --frames 3 --source $(BUILD)/$(1)/source$(eye).hex --grids $(BUILD)/$(1)/grids$(eye).npy \
	  --results $(BUILD)/$(1)/results$(eye).txt --events $(BUILD)/$(1)/events$(eye).txt \
	  --expect-underruns $(word 3,$(if $(filter 0,$(eye)),$(2),$(3)));)
endef

$(eval $(call rect_pair_run,rect_pair_left_late,51 up4 1,52 jitter 0,+hold_eye=0 +hold_rows=40))
$(eval $(call rect_pair_run,rect_pair_right_late,53 roll 0,54 up4 1,+hold_eye=1 +hold_rows=12 \
  +rect_odd=0))

# Samples on the newest source row with the line slower than the walk
# A word holds columns c and c + 2 and is written with the second, so a
# sample with a fraction at u0 = 1 mod 4 waits for column u0 + 2. One run
# sends a pixel every 6 cycles with the right eye 40 cycles behind, the other
# a pixel every 2 cycles with every line paused before column 35.
$(eval $(call rect_pair_run,rect_pair_slow_pixels,55 roll 0,56 roll 0,+pixel_gap=5 +lag_eye=1 \
  +lag_cycles=40))
$(eval $(call rect_pair_run,rect_pair_paused_line,57 roll 0,58 identity 0,+pause_col=35 \
  +pause_cycles=30))

# Write gate windows
# The pair reach falls and climbs back, so the rows after the fall read below
# the span floor of rows before them, with the input at full rate and the
# rectifier held back. Words against the full span, or against a higher floor
# where the write rule lets rows at and after a fall lose source rows.
$(eval $(call rect_grid_run,rect_gate_fold,64,200,2,59,fold,0,+source_mode=1 +accept_lead=800 \
  +start_delay=3000 +write_rule=1))

# One eye reads 70 rows up, so its own bound lies far below the pair's, and a
# frame is cancelled before its first pixel with the rectifier falling behind.
# Words against the pair's span on both eyes, every pixel in lockstep.
TEST_BUILDS += $(RECT_BUILD)/pair_64x200/sim

$(RECT_BUILD)/pair_64x200/sim: $(RECT_PAIR_FILES)
	@mkdir -p $(RECT_BUILD)
	$(call verilator_build,rect/pair_64x200,tb_rect_pair,-GIMG_WIDTH=64 -GIMG_HEIGHT=200 \
	  $(call rect_sources,$(RECT_PAIR_FILES))) > $(RECT_BUILD)/pair_64x200.build.log 2>&1 \
	  || { tail -n 30 $(RECT_BUILD)/pair_64x200.build.log; exit 1; }

# $(call rect_pair_tall_run,NAME,LEFT_SEED LEFT_KIND,RIGHT_SEED RIGHT_KIND,PLUSARGS)
define rect_pair_tall_run
TESTS += $(1)
TEST_NEEDS_$(1) := $(RECT_BUILD)/pair_64x200/sim

$(1): $(RECT_BUILD)/pair_64x200/sim
	rm -rf $(BUILD)/$(1)
	mkdir -p $(BUILD)/$(1)
	$(foreach eye,0 1,$(RECT_PYTHON) $(RECT_DIR)/rect_grid.py generate --width 64 --height 200 \
	  --frames 3 --seed $(word 1,$(if $(filter 0,$(eye)),$(2),$(3))) \
	  --kind $(word 2,$(if $(filter 0,$(eye)),$(2),$(3))) --source $(BUILD)/$(1)/source$(eye).hex \
	  --memory $(BUILD)/$(1)/memory$(eye).txt --grids $(BUILD)/$(1)/grids$(eye).npy;)
	$(RECT_BUILD)/pair_64x200/sim $(VERILATOR_RUN_FLAGS) $(4) \
	  $(foreach eye,0 1,+source$(eye)=$(BUILD)/$(1)/source$(eye).hex \
	    +memory$(eye)=$(BUILD)/$(1)/memory$(eye).txt +results$(eye)=$(BUILD)/$(1)/results$(eye).txt \
	    +events$(eye)=$(BUILD)/$(1)/events$(eye).txt) 2>&1 | tee $(BUILD)/$(1)/run.log
	$(foreach eye,0 1,$(RECT_PYTHON) $(RECT_DIR)/rect_grid.py check --width 64 --height 200 \
	  --frames 3 --source $(BUILD)/$(1)/source$(eye).hex --grids $(BUILD)/$(1)/grids$(eye).npy \
	  --peer-grids $(BUILD)/$(1)/grids$(if $(filter 0,$(eye)),1,0).npy \
	  --results $(BUILD)/$(1)/results$(eye).txt --events $(BUILD)/$(1)/events$(eye).txt \
	  --expect-underruns 0 --write-rule;)
endef

$(eval $(call rect_pair_tall_run,rect_gate_pair_cancel,60 far,61 identity,+freeze_pct=65 \
  +cancel_frame=1 +cancel_delay=400))
$(eval $(call rect_pair_tall_run,rect_gate_pair_far,62 far,63 identity,+freeze_pct=65))
$(eval $(call rect_pair_tall_run,rect_gate_pair_fold,64 fold,65 identity,+freeze_pct=65 \
  +cancel_frame=2 +cancel_delay=200))

# Rate of both rectifiers into the census, identity map, every row waiting
RECT_RATE_FILES := rtl/gsn_defs.vh rtl/gsn_rect.v rtl/gsn_rect_coord.v rtl/gsn_rect_sampler.v \
  rtl/gsn_rect_writer.v rtl/gsn_rect_grid.v rtl/gsn_rect_reach.v rtl/gsn_rect_bound.v rtl/gsn_rect_span.v rtl/gsn_census.v rtl/gsn_census_ring.v \
  rtl/gsn_census_window.v rtl/gsn_ram_1r1w.v rtl/gsn_ram_sp.v rtl/gsn_ram_rowpick.v \
  dv/checkers/gsn_rect_checker.sv dv/checkers/gsn_census_checker.sv $(RECT_RAM_CHECKERS) \
  $(RECT_DIR)/tb_rect_rate.sv
TEST_BUILDS += $(RECT_BUILD)/rate/sim
TESTS += rect_rate

$(RECT_BUILD)/rate/sim: $(RECT_RATE_FILES)
	@mkdir -p $(RECT_BUILD)
	$(call verilator_build,rect/rate,tb_rect_rate,$(call rect_sources,$(RECT_RATE_FILES))) \
	  > $(RECT_BUILD)/rate.build.log 2>&1 || { tail -n 30 $(RECT_BUILD)/rate.build.log; exit 1; }

rect_rate: $(RECT_BUILD)/rate/sim
	rm -rf $(BUILD)/$@
	mkdir -p $(BUILD)/$@
	$(RECT_BUILD)/rate/sim $(VERILATOR_RUN_FLAGS) 2>&1 | tee $(BUILD)/$@/run.log
	grep -q "^PASS tb_rect_rate" $(BUILD)/$@/run.log

TESTS += rect_rate_4state

rect_rate_4state: $(RECT_RATE_FILES)
	rm -rf $(BUILD)/$@
	$(call sim_run,$@,tb_rect_rate,$(call rect_sources,$(RECT_RATE_FILES)),)
	grep -q "^PASS tb_rect_rate" $(BUILD)/$@/run.log

# Look-ahead distance of the reach unit alone at full size
RECT_AHEAD_FILES := rtl/gsn_defs.vh rtl/gsn_rect_grid.v rtl/gsn_rect_reach.v rtl/gsn_rect_bound.v rtl/gsn_rect_span.v rtl/gsn_ram_1r1w.v \
  rtl/gsn_ram_rowpick.v $(RECT_RAM_CHECKERS) $(RECT_DIR)/tb_rect_memory.sv $(RECT_DIR)/tb_rect_grid.sv
TEST_BUILDS += $(RECT_BUILD)/ahead_1920x1200/sim

$(RECT_BUILD)/ahead_1920x1200/sim: $(RECT_AHEAD_FILES)
	@mkdir -p $(RECT_BUILD)
	$(call verilator_build,rect/ahead_1920x1200,tb_rect_grid,-GIMG_WIDTH=1920 -GIMG_HEIGHT=1200 \
	  $(call rect_sources,$(RECT_AHEAD_FILES))) > $(RECT_BUILD)/ahead_1920x1200.build.log 2>&1 \
	  || { tail -n 30 $(RECT_BUILD)/ahead_1920x1200.build.log; exit 1; }

# $(call rect_ahead_run,NAME,KIND)
define rect_ahead_run
TESTS += $(1)

$(1): $(RECT_BUILD)/ahead_1920x1200/sim
	rm -rf $(BUILD)/$(1)
	mkdir -p $(BUILD)/$(1)
	$(RECT_PYTHON) $(RECT_DIR)/rect_reach_ahead.py generate --width 1920 --height 1200 --kind $(2) \
	  --memory $(BUILD)/$(1)/memory.txt --grid $(BUILD)/$(1)/grid.npy
	$(RECT_BUILD)/ahead_1920x1200/sim $(VERILATOR_RUN_FLAGS) +latency=400 +req_ready=50 \
	  +memory=$(BUILD)/$(1)/memory.txt +events=$(BUILD)/$(1)/events.txt 2>&1 | tee $(BUILD)/$(1)/run.log
	$(RECT_PYTHON) $(RECT_DIR)/rect_reach_ahead.py check --width 1920 --height 1200 \
	  --grid $(BUILD)/$(1)/grid.npy --events $(BUILD)/$(1)/events.txt
endef

$(eval $(call rect_ahead_run,rect_grid_ahead_identity,identity))
$(eval $(call rect_ahead_run,rect_grid_ahead_down4,down4))
$(eval $(call rect_ahead_run,rect_grid_ahead_up4,up4))

# Node floor and write bound of the reach unit alone, 40 x 160, against the
# specification's formulas. Node columns 0 to 2 cover a width that is not a
# multiple of 32, and the late run makes underrun rows on the newest grid row.
TEST_BUILDS += $(RECT_BUILD)/floor_40x160/sim

$(RECT_BUILD)/floor_40x160/sim: $(RECT_AHEAD_FILES)
	@mkdir -p $(RECT_BUILD)
	$(call verilator_build,rect/floor_40x160,tb_rect_grid,-GIMG_WIDTH=40 -GIMG_HEIGHT=160 \
	  $(call rect_sources,$(RECT_AHEAD_FILES))) > $(RECT_BUILD)/floor_40x160.build.log 2>&1 \
	  || { tail -n 30 $(RECT_BUILD)/floor_40x160.build.log; exit 1; }

# $(call rect_floor_run,NAME,KIND,PLUSARGS)
define rect_floor_run
TESTS += $(1)

$(1): $(RECT_BUILD)/floor_40x160/sim
	rm -rf $(BUILD)/$(1)
	mkdir -p $(BUILD)/$(1)
	$(RECT_PYTHON) $(RECT_DIR)/rect_floor.py generate --width 40 --height 160 --kind $(2) \
	  --memory $(BUILD)/$(1)/memory.txt --grid $(BUILD)/$(1)/grid.npy
	$(RECT_BUILD)/floor_40x160/sim $(VERILATOR_RUN_FLAGS) $(3) \
	  +memory=$(BUILD)/$(1)/memory.txt +events=$(BUILD)/$(1)/events.txt 2>&1 | tee $(BUILD)/$(1)/run.log
	$(RECT_PYTHON) $(RECT_DIR)/rect_floor.py check --width 40 --height 160 --kind $(2) \
	  --grid $(BUILD)/$(1)/grid.npy --events $(BUILD)/$(1)/events.txt
endef

$(eval $(call rect_floor_run,rect_floor_roll,roll,+latency=20))
$(eval $(call rect_floor_run,rect_floor_mirror,mirror,+latency=20))
$(eval $(call rect_floor_run,rect_floor_vout,vout,+latency=20))
$(eval $(call rect_floor_run,rect_floor_fall,fall,+latency=20))
$(eval $(call rect_floor_run,rect_floor_late,roll,+latency=600 +req_ready=1))
