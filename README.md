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
  source row it would overwrite, from each row's lowest source row, underrun rows
  that fall back to the identity or the newest grid row of the frame, and a
  bilinear sampler with clamp and span flags. The cache is kept in two copies,
  so both eyes sample one pixel a cycle in lockstep and catch up after a reach
  stall.
- 9x7 census of both eyes on a two-row skewed wavefront, 64 Hamming lanes at two
  cycles per pixel, left-edge invalidation, search offset and the temporal
  bonus from a previous map that the cost unit prefetches itself.
- Four-path semi-global aggregation (left, upper-left, upper, upper-right) on
  the two-row wavefront, with the skew buffer and the path-row SRAM, P1, the
  edge-adaptive P2, the bank-load clamps and a four-cycle recurrence loop.
- Winner selection with lowest-disparity ties, uniqueness, the equiangular
  subpixel fit, the right-view running minimum, the left-right check and
  confidence.
- Cross-based refinement with horizontal and vertical votes, run-length-coded
  row buffers with a budget of W/8 runs a row and its overflow rule, and each
  column handed to the output as soon as its vote is done.
- The output pacer, which paces every row to the lag target `12P + PACE_CONST`
  found over a look-ahead of min(320, W) rows of the reach, with P the shortest
  of the frame's first four line periods and `PACE_CONST` capped so that the
  target stays within 16 line periods at every size, a three-row output buffer,
  the output stream and lag measurement.
- The AXI4 master with map writes in 64-byte bursts and three read clients
  (two grids and the previous map), grids first up to three reads while the
  previous map waits, at most 16 reads outstanding.
- The APB4 register file with status, interrupts and counters.

## Build and test

The build needs Verilator 5.052, slang, Python 3 with NumPy and the team's
synthesis tool and simulator, which [tools/README.rst](tools/README.rst) lists
with the step each one runs.

| Command | What it does |
|---|---|
| `make test` | Every unit and top-level test, self-checking, with a `N passed, N failed` summary |
| `make lint` | Verilator `-Wall` and slang on the full, layout and proof builds |
| `make elab` | Synthesis elaboration at full size: no latch, loop, undriven or multiply driven net |
| `make synth` | Full-size synthesis at the slow corner, 2083 ps |
| `make mutants` | The mutant table of `dv/mutants` for the enabled units |
| `make formal` | The formal proofs of `formal/` at 12 columns and 8 disparities |
| `make quality-model` | The reference model on the quality scenes at 1920 x 1200 and 128 disparities, about four minutes |
| `make quality-rtl` | The RTL on the same scenes at 320 x 64 and 64 disparities, scored |
| `make mutant-proofs` | The equivalence proofs of the mutants M16 and M19, which no test can kill, about half an hour |

CI runs `.ci/run`, which installs what it needs and calls `make lint`,
`make test`, `make elab` and `make mutants`. It first checks that the disk holds
4 GB for the build folder and 1 GB in TMPDIR, and stops with a plain message
otherwise (`CI_BUILD_GB` and `CI_TMP_GB` change the figures). A run on a clean
clone peaked at 1.4 GB in the build folder, sampled every 15 s, where the
earlier flow already held 7.6 GB when its `make test` was stopped part way. A
step that fails names the builds and tests that failed and their logs.

The last run of `.ci/run` on a clean clone, with an empty HOME, took 25
minutes on 8 cores with 165 minutes of user time: 19 s of lint, 20 minutes of
`make test` (288 tests), 1 s of `make elab` and 4 minutes of `make mutants`.
Part of that time the cores were shared with a synthesis run.

Top-level tests take their stimulus and expected words from the NumPy
reference model in `dv/model`, through the case generator in `dv/tests/cases`.
`make test ONLY=tb_planes` runs one of them. `make test` builds each shared
build once, keeps only its binary and starts the tests on the 1920-column
builds first, in a make of their own beside the make of the other tests.
Verilator's C++ is compiled under the job server of the calling make, and the
run-time library is compiled once per run. The logs are in `build/tests`, those
of the shared builds in `build/tests/builds`.

