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
  last pair the tail rows are voted at one column a cycle, each tail job
  starting once the output buffer has room for its row.
- The output pacer. Each row's deadline is the latest schedule with lag at
  most `L = 12P + PACE_CONST`, rows at least W apart, at most 64 cycles of lag
  change where the reach advances by one (with ramps ahead of a group of rows
  that share a reach), never before the row's data-ready floor, which counts
  a pair from the end of its newest rectified row, and after a late row a lag
  that falls by at most 64 cycles a row within 16 line periods. Targets are
  computed from the port events alone. A row on its schedule leaves at one
  pixel every 2 cycles and a row behind it at one pixel a cycle. Rows whose
  words are late leave as soon as the pair schedule has them ready, within the
  specification's late-row bound. A four-row output buffer, the output stream
  and lag measurement.
- The AXI4 master with map writes in 64-byte bursts and three read clients
  (two grids and the previous map), grids first up to three reads while the
  previous map waits, at most 16 reads outstanding.
- The APB4 register file with status, interrupts and counters.
- Per-unit registered resets, with the register file, framers, acceptance,
  DMA and pacer on the reset input itself, so every port keeps the
  specification's reset behaviour.

## Build and test

The build needs Verilator 5.052, slang, Python 3 with NumPy and the team's
synthesis tool, router, simulator and equivalence checker, which
[tools/README.rst](tools/README.rst) lists with the step each one runs.

| Command | What it does |
|---|---|
| `make test` | Every unit and top-level test but the release tests, self-checking, with a `N passed, N failed` summary. `COVERAGE=1` builds the top-level and some unit builds with line and branch coverage |
| `make coverage` | Line and branch coverage per RTL file, merged over the last `make test COVERAGE=1`, and every cover point of `dv/coverage/cover_plan.txt` |
| `make test-long` | The release tests of `dv/release_tests.mk`, each with the reason it is not in `make test` |
| `make lint` | Verilator `-Wall` and slang on the full, layout and proof builds |
| `make elab` | Synthesis elaboration at full size: no latch, loop, undriven or multiply driven net |
| `make synth` | Full-size synthesis at the slow corner, 2083 ps |
| `make pnr`, `make pnr-check` | Layout at 640 x 1200 x 32 at both corners, and the check of its reports (`pnr/README.rst`) |
| `make eqcheck`, `make eqcheck-synth` | Equivalence of the layout's netlist, and of the synthesized netlist, with the RTL |
| `make gate-reset`, `make gate-level` | The synthesized layout-size netlist leaving reset from unknown values, and one top-level case on it |
| `make mutants` | The mutant table of `dv/mutants` for the enabled units |
| `make formal`, `make formal-long`, `make formal-sva` | The proofs of `formal/` at 12 columns and 8 disparities, the long covers, and the properties' concurrent twins in the four-state simulator |
| `make quality-model` | The reference model on the quality scenes at 1920 x 1200 and 128 disparities, about four minutes |
| `make quality-rtl` | The RTL on the same scenes at 320 x 64 and 64 disparities, scored |
| `make mutant-proofs` | The equivalence proofs of the mutants that no test can kill |

CI runs `.ci/run`, which installs what it needs and calls `make lint`,
`make test COVERAGE=1`, `make coverage`, `make elab` and `make mutants`. The
proofs are not in CI yet (see Known issues). It first checks that the disk
holds 4 GB for the build folder and 1 GB in TMPDIR, and stops with a plain
message otherwise (`CI_BUILD_GB` and `CI_TMP_GB` change the figures). A step
that fails names the builds and tests that failed and their logs, and every
step has a limit of 90 minutes.

The last run of `.ci/run` on a clean clone of this release, with an empty
HOME, on 8 cores, passed in about 24 minutes: 18 s of lint, 18 minutes of
`make test COVERAGE=1` (310 tests, the listed known issues failing as listed,
7,949 s of user and system time in builds and tests), 8 s of `make coverage`,
3 s of `make elab` and 5 minutes of `make mutants`. From its user time a
machine with 2 cores would need about 75 minutes; that was estimated, not
measured.

