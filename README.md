# Gossan-SGM

Gossan-SGM is a streaming stereo depth engine for a pair of 1920x1200 luma
cameras, written in Verilog-2005 for one 480 MHz clock in ASAP7. It rectifies
both views, matches 9x7 census signatures over 128 disparities, aggregates the
costs semi-globally, picks the winner to 1/16 pixel, checks it against the right
view, refines it by cross-based voting and sends one disparity and confidence
word per pixel, in raster order, a fixed number of rows after the source rows it
depends on. It never buffers a frame.

```
 s_axis_left  -> framer -> gsn_rect L -+
                                        +-> gsn_census -> gsn_cost -> gsn_agg -> gsn_select -> gsn_lrc -> gsn_refine -> pacer -> m_axis_out
 s_axis_right -> framer -> gsn_rect R -+                                                                                   |
                                                                                                                           v map words
 s_apb <-> gsn_regs                                          gsn_dma <-> m_axi (map writes, grid and previous-map reads)
```

The ports, registers and the bit-exact algorithm are specified in
[doc/interface.rst](doc/interface.rst). The units, their streams and the
schedule are in [doc/architecture.rst](doc/architecture.rst), and the design
review with the test that covers each finding is in
[doc/design_review.rst](doc/design_review.rst). Software sees the block through
[sw/gsn_regs.h](sw/gsn_regs.h).

## What works today

- Input framing with every error rule of the specification, start-of-frame
  pairing of the two eyes, frame acceptance with GO, frame tags and two active
  register banks loaded from a set committed by the GO write.
- Rectification from a 64-row banked source cache: grid fetch over AXI4 from
  the frame's acceptance into a buffer of 16 grid rows per eye (8 below 128
  columns), exact interpolation of the grid, a reach unit that runs several
  hundred rows ahead and offers each row's reach to the pacer, a write gate
  that holds the input only while a row not yet read may still need the
  source row it would overwrite, underrun rows that fall back to the identity
  or the newest grid row of the frame, and a bilinear sampler with clamp and
  span flags. A row starts once its reach is known from its own grid rows and
  its newest source row has begun to arrive on both eyes, and a sample that
  needs a pixel not yet written waits for it, both eyes in lockstep, so rows
  stream behind their newest source row. The cache is kept in two copies, so
  both eyes sample one pixel a cycle and catch up after a reach stall.
- 9x7 census of both eyes on a two-row skewed wavefront, with back-to-back
  pairs exactly 4W cycles apart and each pair taken once its newest rectified
  row is complete, 64 Hamming lanes at two cycles per pixel, left-edge
  invalidation, search offset and the temporal bonus from a previous map that
  the cost unit prefetches itself.
- Four-path semi-global aggregation (left, upper-left, upper, upper-right) on
  the two-row wavefront, with the skew buffer and the path-row SRAM, P1, the
  edge-adaptive P2, the bank-load clamps and a four-cycle recurrence loop.
- Winner selection with lowest-disparity ties, uniqueness, the equiangular
  subpixel fit, the right-view running minimum, the left-right check and
  confidence.
- Cross-based refinement with horizontal and vertical votes, run-length-coded
  row buffers with a budget of W/8 runs a row and its overflow rule, and each
  column handed to the output as soon as its vote is done. After a frame's
  last pair the tail rows are voted at one column a cycle, with eight vote
  slots, one for each pair of rows of the record ring, and are handed to the
  output buffer at one word a cycle. Refinement holds the pipeline only when
  its record ring is full, which the room bound leaves for pairs ahead of
  their bounds.
- The output pacer. Each row's deadline is the latest schedule with lag at
  most `L = 12P + PACE_CONST`, rows at least W apart, at most 64 cycles of lag
  change where the reach advances by one (with ramps ahead of a group of rows
  that share a reach), never before the row's data-ready floor, which counts
  a pair from the end of its newest rectified row, and after a late row a lag
  that falls by at most 64 cycles a row within 16 line periods. A room bound
  sends a row out early where the pair that needs its place in refinement's
  record ring could otherwise start past its bound, from a tracker of the pair
  bounds that follows the port events. Targets are computed from the port
  events alone. A row on its schedule leaves at one
  pixel every 2 cycles and a row behind it at one pixel a cycle. Rows whose
  words are late leave as soon as the pair schedule has them ready, within the
  specification's late-row bound. A four-row output buffer, the output stream
  and lag measurement.
- The AXI4 master with map writes in 64-byte bursts and three read clients
  (two grids and the previous map), at most 16 reads outstanding, of which
  each grid may hold 2, both grids 3 and the previous map 13. The grids go
  first within their cap.
- The APB4 register file with status, interrupts and counters.
- Per-unit registered resets, with the register file, framers, acceptance,
  DMA and pacer on the reset input itself, so every port keeps the
  specification's reset behaviour.

