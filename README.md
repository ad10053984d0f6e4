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
  the frame's acceptance into an eight-row buffer per eye, exact interpolation
  of the grid, a reach unit that runs up to 63 rows ahead and offers each row's
  reach to the pacer, underrun rows that fall back to the identity or the
  newest grid row of the frame, and a bilinear sampler with clamp and span
  flags. The cache is kept in two copies, so both eyes sample one pixel a
  cycle in lockstep and catch up after a reach stall. A row can start while
  the row ahead is still sampled, so waiting rows follow each other without
  idle cycles.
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
  found over a 64-row look-ahead of the reach, a three-row output buffer, the
  output stream and lag measurement.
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
| `make mutant-proofs` | The equivalence proofs of the three mutants that no test can kill, about half an hour |

CI runs `.ci/run`, which installs what it needs and calls `make lint`,
`make test`, `make elab` and `make mutants`. Top-level tests take their stimulus
and expected words from the NumPy reference model in `dv/model`, through the case
generator in `dv/cases`. `make test ONLY=tb_planes` runs one of them.

## Measured results

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Row lag, 1920 columns, 72 rows, identity grid, P = 3968, AXI read latency 400 with AR and R backpressure | at most 63,488 cycles (16 rows) | 60,992 cycles on every row | `make test ONLY=tb_lag_identity` |
| Row lag as above, P about 6600 | at most 16P | `12P + PACE_CONST` on every row | `make test ONLY=tb_lag_identity_slow` |
| Row lag, 1920 x 1200, identity, pacer on a stub datapath | at most 63,488 cycles | 62,912 cycles on every row | `make pace_identity_p3968` |
| Row lag, 1920 x 1200, isolated reach stalls (reach `y - y // 61`), stub datapath | at most 63,488 cycles | 59,072 to 62,912 cycles | `make pace_stall` |
| Row lag, both eyes at v = y + 4, 1920 columns | at most 63,488 cycles | 70,336 cycles on the last row (missed) | `make test ONLY=tb_lag_shift_down_future`, `make pace_up4` |
| Row lag, left v = y - 2 and right v = y + 2, 1920 columns | at most 63,488 cycles | at most 62,912 cycles | `make test ONLY=tb_lag_split_future` |
| Row lag, both eyes at v = y - 4, and about 1% magnification, 1920 columns | at most 63,488 cycles | 62,481 cycles at most (v = y - 4) and 60,992 (magnification), no input beat refused | `make test ONLY='tb_lag_shift_up_future tb_lag_stall_future'` |
| Row lag, identity frame then v = y - 4 after 4 line periods of blanking, 1920 columns | at most 63,488 cycles | 62,912 cycles on every row, no input beat refused (the test fails on its grid read count, see Known issues) | `make test ONLY=tb_seam_future` |
| Rectifier rate with rows waiting and room in the census | one pixel per cycle per eye | one pixel per cycle on both eyes, 0 idle cycles between the 31 timed rows (identity map, 64 columns, 1,984 pixels in 1,984 cycles) | `make test ONLY=rect_rate` |
| Row lag, identity frame then v = y - 4 at P = 6666 and 800 cycles of vertical blanking, stub datapath | at most 106,656 cycles | 107,022 cycles (missed) | `make pace_down4_seam_p6666` |
| Lag change between rows whose reach advances by one | at most 64 cycles | 0 (identity), 64 (isolated stalls, stub, and about 1% magnification), 128 (v = y + 2 on one eye, and v = y - 4 on both, missed) | `make test ONLY='tb_lag_identity tb_lag_stall_future tb_lag_split_future'`, `make pace_stall` |
| Input `tready` at one pair every 2 cycles, 128 cycles of blanking | never low | never low | `make test ONLY='tb_rate_max tb_tall_rate_max'` |
| Back-to-back frames without vertical blanking | `tready` never low | never low | `make test ONLY='tb_no_blanking tb_tall_no_blanking'` |
| Share within 1 disparity, 1920 x 1200, D = 128, plane / slanted / steps | at least 95% | 99.98% / 99.996% / 99.80% | `make quality-model` |
| The same with the right eye 1 to 4 rows low, corrected by its grid | at least 95% | 99.98% / 99.996% / 99.76% | `make quality-model` |
| RMS error, slanted plane, 1920 x 1200, aligned / misaligned | at most 0.25 pixel | 0.173 / 0.182 pixel | `make quality-model` |
| RTL at 320 x 64, D = 64, the six scenes above | bit-exact to the model | bit-exact, within 1: 95.5% to 99.9% | `make quality-rtl` |
| Previous-map words late across three frame seams, 1920 columns, read latency 400, 96 grid bursts per seam | none | none of 92,160, at least 504 cycles early | `make test ONLY='dma_seam dma_seam_backpressure'` |
| Rectified luma of grid maps against the floating-point sampler | within 1 LSB | within 1 LSB on every pixel of the 5% magnification with roll, at most 0.5 LSB in the rectifier's unit tests | `make test ONLY='tb_rect_zoom_roll_future rect_grid_roll'` |
| Timing, full size, slow corner | 2083 ps | met, +1 ps estimated after layout (before repair, with ideal clocks, the worst path is 2,101 ps short). Latest path: the pacer's row-lag subtraction | `make synth` |
| Cells and area, full size | | 612,213 cells, 795,874 um2 of which macros 703,742 | `make synth` |
| Proofs: output pacer, map write and read paths, census ring, run-length lines, aggregation result timing, skew buffer and path-row words | | all proven (k-induction or PDR) | `make formal` |
| Mutants (deliberate test bugs) | 30 killed, at most two waived | 29 rows, since M31's line is gone: 24 killed, 3 proved equivalent by earlier eqy runs, 2 waived | `make mutants`, `make mutant-proofs` |