Top-level tests take their stimulus and expected words from the NumPy
reference model in `dv/model`, through the case generator in `dv/tests/cases`.
`make test ONLY=tb_planes` runs one of them, release tests included. `make
test` builds each shared build once, keeps only its binary and starts the
tests on the 1920-column builds first, in a make of their own beside the make
of the other tests. Verilator's C++ is compiled under the job server of the
calling make, and the run-time library is compiled once per run. The logs are
in `build/tests`, those of the shared builds in `build/tests/builds`.

## Measured results

The lag figures below were measured on the merged tree of this release by the
named targets, at AXI read latency 400 with AR and R backpressure. 16P is
63,488 cycles at 1920 columns and P = 3,968, 22,528 at the layout size
(640 x 1200 x 32, P = 1,408) and 2,432 at the proof size (12 x 8 x 8,
P = 152). "Change" is the largest lag change between consecutive rows whose
reach advances by one.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Row lag, 1920 columns, identity, P = 3,968 | at most 16P | 62,912 on every row, change 0 | `make test ONLY=tb_lag_identity` |
| Row lag, identity, P about 6,600 | at most 16P | 94,496 on every row | `make test ONLY=tb_lag_identity_slow` |
| Row lag, layout size, identity | at most 22,528 | 22,464 on every row | `make test ONLY=tb_lag_layout_identity` |
| Row lag, proof size, identity, three frames | at most 2,432 | 2,368 on every row | `make test ONLY=tb_lag_proof_identity` |
| Row lag, both eyes at v = y + 4 | at most 16P, change at most 64 | 55,232 to 62,912, change 64 (1920 columns); 19,904 to 22,464, change 64 (layout size); 55,232 to 62,912 at 1920 x 1200 on the stub datapath | `make test ONLY='tb_lag_shift_down_future tb_lag_layout_shift_down_future pace_up4'` |
| Row lag, both eyes at v = y - 4 | at most 16P, change at most 64 | 55,232 to 62,912, change 0 (1920 columns); 19,904 to 22,464 (layout size) | `make test ONLY='tb_lag_shift_up_future tb_lag_layout_shift_up_future'` |
| Row lag, left eye at v = y - 2, right at v = y + 2 | at most 16P, change at most 64 | 59,072 to 62,912, change 64, at 1920 x 72 and on the stub datapath at 1920 x 1200 | `make test ONLY='tb_lag_split_future pace_split'` |
| Row lag, reach steps of two | at most 16P, change at most 64 | 59,072 to 62,912, change 64 (steps at rows 33 and 65); 55,232 to 62,912, change 64 (steps every 44 rows over the bottom 177 rows, stub datapath) | `make test ONLY='tb_lag_reach_step2 pace_step2'` |
| Row lag, about 1% and 3% magnification, stalls 31 rows apart | at most 16P, change at most 64 | 60,992 to 62,912, change 64 (1%, 1920 columns; 3% and 31-row stalls, stub datapath); 21,824 to 22,464, change 64 (layout size) | `make test ONLY='tb_lag_stall_future pace_mag3 pace_stall31 tb_lag_layout_stall_future'`, `make test-long` for the layout-size 3% and 31-row cases |
| Row lag, isolated stalls at 1920 x 1200, stub datapath | at most 16P, change at most 64 | 60,992 to 62,912, change 64 | `make test ONLY=pace_stall` |
| Row lag, a late bottom group and stalls close to the bottom (outside the 64-cycle promise) | at most 16P | 52,032 to 63,424, row 1199 at 16P - 64 | `make test ONLY='pace_bottom_late pace_bottom_stalls'` |
| Seam, identity frame then v = y - 4, four line periods of blanking | at most 16P | 55,232 to 62,912, change 0 | `make test ONLY=tb_seam_future` |
| Seam at 60 frames per second, P = 6,666, 800 cycles of blanking | at most 16P | 89,742 to 97,422 on the stub datapath (row 4 at L + 2,134, back at L by row 38), change 64; every row on the model's deadline at 1920 x 72 | `make test ONLY='pace_down4_seam_p6666 tb_seam_p6666_future'` |
| Back-to-back identity frames, P = 3,968 and 6,666 | `tready` never low, lag at most 16P | never low, 62,912 (1920 columns); 95,288 on every row at 6,666 (stub datapath) | `make test ONLY='tb_lag_back_to_back tb_lag_back_to_back_slow pace_identity_p6666'` |
| Grid row 0 at read latency 400 | no underrun, within 1 LSB of the floating-point sampler | no underrun row, every rectified pixel within 1 LSB, lag 57,152 to 62,912 | `make test ONLY='tb_rect_row0_latency400_future rect_grid_latency400'` |
| Pair pitch, back-to-back pairs | 4W | exactly 4W at W = 12, 24, 32 and 640 | `make test ONLY='census_unit_w12 census_unit_w24 census_unit_w32 census_unit_w640'` |
| Rectified row against its newest source row, identity at sensor pace, 64 columns | | first pixel 98 to 106 cycles before the source row ends, last 14 after | `make test ONLY=rect_stream_sensor` |
| Rectifier rate with rows waiting and room in the census | one pixel per cycle per eye | one pixel every cycle on both eyes in lockstep | `make test ONLY=rect_rate` |
| Input `tready` at one pair every 2 cycles, 128 cycles of blanking | never low | never low | `make test ONLY='tb_rate_max tb_tall_rate_max'` |
| Paused and slow input lines (a 3,000-cycle pause inside a line, a pixel every 6 cycles) | words exact | bit-exact, no bubble inside a census row | `make test ONLY='tb_line_pause_identity_small tb_line_slow_grid_mid'` |
| Share within 1 disparity, 1920 x 1200, D = 128, plane / slanted / steps | at least 95% | 99.98% / 99.996% / 99.80% | `make quality-model` |
| The same with the right eye 1 to 4 rows low, corrected by its grid | at least 95% | 99.98% / 99.996% / 99.76% | `make quality-model` |
| RMS error, slanted plane, 1920 x 1200, aligned / misaligned | at most 0.25 pixel | 0.173 / 0.182 pixel | `make quality-model` |
| RTL at 320 x 64, D = 64, the six scenes above | bit-exact to the model | bit-exact, within 1: 95.5% to 99.9% (not rerun on this release) | `make quality-rtl` |
| Previous-map words late across three frame seams, 1920 columns, read latency 400 | none | none of 92,160 | `make test ONLY='dma_seam dma_seam_backpressure'` |
| Rectified luma of grid maps against the floating-point sampler | within 1 LSB | within 1 LSB on every pixel of the 5% magnification with roll | `make test ONLY='tb_rect_zoom_roll_future rect_grid_roll'` |
| Timing, full size, slow corner | 2083 ps, 100 ps of slack aimed at | met, +35 ps estimated after repair; before repair the worst path is 454 ps short, in the rectifier's grid unit. Run on the tree before the pacer, rectifier and datapath changes of this release were merged | `make synth` |
| Cells and area, full size | | 600,297 cells (146,272 registers), 1,030,661 um2 of which 950 macros take 939,579 (same tree as above) | `make synth` |
| Layout, 640 x 1200 x 32 | every net routed, no DRC violation, no negative slack at WC and BC | not met: detailed routing stopped unfinished (16,888 violations after six passes); after global routing +151 ps setup and +20 ps hold over both corners with estimated wires. Synthesis at this size: 374,844 cells, 326,112 um2 of which 313 macros take 271,594 | `make pnr` |
| Equivalence with the RTL, layout size | proven | the netlist after global routing and the synthesized netlist both proven equivalent; the final routed netlist was never written | `make eqcheck`, `make eqcheck-synth` |
| Gate level, layout size | leaves reset with every control output known; one top-level case passes | leaves reset known (`make gate-reset` passes); the top-level case was not run, the four-state simulator managing about 150 cycles a second | `make gate-reset`, `make gate-level` |
| Line and branch coverage of the RTL | at least 90% each, every cover point hit | 99.8% of lines and 99.6% of branches over 205 runs, every cover point of the plan hit | `make test COVERAGE=1`, then `make coverage` |
| Proofs at 12 columns and 8 disparities | every proof unbounded or with its depth | map write and read paths, run-length lines, aggregation timing, skew buffer and path-row words, the pacer, the engine's ports and its deadline rule proven (k-induction or PDR), the source rule bounded to 30 steps; the census ring (induction undecided), the drain time and the lag targets fail on the new pacer and census | `make formal` |
| Mutants (deliberate test bugs) | 30 or more, half in control logic, at most two waived | 37 rows, 18 control and 19 data: 32 killed, 2 proved equivalent by eqy (M16, M19), 3 waived (M13, M30, M42), one over the limit | `make mutants`, `make mutant-proofs` |