## Build and test

The build needs Verilator 5.052, slang, Python 3 with NumPy, SymbiYosys with
Yosys, and the team's synthesis tool, router, simulator and equivalence
checker, which [tools/README.rst](tools/README.rst) lists with the step each
one runs.

| Command | What it does |
|---|---|
| `make test` | Every unit and top-level test but the release tests, self-checking, with a `N passed, N failed` summary. `COVERAGE=1` builds the top-level and some unit builds with line and branch coverage |
| `make coverage` | Line and branch coverage per RTL file, merged over the last `make test COVERAGE=1`, and every cover point of `dv/coverage/cover_plan.txt` |
| `make test-long` | The release tests of `dv/release_tests.mk`, each with the reason it is not in `make test` |
| `make lint` | Verilator `-Wall` and slang on the full, layout and proof builds |
| `make elab` | Synthesis elaboration at full size: no latch, loop, undriven or multiply driven net |
| `make formal`, `make formal-long`, `make formal-sva` | The proofs of `formal/` at 12 columns and 8 disparities, the long covers, and the properties' concurrent twins in the four-state simulator |
| `make mutants`, `make mutant-proofs` | The mutant table of `dv/mutants` for the enabled units, and the equivalence proofs of the mutants that no test can kill |
| `make synth`, `make synth-layout` | Synthesis at the slow corner, 2083 ps, at full size and at the layout size |
| `make pnr`, `make pnr-check`, `make eqcheck` | Layout of each unit of `gsn_top` alone at 640 x 1200 x 32 at both corners, the check of its reports, and the equivalence of each routed netlist with the RTL (`pnr/README.rst`). A unit layout covers the unit's own cells and its side of every border, timed against its share of the border budgets; the top's wires between the units and its clock tree are laid out in no unit |
| `make pnr-top-timing` | Every path of `gsn_top` timed whole from the routed units and their parasitics at both corners, with the top's clock tree modelled as balanced and its wires left out |
| `make border-budgets`, `make border-check` | The border budgets of the unit layouts, from a synthesis of the whole top that keeps its units and three rounds of unit synthesis (`syn/README.rst`), and the check that the committed table matches a fresh run |
| `make gate-reset`, `make gate-level`, `make gate-level-rtl`, `make eqcheck-synth` | The synthesized layout-size netlist leaving reset from unknown values, one top-level case on it and the same case on the RTL with the macro models, and its equivalence with the RTL, after `make synth-layout` |
| `make quality-model` | The reference model on the quality scenes at 1920 x 1200 and 128 disparities, one scene a core (`QUALITY_JOBS`), 316 s of processor time in its last run |
| `make quality-rtl` | The RTL on the same scenes at 320 x 64 and 64 disparities, scored |

CI runs `.ci/run`, which installs what it needs and runs these steps in
order, each with every core of the machine:

| Step | What it runs |
|---|---|
| `make lint` | Verilator and slang |
| `make test COVERAGE=1` | Every test of `make test`, with the coverage builds of `COVERAGE_BUILDS` instrumented |
| `make coverage` | The report on the data of the tests |
| `make quality-model QUALITY_JOBS=N` | The quality targets at full size on the reference model, one scene a core |
| `make elab` | Elaboration in synthesis |
| `make formal FORMAL_JOBS=N` | The proofs of `FORMAL_RUNS`, one task a core |
| `make mutants` | The mutants of the enabled units |

It first checks that the disk holds 4 GB for the build folder and 1 GB in
TMPDIR, and stops with a plain message otherwise (`CI_BUILD_GB` and
`CI_TMP_GB` change the figures). A step that fails names the builds, tests or
proofs that failed and their logs, and every step has a limit of 90 minutes.
Every figure of the measured results below comes from a step of CI, except
those of synthesis, layout, equivalence and the gate-level runs, which name
their own targets. The release tests of `make test-long` state no figure
there, and `dv/release_tests.mk` gives the reason each of them is left out.

The last run of `.ci/run` on a clean clone of this tree, with an empty HOME
and all eight cores while the layouts ran beside it, passed in 22 minutes:
20 s of lint, 914 s of `make test COVERAGE=1` (416 tests passed, 0 failed;
5,551 s of user and system time in builds and tests), 5 s of `make coverage`,
22 s of `make quality-model`, 1 s of `make elab`, 164 s of `make formal` and
180 s of `make mutants`. After that run only documents changed.