## Measured results

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Row lag, 1920 columns, 72 rows, identity grid, P = 3968, AXI read latency 400 with AR and R backpressure | at most 63,488 cycles (16 rows) | 62,912 cycles on every row | `make test ONLY=tb_lag_identity` |
| Row lag as above, P about 6600 | at most 16P | `12P + PACE_CONST` (94,496) on every row | `make test ONLY=tb_lag_identity_slow` |
| Row lag as above, 49 cycles more before line 1 | at most 16 of the other line periods | 62,912 on every row | `make test ONLY=tb_lag_line1_gap` |
| Row lag, 640 x 1200 x 32 (layout size), P = 1408, identity | at most 22,528 cycles (16 rows) | 22,464 cycles on every row | `make test ONLY=tb_lag_layout_identity` |
| Row lag, 640 x 1200 x 32, P = 1408, both eyes at v = y - 4 | at most 22,528 cycles | 22,464 cycles on every row | `make test ONLY=tb_lag_layout_shift_up_future` |
| Row lag, 640 x 1200 x 32, P = 1408, about 1% magnification (a reach stall about every 81 rows) | at most 22,528 cycles | 21,184 to 22,464 cycles, change at most 64 where the reach advances by one, | `make test ONLY=tb_lag_layout_stall_future` |
| Row lag, 12 x 8 x 8 (proof size), P = 152, three frames | at most 2,432 cycles (16 rows) | 2,368 cycles on every row | `make test ONLY=tb_lag_proof_identity` |
| Row lag as above, 49 cycles more before each of lines 1 to 4 | at most 16 of the other line periods (63,488 cycles), which the specification promises only for a constant line period | 63,500 cycles on every row (P taken as 4,017), 12 over | `make test ONLY=tb_lag_lines1to4_gap` |
| First rectified pixel of a row whose first samples read the last pixel of its newest source row (both eyes mirrored in u), 32 to 160 columns | | 36 cycles after that pixel's beat on every row, bit-exact | `make test ONLY='tb_rect_mirror_newest_small tb_rect_mirror_newest_tall tb_rect_mirror_newest_mid tb_rect_mirror_newest_wide'` |
| Row lag, 1920 x 1200, identity, pacer on a stub datapath | at most 63,488 cycles | 62,912 cycles on every row | `make pace_identity_p3968` |
| Row lag, 1920 x 1200, isolated reach stalls (reach `y - y // 61`), stub datapath | at most 63,488 cycles | 59,072 to 62,912 cycles | `make pace_stall` |
| Row lag, both eyes at v = y - 4, and about 1% magnification, 1920 columns | at most 63,488 cycles | 62,912 cycles at most, no input beat refused | `make test ONLY='tb_lag_shift_up_future tb_lag_stall_future'` |
| Row lag, both eyes at v = y + 4, 1920 columns | at most 63,488 cycles | 69,932 cycles on the last row (missed), 69,959 on the stub at 1920 x 1200 | `make test ONLY=tb_lag_shift_down_future`, `make pace_up4` |
| Row lag, left v = y - 2 and right v = y + 2, 1920 columns | at most 63,488 cycles | at most 62,912 cycles | `make test ONLY=tb_lag_split_future` |
| Row lag, identity frame then v = y - 4 after 4 line periods of blanking, 1920 columns | at most 63,488 cycles | 62,912 cycles on every row, no input beat refused | `make test ONLY=tb_seam_future` |
| Row lag, identity frame then v = y - 4 at P = 6666 and 800 cycles of vertical blanking, stub datapath | at most 106,656 cycles | 107,022 cycles (missed) | `make pace_down4_seam_p6666` |
| Lag change between rows whose reach advances by one | at most 64 cycles | 0 (identity, v = y - 4), 64 (isolated stalls and about 1% magnification); 128 with one eye at v = y + 2 and with v = y + 4 (missed) | `make test ONLY='tb_lag_identity tb_lag_shift_up_future tb_lag_stall_future tb_lag_split_future tb_lag_shift_down_future'`, `make pace_stall` |
| Rectifier rate with rows waiting and room in the census | one pixel per cycle per eye | one pixel every cycle on both eyes in lockstep, rows back to back (1,984 pixels in 1,984 cycles, identity map, 64 columns) | `make test ONLY=rect_rate` |
| Reach offered ahead of the source row, 1920 x 1200, read latency 400 | at least min(320, W) - 1 rows (and 64 of margin) | 415 to 479 rows | `make test ONLY='rect_grid_ahead_identity rect_grid_ahead_down4 rect_grid_ahead_up4'` |
| Input `tready` at one pair every 2 cycles, 128 cycles of blanking | never low | never low | `make test ONLY='tb_rate_max tb_tall_rate_max'` |
| Back-to-back frames without vertical blanking | `tready` never low | never low with the identity map and with v = y + 4; low for 4,503 cycles when the last rows of a v = y + 4 map read up to 62 rows higher, and 12,183 at v = y + 8 (missed, see Known issues) | `make test ONLY='tb_no_blanking tb_tall_no_blanking tb_seam_no_blank_future tb_seam_down4_no_blank tb_gate_seam_full_span tb_gate_seam_full_span_down4'` |
| Frames at v = y + 5, P = 6666, 800 cycles of vertical blanking | `tready` never low | never low | `make test ONLY=tb_seam_down5_p6666` |
| Share within 1 disparity, 1920 x 1200, D = 128, plane / slanted / steps | at least 95% | 99.98% / 99.996% / 99.80% | `make quality-model` |
| The same with the right eye 1 to 4 rows low, corrected by its grid | at least 95% | 99.98% / 99.996% / 99.76% | `make quality-model` |
| RMS error, slanted plane, 1920 x 1200, aligned / misaligned | at most 0.25 pixel | 0.173 / 0.182 pixel | `make quality-model` |
| RTL at 320 x 64, D = 64, the six scenes above | bit-exact to the model | bit-exact, within 1: 95.5% to 99.9% | `make quality-rtl` |
| Previous-map words late across three frame seams, 1920 columns, read latency 400, 96 grid bursts per seam | none | none of 92,160, at least 504 cycles early | `make test ONLY='dma_seam dma_seam_backpressure'` |
| Previous-map words late across a frame seam at the top level, 1920 columns, grids and previous map at read latency 400 | none | none | `make test ONLY=tb_temporal_seam_future` |
| Rectified luma of grid maps against the floating-point sampler | within 1 LSB | within 1 LSB on every pixel of the 5% magnification with roll, at most 0.5 LSB in the rectifier's unit tests | `make test ONLY='tb_rect_zoom_roll_future rect_grid_roll'` |
| Timing, full size, slow corner | 2083 ps | met, +5 ps estimated after layout. Before repair, with ideal clocks, the worst path is 590 ps short. Latest path: a product of the left rectifier's coordinate walk | `make synth` |
| Cells and area, full size | | 601,750 cells (145,287 registers), 1,030,228 um2 of which 950 macros take 939,579 | `make synth` |
| Proofs: output pacer, map write and read paths, census ring, run-length lines, aggregation result timing, skew buffer and path-row words, frame marks and the deadline rule at the engine's ports | | all proven (k-induction or PDR); that no pixel leaves before both eyes sent its row is bounded to 30 steps | `make formal` |
| Mutants (deliberate test bugs) | 30 killed, at most two waived | 30 rows: 26 killed, 2 proved equivalent by eqy, 2 waived | `make mutants`, `make mutant-proofs` |