The full-size quality figures come from the bit-exact model, because the RTL
can't be simulated at 1920 x 1200 in CI. The RTL runs the same scenes at
320 x 64 and sends exactly the model's words. [dv/quality/README.rst](dv/quality/README.rst)
has the scenes, the scoring and the tables. The default register values meet
every quality target, so they are unchanged.

## Known issues

| Item | Kind | Reason |
|---|---|---|
| Rectifier rows back to back | Weakness | By design a row follows the row ahead without a gap only if it starts at least 4 enabled cycles (identity map) or 9 (grid, for its first two node columns) before the row ahead issues its last column, and with a grid only after the row ahead has fetched all its node columns. Otherwise the row waits for its own setup as before. The sequencer needs several cycles from one start to the next, so rows of fewer than about 20 columns can still show gaps. `rect_rate` times only the identity map. With grids the rectifier unit tests saw no gap after any row started 40 or more enabled cycles ahead (137 rows in `rect_grid_wide`, 185 in `rect_grid_jitter`), but no test asserts it |
| Lag change after the v = y - 4 stall | Target missed | The lag of rows 5 to 18 falls from 62,353 to 61,053 cycles in steps of 128 and 76 against at most 64 between rows. Words are bit-exact, no input beat is refused and the largest lag is 62,481. The rectifier with a gap between rows fails the same way on rows 5 to 19, with a largest lag of 62,601, so the back-to-back rows did not cause it. Not analysed further. Test `tb_lag_shift_up_future` fails |
| Grid slots after identity underruns | Test fails | The grid unit frees grid row slots only when a row that uses a grid starts. With the faster rows every row of `rect_grid_small_late` (12 columns, grid read latency 100 to 400) goes out as an identity underrun before any grid row arrives, the eight slots are never freed and the test times out in frame 6 |
| Frame seam case read count | Test fails | `tb_seam_future` meets the lag and keeps `tready` high, but asks for 128 grid read bursts where every grid row of both eyes once in each of its two frames is 64. The case's count looks wrong |
| Area of the faster cache | Not measured | Two copies of the rectifier cache and read and write ports on the census ring add about 316,000 um2 and 84,000 um2 of macros by the RAM wrappers' footprint tables. Synthesis has not been rerun |
| Lag of v = y + 4 | Target missed | The last five rows share source row H - 1 and the 64-row look-ahead sees them too late (design review Q1). Lag 70,336 cycles against 63,488. Tests `tb_lag_shift_down_future` and `pace_up4` fail |
| Lag change where the look-ahead first sees rows at reach H - 1 | Target missed | 128 cycles between rows whose reach advances by one, with one eye at v = y + 2. Test `tb_lag_split_future` fails |
| Frame seam at 60 frames per second and P = 6666 | Target missed | The seam from an identity frame into a v = y - 4 frame needs 1,166 cycles of vertical blanking and gets 800. Test `pace_down4_seam_p6666` fails |
| Design review Q2, Q3, Q5, Q6 | Open | Seam without blanking, mid-frame reach plateaus, `PACE_CONST` above 16P at the layout and proof sizes, P taken from one line pair. See [doc/design_review.rst](doc/design_review.rst) |
| Late grid rows | Data differs | With every grid read of a frame held back, 420 words differ from frame 0 row 14 on (1,225 with a reset in mid-read). Not analysed yet. Tests `tb_rect_late_grid_future` and `tb_rect_reset_mid_read_future` fail |
| Grid reads at latency 400 at 64 columns | Case expects too much | Row 0 of every frame is a grid underrun, because at 64 columns source row 0 is complete long before a read of latency 400 returns, and the cases expect none. With those rows given to the model every word of both cases matches and no previous-map word is late. What remains is the count of `GRID_UNDERRUNS`, which the engine counts once per eye and the model once per row, and in `tb_temporal_latency400_future` the lag of row 0, whose reach drops below that of row 1. Tests `tb_rect_latency400_future` and `tb_temporal_latency400_future` fail |
| Stub pacing test of whole-row refinement | Obsolete model | `pace_stall_rows` models the earlier whole-row hand-off, whose rows ahead of a stall were up to 46 cycles late. Refinement is now column by column |
| Run budget of W/8 | Weakness | A plane at a half-integer disparity needs 347 to 478 runs a row at 1920 columns against 240, so such rows fall back to the horizontal vote. The targets are met all the same |
| Proofs | Not closed | "One output pixel per input pair within the lag bound" at the engine's ports is not written. The pacer proof covers the output buffer only |
| Timing margin | Weakness | `make synth` meets 2083 ps with 1 ps of estimated slack, on the pacer's 32-bit row-lag subtraction, and only after repair: before it the worst path is 2,101 ps short. The worst paths have not been examined. Aggregation's slot select also fans out to all four paths (+19 ps in an earlier run) |
| Mutant M28 | Weakness | Its equivalence proof assumes both rectifiers answer the reach query in the same cycle. With grids each eye decides its rows alone, and the proof has not been rerun since the merge |
| Mutant table | Weakness | 20 of the 30 drawn mutants are in control logic and 10 in data logic, not half and half. M31 left the table when its line was rewritten, so 29 rows run, one short of the 30 asked for, until a new draw adds rows |
| Layout (`make pnr`), equivalence of the netlists, coverage | Not run | They join at closure |