A run of `.ci/run` restricted to two cores (`taskset -c 6,7`), while the other
six ran other work, passed in 51 minutes on the tree of the previous landing,
before the room bound, the bound after an output hold and their new cases.
It was not repeated on this tree, whose test step takes about a third
more CPU time (5,551 s against 4,183 s). That run gave 16 s of lint, 2,127 s of `make test COVERAGE=1`
(407 tests passed, the 2 listed known issues failing as listed, 4,183 s of
user and system time), 4 s of `make coverage`, 67 s of `make quality-model`,
2 s of `make elab`, 282 s of `make formal` and 587 s of `make mutants`.

Top-level tests take their stimulus and expected words from the NumPy
reference model in `dv/model`, through the case generator in `dv/tests/cases`.
`make test ONLY=tb_planes` runs one of them, release tests included. `make
test` builds each shared build once, keeps only its binary and starts the
tests on the 1920-column builds first, in a make of their own beside the make
of the other tests. Verilator's C++ is compiled under the job server of the
calling make, and the run-time library is compiled once per run. A build
whose cases run for seconds is compiled at -O1, and the unit testbenches of
`VERILATOR_O0_BUILDS`, whose runs take about a second, at -O0, because
compiling at -O2 would take longer than their runs save. The logs are in `build/tests`, those of the shared builds
in `build/tests/builds`, and each has a `.time` file with its wall, user and
system time.

## Measured results

The lag figures below come from the named targets at AXI read latency 400
with AR and R backpressure. 16P is 63,488 cycles at 1920 columns and
P = 3,968, 22,528 at the layout size (640 x 1200 x 32, P = 1,408) and 2,432
at the proof size (12 x 8 x 8, P = 152). "Change" is the largest lag change
between consecutive rows whose reach advances by one. A figure marked "make
test" or "make quality-model" was measured by the last run of `.ci/run` on
this tree (Build and test), and the others name their own run.