The full-size quality figures come from the bit-exact model, because the RTL
can't be simulated at 1920 x 1200 in CI. The RTL runs the same scenes at
320 x 64 and sends exactly the model's words. [dv/quality/README.rst](dv/quality/README.rst)
has the scenes, the scoring and the tables. The default register values meet
every quality target, so they are unchanged.

## Known issues

Each failing test below is listed in `dv/known_issues.mk` with what was seen.
No release is claimed: the items below include a regression, a missed lag
target and the layout.

| Item | Kind | Reason |
|---|---|---|
| Tail jobs without output room | Design change | Once the next frame's first pair has come, the remaining tail jobs of a frame start without room in the output buffer and their words wait in the vote RAM. Without this, seams with little blanking (`tb_seam_no_blank_future`, `tb_seam_p6666_future`), the framing-error bench (`top_w32_errors`) and skipped frames (`tb_frame_skipped`) held the pipeline with the output ready. It was added last and run on those cases, the refine unit tests and a few dozen top-level cases, not on the whole suite before the landing run |
| Lag after a late row | Target missed | After a row that left late, K asks the following rows to come back by at most 64 cycles a row, but where their data is late too they leave 2W apart and win back only 128 cycles a row. `tb_seam_short_blank_future` (one line period of blanking, where the seam needs 5,056 cycles) keeps frame 1's rows 5 to 24 above 16P (row 5 at 66,029); `tb_out_hold_shift_down_future` (output held for 20 line periods at the layout size with v = y + 4, a release test) keeps rows 300 to 469 above 16P, peak 49,983, and 161 rows end after their deadlines. Words are exact and no input beat is refused in both |
| Floor of the pacer against the census | Weakness | `PACE_FLOOR = 2W + 4D + 384` counts a pair from the start of its newest rectified row, as rows stream. The census now takes a pair only once that row is complete (design review K9), about 2W later at the sensors' fastest rate. The floor binds only outside the envelope (the crowded steps of K8, `pace_crowd` on the stub datapath, which models the streaming start), so rows there can leave after their deadlines. Not measured on the merged tree |
| Output buffer during recovery | Weakness | With the lag held near 16P after a late row, at P = 5,000 and 6,666 the four-row output buffer fills and the output holds the pipeline while it is ready (design review K12, worked by hand, not measured). The specification excepts that recovery from its promise |
| Write gate at frame seams | Target missed | A map whose last rows, all at reach H - 1, read nearly the whole 63-row span (review G2) holds the input at a seam whatever the gate, because the next frame's first rows overwrite source rows those rows still read: with v = y + 8 and the first 32 columns of rows 65 to 71 reaching up to 62 rows higher, `tready` is low for 12,183 cycles back to back at P = 3968, and for 4,503 with such rows at v = y + 4. Words stay exact, and every refused beat meets the specification's hold rule. Tests `tb_gate_seam_full_span`, `tb_gate_seam_full_span_down4` |
| Write gate windows | Weakness | The windows after a drop of the pair reach (design review G3) and after a frame cancel or before the first asked row are tested at unit level (`rect_gate_fold`, `rect_gate_pair_fold`, `rect_gate_pair_cancel`, `rect_gate_pair_far`), words against the rule, but the input hold they cause is not judged against the specification's hold rule there |
| Input hold check | Weakness | The rule of the specification for when `tready` may be low is checked at the ports by `check_case.py` (`check_hold`) on the output hold, seam, write gate and late-grid cases, from each eye's write bound in the model. It counts a row as not yet needed only once its last word has left the output, so a hold that outlasts the rectifier's read of a row by less than the rows inside the datapath is not caught. The late-grid cases run at 64 x 24, where the input is never held, so the hold that makes a row an underrun is not checked at the ports. The bound checker's `a_ready_needed` is kept for the rectifier's own source interface. It still uses span floors, because it does not see the grid, so it checks the gate loosely. It fired on the layout cases, where the left grid overlapped the right one in the case's memory and the gate held the input on the left eye's own reach (design review G7, fixed) |
| Lag with late grid rows | By specification | A row whose grid rows are late is offered to the pacer only once its source row is in, so the rows before it wait for their targets and the frame has no lag promise. The late-grid cases check words and counters only |
| Run budget of W/8 | Weakness | A plane at a half-integer disparity needs 347 to 478 runs a row at 1920 columns against 240, so such rows fall back to the horizontal vote. The targets are met all the same |
| Proofs | Not closed, not in CI | `make formal` fails on the merged tree: the census ring proof is undecided (its k-induction needs invariants for two pairs in flight), and the drain time and lag target proofs name registers of the earlier pacer and target engine and do not elaborate. The others pass (see Measured results). The 16-line limit at the engine's ports is not proven, and the source rule is bounded to 30 steps and rests on the assumption that refinement gives a row's words only after both eyes sent its source row. `.ci/run` leaves `make formal` out until it passes |
| Timing margin | Target missed after two attempts | `make synth` meets 2083 ps with 35 ps of estimated slack. With 100 ps reserved in the constraints, three runs gave 106, 101 and 89 ps, none on the final RTL, so no reserve is committed. The limit is 32-bit adders that synthesis builds as ripple chains (the sequencer's virtual time, the events unit's line gap, the target engine's products), and before repair the rectifier's grid unit, 454 ps short. The merged tree of this release was not synthesized |
| Layout (`make pnr`) | Target missed after two attempts | The first attempt's clock tree (29 levels, 337 ps skew) left the ports 962 ps short of hold; the second, with port delays timed against the clock tree, met +151 ps setup and +20 ps hold after global routing, but detailed routing was stopped after six passes with 16,888 violations, so no routed figure exists. Run on the tree before this release's RTL changes |
| Equivalence and gate level | Not complete | The equivalence checker proved the netlist after global routing and the synthesized netlist, not a final routed netlist. The top-level case on the synthesized netlist (`make gate-level`) was not run to its end |
| Mutant table | Weakness | 37 rows, 18 in control logic and 19 in data logic, after M10 left with its line. M42 (the DMA's drop flag) survives its test and is equivalent by reasoning, but its equivalence run of 6,284 partitions did not finish (1,571 proven, none failed), so it is waived as a third row, one over the limit of two |
| Coverage | Weakness | A run stopped by an assertion leaves no coverage data, so a known failing case adds nothing to the figures. Four arms of the rectifier grid unit, two of the census, one of the pacer and one branch of `gsn_top.v` (both eyes underrunning together for four cycles or more) are not hit, and `min_pair` of `gsn_agg_path.v` is never called |
| CI time | Not measured on 2 cores | `.ci/run` took about 24 minutes on 8 cores, within the half hour aimed at. The 2-core figure of about 75 minutes is an estimate from user time. The long lag cases moved to `make test-long`, listed with their reasons in `dv/release_tests.mk`, were last run by this release's verification runs, not by a `make test-long` run |