The full-size quality figures come from the bit-exact model, because the RTL
can't be simulated at 1920 x 1200 in CI. The RTL runs the same scenes at
320 x 64 and sends exactly the model's words. [dv/quality/README.rst](dv/quality/README.rst)
has the scenes, the scoring and the tables. The default register values meet
every quality target, so they are unchanged.

## Known issues

Each failing test below is listed in `dv/known_issues.mk` with what was seen.

| Item | Kind | Reason |
|---|---|---|
| Lag of v = y + 4 | Target missed after two attempts | The rows from H - 17 on all need source row H - 1 through the census window and the vertical vote, and leave 2W apart once it is in, so the last row leaves 69,932 cycles after its source row against 63,488 at P = 3968. A look-ahead of 64 rows gave 70,336, one of min(320, W) rows 69,932. Meeting it needs rows that are behind to leave faster than one word every 2 cycles, and targets floored at the time their data can be ready. Tests `tb_lag_shift_down_future`, `pace_up4` |
| Lag change ahead of rows at reach H - 1 | Target missed after two attempts | Where the look-ahead asks rows to leave earlier than their data allows, they leave when it is ready, two rows of a pair together, and their lags alternate by up to 128 cycles (v = y + 4 from row 1 on, one eye at v = y + 2 on five rows, rows ahead of a reach step of two). Tests `tb_lag_split_future`, `pace_split` |
| Frame seam at 60 frames per second and P = 6666 | Target missed after two attempts | The seam from an identity frame into a v = y - 4 frame needs 1,166 cycles of vertical blanking and gets 800, so row 4 leaves 107,022 cycles after its source row against 106,656. `PACE_CONST = 6W + 4D + 1344` meets it, but then the top rows of v = y - 4 find their data late and move by 128 cycles, so the constant stays 7W. Test `pace_down4_seam_p6666` |
| Reach plateaus and steps inside a frame | Target missed | A band from v = y to v = y - 4 over 32 rows (design review Q3) leaves rows up to 68,024 cycles after their source row against 63,488, and the rows ahead of a reach step of two rows (review S9) find their data late, so the lag moves by 128 cycles. At 96 x 40 a map inside the envelope whose reach steps by two every five or six rows (the four rows above and below that the envelope allows admit a 20% shrink at that height) leaves rows 4, 10, 14 and 20 of each frame 119 to 122 cycles after their deadline (seed `rect_stress_mid_11` run by hand with the lag checks on), so the random grid maps hold the lag to the pacing rule only for maps without steps of two. Tests `tb_lag_band_step_future`, `tb_lag_reach_step2` |
| Write gate at frame seams | Target missed | A map whose last rows, all at reach H - 1, read nearly the whole 63-row span (review G2) holds the input at a seam whatever the gate, because the next frame's first rows overwrite source rows those rows still read: with v = y + 8 and the first 32 columns of rows 65 to 71 reaching up to 62 rows higher, `tready` is low for 12,183 cycles back to back at P = 3968, and for 4,503 with such rows at v = y + 4. Words stay exact, and every refused beat meets the specification's hold rule. Tests `tb_gate_seam_full_span`, `tb_gate_seam_full_span_down4` |
| Write gate after a fallen floor | Weakness | Where a decided row's node floor is lower than that of the row before while the reach rises, the grid unit bounds every row from that one on by the head row's span floor until the head has passed the newest such row, so the input is held as with the old fixed span. The bound is checked against the specification by `rect_floor_fall`, but the extra holds are not measured at the top level |
| Write gate before the first asked row | Weakness | The gate holds to the higher of the grid unit's bound and the pair span floor of the last row the sequencer asked about. After a frame cancel, and before the first row of a run has been asked about, only the grid unit's bound is left, which works from the eye's own reach and can hold more than the fixed 63-row span would. No test covers that window |
| Input hold check | Weakness | The rule of the specification for when `tready` may be low is checked at the ports by `check_case.py` (`check_hold`) on the output hold, seam, write gate and late-grid cases, from each eye's write bound in the model. It counts a row as not yet needed only once its last word has left the output, so a hold that outlasts the rectifier's read of a row by less than the rows inside the datapath is not caught. The late-grid cases run at 64 x 24, where the input is never held, so the hold that makes a row an underrun is not checked at the ports. The bound checker's `a_ready_needed` is kept for the rectifier's own source interface. It still uses span floors, because it does not see the grid, so it checks the gate loosely. It fired on the layout cases, where the left grid overlapped the right one in the case's memory and the gate held the input on the left eye's own reach (design review G7, fixed) |
| Lag with late grid rows | By specification | A row whose grid rows are late is offered to the pacer only once its source row is in, so the rows before it wait for their targets and the frame has no lag promise. The late-grid cases check words and counters only |
| Run budget of W/8 | Weakness | A plane at a half-integer disparity needs 347 to 478 runs a row at 1920 columns against 240, so such rows fall back to the horizontal vote. The targets are met all the same |
| Proofs | Not closed | At the engine's ports, that no pixel leaves before both eyes sent its row is bounded to 30 steps, one word per pixel through the datapath is assumed of the black boxes, and the 16-line limit is not proven, because the engine proof black-boxes the target engine and the datapath. It is simulated at the proof size (`tb_lag_proof_identity`) |
| Timing margin | Weakness | `make synth` meets 2083 ps with 5 ps of estimated slack after layout, short of the 100 ps we aim for. Before repair the worst paths are fan-out from single registers to RAM tiles and the reset input, 590 ps short with ideal clocks |
| Mutant table | Weakness | 19 of the 30 drawn mutants are in control logic and 11 in data logic, not half and half. M34 to M36 were drawn from data lines. |
| CI time | Target missed | `.ci/run` took 25 minutes on 8 cores against the ten aimed at. Its 165 minutes of user time alone fill 8 cores for 21 minutes, most of it in the top-level builds, the 1920-column runs and the mutant builds |
| Layout (`make pnr`), equivalence of the netlists, coverage | Not run | They join at closure |