Every slack figure below, of synthesis and of layout, counts against the bare
clock: no margin is set aside for jitter or for skew between the clock trees
of different units, so the slack is all the margin there is. The full-size
synthesis is built with 100 ps held back from the synthesis tool, and its
slack is still counted against 2083 ps. Synthesis times with ideal clocks,
and each unit layout times its own clock tree.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Row lag, 1920 columns, identity, P = 3,968 | at most 16P | 62,912 on every row, change 0 | `make test ONLY=tb_lag_identity` |
| Row lag, identity, P about 6,600 | at most 16P | 94,496 on every row | `make test ONLY=tb_lag_identity_slow` |
| Row lag, layout size, identity | at most 22,528 | 22,464 on every row | `make test ONLY=tb_lag_layout_identity` |
| Row lag, proof size, identity, three frames | at most 2,432 | 2,368 on every row | `make test ONLY=tb_lag_proof_identity` |
| Row lag, both eyes at v = y + 4 | at most 16P, change at most 64 | at most 63,104, change 64 (1920 x 72); 55,424 to 63,104, change 64 (stub datapath at 1920 x 1200) | `make test ONLY='tb_lag_shift_down_future pace_up4'` |
| Row lag, both eyes at v = y - 4 | at most 16P, change at most 64 | at most 62,912, change 0 (1920 x 72); at most 22,464, change 0 (layout size) | `make test ONLY='tb_lag_layout_shift_up_future tb_lag_shift_up_future'` |
| Row lag, left eye at v = y - 2, right at v = y + 2 | at most 16P, change at most 64 | 59,072 to 62,912, change 64, on the stub datapath at 1920 x 1200; at most 62,912, change 64, at 1920 x 72 | `make test ONLY='tb_lag_split_future pace_split'` |
| Row lag, reach steps of two | at most 16P, change at most 64 | 55,424 to 63,104, change 64 at 1920 x 1200 on the stub datapath | `make test ONLY=pace_step2` |
| Row lag, about 1% and 3% magnification, stalls 31 rows apart | at most 16P, change at most 64 | at most 62,912, change 64 (1%, 1920 x 72); 60,992 to 62,912, change 64 (3% and 31-row stalls, stub datapath at 1920 x 1200) | `make test ONLY='tb_lag_stall_future pace_mag3 pace_stall31'` |
| Row lag, isolated stalls at 1920 x 1200, stub datapath | at most 16P, change at most 64 | 60,992 to 62,912, change 64 | `make test ONLY=pace_stall` |
| Row lag, a late bottom group, stub datapath | at most 16P | 52,544 to 63,424 | `make test ONLY=pace_bottom_late` |
| Row lag, groups of 14 and 15 rows on one source row at the top of two 32 x 160 frames back to back, P = 192 | at most 16P | 1,280 to 3,008 against 3,072, every row on its deadline, the room bound N setting rows 0 to 25 of each frame | `make test ONLY=tb_band_groups_top_tall` |
| Row lag, a band of 33 rows on one source row at 12, 24 and 32 columns | at most 16P, each row by max(deadline(y), R(y) + 16) | 545 to 2,368 against 2,432, 960 to 2,752 against 2,816 and 1,280 to 3,049 against 3,072, every row within its bound | `make test ONLY='tb_flat_band_w12 tb_flat_band_w24 tb_flat_band_top_tall'` |
| Row lag, stalls close to the bottom, stub datapath | outside the envelope now, no target | 52,736 to 65,128, row 1158 past 16P | `make test ONLY=pace_bottom_stalls` |
| Crowded reach steps (outside the envelope) | each row no earlier than its floor | row 600 at 68,096 = 15P + PACE_FLOOR at 1920 x 1200 (stub datapath) | `make test ONLY=pace_crowd` |
| Seam, identity frame then v = y - 4, four line periods of blanking | at most 16P | at most 62,912, change 0 | `make test ONLY=tb_seam_future` |
| Seam at 60 frames per second, P = 6,666, 800 cycles of blanking | at most 16P | at most 97,422 (frame 1 row 4), change 64, at 1920 x 72 | `make test ONLY=tb_seam_p6666_future` |
| Back-to-back identity frames, P = 3,968 and 6,666 | `tready` never low, lag at most 16P | never low, 62,912 on every row (1920 x 72); 95,288 on every row at 6,666 (stub datapath) | `make test ONLY='tb_lag_back_to_back pace_identity_p6666'` |
| Output held for 10 line periods, stub datapath, P = 6,666 | once the rows are back on their deadlines, the pipeline never held while the output is ready | at 6,666, from row 312 on (back on its deadline) no frozen cycle, the record ring at most 10 of 16 rows and the output buffer full at row ends; before that, while the rows recover, 1,290 cycles frozen with the output ready, which the specification excepts | `make test ONLY=pace_hold_p6666` |
| Rows after a late row (outside the lag target's conditions) | the specification's late-row bound | every row within it; peaks and rows over 16P in Known issues | `make test ONLY='tb_out_hold_p6666 tb_lag_line_pause tb_lag_line_pause_mirror tb_seam_short_blank_future tb_seam_hold_odd_row3 tb_seam_hold_tall'` |
| Grid row 0 at read latency 400 | no underrun, within 1 LSB of the floating-point sampler | no underrun row, every rectified pixel within 1 LSB | `make test ONLY=rect_grid_latency400` |
| Pair pitch, back-to-back pairs | 4W | exactly 4W at W = 12, 24, 32 and 640 | `make test ONLY='census_unit_w12 census_unit_w24 census_unit_w32 census_unit_w640'` |
| Rectifier rate with rows waiting and room in the census | one pixel per cycle per eye | one pixel every cycle on both eyes in lockstep | `make test ONLY=rect_rate` |
| Input `tready` at one pair every 2 cycles, 128 cycles of blanking | never low | never low | `make test ONLY='tb_rate_max tb_tall_rate_max'` |
| Row events with the input held at the source cache (32 x 160, one pixel per cycle, no blanking) | `MAX_ROW_LAG` equal to the lag at the ports, every E(s) equal to the ports' | both 6,727 cycles, 320 row events equal to the ports | `make test ONLY=tb_tall_port_events` |
| Paused and slow input lines (a 3,000-cycle pause inside a line, a pixel every 6 cycles) | words exact | bit-exact | `make test ONLY='tb_line_pause_identity_small tb_line_slow_grid_mid'` |
| Previous-map words late across three frame seams, 1920 columns, read latency 400 | none | none of 92,160 | `make test ONLY='dma_seam dma_seam_backpressure'` |
| Rectified luma of grid maps against the floating-point sampler | within 1 LSB | within 1 LSB on every pixel of the 5% magnification with roll | `make test ONLY='tb_rect_zoom_roll_future rect_grid_roll'` |
| Share within 1 disparity, 1920 x 1200, D = 128, plane / slanted / steps | at least 95% | 99.98% / 99.996% / 99.80% (model) | `make quality-model` |
| The same with the right eye 1 to 4 rows low, corrected by its grid | at least 95% | 99.98% / 99.996% / 99.76% (model, same run) | `make quality-model` |
| RMS error, slanted plane, 1920 x 1200, aligned / misaligned | at most 0.25 pixel | 0.173 / 0.182 pixel (same run) | `make quality-model` |
| RTL at 320 x 64, D = 64, occluding steps | bit-exact to the model | bit-exact | `make test ONLY=tb_quality_steps_future` |
| Timing, full size, slow corner | 2083 ps, 100 ps of slack aimed at | met, +167 ps estimated after repair, built with 100 ps held back from synthesis, which it met with 67 ps to spare; the latest path after repair runs within the left rectifier's sampler (`u_rect_left.u_sampler.k_fv_reg` to `l_high_high_reg`). Before repair, with ideal clocks and unbuffered nets, the worst path runs from the right rectifier grid's ring tail into its bound unit's reach decode, 1,252 ps short of the clock less the margin (design review C18) | `make synth` |
| Cells and area, full size | | 680,701 cells (162,001 registers), 1,211,647 um2 of which 1,819 macros take 1,109,468 (same run) | `make synth` |
| Layout, 640 x 1200 x 32, unit by unit | every net routed, no DRC violation, no negative slack at WC and BC | all 17 units (the glue of `gsn_top` among them) route every net with no DRC violation and meet hold at both corners with at least +15.1 ps of BC hold slack (aggregation); 15 meet setup at both corners with at least +23.9 ps of WC setup slack (framer); `gsn_top_accept` and `gsn_rect` miss WC setup on their own border budgets by 43.8 and 23.3 ps, on the start-of-frame path (Known issues). Each port is timed against its share of the committed border budgets, which add up to the period with 20 ps for the top's wires, no timing exception. About 17 minutes for the 17 units, two at a time with three router threads each, while CI ran on the same machine (`pnr/README.rst` has the table) | `make pnr`, `make pnr-check` |
| Timing of the whole top from the unit layouts, 640 x 1200 x 32 | no negative setup or hold slack at WC and BC | met: worst setup slack +120.0 ps at WC and +558.5 ps at BC, worst hold slack +47.9 ps at WC and +15.1 ps at BC over all paths; across unit borders +272.1 ps setup (WC, the start of frame from the right framer's FIFO count into the rectifiers' grid rings) and +42.6 ps hold (BC). The top's wires between units are left out and its clock tree is modelled as balanced (Known issues) | `make pnr-top-timing` |
| Equivalence of the routed netlists with the RTL | proven | all 17 units proven against the RTL of this tree, 223 s in all, one at a time | `make eqcheck` |
| Equivalence of the synthesized layout-size netlist | proven | proven from two reset cycles on this tree in about 196 s with four threads (`make synth-layout` meets the clock there with 0 ps to spare, 352,353 cells) | `make eqcheck-synth` |
| Gate level, layout size | leaves reset with every control output known; one top-level case passes | leaves reset known on this tree's netlist (`make gate-reset`, 15,159 checks over 1,008 cycles, 16 s). The case `lag_layout_identity` passes on one thread on the netlist of the tree at the start of this release, but not within the hour, and `make gate-level` was not run on this tree. The binary of `make gate-level`, run by hand with its commands, sent all 768,000 words equal to the model's over 1,714,027 cycles in 4,095 s (3,997 s of CPU), and the case check passed. On four threads the testbench drops and doubles words (Known issues). The same case on the RTL with the macro models passes on this tree, all 768,000 words equal to the model's over 1,714,027 cycles, in 211 s with its build (`make gate-level-rtl`) | `make gate-reset`, `make gate-level`, `make gate-level-rtl` |
| Line and branch coverage of the RTL | at least 90% each, every cover point hit | 99.8% of lines (3,694 of 3,701) and 99.5% of branches (2,068 of 2,078) in the last CI run, every file above 85%, every cover point of the plan hit | `make test COVERAGE=1`, then `make coverage` |
| Proofs at 12 columns and 8 disparities | every proof unbounded or with its depth | all 26 tasks of `make formal` proven by k-induction or PDR, none bounded: map write and read paths, run-length lines, aggregation timing, skew buffer and path-row words, the census ring, the pacer and its drain time (every row ends by its deadline, five layered tasks, each assuming only those below it), the lag targets of the target engine, the engine's ports with the target engine as RTL, its source rule over any number of frames and its line rule for every row, and the port cycle through the framers to the source row events and their ring; 164 s of wall time, eight tasks at a time, in the last CI run on this tree, and 282 s two at a time in the run on two cores (Build and test). The 16-line limit at the engine's ports is proven only in links, joined by argument for rows whose deadline is set by U or the late-row term and, row by row, where the reach advances (Known issues) | `make formal` |
| Mutants (deliberate test bugs) | 30 or more, half in control logic, at most two waived | 45 rows, 23 control and 22 data, among them five that carry the faults of rows whose lines moved and two written for refinement's vote slots (`dv/mutants/README.rst`): 40 killed, 4 proved equivalent by eqy (M16, M19, M30, M42), 1 waived (M13), in 180 s in the last CI run (the runner prints these counts and fails on an open row or a third waiver). The four proofs passed in this release (`make mutant-proofs`), each on RTL of its unit that this tree has: M42 after the read cap, M19 and M30 after the pacer's change, and M16 at the start of the release, whose aggregation RTL is unchanged | `make mutants`, `make mutant-proofs` |

The full-size quality figures come from the bit-exact model, because the RTL
can't be simulated at 1920 x 1200 in CI. The RTL runs the same scenes at
320 x 64 and sends exactly the model's words (`make quality-rtl`, last run on
an earlier release). [dv/quality/README.rst](dv/quality/README.rst) has the
scenes, the scoring and the tables. The default register values meet every
quality target, so they are unchanged.

## Known issues

Each failing test below is listed in `dv/known_issues.mk` with what was seen.
No release is claimed: the items below include the larger macro area of the
two-port RAMs and a gate-level case that does not finish within its hour.

| Item | Kind | Reason |
|---|---|---|
| Write-gate windows of one eye | Cases beyond the specification | Top-level cases of the write gate's windows found two faults, now fixed. A cancel of a later frame withdrew the reach answers of the current one (design review V8), and with the left grid's reads held the 16 outstanding reads blocked the right grid too, which left wrong words in frame 0 (V5, V10). Each read client now has a limit of its own, and `tb_rect_left_grid_underrun_held` passes bit-exact (a release test). With one eye's map far from the other's (v = y - 70, or v = y + 40 falling by 36 rows), one eye is held far longer than the other, its start of frame comes more than `SOF_WINDOW` cycles after the other's, and the specification discards the frame. The cases of those maps run two or three times and pair their frames at the cycles in which the ports took each beat (review V9). `tb_gate_pair_far` passes with frame 0 exact and frames 1 and 2 discarded as unpaired. `tb_gate_pair_fold`, `tb_gate_pair_far_seam` and `tb_gate_pair_cancel` delay the leading eye's start of a later frame by the lead a first run measured, and pass with that frame paired and exact, the first two across a seam with one eye far from the other. Every refused beat of these cases meets the hold rule |
| Border budgets on the start of frame | Target missed after five attempts | Two unit layouts miss setup at WC on their own border budgets (`make pnr-check`): `gsn_top_accept` by 43.8 ps, from `sof_right` to `frame_cancel`, and `gsn_rect` by 23.3 ps, from `frame_cancel` to `ahead_valid`. The path runs from a framer's AXI input through the acceptance unit, the rectifiers and the target engine into the glue, and crosses four unit borders in one cycle. Its budget leaves the acceptance unit 62.8 ps, against 73.5 ps before the target engine's pair bounds also took `frame_cancel`, and the unit's port buffers alone take about 51 ps. Timed whole from the unit layouts, every path between units meets the clock by at least 272.1 ps at WC, and this path is the worst of them (`make pnr-top-timing`), so the budgets given to these units are tighter than the path needs. Writing the cancel out so that the SOF inputs come in next to the output took the acceptance unit's miss from 45.0 to 35.4 ps on the previous table, and the table regenerated before the pair bounds to 29.3 ps, with `gsn_rect` 22.5 ps to spare; that is the best figure, on a tree without the pair bounds. On the tree before the paired ring words one round that moved the budgets by the layouts' own port slacks (`make border-layout-round`) made the acceptance unit meet but left the rectifier and the target engine 12.8 and 11.3 ps short, so it was not kept. Registering the start of frame between the framers and the acceptance unit would cut the path, but changes the acceptance timing at the ports and was not done |
| Top wires and clock tree | Weakness | The top is laid out unit by unit, and its own wires between the units are laid out in no unit: the timing of the whole top joins the units' parasitics at their ports with no wire between them, and the border budgets keep 20 ps per border for such a wire, less than one buffer at the slow corner (24 ps). Synthesis puts repeaters on 43 border nets of the flat run (`frame_cancel` and `rst_n` among them). The top's clock tree is not built either: the timing of the whole top models it as balanced, the last registers of every unit seeing the clock together at each corner, with no skew or on-chip variation of its own. The glue unit holds the reset and `pipe_en` registers of every late unit, so those nets run from one place to all of them (design review U5, U6) |
| Write gate at frame seams | Target missed | A map whose last rows, all at reach H - 1, read nearly the whole 63-row span (review G2) holds the input at a seam whatever the gate, because the next frame's first rows overwrite source rows those rows still read: with v = y + 8 and the first 32 columns of rows 65 to 71 reaching up to 62 rows higher, `tready` is low for 10,246 cycles back to back at P = 3968, and for 2,566 with such rows at v = y + 4. Words stay exact, and every refused beat meets the specification's hold rule. Tests `tb_gate_seam_full_span`, `tb_gate_seam_full_span_down4` |
| Macros of the two-port RAMs | Weakness | Detailed routing left hundreds of violations at the pins of `fakeregfile_128x64`, whose M4 supply rails start 0.024 um from them (design review C8), so the two-port RAMs are tiled from 64-word and 32-word register files. That took the full size from 965 macros to 1,689 and the macro area from 943,706 um2 to 1,076,531 um2 when it was made. With refinement's vote RAM of eight jobs the full size holds 1,810 macros in 1,107,404 um2 (`make synth`). The whole top has not been laid out flat, as an earlier flat layout did not finish detailed routing |
| Gate-level case | Target missed after three attempts | `make gate-level` rewrites the synthesized layout-size netlist of the tree at the start of this release (before the pacer's late-row change and the read cap), 334,078 standard cells, as assigns and registers, each cell kind checked against its Liberty function, runs the reset testbench on it and builds it with the top-level testbench in Verilator. The C++ is split into functions of at most 1,000 statements and compiled at -O2. The build took 1,762 s on 8 cores shared with other jobs (verilating about 9 minutes in 4.0 GB, compiling about 20 minutes with four jobs), and the run managed about 320 cycles per second of CPU, against 118 at -O0 on an earlier tree. The target's run was stopped by hand after 260,000 cycles in 25 minutes, its 107,520 words equal to the model's. The same binary then ran the whole case by hand: all 768,000 words equal to the model's and the case check passed, in 4,095 s (3,997 s of CPU, about 430 cycles a second), which is 8 minutes over the run's limit. Built for four threads (2,428 s), the run reached 930,000 cycles in its first 9 minutes, which would finish the frame within the hour, but it did not give a valid result. On several threads the testbench samples the output stream in a race with the design's clock edge, so words were dropped or doubled from cycle 639,208 (frame 0, row 437, column 223), seven times in 533,425 words. The RTL with the same macro models shows the same on four threads in a run by hand (words dropped from cycle 26,798), while on one thread it passes (`make gate-level-rtl`, and seeds 2 and 3 by hand). When the machine became loaded, the four threads also spent most of their time waiting for each other (10,000 cycles took over a minute), and the run was stopped after 1,190,000 cycles. The target therefore runs on one thread (`GATE_LEVEL_THREADS`). A testbench that samples the outputs in an order the simulator keeps on several threads would allow the four-thread build, but that change has not been made or tried. The case's row-event check reads nets of the events unit, which the netlist does not have, so the target turns it off and every output word is still compared |
| Proofs | Not closed | `make formal` proves every task of `FORMAL_RUNS` in CI, among them the engine's ports with the target engine as RTL, the source rule by k-induction over any number of frames, the line rule for every row, and the path of the port cycle through the framers to the row events and their ring (`events:framer`, `events:prove`), so E(s) is taken at the ports. The 16-line limit at the engine's ports is not proven as one statement. The target rule (`lag:target`), the row's own entry (`engine:ports`) and the pacer's drain time (the five `pacer:drain` tasks) are each proven unbounded in `make formal`, and the formal README (Limits, The lag bound at the ports) joins them for rows whose deadline is set by U or the late-row term and, row by row, where the reach advances. Open are rows set by the floor schedule (Lo is cut in the proof) and the W spacing of U16 within groups of rows that share a source row, whose premises are asserted in the envelope cases only. By reading we found that each walk predicts the events past its own source row, so two rows where the reach advances can come closer than W after a line shorter than P (design review C20). The drain proof assumes output ready, entries taken 2W + 8 cycles ahead and every word of a row in the buffer by its floor; the engine checker asserts these, and the premises of the argument, only in cases run with `+drain_assumptions` (`tb_lag_proof_identity`, `make formal-sva`). In `make formal-long` the cover task `pacer:drain_cover` runs into its time-out of 2,400 s. The engine proofs assume that refinement gives a row's words in raster order and only after both eyes sent its source row, which bound checkers assert in every top-level test |
| Rows after a late row | Outside the lag target | With the output held or the blanking below the seam table, the rows after a late row leave as the pair schedule makes them ready, two rows every 4W, and the lag falls by P - 2W a row. Words stay exact, no input beat is refused and every row meets the specification's late-row bound: `tb_seam_short_blank_future` (one line period of blanking) peaks at 66,157 with 14 rows over 16P, `tb_out_hold_shift_down_future` (20 line periods of output hold, layout size, a release test of `make test-long`) has 119 rows over 16P among rows 300 to 421, and `tb_out_hold_p6666` (20 line periods of output hold at P = 6,666) peaks at 226,687 with 29 rows over 16P among rows 12 to 41, checked within 16P from row 42. Behind a source line paused by 10,000 cycles (row 40 of 72) `tb_lag_line_pause` peaks at 66,013 with 12 rows over 16P, and `tb_lag_line_pause_mirror`, whose mirrored rows can't stream, at 67,933 with 12 rows over 16P, every row within the bound. Across a seam without blanking the rows of the later frame come behind its pairs 0 to 3, and the bound counts them: after 30 line periods of hold from row 3 at 64 x 25 (`tb_seam_hold_odd_row3`) frame B's row 0 ends 516 cycles after its deadline |
| Room bound ahead of need | Target missed | The room bound N of the deadline takes a pair's start from a bound on it that the events give at least 3W ahead, up to about three line periods early, so it can send rows out before a pair needs their room. In `tb_bottom_group13_tall` (32 x 160, v = y + 12 so that 13 rows share source row H - 1, P = 192, an identity frame after 4 line periods of blanking) N sets the deadlines of rows 135 to 147, and the lag changes by up to 316 cycles between rows whose reach advances by one, although the map lies inside the envelope (design review N2). The specification's 64-cycle promise does not cover rows whose deadline N sets, and the case checks the 16-line limit, the bound on late rows and the first pixels, all met, but not the step |
| Room bound in time | Weakness | The tracker learns an event once the events unit has counted its row. A row held in a framer's FIFO, in the start-of-frame pairing window or behind the write gate, is counted late, and a row whose room line passed meanwhile leaves on the deadline it would have without N. The E(0) term of pair 0 leaves W - 2 cycles, and the tracker needs about 9, so below about 20 columns a row whose deadline that term sets can end after it. In frames of fewer than 21 rows no row gets a bound, as the specification says. No case run so far has such a row, and the tracker has no proof of its own: the engine and lag proofs take it as a black box and the pacer proofs take free bounds (design review N4 to N6) |
| Late-row bound in the checker | Weakness | The case checker applies the specification's late-row bound with its extra W for maps whose rows read their newest source row right to left (review K21), and a paused source line has lag cases on the identity and on a mirrored map (review K17, `tb_lag_line_pause`, `tb_lag_line_pause_mirror`). The pacing stub hands both rows of a pair on together, where the RTL makes the second row ready 2W after the first, so its late rows and buffer figures are kinder than the RTL's |
| Input hold check | Weakness | The port check of the hold rule counts a row as needed until both rectifiers have read it, from the model's read bound. Neither late-grid case at 1920 x 72 (`tb_rect_late_grid_held_future` and `tb_rect_left_grid_underrun_held`, release tests) refuses a beat since each read client has its own limit (design review V10), so their hold is not exercised there. `tb_rect_late_grid_gate` (32 x 160, one pixel a cycle, every row of frame 0 a grid underrun) does hold each eye, for 450 cycles in rows 122 to 159, and is checked (review V11). The check refuses to judge a case whose row 0 reaches 62 rows or more, a case with a reset and a malformed frame, and fails such a case instead |
| Previous map short of reads | Weakness | The grids hold at most 2 reads each and 3 together in every cycle, so reads that the memory holds for the grids leave the previous map 13, and `tb_read_left_held_prev` and `tb_read_grids_held_prev` now have no late word (design review L1, L2). Note that 13 reads carry a read latency of at most 416 cycles at the fastest pixel rate. Beyond that the in-order prefetch falls behind and nearly every word after the first late one is late too (79,178 of 92,160 in the seam testbench at latency 450, run by hand). A skip-ahead after a late word helped there but lost the rest of a frame behind a memory stall, so it was taken out again (design review L5) |
| Lag with late grid rows | By specification | A row whose grid rows are late is offered to the pacer only once its source row is in, so the rows before it wait for their targets and the frame has no lag promise. The late-grid cases check words and counters only |
| Run budget of W/8 | Weakness | A plane at a half-integer disparity needs 347 to 478 runs a row at 1920 columns against 240, so such rows fall back to the horizontal vote. The targets are met all the same |
| Quality scenes of the RTL | Weakness | CI measures the quality targets at full size with `make quality-model` and runs the RTL on the occluding steps at 320 x 64 (`tb_quality_steps_future`). The other five scenes at 320 x 64 run only in `make quality-rtl` and `make test-long`, for their time on two cores |
| First pixel of a row | Weakness | The port checks judge most rows by their last pixel, and `a_engine_late_first_wait` lets a first pixel wait 2 or 3 cycles, so a first pixel a few cycles late passes where its row has slack. The case checker holds every first pixel to the rule (`check_first_pixel`) only in the late-row cases of the pacer review (`tb_late_row_*`, `tb_late_short*`, `tb_late_seam_pause_small`); the 1920-column lag cases don't set it (design review P5) |
| Checker start | Weakness | The RAM checkers have no reset of their own and skip the first two clock edges, which relies on every testbench holding reset from time 0 |
| Coverage | Weakness | A run stopped by an assertion leaves no coverage data, so a known failing case adds nothing to the figures |
| CI time on two cores | Not measured | `.ci/run` on two cores passed in 51 minutes on the tree of the previous landing. On this tree it was run on eight cores only (22 minutes); its test step takes about a third more CPU time than that tree's, so a two-core run should take about an hour, but that was not measured |
