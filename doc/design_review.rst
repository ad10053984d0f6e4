Design review
=============

The plan was reviewed twice before design work, by reviewers who had only the
requirements and the plan and whose job was to break it with concrete cases.
The table keeps each fault they could show, the fix that the plan or the
design now carries, and the test or run that covers it. A test named here is a
make target (``make test ONLY=<name>``). Where the part it needs is not built
yet, the row says so.

First review
------------

==== ================================================ ======== ================================================== ==========================================
ID   Failing case                                     Severity Fix                                                Covered by
==== ================================================ ======== ================================================== ==========================================
R1   A pixel split into two 64-lane halves leaves     High     Aggregation gathers both halves and runs its        ``agg_d128`` (unit test at 128
     the left-path recurrence three cycles                     recurrences 128 lanes wide, one pixel per slot,     disparities), timing of ``gsn_agg`` at full
     (high half of x to low half of x + 1), which              rows alternating, so every loop has four cycles.    size in ``make synth`` and
     does not close at 480 MHz                                 Row A fetches its path-row word one pixel ahead,    ``make synth-unit-gsn_agg``. The order of
                                                               so the SRAM read has a cycle of its own             the path state (path-row words, skew-buffer
                                                                                                                   entries) in simulation by
                                                                                                                   ``gsn_formal_agg_checker.sv`` in every agg
                                                                                                                   unit test and top-level test. The
                                                                                                                   skew-buffer order and the word order are
                                                                                                                   proven in ``make formal``
                                                                                                                   (``formal/README.rst``)
R2   With r(y) = floor(v) + 1 the bottom rows wait    High     Reach is the largest ``ceil(v)``, the start rule    ``tb_planes``, ``tb_random_texture`` (every
     for source row H, and a negative reach at the             clamps it to 0 and H - 1, the last source row       row leaves and frame done fires, identity
     top is undefined                                          satisfies any reach past the frame                  map), ``tb_rect_misaligned_future`` and
                                                                                                                   ``tb_lag_shift_down_future`` (shifted maps,
                                                                                                                   every row leaves)
R3   A reach that does not advance by one makes two   High     Superseded by the pacing rule with look-ahead       ``tb_lag_identity``, ``tb_lag_latency400``
     rows due in the same cycle (2% zoom)                      (P2 below). Rows at least 2W apart, the variation   (identity map).
                                                               promised only where the reach advances by one       ``tb_rect_zoom_roll_future`` (zoom map) and
                                                                                                                   ``tb_lag_stall_future`` (stalls, lag 62,912
                                                                                                                   at most, change 64 at most)
R4   The bottom pairs run ahead of the pacer and      High     Bottom pairs start on the virtual row events, and   ``tb_back_to_back``, ``tb_no_blanking``,
     overwrite the two-row output buffer                       the output buffer holds refinement back when full   ``tb_tall_no_blanking`` (last rows of
                                                                                                                   back-to-back frames bit-exact)
R5   P2e = max(P1, P2 >> 1) exceeds P2 when P1 > P2,  Medium   At bank load P2 is clamped to 193, then P1 to P2    ``tb_p1_above_p2``, ``tb_penalty_max``
     and P1 = 220 wraps 8 bits                                                                                     with the path-cost bound assertion on,
                                                                                                                   ``agg_d128`` extremes
R6   A reset in mid-burst leaves the interconnect     High     ``rst_n`` is also the AXI4 interface reset, so      ``tb_reset_mid_frame``, ``dma_read``
     expecting W beats, shifting every later burst             the interconnect is reset with the engine           (reset with 10 reads open, then a request
                                                                                                                   in the first cycle after it)
R7   A missing ``tlast`` on a frame's last line       Medium   A beat with ``tuser`` always ends the frame and     ``tb_err_l_last_line_no_tlast``,
     swallows the next start of frame and frame                starts a new one, whatever the drop or pad state    ``tb_err_r_last_line_no_tlast``
R8   The vertical vote can only decode closed runs,   Medium   The two rows still being encoded reach the          ``tb_vertical_vote_planes_future`` (lag
     so row y waits for row y + 8 to end                       vertical pass through an uncompressed delay         with the vertical vote on planes) and the
                                                                                                                   refine unit tests (row end after row y + 8)
==== ================================================ ======== ================================================== ==========================================

Second review
-------------

==== ================================================ ======== ================================================== ==========================================
ID   Failing case                                     Severity Fix or reason                                      Covered by
==== ================================================ ======== ================================================== ==========================================
C1   With a 5% magnification the rectifier falls      High     Rows that the cache has overwritten, or will        ``rect_grid_roll``, ``rect_grid_span`` (unit
                                                                                                                   level), ``tb_rect_zoom_roll_future`` (needs grid
     behind and samples rows that the input has                overwrite while the row is read, count as outside   rectification). At 32 columns the schedule
     already overwritten, unflagged                            the span, so samples are clamped and flagged. The   keeps up, so it checks words, flags and
                                                               write gate holds the input instead of overwriting   ``tready`` but not the fall-behind itself.
                                                               a row that is still needed (P4)                     The span floor is covered by ``rect_forced``
C2   A map with v = y - 4 makes rows 0 to 4 wait for  High     The pacer looks 64 rows ahead and rows ahead of     ``tb_lag_shift_up_future`` (1920 columns,
     source row 0, and the backlog breaks the lag              the stall group leave early (P2). The rectifiers    72 rows): lag 62,912 on every row, no input
     limit for about 50 rows                                   catch up at one pixel per cycle per eye             beat refused
C3   A lost start of frame on one eye pairs images    High     A start of frame without its partner within 1024    ``tb_err_l_missing_tuser``,
     of different frames from then on                          cycles discards the frame on both eyes, raises      ``tb_err_r_missing_tuser``
                                                               ``SOF_UNPAIRED`` and realigns at the next pair
C4   A late first grid fetch reuses the previous      Medium   A grid row from another frame is never used. Until  ``rect_grid_delayed``, ``rect_grid_cancel``
                                                                                                                   (unit level), ``tb_rect_late_grid_future``, with every grid
     frame's last grid row, so row 0 waits for                 the first rows arrive the identity map is used,     read of frame 0 held until the frame has
     source row H - 1                                          pixels are flagged and underruns counted            left (needs grid rectification). Seeds
                                                                                                                   of ``tb_rect_stress_*`` hold the grid
                                                                                                                   reads of frame 0 into a random line on one
                                                                                                                   eye or both, the late rows on the identity
                                                                                                                   or on grid row 0, bit-exact
C5   A start of frame between two register writes     Medium   Shadow registers reach a frame only through the     ``tb_shadow_split``, ``tb_shadow_mid_frame``
     takes half of a new setting                               set committed by a GO write
==== ================================================ ======== ================================================== ==========================================

Review of the pacing amendment
------------------------------

The pacing rule with look-ahead (C2) was reviewed once more. The table keeps
the faults shown against it.

==== ================================================ ======== ================================================== ==========================================
ID   Failing case                                     Severity Fix                                                Covered by
==== ================================================ ======== ================================================== ==========================================
P1   A lag constant fixed for P = 3,968 makes even    High     The lag target is ``12P + PACE_CONST`` with the     ``tb_lag_identity`` (P = 3,968),
     rows late at P = 6,667 while odd rows are not,            frame's measured line period, so the lag follows    ``tb_lag_identity_slow`` (P = 6,600), both
     so the lag alternates by about 2,800 cycles               P and stays within 16P                              at 1920 columns with AXI read latency 400
P2   A look-ahead of four rows cannot spread an       High     The target is the latest schedule over 64 rows:     ``tb_lag_stall_future``,
     isolated stall (reach 98, 99, 100, 100, 102),             lag at most L, rows 2W apart and at most 64         ``tb_lag_shift_up_future``,
     and the second row at reach 100 ends 2,740                cycles of change where the reach advances by one.   ``tb_lag_shift_down_future``,
     cycles over the limit                                     The reach unit evaluates rows from the prefetched   ``tb_lag_split_future`` (1920 columns, need
                                                               grids ahead of the rectifier                        grid rectification). The model alone shows
                                                                                                                   that the rule misses the limit for
                                                                                                                   v = y + 4 at P = 3,968
                                                                                                                   (``make model-envelope``)
P3   An identity frame followed by a v = y - 4 frame  High     The deadline uses the clamped reach, the rule runs  ``tb_seam_future`` (4 line periods of
     with no vertical blanking is not budgeted, and            across frames from the last row that left, and the  blanking, 1920 columns),
     the earlier frame's last row and the later                seam needs vertical blanking. Without blanking      ``tb_seam_no_blank_future`` (no blanking,
     frame's first row fall due together                       frames stay bit-exact, with no lag promise          bit-exact and ``tready`` high). Both need
                                                                                                                   grid rectification
P4   Under 70 line periods of output backpressure a   High     The write gate stays: the input is held only when   ``tb_out_hold_release`` (160-row frames that
     write side that never stalls overwrites source            the next source row would overwrite a row still in  wrap the source cache)
     rows still needed, and about 240 rows differ              the span of a rectified row not yet read
     from the model without an error
==== ================================================ ======== ================================================== ==========================================

Review of the look-ahead pacing
-------------------------------

The lag target with a 64-row look-ahead, the grid fetch through three read
clients and the previous-map prefetch were reviewed once more against the
requirements, by working cases through the plan and by running the model's
pacing rule alone over full-size maps (``make model-envelope``). Q2, Q4, Q5, Q6,
Q8 and Q9 are fixed, and Q7 is the envelope as the specification states it. The
others stay open in the known-issues list of the README.

==== ================================================ ======== ================================================== ==========================================
ID   Failing case                                     Severity Fix or reason                                      Covered by
==== ================================================ ======== ================================================== ==========================================
Q1   Both eyes at v = y + 4: the last five rows share High     The look-ahead is now min(320, W) rows and sees    ``pace_up4``, ``pace_split`` (known
     reach H - 1, the 64-row look-ahead sees them too          the group in time. The lag is then bound by the    issues), ``tb_lag_shift_down_future``,
     late, and row 1199 leaves 70,336 cycles after             data: rows 1183 to 1199 all need source row        ``tb_lag_split_future``,
     E(1199), over 16P = 63,488                                1199 and leave 2W apart, so row 1199 leaves        ``make model-envelope``
                                                               69,959 cycles after it. Missed after two
                                                               attempts
Q2   An identity frame followed, with under 3 lines   High     Missed after two attempts. With                    ``pace_down4_seam_p6666`` (800 cycles,
     of blanking, by a frame with v = y - 4 at the             ``PACE_CONST = 6W + 4D + 1344`` the seam at        known issue, 107,022 against 106,656),
     top: the 2W spacing from the earlier frame's              P = 6,666 fits in 800 cycles, but the top rows of  ``pace_down4_seam`` (14,656 cycles),
     last row pushes rows 1 to 87 over the limit               v = y - 4 then find their data late and move by    ``tb_seam_short_blank_future`` (one line
                                                               128 cycles, so the constant stays 7W. The seam     period of blanking, 1920 columns, each row
                                                               needs ``34,496 - 5P`` cycles, 1,166 at P = 6,666   at the lag of the pacing rule, no 16P
                                                               against the 800 of 60 frames per second. Less      check)
                                                               blanking is beyond what the specification
                                                               promises
Q3   A map that steps from v = y to v = y - 4 over    Medium   Open. The map is inside the envelope, as its       ``tb_lag_band_step_future`` (1920 x 128, a
     one grid band mid-frame: four stalls in 32 rows           reach advances by 0.9967 rows a row at 1200 rows   band from identity to v = y - 4 over rows
     leave row 640 66,816 cycles after its reach,              (0.9685 at 128), so the 16P limit is promised.     64 to 96, 16P checked)
     even with an unlimited look-ahead                         The 64-cycle rule is not, because its stalls are
                                                               8 rows apart
Q4   Bottom pairs wait for the virtual event of their High     A pair past the frame now waits for source row      ``pace_down4_seam`` (unit test, full
     row index, so with v = y - 4 rows 1188 to 1199            Rc(2p) + 4, the reach of its rows, not for row      size), ``tb_lag_shift_up_future``
     leave at least 16P + 4W + 4D after their reach            2p + 4
Q5   ``PACE_CONST = 7W + 4D + 1344`` exceeds 4P at    Medium   Fixed. PACE_CONST is now                           ``tb_lag_layout_identity``,
     the layout size (L = 22,848 against 16P = 22,528          ``min(7W + 4D + 1344, 8W + 448)``, at least 64     ``tb_lag_layout_shift_up_future``,
     at P = 1,408) and the proof size                          cycles inside four line periods of the sensors'    ``tb_lag_layout_stall_future`` (640 x 1200
                                                               fastest line (2W + 128). It stays 15,296 at full   x 32, P = 1,408, every row against 16P =
                                                               size and is 5,568 at the layout size (L = 22,464)  22,528), ``tb_lag_proof_identity`` (three
                                                               and 544 at the proof size (L = 2,368). On a copy   12 x 8 x 8 frames, P = 152, every row
                                                               of the tree with L set to zero,                    against 2,432). Not in the engine proof,
                                                               so that rows left as soon as their words were      which black-boxes the target engine and
                                                               ready, the words of a row were in by 12P + 2,906   the datapath
                                                               at the layout size (identity, 12P + 4,242 for the
                                                               rows of v = y - 4 that wait for source row 0) and
                                                               by 12P + 8 at the proof size
Q6   P is taken from one line pair, so a 49-cycle     Medium   Fixed. P is the smallest of the line periods       ``pace_identity_gap49`` (unit test, full
     gap on line 1 gives P = 4,017 and L = 63,500,             ``E(k) - E(k - 1)`` for k from 1 to                size): L = 62,912 on every row,
     over the limit on every row                               ``min(4, H - 1)``, and targets wait for those      ``tb_lag_line1_gap`` (1920 columns, every
                                                               events                                             row within 16 periods of 3,968)
Q7   Rows that share a reach (the top rows of         Medium   By design. The 64-cycle variation is promised only ``tb_lag_shift_up_future``,
     v = y - 4) leave 2W apart, so their lags step             where the reach advances by exactly one, which the ``make model-envelope``
     by 3,840                                                  specification states as the envelope
Q8   The lag budget table still shows the old lag     Low      The architecture's budget now has the target rule  Document only
     and a whole-row refine hand-off                           and column-by-column refinement
Q9   The previous-map prefetch keeps 13 of 16 reads   Low      The grids may hold at most three reads while a     ``dma_seam``, ``dma_seam_backpressure``
     busy at latency 400; a seam where the grids win           previous-map read waits (``GSN_AXI_GRID_READS``),  (1920 columns, latency 400, 96 grid
     48 bursts starves it unless it holds about 52             which leaves the prefetch the 13 it needs. The     bursts at each of three seams: no word
     bursts                                                    ring stays at 16 bursts per row stream, and the    late, at least 508 cycles of margin),
                                                               grids' first two rows still come back within       ``tb_temporal_seam_future`` (two frames at
                                                               about 2,060 cycles of the acceptance               1920 columns without vertical blanking,
                                                                                                                  grids and previous map at latency 400,
                                                                                                                  ``PREV_UNDERRUNS`` 0)
==== ================================================ ======== ================================================== ==========================================

Review of the rate and look-ahead change
----------------------------------------

The change to a look-ahead of min(320, W) rows, P from the first four line
periods, a rectifier at one pixel a cycle and the grid fetch 11 to 12 bands
ahead was reviewed by working cases through the rules with an independent
schedule model. The table keeps each finding with its disposition, numbered S to keep them
apart from the first review's R rows. The
results of the top-level tests are in the known-issues list where they fail.

==== ================================================ ======== ================================================== ==========================================
ID   Failing case                                     Severity Fix or reason                                      Covered by
==== ================================================ ======== ================================================== ==========================================
S1   A map that overshoots the bottom by O rows has   Medium   Beyond the envelope, whose last row reaches no     ``pace_up4``, ``make model-envelope``
     O + 1 rows at reach H - 1, and the look-ahead             more than 4 rows below the image                   (O = 4)
     needs about 61 O + 1 rows. At O = 6 the 64-cycle
     rule breaks, and from O = 11 the last row misses
     16P
S2   The write gate holds a fixed 63-row span, so at  High     Fixed. The reach unit gives each row's node floor, ``tb_seam_down4_no_blank`` (P = 3,968, no
     a seam the next frame's first rows wait for the           the smallest floor of V over the node columns, and blanking), ``tb_seam_down5_p6666`` (P =
     earlier frame's last rows at reach H - 1. The             the gate holds a source row only while a row not   6,666, 800 cycles of blanking), 1920 x 72
     input is held about 5,500 cycles back to back at          yet read may read it: from the larger of its span  with v = y + 4 and y + 5: words bit-exact
     P = 3,968 with v = y + 4, and about 1,230 cycles          and node floors for a decided row, and from the    and no input beat refused.
     at P = 6,666 with 800 cycles of blanking and v =          span floor of the last decided row for the others  ``rect_floor_*`` (40 x 160) check the
     y + 5                                                                                                        floors and the write bound against the
                                                                                                                  specification
                                                                                                                  The two seam tests also carry the hold
                                                                                                                  check (``check_hold``), which has nothing
                                                                                                                  to judge there, because no beat is refused
S3   L exceeds 16P at the proof size (3,284 against   High     Fixed as Q5. L = 2,368 against 16P = 2,432 at      ``tb_lag_proof_identity`` (every row of
     2,432)                                                    P = 152                                            three frames against 16P). The engine
                                                                                                                  proof proves the deadline rule only
S4   With lines 1 to 4 all 49 cycles long, P is       Medium   The lag promise is for a constant line period      ``pace_identity_gap49``,
     over-estimated and L = 63,500 exceeds 16 real             within a frame. A single late line is covered.     ``tb_lag_line1_gap`` (one late line),
     periods on every later row. H = 2 takes one               The minimum frame height is to be stated           ``tb_lag_lines1to4_gap`` (lines 1 to 4
     period and H = 1 none                                                                                        late, 1920 x 72: words, ``tready`` and
                                                                                                                  each row at the pacing rule, 63,500 on
                                                                                                                  every row, no 16P or step check)
S5   The grid fetch at a frame's acceptance starves   Medium   Fixed as Q9: the grids hold at most three reads    ``dma_seam``, ``dma_seam_backpressure``,
     the previous-map prefetch of the frame still              while a previous-map read waits                    ``tb_temporal_seam_future``
     running
S6   The reach unit's rate at the start of a frame    Medium   The reach is evaluated from the node columns,      ``rect_grid_ahead_identity``, ``_up4``,
     is not stated. 320 rows at 61 node columns take           which is exact because the horizontal              ``_down4`` (1920 x 1200, latency 400: rows
     about 19,500 cycles against row 0 due about               interpolation is linear, four nodes every two      offered 415 to 479 past the source row,
     47,500 cycles after acceptance                            cycles. Rows in a frame's first four source rows   at most 11,344 cycles at a frame start),
                                                               are offered within four line periods               ``tb_rect_left_grid_late``,
                                                                                                                  ``tb_rect_right_grid_late`` and
                                                                                                                  ``tb_rect_seam_grid_late`` (64 x 24) hold
                                                                                                                  one eye's grid reads about 2,600 cycles
                                                                                                                  past the other's at the start of a frame
                                                                                                                  and check words and counters
S7   The second cache copy gets a pixel one or two    Medium   By reasoning: a row's first sample reads the       ``tb_rect_mirror_newest_small``,
     cycles after the first, and a mirrored map reads          cache at least 18 cycles after the row starts,     ``_tall``, ``_mid`` and ``_wide`` (32 to
     a just-arrived row's last pixel first                     and a row counts as arrived only after its last    160 columns, both eyes mirrored in u
                                                               beat                                               with the reach at the newest row: the
                                                                                                                  first two samples of each row read the
                                                                                                                  last pixel of the row that just arrived,
                                                                                                                  and the row's first rectified pixel
                                                                                                                  leaves 36 cycles after that beat.
                                                                                                                  Bit-exact)
S8   A line period that drops between frames (6,666   Medium   The specification now makes the lag promise only   ``tb_seam_period_change`` (1920 x 72,
     then 3,968) leaves the later frame's first rows           for a frame whose line period is that of the one   identity grids, 14,656 cycles of blanking:
     tens of thousands of cycles late at any                   before it                                          words, ``tready`` and each row against the
     blanking of the seam table                                                                                   pacing rule, no 16P check)
S9   A reach that steps by two about every 500 rows   Medium   Open. Rows 61 to 63 find their data late and the   ``tb_lag_reach_step2`` (1920 x 72, steps
     (v = 1.002 y) leaves the 12 rows before a step            lag moves by 128 cycles (known issue)              of two at rows 33 and 65, P = 3,968: each
     one line period later than the target assumes                                                                row against the pacing rule and 16P)
S10  Rule text a verifier needs: the eye of E(s),     Low      The specification defines E(s) as the later eye,   Document only
     rounding, virtual events, leave(-1), acceptance           the virtual events, leave(-1) as minus infinity,
     and the grid pitch                                        acceptance and the grid pitch
S11  Buffer depths and counter widths: 13 grid rows   Low      The architecture states the grid buffer and ring   Document only
     per eye plus a frame at a seam, a reach ring of           sizes. Time compares in the pacer are modular
     about 384 entries, a lag field of 17 bits or
     more, and modular time compares
==== ================================================ ======== ================================================== ==========================================

Review of the true-span write gate
----------------------------------

The change that answers S2 lets the write gate hold a source row only while it
lies inside the true span of an unread row, from the lowest source row the
row's node columns reach to its reach. It was reviewed from the plan, the
specification and the architecture, by working cases through its rules with a
row-level schedule model of one eye's cache. The new top-level cases were run
against the 63-row gate first and then against the gate as built, and the
table gives each finding's disposition after that. The ones that fail are in
the known-issues list.

==== ================================================ ======== ================================================== ==========================================
ID   Failing case                                     Severity Fix or reason                                      Covered by
==== ================================================ ======== ================================================== ==========================================
G1   The gate keeps the floors of the rows it tracks  High     Fixed. The grid unit keeps a bound below every     ``tb_gate_floor_drop`` (32 x 160, one
     (pending, walking, finishing and asked), so once          source row that a row not yet started can read:    pixel a cycle without blanking) and
     the input waits at the gate, a row after the              from the head row the larger of its span and node  ``tb_gate_floor_drop_backpressure`` (one
     asked one whose floor is lower loses source               floors, for rows not decided the span floor of the pair every 2 cycles, output ready 5%):
     rows. Both eyes with node column 1 pulled 60              last decided row, and while a decided row whose    words, flags and the hold rule
     rows up on grid rows 2 and 4 (32 x 160) keep the          node floor fell is still ahead, the higher of the  (``check_hold``), 24,260 and 118,068
     reach at y, while the floor climbs to 32 at row           head row's span floor and the bound from before    refused cycles, none against the rule.
     32 and falls to 4 at row 64. With row 32 asked            the fall. The gate holds the lowest of that bound  ``tb_gate_seam_full_span_words`` (words of
     the input can run to source row 95, and rows 33           and the floors of the rows in flight               the G2 seam). ``rect_floor_fall`` (40 x
     to 64 read rows 30 down to 5. Our schedule model                                                             160): every bound the grid unit gives at
     counts 158 rows that read an overwritten row at                                                              or below the floor of every row not
     one pixel a cycle and 100 with the output ready                                                              started
     5% of cycles, against 0 with the 63-row gate.
     The map of G2 does the same at a seam with the
     output ready
G2   Rows at reach H - 1 that read nearly the whole   Medium   A limit of the 64-row cache. The specification     ``tb_gate_seam_full_span`` (1920 x 72, P =
     span hold the input at a seam whatever the gate.          says that a map whose last rows read tens of rows  3,968, no vertical blanking, latency 400)
     With v = y + 8 and node column 0 of grid row 3            up can hold the input at a seam for any cache of   and ``tb_gate_seam_full_span_down4`` (v =
     raised by 322 rows (1920 x 72), rows 63 to 71             64 rows. Words stay exact, and the tready figure   y + 4 with row 71 reading row 9): words
     can start only after E(71), row 71 reads source           is listed as missed for such maps                  exact, ``tready`` low 12,183 and 4,503
     row 9, and the next frame's row 1 overwrites row                                                             cycles per eye (known issues), every
     9 one line period later. Today's gate holds both                                                             refused beat within the hold rule.
     inputs for 12,183 cycles back to back at P =                                                                 ``tb_gate_seam_full_span_words`` (words
     3,968. The changed gate as planned lets row 9 go                                                             only) passes
     instead (G1), and any gate that keeps it must
     hold
G3   The plan keeps the exception for a row whose     Medium   Open by reasoning, now run. A row not decided yet  ``rect_gate_fold`` and
     reach is below that of the row before, but lets           is bounded by the span floor of the last decided   ``rect_gate_pair_fold`` (unit level, full-
     the input run to F(y - 1) + 63 instead of R(y -           row, which holds only while the larger reach of    rate input with the rectifier held back):
     1) + 1. Such a row then loses rows that the               the two eyes does not fall. The specification's    words checked against the full span, or
     63-row gate keeps, so its words change with               exception names a row whose reach is below that of against the rule for rows at and after a
     timing, which contradicts the plan's claim that           the row before, but not the rows after it whose    fall
     no word changes. An identity underrun row of a v          reach stays below an earlier row's
     = y + 4 map is one: its reach y lies below the
     row before (y + 3), and with the output held its
     source row y is overwritten, where today it is
     read
G4   The plan gives the floor of identity rows only.  Medium   Fixed in the rule. The specification takes the     The ``rect_stress_*`` seeds whose late
     An underrun row that falls back to grid rows              floor of such a row from the grid rows it uses,    rows take grid row 0 (words and flags).
     min(j, g) and min(j + 1, g) reads around grid             and the model's write bound does the same          The hold rule is not checked on them
     row g, and the next underrun row of the band has
     the same reach, so it is not the exception and
     must keep its rows
G5   With the input held only at F + 63, it can lead  Low      Checked. The lag of every row is still counted     ``tb_gate_hold_lag`` (32 x 160, output
     the row being read by up to 63 source rows                from its own source row while the input runs the   held 120 line periods): words, every row's
     instead of about two. Every store sized by that           full 63 rows ahead                                 lag and ``MAX_ROW_LAG``, 26,948 refused
     lead (row events for the lag and the targets,                                                                cycles within the hold rule
     the underrun rule on the eye's newest source
     row) must still be deep enough
G6   With true floors, finishing row y frees the very Medium   Kept as the architecture has it: the gate keeps    ``tb_gate_mirror_release`` (32 x 160, one
     row its lowest sample read, and the input                 the floor of the row whose last samples are still  pixel a cycle without blanking): words and
     waiting at the gate writes that cache slot at             in the sampler until the last one is done. That    flags, 17,356 refused cycles within the
     once. A mirrored map whose rows fall by 30                this falls after the read of both cache copies was hold rule, smallest margin 0 rows
     source rows to the right (32 x 160) reads column          not analysed in the RTL, only run
     0 of row y - 20, the row's floor, with its last
     sample, and the write of row y + 44 starts at
     column 0. The 63-row gate frees row y - 52 here,
     which no sample reads
G7   The grid unit bounds the rows not started from   High     Fixed. The gate also keeps the pair span floor of  ``tb_lag_layout_left_fall_future`` (640 x
     the eye's own reach, which can lie far below the          the last row the sequencer asked about, which no   1200, the right eye at v = y - 4 and the
     pair's. In the layout cases the right grid was            later row goes below, and holds to the higher of   left grid's rows 32 to 38 repeating rows
     written over the left grid's rows 32 to 38, so            that floor and the grid unit's bound. The case     0 to 6): words, lags and the bound
     the left reach falls by about 31 rows a row from          generator now places the right grid past the left  checker. ``tb_lag_layout_shift_up_future``
     row 992 while the right one rises. Once those             one and refuses a grid that overlaps memory        and ``tb_lag_layout_stall_future`` with
     rows were decided, the left gate held source row          already written                                    the grids apart
     542 with rows 541 to 545 next, which the 63-row
     gate lets in, and ``a_ready_needed`` fired
==== ================================================ ======== ================================================== ==========================================

Some cases held. The floor of a row, the smallest ``floor(Vn / 16384)`` over
its node columns limited to the frame, is at or below every row its samples
read for rolled, mirrored and out-of-image maps and for widths that are not a
multiple of 32. V is linear in x between node columns, and limiting V to the
frame or to ``R(y) - 62`` only raises the row read. Our model found no row read
below its floor over 300 random grids (16,458 rows, widths 12 to 260). Taking
the smaller floor of the two eyes is safe, and so is an eye's own floor before
the other eye answers, because an eye reads only its own cache. The floor must
leave out the nodes past ``(W - 1) // 32 + 1`` that fill the grid pitch. The
testbench memory returns 0 there, so a floor that took them would keep the
fixed span and ``tb_seam_down4_no_blank`` would keep failing.

Review of the catch-up amendment
--------------------------------

The plan gained output-side catch-up, a data-ready floor with ramps both ways,
rows that stream behind their newest source row, a fast refinement tail and an
envelope stated as bounds. Reviewers worked cases through the amended plan
before it was built (K1 to K8), and once the rule was written into the
specification a reviewer worked cases through the rule as specified (K10 to
K12). K9 was found by reasoning about the streaming rectifier while it was
built and then shown by a test. K13 to K15 came out of the work on the rule
for late rows and on the floor, K16 to K23 from a review of that rule as
specified, before it was run, and K24 measures K12.

==== ================================================ ======== ================================================== ==========================================
ID   Failing case                                     Severity Fix or reason                                      Covered by
==== ================================================ ======== ================================================== ==========================================
K1   With four grid rows fetched two bands ahead, the High     The grid buffer holds 16 grid rows per eye and the ``pace_up4`` (1920 x 1200, stub datapath),
     reach of the bottom rows of a v = y + 4 map was           reach unit offers each row's reach at least 320 +  ``tb_lag_shift_down_future`` (1920 x 72),
     known only about 60 rows ahead, too late for the          64 rows ahead, against about 140 needed            ``tb_lag_layout_shift_down_future`` (640 x
     ramp ahead of the bottom group (row 1199 at                                                                  1200), read latency 400
     64,768 against 63,488)
K2   The ramp ahead of the v = y + 4 group left 16    High     Rows stream behind their newest source row and the ``tb_lag_shift_down_future`` and
     cycles: row H - 18 was asked for 12P + 8,448              rows behind their line leave at one pixel a cycle, ``tb_lag_layout_shift_down_future`` (every
     with its data ready at 12P + 8,432                        so the group leaves W apart. The census still      row within 16P, change at most 64),
                                                               takes a pair only once its newest row is complete  ``rect_stream_sensor`` (first pixel about
                                                               (review K9), so a pair does not start before its   2W before the source row ends)
                                                               newest rectified row ends
K3   Reach steps of two every 44 rows over the bottom High     The floor F(y) and the upward ramp Lo are part of  ``pace_step2`` (1920 x 1200),
     177 rows, ending at v = y + 4: the floor of rows          the rule, and the 64-cycle promise excludes steps  ``tb_lag_layout_bottom_steps_future``
     1144 to 1155 (13P + 8,432) passed the ramp's              in the 16 rows above a group                       (release test)
     57,856
K4   Row 0 started at the frame start on the identity High     A row starts only once its reach is known from its ``rect_grid_latency400`` (no underrun
     fallback while its grid rows were on their way,           own grid rows; a row whose grid is late still      row), ``tb_rect_row0_latency400_future``
     so 200 to 230 pixels of row 0 were sampled from           falls back                                         (1920 x 72: no underrun, row 0 within 1
     the identity map and counted as underruns                                                                    LSB of the floating-point sampler)
K5   The envelope charged 4(W + 12) + 8 per back-to-  High     Back-to-back pairs issue exactly 4W apart, the     Pitch checks of ``census_unit_*`` and the
     back pair, so 3% magnification and stalls 30              envelope is a backlog bound with stalls at least   agg ``pitch`` scenario (4W exactly),
     rows apart gained lag every row                           31 rows apart                                      ``pace_mag3``, ``pace_stall31``,
                                                                                                                  ``tb_lag_layout_magnify3_future``,
                                                                                                                  ``tb_lag_layout_stall31_future`` (release
                                                                                                                  tests)
K6   At the 60 fps seam (P = 6,666, 800 cycles of     Medium   After a late row the lag falls by at most 64       ``pace_down4_seam_p6666`` (row 4 at L +
     blanking) row 4 of a v = y - 4 frame left at L +          cycles a row (term K of the deadline)              2,134, back at L by row 38) and
     2,134 and row 5, capped at L, dropped by 2,134                                                               ``tb_seam_p6666_future`` (1920 x 72, every
                                                                                                                  row on the model's deadline)
K7   With the identity map the fast tail voted rows H Medium   Tail jobs start as soon as one of the eight vote   ``refine_*_tail_withheld``,
     - 8 to H - 1 long before the output took them,            slots is free, one slot for each pair of rows of   ``_tail_busy``, ``_tail_packed``,
     so the pipeline froze with the output ready               the record ring, and no vote slot or tail line     ``pace_identity_p3968``,
                                                               holds the pipeline. The tail's votes wait in their ``pace_identity_p6666`` (no frozen cycle),
                                                               slots and its words enter the output buffer        ``tb_lag_back_to_back``,
                                                               through the buffer's ready, so the pipeline        ``tb_lag_back_to_back_slow``, the top
                                                               freezes with the output ready only when the ring   checker's ``a_no_freeze_output_ready``
                                                               is full
K8   Steps of two at rows 604, 608 and 612 put the    Medium   The envelope bounds the cone, (Rc(y + 12) -        ``pace_crowd`` (row 600 on its floor),
     data of row 600 at 15P + 2W + 4D + 240 = 64,112,          Rc(y))P + PACE_FLOOR <= 16P; outside it the floor  ``tb_lag_layout_crowded_steps_future``
     past 16P for any schedule                                 wins and rows leave when ready                     (release test, outside the envelope)
K9   A line that arrives slower than the census reads High     The census takes a pair only once its newest       ``tb_line_pause_*``, ``tb_line_slow_*``
     it (a pause inside a line, or a pixel every 6             rectified row is complete, so no step inside a row (identity and grid maps, 64 and 96
     cycles) made the census wait inside a row, and            waits. The lag rule already counts from the end of columns), ``a_row_unbroken`` of the census
     the left-right check, which holds each result a           the row's source row                               checker
     fixed number of slots, read a right column that
     had not closed
K10  A late row ahead of the bottom group (r(y) = y + High     K is capped by U16(y), the upper schedule started  ``pace_bottom_late``,
     6 with three rows sharing reach 1189) was                 from 16P - 64                                      ``pace_bottom_stalls`` (row 1199 at 16P -
     carried by K at 64 cycles a row, and the group                                                               64)
     rows, W apart behind it, pushed row 1199 to 16P
     + 1,854
K11  The backlog left rows that share source row 0    High     Each row on source row 0 is charged W in the       The model's envelope tests (``make model-
     unchanged, so a top group of six rows (reach -4,          backlog, so such maps fall outside the envelope; v selftest``, backlogs 9,600, 13,056 and
     -3, -2, -2, -1, 0) was inside the envelope while          = y - 4 stays inside (9,600 against 11,136)        11,520)
     row 6 was ready at 63,984
K12  With the lag held near 16P after a late row, at  Low      The specification excepts the recovery after a     Not covered by a test
     P = 5,000 and 6,666 the four-row output buffer            late row from the promise that the output never
     fills (4.1 and 4.5 rows) and the output holds             holds the pipeline
     the pipeline although it is ready
K13  After a late row the specification had the next  High     The specification bounds a late row by its words'  ``tb_seam_short_blank_future`` and
     rows ready near their floors and leaving on               time R(y), from the pair schedule S(p) on the port ``tb_out_hold_shift_down_future``. A
     deadlines that fall by 64 cycles a row. After a           events, leave(y) <= max(deadline(y), R(y) + 16),   scratch check of both on their ports finds
     backlog the pairs run 4W apart and the lag falls          and after an output hold by the pairs 4W apart     no row past the bound (0 of 144 and 0 of
     by only P - 2W a row:                                     (Late rows), and states the drain of P - 2W a row. 1,200)
     ``tb_seam_short_blank_future`` kept frame 1 rows          No RTL change
     5 to 24 over 16P (row 5 at 66,029),
     ``tb_out_hold_shift_down_future`` rows 300 to
     469, with 161 rows after their deadlines
K14  PACE_FLOOR = 2W + 4D + 384 counted a pair from   Medium   PACE_FLOOR = 4W + 4D + 384 in the target engine,   ``tb_lag_identity``,
     the start of its newest rectified row, but the            the specification and the pacing stub, whose pairs ``tb_lag_layout_identity``,
     census takes a pair only once that row is                 now wait for the complete row. It stays inside     ``tb_lag_proof_identity`` (lags
     complete (K9), about 2W later                             PACE_CONST at every size (6,720, 2,496 and 80      unchanged), ``pace_crowd`` (row 600 on its
                                                               cycles), so identity lags keep L                   floor)
K15  With the floor 2W higher, the envelope's backlog Medium   Rows 1 to 4 cost the rectifier W each and later    ``pace_up4`` (1920 x 1200),
     charge of (y + 1)W on the rows that share source          rows the pairs 2W, checked through the data bound  ``tb_lag_shift_down_future`` (1920 x 72),
     row 0 put v = y - 4 outside it (9,600 against             of the rows they serve, so v = y - 4 stays inside. model envelope tests once the model
     7,296), and at v = y + 4 the floors of rows H -           The 64-cycle promise asks F <= U16, since K holds  follows
     19 to H - 17 lie up to 192 cycles above the ramp          the rows below a floor above U; v = y + 4 then
     ahead of the bottom group                                 ends at L + 192 at full size
K16  The envelope checked backlog and cone apart, so  High     One data bound per row, B(y) = F(y) + X(min(y +    Model envelope tests once the model
     a step of two that lowers X by P while it raises          12, H - 1)) <= Ev(y) + 16P, and B(y) <= U(y)       follows the specification; no RTL case
     the cone by P passed both: v = y - 4 with a               wherever X > 0 for the 64-cycle promise
     stall at row 8 and a step at row 12 had row 8's
     words 65,792 cycles after its source row
K17  A source line paused by 10,000 cycles (identity, High     R(y) is counted from the port events, so a late    ``tb_lag_line_pause`` (1920 x 72, source
     row 612) left row 600 3,146 cycles past a bound           source row moves the bound with it                 row 40 paused 10,000 cycles: rows 28 to 39
     taken from leave(y - 2) alone, because its pair                                                              end up to 3,101 cycles after their
     waited for its source row, not for the pair                                                                  deadlines, lag up to 66,013, each at least
     before                                                                                                       195 cycles inside R(y) + 16)
K18  Rows 0 and 1 after a seam with short blanking (v High     S(p) runs across the seam from the earlier frame's ``tb_seam_short_blank_future`` (rows 0 to
     = y + 4 at the bottom, then identity, V = 0) had          last pair                                          4 of frame 1 within the bound)
     their words 1,706 cycles past the bound, behind
     the earlier frame's last pairs
K19  The seam table asked 5,056 cycles at P = 3968,   Medium   The seam condition takes the data side from the    Worked from the pair schedule, not run
     but with the floor raised row 4 of v = y - 4              pair chain as well: 6,784 cycles after an identity
     after an identity frame is ready 2P + 28W +               frame and 18,432 after v = y + 4 at P = 3968, none
     PACE_FLOOR - V after its source row, 1,594                at 6,000 and above. 60 frames per second still
     cycles past 16P at that blanking                          cover every case
K20  A reviewer expected the late rows of a pair to   Low      Measured at the ports, the second row of a pair is ``tb_seam_short_blank_future`` (even rows
     leave W then 3W apart, both rows being voted              ready 2W after the first, and late rows leave 2W   end 147 cycles before R(y), odd rows
     together                                                  apart. R(y) carries that. The pacing stub still    likewise)
                                                               hands both rows on together, which flatters the
                                                               output buffer figures
K21  Maps that read their newest source row right to  Medium   The envelope is stated for maps whose rows stream, ``rect_stream_whole`` (row timing),
     left don't stream, so their rows are complete             and R takes PACE_FLOOR + W for the others, which   ``tb_lag_line_pause_mirror`` (u = W - 1 -
     about W + 20 after their source row, W past what          the case checker applies                           x, the pause of K17: rows 28 to 39 up to
     PACE_FLOOR assumes                                                                                           5,021 cycles late, 195 cycles inside the
                                                                                                                  bound, and up to 1,725 past it without the
                                                                                                                  W)
K22  With a varying line period a testbench could not Medium   The engine predicts every source row past Rc(y)    ``make formal FORMAL_RUNS='engine:ports
     compute a target, because the engine predicted E          from E(Rc(y)), read from the event ring, so        engine:deadline'``, the ``pace_*`` runs
     from the newest row in at the time of its walk            targets follow from the port events alone          (constant line period, unchanged results)
K23  Wording: the K recovery takes no rows at the     Low      Rows counted for P = 1,408, 2,000, 3968, 5,000 and Reading
     layout size only at P = 1,408; the cone                   6,666; the data bound replaces the paraphrase
     condition had been paraphrased as one step of
     two in 13 rows
K24  With the lag held near 16P after a late row      Low      Measured on the stub datapath with 10 line periods ``pace_hold_p3968``, ``pace_hold_p5000``,
     (K12), whether the four-row output buffer fills           of output hold: once the rows are back on their    ``pace_hold_p6666`` (fail on a frozen
     and the output holds the pipeline while it is             deadlines the buffer is full at each row's end,    cycle with the output ready)
     ready, at P = 5,000 and 6,666                             refinement's record ring holds up to 10 of its 16
                                                               rows, and the pipeline is never held with the
                                                               output ready. The stub hands both rows of a pair
                                                               on together (K20), so the RTL holds less
==== ================================================ ======== ================================================== ==========================================

Checks at the ports of the write gate and the late rows
-------------------------------------------------------

The port check of the hold rule, the top-level cases of the write gate's
windows and the model's pacing rule were worked over once more from the
specification alone, after the floor and the bound on late rows were restated.
Each finding below was shown by a run, and the cases that still fail are in
the known-issues list.

==== ================================================ ======== ================================================== ==========================================
ID   Failing case                                     Severity Fix or reason                                      Covered by
==== ================================================ ======== ================================================== ==========================================
V1   The hold check counted a row as needed until its Low      Fixed in the checker. A row is needed until the    ``check_case.py`` on every hold case. In a
     last word had left the output, so a hold that             model's read bound, the last rectified row that    scratch copy a write bound 4 rows high
     outlasted the rectifiers' read of a row by less           both eyes have read once output row y has left     fails ``tb_gate_fold`` (margin -1 row) and
     than the rows inside the datapath passed                  (row y + 3, or y + 3 plus the longest down arm     ``tb_rect_left_grid_underrun_held``, and a
                                                               less one with the vertical vote)                   read bound 24 rows high fails
                                                                                                                  ``tb_gate_fold`` and ``tb_gate_pair_fold``
V2   Left eye at v = y - 70 and right eye the         High     The start is fixed (V8). Frames 1 and 2 are then   ``tb_gate_pair_far`` (32 x 160, passes)
     identity, one pixel a cycle without blanking:             discarded as unpaired, which the specification
     the right rectifier starts row 104 of frame 0             asks for (V9), and the case expects that now
     without its reach (``a_start_reach``) and the
     run stops after 2,581 words, all exact
V3   Left eye at v = y + 40 falling by 36 rows over   High     Not an RTL fault. The right start of frame 1       ``tb_gate_pair_fold`` (32 x 160, passes
     rows 96 to 127, right eye the identity, one               comes 3,926 cycles before the left one, so frame   with both frames exact, the right start of
     pixel a cycle without blanking: frame 0 leaves            1 is discarded as unpaired (V9)                    frame 1 delayed by the lead a first run
     exact, frame 1 never leaves                                                                                  measured)
V4   The maps of V2 at sensor rate, output held 260   High     Not an RTL fault. The left eye is held behind      ``tb_gate_pair_cancel`` (32 x 160, passes
     line periods from row 100 and frame 1 cancelled           the output hold, and its start of frame 1 comes    with frames 0 and 2 exact, the right start
     by an unpaired start of frame: the left eye               in only at cycle 160,250. The right eye drops      of frame 2 delayed by the lead a first run
     refuses beat 4,451 (frame 0) for 90,300 cycles            frame 1 meanwhile, so its start of frame 2 comes   measured)
     and frame 2 never leaves                                  26,860 cycles earlier, and frame 2 is discarded
                                                               as unpaired (V9)
V5   Left grid (v = y - 4) held until frame 0 has     High     Fixed with V10. The left grid now stops at 8 held  ``tb_rect_left_grid_underrun_held`` (1920
     left, right grid the identity, 1920 x 72: the             reads, the right grid gets its rows in time, frame x 72, release test)
     right eye refuses a beat of row 66 for 85,838             0 leaves bit-exact and frame 1 is paired and exact
     cycles, until the grid reads return, while no
     word has left; rows 58 to 71 then hold 7,562
     wrong words and frame 1 never leaves
V6   With the floor counted from the complete newest  Low      Fixed in the specification, which now asks floors  ``test_shift_down_group_above_floor`` of
     row, the floors of rows 1181 to 1183 of v = y +           at or below U16 for the 64-cycle promise and       the model's self-test (``make
     4 at full size (P = 3968) lie 64 to 192 cycles            quotes lags of 55,424 to 63,104 for this map       model-selftest``), and ``make
     above the ramp ahead of the bottom group, and K                                                              model-envelope``
     then brings row 1199 to L + 192 = 63,104, while
     the specification quoted 55,232 to 62,912
V7   Behind an output hold the bound on late rows     Medium   Fixed in the specification. Behind a hold the      ``tb_out_hold_shift_down_future`` (a
     runs "up to the first row that ends on its                bound follows the pairs, X(y) = max(R(y),          release test) and ``tb_out_hold_p6666``
     deadline after it". The rows already voted leave          min(X(y-2), leave(y-2)) + 4W), and hands over to
     W apart right after the hold, each on its                 R(y) + 16 only once X(y) = R(y) on two rows in a
     deadline ``leave(y-1) + W``, so read literally            row. At the layout size that is row 443, and rows
     the bound ends at once, and the rows behind               418 and 420 end 16 cycles inside the bound
     them, 2W apart, fail the bound R(y) + 16
V8   A cancel took back every reach answer of the     Medium   Fixed. A rectifier withdraws its answer only for   ``tb_gate_pair_far`` runs past the cancel
     rectifiers for four cycles, while the                     a cancel of the frame it is asked about, which is  of frame 1 without a checker error
     sequencer starts a row from an answer three               never the frame the sequencer is in
     cycles old, so a row of the paired frame could
     start as a later frame was cancelled
V9   A map whose eyes need source rows far apart,     Medium   Not promised. The specification discards a frame   ``tb_gate_pair_far`` (passes with frame 0
     at one pixel a cycle or behind an output hold,            whose second start of frame comes more than        exact, frames 1 and 2 discarded as the
     holds one eye far longer than the other. With             SOF_WINDOW (1024) cycles after the first           port cycles pair them, ``SOF_UNPAIRED``
     v = y - 70 the left eye can run only 2 rows               (Acceptance), and its hold rule is per eye, so the and every counter as the model gives them,
     ahead of the rows read and the right eye 63               eyes may drift apart by many line periods. The     and every refused beat within the hold
                                                               cases of V2 to V4 counted on paired frames. They   rule), ``tb_gate_pair_fold`` and
                                                               now run two or three times, and the model pairs    ``tb_gate_pair_far_seam`` (frame 1 paired
                                                               the frames at the cycles in which the run before   across the seam, both frames exact),
                                                               the checked one took each beat. Where a case needs ``tb_gate_pair_cancel`` (frames 0 and 2
                                                               a later frame paired, the leading eye's start of   exact)
                                                               that frame is delayed by the lead a first run
                                                               measured
V10  The 16 held left grid reads of V5 are all the    Medium   Fixed in the specification and the DMA. Each read  ``tb_rect_left_grid_underrun_held``
     reads the specification lets be outstanding, so           client has a limit of its own within the 16 (8 for (passes, no beat refused), ``dma_read``
     the right request for grid row 3 waits too.               each grid, 14 for the previous map), and a grid    (each client's reads held in turn, the
     Right rows 64 and 65 become underruns on grid             with no read outstanding goes before a waiting     other two complete), the DMA proof (``make
     row 2 as their source rows come in. Row 66 takes          previous-map read, so held reads of one client     formal``, ``dma:prove`` and
     the floor 2 (Rc - 62 of row 65), so the right             leave the others room. The right grid of V5 then   ``dma:cover_read``) and
     input is held inside source row 66, which row 66          has 8 reads, its rows are never underruns and the  ``a_client_limit``, ``a_grid_first`` and
     needs to become an underrun, and the sequencer            right input is never held                          ``a_grid_yield`` in every top-level test
     asks for row 21 while the pacer waits for the
     look-ahead of row 66. Nothing moves until the
     held reads return. The right start of frame 1
     then comes 85,838 cycles after the left one
V11  The late-grid case at 1920 x 72                  Low      A case at 32 x 160 and one pixel a cycle, whose    ``tb_rect_late_grid_gate`` (450 refused
     (``tb_rect_late_grid_held_future``) never                 input gains on the rows being read until the write cycles on each eye, over rows 122 to 159
     refuses a beat, so the port check of the hold             gate holds it. The old case stays                  of frame 0, the smallest margin 42 rows,
     rule never met a refused beat in a frame whose                                                               ``GRID_UNDERRUNS`` 320)
     rows are all grid underruns on both eyes
V12  ``tb_gate_pair_far`` asked both eyes to be held. Low      The case asks only the left eye to be held         ``tb_gate_pair_far`` (3,530 refused cycles
     Its right eye follows the identity, its rows are          (``expect_hold_eyes``)                             on the left eye over 41 beats)
     read about as they come in and its later frames
     are discarded, so it is never held, which the
     specification allows
==== ================================================ ======== ================================================== ==========================================

Closure of verification, layout and gate level
----------------------------------------------

These findings came from the proofs with the target engine in, the layout of
each unit, the runs from unknown values, the mutant table and a measurement of
``.ci/run`` on two cores.

==== ================================================ ======== ================================================== ==========================================
ID   Failing case                                     Severity Fix or reason                                      Covered by
==== ================================================ ======== ================================================== ==========================================
C1   The engine's source rows were stamped at the     Medium   Every beat carries its port cycle through the      ``tb_tall_port_events`` (failed before the
     framer's hand-over to the rectifier less 4                FIFO, a padded row takes the cycle of the beat     fix), the ``check_events`` compare in the
     cycles, not at the ports, so E(s) was late by             that cut it short, and the events unit takes the   lag cases, ``a_events_stamp``, the
     the framer FIFO's delay when the rectifier held           later stamp of the two eyes, the first one from a  ``pace_*`` runs
     the input, and the lag at the ports could exceed          ring per tag
     16P by that delay (found by reading). At one
     pixel per cycle on 160-row frames MAX_ROW_LAG
     read 5,705 against 6,727 measured at the ports
C2   With the identity map every row after row 0 of a Medium   Fixed in the pacer. When the entry is derived it   ``tb_late_first_short_frame``,
     frame carries the late-row term, and neither the          also forms the ends of the previous row at which   ``tb_err_l_short_frame`` and
     proof nor its twin bounded the wait of such a             the sum term meets the cap and the target (cap -   ``tb_err_r_short_frame`` (each failed on
     row's first pixel. The new twin then showed the           gap + 64 and target - gap + 64). In the cycle that the earlier pacer with the twin on),
     padded row 23 of a short frame (its E shared              row's last pixel leaves, the first lead is chosen  a_engine_late_first_wait in every
     with row 22) waiting four cycles for the pacer's          from the cycle count against those points, or from top-level test, ``engine:deadline`` (make
     K                                                         the stored end where that row ended before the     formal), ``pacer:drain`` and its four
                                                               entry was derived, and the same test can offer the layers (make formal)
                                                               first pixel in that cycle. The twin
                                                               a_engine_late_first_wait is on in every top-level
                                                               test and allows two cycles, or three where the
                                                               entry came late, as for any other first pixel. Row
                                                               23 now leaves W after row 22
C3   The drain-time proof of the pacer, restated for  Medium   Its invariants were restated to close in one step  ``pacer:drain_entry``, ``drain_words``,
     the five-rule deadline, ends undecided after 900          (words counted without the write register, the     ``drain_lead``, ``drain_wait`` and
     s of k-induction with either solver                       skid buffer from the floor on, the row's lead      ``drain`` in ``make formal``, all proven,
                                                               against its bound) and split into five layered     218 s of processor time
                                                               tasks, each assuming only the layers below it
                                                               (C19)
C4   The target entry and the reach-queue entry are   Low      None needed in RTL, now proven                     ``engine:ports`` and
     popped together and never compared in the RTL                                                                ``a_engine_target_row``
C5   ``m_axis_out_tuser`` came from an unreset        Low      ``tuser`` is gated by ``tvalid`` in the pacer      ``make gate-reset`` (failed on the RTL
     schedule register and stayed unknown after reset                                                             before the fix)
     while ``tvalid`` was low
C6   The simulation-only initial value of the         Low      Initial value removed; the checkers of the late    Top-level and unit tests, ``make formal-
     registered unit resets let simulation start               units wait for their own reset, the RAM checkers   sva``
     differently from the netlist                              skip the first two edges
C7   The pacer's buffer write address drives a fan-   Medium   Open; synthesis repairs it, leaving +11 ps         ``make synth``
     out of 61 unbuffered, the worst path before               estimated
     repair at full size (-768 ps)
C8   Detailed routing cannot close on the M4 pin edge High     ``gsn_ram_1r1w`` no longer uses the 128x64 shape   ``make pnr-check`` and ``make eqcheck`` on
     of ``fakeregfile_128x64``, whose pins are 0.144           and tiles from the 64x64 and 32x46 register files, the seven units, the RAM tests
     um apart with the macro's supply rail 0.024 um            whose rails are 0.072 um from the pins. On the old (``ram_macros``, ``ram_macros_4state``)
     from the nearest pin, in every unit that uses             tree 660 of the target engine's 661 violations lay and ``cost_temporal_mixed_4state``
     the macro (target, framer, pacer, rect, census,           at those pin edges. The six units and ``gsn_cost``
     refine)                                                   now route with no violation
C9   Unit ports were charged the clock tree's         Medium   A virtual border clock that follows the clock tree ``make pnr-check`` (hold columns)
     insertion delay on hold                                   (floorplan hook)
C10  A stale timing report from an earlier run could  Low      A new layout run deletes the unit's old timing     ``make pnr-check``
     let a failed layout pass the check                        report and equivalence folder first
C11  Mutant M46 (previous-map pair counter) survived  Low      The row names ``cost_temporal_mixed``, which kills ``make mutants``
     the census case, whose bench ties off the                 it
     previous-map client
C12  Mutant M13: the reset value of the cost window's Low      Waived with that reason, the only waiver           ``dv/mutants/waivers.tsv``
     valid bits reaches bubble words at the unit's
     ports, so it is not equivalent without an
     assumption on the consumer
C13  The test step's summary piped ``sort`` into      High     The last stage reads the whole list                ``.ci/run`` on two cores
     ``head``, and under ``pipefail`` a ``sort``
     stopped by the closed pipe failed the step with
     310 tests passed, in the two-core measurement of
     ``.ci/run``
C14  ``make test ONLY=name`` skipped a name that      Low      A pattern of ``ONLY`` that names no test fails the ``make test ONLY=tb_no_such_test`` fails
     matched no test without a word, so a misspelt             run
     test looked run
C15  At 640 columns the 18 run RAMs of the refinement Medium   The run RAMs use macros from 1,024 bits            ``refine_w640_h12_smooth`` (macro models
     hold 1,264 bits each, below the macro limit, and          (``MACRO_MIN_BITS``), as they already do at full   at the layout width), ``make pnr-check``
     became 22,752 flip-flops with their muxes, so             size. The unit now synthesizes to 48,368 cells and and ``make eqcheck`` on ``gsn_refine``
     the unit synthesized to 129,472 cells at the              routes
     layout size against 26,518 at full size
C16  The drain proof's assumptions (output ready,     Medium   Asserted by the engine checker in cases inside the ``a_engine_ready_floor``,
     entries 2W + 8 cycles ahead, every word of a row          lag envelope, which pass ``+drain_assumptions``;   ``a_engine_take_ahead``,
     in the buffer by its floor, a flagged gap of a            a case outside it breaks them by design            ``a_engine_gap_line`` and
     line) were asserted nowhere, so a case could                                                                 ``a_engine_ready_out`` in
     break them unnoticed                                                                                         ``tb_lag_proof_identity`` and ``make
                                                                                                                  formal-sva-proof``; a fault run with
                                                                                                                  targets 700 cycles early fails
C17  The 16-line limit at the ports is joined from    Medium   Partly closed. The port cycle is now proven        ``events:framer``, ``events:prove`` and
     its links by argument only, and the argument              through the framer to the event and its ring read, ``lag:target`` (make formal),
     does not reach rows set by the floor schedule             so E(s) is taken at the ports. The floor schedule  ``a_framer_stamp``, ``a_events_stamp`` and
     (Lo is cut in ``lag:target``), groups of rows             and the W spacing of U16 stay argued, with their   ``a_engine_target_base``; premises and the
     that share a source row, or the event stamp at            premises asserted; the formal README (The lag      end by U16 asserted in the envelope cases
     the ports (C1)                                            bound at the ports) gives what each would need     by ``a_engine_target_u16``,
                                                                                                                  ``a_engine_u16_spacing`` and
                                                                                                                  ``a_engine_end_u16``
C18  The rectifier grid unit's ring tail and frame    Medium   Open; synthesis repairs it, leaving +11 ps         ``make synth`` (its ``paths.txt``)
     head registers reach the bound unit's dec_reach           estimated
     through a carry chain of full adders and an
     inverter that drives about 33 pins. It is the
     worst path before repair at full size: -1,344 ps
     on the left eye in the run on the final tree,
     -841 ps (right eye, frame head) in an earlier
     one
C19  The five drain tasks each assumed the invariants Medium   Each task now assumes only the layers below it and ``pacer:drain_entry``, ``drain_words``,
     of the other four, not only those below them, so          leaves those above out; all five pass in that      ``drain_lead``, ``drain_wait`` and
     their layers rested on each other in a circle             order                                              ``drain`` (make formal)     
     and could pass with every layer false (found by
     reading the harness)
C20  Each walk predicts the events past its own       Low      Open. Within a group that shares one source row d  ``a_engine_u16_spacing`` in
     source row from E(Rc(y)) and P, and the next              = 0. The premise is asserted in the envelope cases ``tb_lag_proof_identity`` and ``make
     walk reads the real event, so U16(y) <= U16(y +                                                              formal-sva-proof``
     1) - W - d with d the real event less the
     prediction. Where the reach advances and a later
     line is shorter than P, two rows can be closer
     than W (found by reading)
C21  The top-level testbench built for four simulator Low      Open. Every testbench run is on one thread, where  ``make gate-level`` (one thread),
     threads drops or doubles output words: on the             the same binaries pass the case word for word. The ``make gate-level-rtl``
     layout-size netlist from cycle 639,208 of                 gate-level case stays on one thread and so misses
     lag_layout_identity (7 slips in 533,425 words),           its hour (Known issues)
     and on the RTL with the macro models from cycle
     26,798. It reads the output stream through a
     class and a virtual interface, and on several
     threads nothing orders that read against the
     design's clock edge (found by the gate-level
     runs)
==== ================================================ ======== ================================================== ==========================================

Review of the per-client read limits
------------------------------------

The change that gives each read client a limit of its own (8 for each grid, 14
for the previous map, 16 in all) and lets a grid with no read open go before a
waiting previous-map read was reviewed from the requirements, the changed
specification and the top's ports. Each case was worked through the rules
first and then run at 1920 x 72 at the fastest pixel rate (P = 3,968) and a
read latency of 400. The cases log every read address and last beat at the
ports (``axi_read_log``), and the bound AXI checker now holds each ARID to its
own limit there. The read order at a seam comes from a rerun of the case of
``tb_temporal_seam_future`` with ``axi_read_log`` set.

Some cases held. With the left grid's and the previous map's reads held, a
reset came with 16 reads open (4 left grid, 12 previous map), and the frame
after it was rectified and got its bonus with no grid row or word late, so no
count outlives the reset (``tb_read_reset_at_limits``, a release test). With
the left grid held, the right grid got its 16 bursts and every right row was
in time. We worked the right grid's first two rows with a single read in
flight by hand. Eight bursts at 404 cycles take 3,232 cycles against the 3,840
to source row 0, so row 0 is in time at a latency of 400 but not far beyond
it. Held previous-map reads leave each grid one read, with the same margin. A
cancelled frame's held reads and an RRESP error at a client's limit were
worked on paper only and were not run.

==== ================================================ ======== ================================================== ==========================================
ID   Failing case                                     Severity Fix or reason                                      Covered by
==== ================================================ ======== ================================================== ==========================================
L1   Left grid (v = y - 4) with its reads of frame 0  Medium   Fixed by a cap. Each grid holds at most 2 reads    ``tb_read_left_held_prev`` (release test,
     held until shortly before frame 1, right grid             and both grids 3 in every cycle, and the previous  words exact, ``PREV_UNDERRUNS`` must be
     the identity, temporal bonus at latency 400: the          map at most 13, so 13 + 3 = 16 and no client can   0), ``a_port_grid_cap`` and
     left grid takes 8 reads in the pause after the            take another's reads. The suggested skip-ahead     ``a_grant_below`` in every top-level test,
     first beat, and the previous map then keeps 8 in          after a late word is not built (L5)                ``dma_read``, ``make formal``
     flight, 0.32 words a cycle against 0.5 while                                                                 (``dma:prove``)
     pairs are costed. The in-order prefetch falls
     behind at the first costed row and never catches
     up, so 136,134 of 138,240 words are late, not
     the third the read counts suggest
L2   Both grids held as in L1: the grids take 8 each  Low      Fixed by the cap of L1. The held grids stop at 3   ``tb_read_grids_held_prev`` (release test,
     in the pause after the first beat, no read is             together and the previous map keeps 13             words exact, ``PREV_UNDERRUNS`` must be 0)
     issued while 16 are open, and the previous map
     gets 32 of frame 0's 8,640 bursts, so 137,728
     words are late. The architecture's claim that a
     held client cannot take every slot holds for one
     client only
L3   One frame with identity grids and a valid        Medium   Fixed. The prefetch judges each row stream's next  ``tb_read_order_start`` (checks the first
     previous map at latency 400: all three clients            burst one cycle ahead on its own, so its request   16 ARIDs at the ports), ``dma_read``
     have reads to make from the acceptance, yet the           stays valid in every cycle in which its rings      (order with every client asking)
     first 16 ARIDs are 1 2 1 3 3 3 2 3 1 3 2 3 1 3 3          have room, and the cap of L1 stops the grids at 3
     2 and not 1, 2, 1 and then 3 as in the                    while the previous map is busy. The first 16
     specification's example. The grids hold 8 of the          ARIDs are now 1 2 1 and then 3
     16, so the previous map starts with 8. The DMA's
     own order checks pass, because the previous
     map's request is not valid in every cycle
L4   The order rules are stated over clients that     Low      Fixed as far as the ports can show it. The         ``a_port_client_limit``,
     wait, which the AXI ports do not show, so a               specification now states the order as seen at the  ``a_port_reads_open`` and
     verifier at the ports can check only the limits,          ports: the limits, the grid cap while a read with  ``a_port_grid_cap`` in every top-level
     and L3 passes every check on the DMA's request            ARID 3 is outstanding, and the example where every test, ``tb_read_order_start``
     interface                                                 client is known to ask. Which client asks in a
                                                               given cycle is not visible there, so the two
                                                               order rules are checked on the DMA's request
                                                               interface (``a_grid_first``, ``a_grid_turns``)
L5   The skip-ahead suggested in L1, built with a     Medium   Taken out again, so the prefetch stays in order    ``cost_temporal_underrun`` (frame 3 must
     floor 12 bursts ahead of the costs after a late           and still falls behind for good once the memory    have no underrun in its last pair),
     word, against a memory that answers in order:             serves fewer than 12.5 reads at the fastest pixel  README Known issues
     the reads of rows 6 and 7 take 4,000 cycles               rate. A skip-ahead must tell a shortfall of reads
     longer, the late words keep moving the floor              from a stall of the memory, and that is open
     while no read can go out, and the prefetch skips
     to the end of the frame, so rows 6 to 23 are
     late where the in-order prefetch loses rows 6
     and 7 and a few after them
==== ================================================ ======== ================================================== ==========================================

The skip-ahead of L5 helped where the reads fall short. Run outside the suite
with the testbench of ``make test ONLY=dma_seam`` at read latencies past what
13 reads carry, it left 3,015, 11,987 and 30,463 of the 92,160 words late at
latencies of 450, 500 and 600 (``+latency=450`` and so on), against 79,178,
89,660 and 90,976 on the tree before. A floor 8 bursts ahead gave 32,369,
87,090 and 90,976. The tree without it gives 79,178 at a latency of 450.

Review of the late-row lead at the previous row's end
-----------------------------------------------------

The pacer now settles the late-row term in the cycle of the previous row's
last beat, from two switch points formed when the entry is derived. It was
reviewed from the requirements, the changed specification and architecture
and the pacer's ports, without the RTL. Each case below was worked through the
lead ``max(target, min(end + gap - 64, cap)) - (2W - 1)`` and the pixel rule
first, and then run at the top level at 64 x 24 with 16 disparities. Beside
the row ends that the pace checks hold to their deadlines, the testbench now
logs the cycle in which each row's first pixel leaves, and these cases hold
that pixel to the rule (``check_first_pixel``). A planted one-cycle shift of a
first pixel in a copy of a run's log fails that check.

Every case held, and no fault could be shown. A source row paused for 3,000
cycles leaves the rows after it on K at 384 cycles a row
(``tb_late_row_pause_small``). With tready low for one cycle in the cycle of
row 9's last beat, row 10 ends 384 cycles after the cycle in which that beat
actually left, and a hold in the cycle after the beat changes nothing
(``tb_late_row_hold_last_beat``, ``tb_late_row_hold_after_beat``). On lines
of 160 cycles after four of 448, P is 448 and the gap is 160, within
``64 + 2W - 1``. There K puts every first pixel in the cycle after the row before ends,
which is where each one left, also after a one-cycle hold at the last beat
(``tb_late_row_fast_lines``, ``tb_late_fast_hold_last_beat``). Padded rows of
a short frame that share one E (two or four of them) end W apart, with a
one-cycle hold at or just after the last beat of the first padded row
(``tb_late_short_small``, ``tb_late_short_hold_last_beat``,
``tb_late_short_hold_after_beat``, ``tb_late_short4_small``,
``tb_late_short4_hold_last_beat``). At a seam without frame blanking, frame
0's last row leaves 512 cycles above L and row 0 of frame 1 leaves on its
target, so K is not carried across the seam (``tb_late_seam_pause_small``). ``tb_reset_mid_frame`` and
``tb_late_first_short_frame`` were run again with the new log.
``a_engine_late_first_wait`` held in every run, with a longest wait of 2
cycles.

Some cases were worked on paper only. The switch points are compared with
the cycle count by the sign of their difference, which is right while the
two lie within 2^31 cycles of each other. With a gap below that, the end, the
cap and both switch points lie within about 16P of one another, so counts
near 2^32 and switch points that wrap change nothing. A gap of 2^31 cycles or
more, a source line paused for over 4 seconds, is outside every 32-bit time
in the engine, not only this one. A cancelled frame leaves its next row 0
with no K, as at the seam. An entry derived in the same cycle as the previous
row's last beat could not be placed from the ports, so the path from the
stored end was run only where the cases happened to reach it. A first pixel
due before the previous row ends is the padded-row and fast-line case above.
The cases at 1920 columns were not run again.

==== ================================================ ======== ================================================== ==========================================
ID   Failing case                                     Severity Fix or reason                                      Covered by
==== ================================================ ======== ================================================== ==========================================
P5   The checks at the ports judged a row only by its Low      The testbench logs every first pixel, and          ``tb_late_row_pause_small``,
     last pixel, and ``a_engine_late_first_wait``              ``check_first_pixel`` holds it to the rule where   ``tb_late_row_fast_lines``,
     lets a first pixel wait 2 or 3 cycles, so a               the row's bound is its deadline. Only the late-row ``tb_late_seam_pause_small`` and the held
     first pixel late by a few cycles passed wherever          cases set it so far, and the lag cases at 1920     variants of the first two
     its row had slack (found by reading, no such              columns were not run with it
     pixel seen)
==== ================================================ ======== ================================================== ==========================================

Review of the grid cap and the previous map's request
-----------------------------------------------------

The change that caps the grids while the previous map is busy (2 reads for
each grid, 3 for both) and has the previous map ask in every cycle with room
was reviewed from the requirements, the changed specification and
architecture and the top's ports, without the RTL. Each case was worked
through the limits, the cap and the order rules first and then run at the
top level. The cases log every read and last beat at the ports, and a new
port check (``check_read_cap``) holds the grids to the cap up to the last
previous-map read in runs whose frames with ``TEMPORAL_EN`` all come first.

Several cases held. At a seam from a frame with ``TEMPORAL_EN`` into one
without it, at 1920 x 72 without blanking and read latency 8, frame 1 was
accepted about 18,500 cycles before frame 0's last previous-map read. The
previous map had no read open for most of that time, yet frame 1's grids
stayed within the cap until that read was on AR (``tb_read_seam_cap``). With
frame 1's grid reads held by the memory through the same seam, the grids
stopped at 3 reads until then and took 8 each only after it, and frame 0
lost no word (``tb_read_seam_cap_grids_held``, a release test). SLVERR on a previous-map read raised ``AXI_READ`` and left
every word exact (``tb_read_prev_rresp_error``). A frame with
``TEMPORAL_EN`` cancelled for a missing right ``tuser`` with 14 previous-map
reads open at latency 400 left the next frame exact with no late word
(``tb_read_cancel_temporal``). With such a cancelled frame followed by a
frame without ``TEMPORAL_EN`` on 160-row frames, the cap was off for that
frame's grid fetch and each grid had 6 reads open at latency 150
(``tb_read_cap_end_after_cancel``). ``tb_read_order_start`` still gives the
example's 1, 2, 1 and then 3, with at most 2, 2 and 13 reads open. Without
the pause after the first beat, at 1920 x 72, latency 400 and AR and R
backpressure, both eyes' first two grid rows arrived on the cap within 2,441
cycles of the acceptance, against 3,840 to source row 0, in the first frame
and at the seam, and no grid row or word was late
(``tb_read_cap_row0_latency400``). ``tb_read_reset_at_limits`` passed on
this tree.

Some cases were worked on paper only. Grid rows at large magnification or
on steep maps ask no more of the cap, because row y needs grid rows
``y // 32`` and ``y // 32 + 1`` whatever the map. The first two grid rows of
both eyes at 1920 columns are 16 bursts, six rounds of at most 3 reads, about
2,460 cycles at latency 400, which the run above bears out. The paper case of
the read-limit review, that held previous-map reads leave each grid one read,
holds only while both grids ask when the previous map takes its 14th read
(R10). Neither a reset in the middle of a seam nor RRESP errors on the grid
reads under the cap were run. By reading we found that the architecture and
row L1 end ``rd_prev_busy`` when a frame without ``TEMPORAL_EN`` starts, which
is shorter than the specification's rule. The seam runs above follow the
specification, so only the two texts are behind.

==== ================================================ ======== ================================================== ==========================================
ID   Failing case                                     Severity Fix or reason                                      Covered by
==== ================================================ ======== ================================================== ==========================================
R9   Identity grids on 160-row frames (32 columns),   Medium   Fixed. The grid cap of 2 reads per grid and 3      ``tb_read_cap_left_held_into_temporal``
     frame 0 without ``TEMPORAL_EN`` and its six left          together now holds in every cycle, so grid reads   (GRID_UNDERRUNS 320), ``a_port_grid_cap``
     grid reads held by the memory until frame 1 has           open from a frame without TEMPORAL_EN never reach  and ``a_port_client_limit`` in every
     left, frame 1 with it at latency 8. The cap               past it. Both eyes' first two grid rows at full    top-level test, ``dma_read``, ``make formal``
     starts at frame 1's acceptance with the grids at          width take about 2,460 cycles at latency 400 in    (``dma:prove``)
     6 reads, so the right grid issues no read of              every frame, inside the 3,840 to source row 0 (the
     frame 1 until the memory answers the left ones            budget in the architecture)
     66,600 cycles later. Every right row of frame 1
     is an underrun (``GRID_UNDERRUNS`` 480, expected
     320), and the previous map gets 10 reads, not 13
R10  Identity grids and ``TEMPORAL_EN`` on two        Medium   Fixed. The previous map's limit is 13, which       ``tb_read_cap_prev_left_held``
     160-row frames, left grid and previous-map reads          leaves the grids their 3 whatever the memory       (GRID_UNDERRUNS 320),
     held until frame 1 has left, right grid answered          holds, and still covers the 12.5 reads the         ``a_port_client_limit`` in every top-level
     at latency 8. The right grid fetches frame 0's            previous map needs                                 test, ``make formal`` (``dma:prove``)
     rows, then the previous map takes its 14th read
     beside the left grid's 2, and all 16 are open
     when frame 1 starts. The right grid issues no
     read of frame 1 until the memory answers, and
     every right row of frame 1 is an underrun
     (``GRID_UNDERRUNS`` 480, expected 320)
==== ================================================ ======== ================================================== ==========================================

With the cap in every cycle and the previous map at 13, both cases give
``GRID_UNDERRUNS`` 320 and no read over its limit at the ports. In
``tb_read_cap_left_held_into_temporal`` the previous map now reaches 13 open
reads. ``tb_read_order_start`` still gives 1, 2, 1 and then 3, and
``tb_read_left_held_prev``, ``tb_read_grids_held_prev``,
``tb_read_reset_at_limits`` and ``tb_read_cap_row0_latency400`` pass with at
most 2, 2 and 13 reads open. ``make test ONLY='dma_seam dma_seam_backpressure'``
brought both eyes' first two grid rows back within 2,457 cycles with no word
late. ``tb_read_cap_end_after_cancel`` now checks that each grid reaches its 2
reads after a cancelled frame, since the cap no longer ends.

Findings at 12 x 8 and in the bound checkers
--------------------------------------------

These faults were found by running cases at the proof size and by resets of
one cycle in mid-traffic. The cases were written from the specification and
run on the design before and after each fix.

==== ================================================ ======== ================================================== ==========================================
ID   Failing case                                     Severity Fix or reason                                      Covered by
==== ================================================ ======== ================================================== ==========================================
B1   Left grid rolled 0.013 rad, lines at one pixel   High     The sampler waits for the larger of u0 | 2 and     ``tb_rect_wait_slow_line``,
     every 6 cycles or paused after column 6: sample           (u0 + 1) | 2, and a streaming row begins its walk  ``tb_rect_wait_line_pause``,
     (5, 0) read the word of columns 5 and 7 of row 1          once every column up to its lead is held           ``rect_pair_slow_pixels``,
     before column 7 arrived (``a_read_written``,                                                                 ``rect_pair_paused_line``,
     luma8 one step off)                                                                                          ``rect_grid_first_word``
B2   Frames back to back at 8 rows: the last pairs    High     Tail reaches are kept per frame tag, and each      ``tb_pair_tail_seam_down4``,
     read the next frame's tail reaches, and a pair            pair compares E(H - 1) plus its own need of 1 to   ``tb_pair_tail_seam_slow``,
     needing fewer line periods than the one before            4 line periods with the cycle, so no counter       ``tb_pair_flip_first_frame``,
     ran the step counter through its wrap. Row 0              remains                                            ``tb_pace_stress_proof_10``, ``_24``
     ended up to 1,324 cycles after its deadline
B3   A frame at v = y + 3 and P = 1,024, then one at  Medium   Tail jobs start once the read-out has reached      ``tb_tail_rows_after_slow_frame``,
     P = 152: rows that follow the row before by W             the job before, and tail rows enter the output     ``tb_pace_stress_proof_7``, ``_9``,
     found their tail words late, row 6 ended 2                buffer at one word a cycle through its ready. The  ``_13`` and ``_22``
     cycles after its deadline. In the pace stress,            stress rows waited for their targets. Where a walk
     rows W apart ended 1 to 5 cycles late with their          of the target engine is longer than W, its result
     words in the output buffer                                queue holds 8 targets instead of 4
B4   A reset of one cycle near row 0's first output   Low      The checkers take refinement's words and the read  ``tb_reset_near_first_slot``,
     slot, while reads are asked for, or during the            requests as the pacer and the DMA see them,        ``tb_reset_after_start``,
     input rows: the fill, arbiter and busy checkers           ``a_busy_pending`` judges only a fall out of       ``tb_reset_in_rows``,
     fired on the late units' words of the cycle               reset, and the freeze check masks the hold with    ``tb_reset_in_output_hold``
     before their own reset                                    refinement's reset. The RTL was right
B5   One eye sends three rows and the other none: a   Low      ``a_ahead_held`` allows the offer to be withdrawn  ``tb_lone_eye_cancel_full``
     look-ahead offer withdrawn in the cancel cycle            in the cancel cycle. The RTL was right
     fired ``a_ahead_held``
B6   Unit borders gave each neighbour 30% of the      Medium   The glue is the unit ``gsn_top_glue``, laid out    ``make border-check``, ``make pnr``,
     period, so two units could take 140% on one               like the others, and every border net is split     ``make pnr-top-timing``
     path, and the glue of ``gsn_top`` was laid out            between its two units and 20 ps for the top's
     in no unit                                                wires (table U below)
==== ================================================ ======== ================================================== ==========================================

Findings on the unit borders
----------------------------

These faults were found by timing the whole top from the unit layouts, and by
a review of the changed plan (the glue unit, one rectifier module, the border
budgets and the timing of the whole top) that worked cases through it on
paper. The review's finding that a single split time per net can be infeasible
is answered in U10.

==== ================================================ ======== ================================================== ==========================================
ID   Failing case                                     Severity Fix or reason                                      Covered by
==== ================================================ ======== ================================================== ==========================================
U1   The first timing of the whole top from the unit  High     Border budgets from the kept-hierarchy synthesis   ``make border-check``, ``make
     layouts, made with 30% of the period for each             of the whole top, split in proportion to the delay pnr-top-timing``
     neighbour: a path from the left framer's FIFO             on either side and balanced over three rounds of
     count through the acceptance unit, the                    unit synthesis; the two sides and 20 ps for the
     rectifier's ``ahead_valid`` and the glue back             wire add up to the period on every border net.
     into the rectifier's look-ahead ring crosses              Every path between units now meets the clock by at
     four borders in one cycle and failed setup at WC          least 302.5 ps at WC
     by 539.7 ps with the top's tree modelled as
     balanced
U2   The unit layouts timed their ports on a virtual  High     The port delays count from the clock's arrival at  ``make pnr-check``
     clock that follows the unit's tree, which the             a clock pin of the unit, timed at each corner from
     router gives one latency range over both corners          its own tree; a hook after the clock tree moves
     (272 to 622 ps on ``gsn_refine``). Setup took             that pin to the one the tree reaches last and
     the early end and hold the late one, so every             repairs timing again. Two units still miss on one
     port lost about 350 ps, and with the border               path (U11)
     budgets 16 of 17 units failed 18 port checks
U3   A path from one unit through the top into        Medium   ``make pnr-top-timing`` links every unit layout    ``make pnr-top-timing``
     another was never timed whole after layout, and           with its parasitics under the top and models a
     the top's clock tree is not built, so timing the          balanced top tree, aligning each unit's last
     units together with the clock at every unit pin           register arrival at each corner
     at once charged each border with the difference
     of two trees (WC hold -69.5 ps at ``rst_n`` into
     the pacer)
U4   The two rectifiers differed only by a parameter  Medium   Each rectifier takes RECT_EN of both banks and its ``make eqcheck`` (``gsn_rect``),
     that chose the field of their grid base, so the           own grid-base field as ports, wired by the top, so ``tb_rect_wait_slow_line`` and every case
     one unit layout and its proof stood for the left          both instances are one module. ``gsn_top`` before  whose eyes have different grids
     instance alone, and the right one was never laid          and after was proven equal at the proof size by
     out or proven                                             Yosys's equivalence passes, and the same run with
                                                               the right base of bank 1 swapped for the left
                                                               failed
U5   The top's wires between units are not laid out,  High     Open. The whole-top timing joins the units'        ``make pnr-top-timing`` (without the
     the 20 ps kept for each is less than one buffer           parasitics at their ports with no wire between     wires)
     at the slow corner, and the glue holds the reset          them (Known issues)
     and ``pipe_en`` registers of every late unit, so
     those nets run from one place to all of them
U6   Neither the unit layouts nor the whole-top       High     Open. The whole-top timing lines up each unit's    ``make pnr-top-timing``
     timing reserve skew or on-chip variation of the           last register arrival at each corner, so the
     top's clock tree                                          spread of each unit's own tree is counted on every
                                                               border for setup and hold, but the top tree itself
                                                               is ideal (Known issues)
U7   The minimum delays of the two sides of a border  Medium   The whole-top timing checks hold on every border   ``make pnr-top-timing``
     do not meet: an input assumes 35 ps of                    with both units' trees and parasitics; the worst
     clock-to-Q, an output only keeps 10 ps                    border path holds by 49.6 ps at BC
U8   The whole-top timing could pass with nets that   Medium   It fails on a register that no unit's clock        ``make pnr-top-timing``
     lack parasitics, or with endpoints that no clock          reaches, on a missing layout or parasitics file
     reaches                                                   and on a corner without its report. Drivers
                                                               without parasitics are counted (24,006, mostly
                                                               unused outputs of macros and adders) but do not
                                                               fail it
U9   A reset of one cycle while both rectifiers count Medium   Not a fault. The glue masks the grid, previous-map ``tb_reset_count_grid``,
     grid underruns: the late units leave reset a              and run-overflow pulses with the unit's own reset, ``tb_reset_count_prev``,
     cycle after ``rst_n``, so their last count                and its pending count is reset by ``rst_n``.       ``tb_reset_count_run``
     pulses could reach the freshly reset register             Resets of 1 to 3 cycles while each counter steps
     file                                                      read every counter 0 from the first access after
                                                               them
U10  A split time per net could be infeasible if the  Low      Not a fault. Every source that reaches the driver  ``make border-check``
     latest arrival and the longest downstream delay           reaches every load through the net, so their sum
     came from different paths                                 is the delay of a real path, which the flat run
                                                               meets; the generator fails if the two sides and
                                                               the wire add up to more than the period
U11  A short side of a border, such as a register     Medium   Rounds of unit synthesis move each split towards   ``make pnr-check``, ``make
     driving an output, or a unit that a path only             the side short of slack. ``gsn_top_accept`` and    pnr-top-timing``, ``make
     passes through, gets little of the period for             ``gsn_rect`` still miss their budgets on the       border-layout-round``
     port buffers and layout                                   start-of-frame path by 43.8 and 23.3 ps in layout,
                                                               while every path between units meets the clock by
                                                               272.1 ps or more (Known issues). A round moved by
                                                               the layouts' own port slacks was tried and not
                                                               kept
U12  A unit held twice takes the larger delay of its  Low      Open; it can only fail a path that would pass,     ``make pnr-top-timing``
     two instances on each port, which on the nets             never pass one that fails
     between the two rectifiers costs a path the
     difference of the two split times
U13  Chip pins such as ``rst_n`` fan out to many      Low      Open, with U5                                      ``make pnr-top-timing`` (without the
     units with no allowance for the top's wire                                                                   wires)
==== ================================================ ======== ================================================== ==========================================

Seams without vertical blanking at 32 and 64 columns
----------------------------------------------------

These failures were found by cases written from the specification, on legal input, and traced in the
pacer and refinement of the top-level testbench. Rows E4 to E8 come from a
review of the paired ring words that worked cases through the changed plan on
paper.

==== ================================================ ======== ================================================== ==========================================
ID   Failing case                                     Severity Fix or reason                                      Covered by
==== ================================================ ======== ================================================== ==========================================
E1   Frame A at v = y + 4, then frame B at v = y - 4  High     The record ring is one single-port RAM, and while  ``tb_seam_group_down4_up4_small``,
     without vertical blanking, 64 x 24, P = 256: B's          the pairs ran the pipeline wrote it in every       ``tb_pace_sweep_proof_70`` and the 148
     row 4 ended at 11,425, 59 cycles past                     second enabled cycle, so the read-out had half the pace sweep seeds that draw a timing,
     max(deadline(y), R(y) + 16), at one pixel every           cycles. B's rows 0 to 3 left W apart and drained   ``tb_rect_wait_sweep_tall_9``
     2 cycles although behind its line, with R(y) at           the output buffer from 256 words to 2. A ring word
     11,046                                                    now holds an even column and the odd one after it,
                                                               written together, and an odd column is read in any
                                                               cycle from the word the RAM holds. Six macros of
                                                               2048 x 39 at the layout size instead of five
E2   The same seam at 32 x 160 and P = 192, A at v =  High     B's pairs 5 to 8 started up to 181 cycles after    ``tb_seam_group_down4_up6_tall``,
     y + 4 or y + 8, B at v = y - 6: after E1, B's             S(p) (606 with A at v = y + 8). The output buffer  ``tb_seam_group_down8_up6_tall``
     row 6 ends 37 cycles past its bound (34,859               was full of A's bottom rows, which leave on their
     against 34,822), and with A at v = y + 8 rows 4,          targets P apart, and A's tail job k started only
     5 and 6 end 45, 1 and 63 cycles past                      once the read-out had reached the job before it,
                                                               so B's pair k waited for the lines of tail job k
                                                               and then for vote slots, three of four being
                                                               unsent, with 12 to 16 ring rows taken. The vote
                                                               RAM now holds eight jobs, one for each pair of
                                                               ring rows, and a tail job starts as soon as a slot
                                                               is free. Neither the slots nor the tail's lines
                                                               hold the pipeline any more, and every row of B
                                                               ends on its deadline
E3   Seed 9 of the newest-row waits at 32 x 160,      Medium   The design was wrong, not the checker. With the    ``tb_rect_wait_sweep_tall_9``, ``_26``,
     three frames back to back, left grid magnified            output ready the specification lets it hold the    ``_35``
     by 1.118 (r(159) = 171):                                  pipeline only when the record ring is full. The
     ``a_no_freeze_output_ready`` fired, refinement            hold came from the lines of frame 0's tail job 3,
     holding the pipeline with the output ready and            with 14 of 16 ring rows, and frame 0's rows 139 to
     its buffer not full for 64 cycles                         159 had ended on their targets. Seeds 26 and 35
                                                               stopped on the vote slots with 13 ring rows. Since
                                                               the eight vote slots (E2) only a full ring holds
                                                               the pipeline, and the top checker allows a hold
                                                               with the output ready only with 16 rows inside
                                                               refinement, counted at its ports. Seeds 1 to 60
                                                               pass
E4   A write to the ring in the cycle between the     High     Not a fault. ``gsn_ram_sp`` holds its read data    ``refine_w640_h12_smooth`` (macro models
     read of a word and the take of its odd record             through writes and idle cycles, and over the       at the layout width),
     could replace the word on the RAM's read port,            macros it keeps its own copy of the last word read ``ram_macros_4state``
     since the macros show the written address's old           (``gsn_ram_rowpick``). The macro models give
     content or nothing after a write                          unknown read data after a write, so a take from
                                                               the port would show in the runs on them
E5   The even record waiting for its partner and the  Medium   Not a fault. The even record and the ring write    ``refine_w48_h20_random``,
     paired write could update in a frozen cycle, or           are enabled by ``pipe_en`` and a valid record, and ``refine_w48_h13_stall1`` and the other
     pair the wrong columns after a freeze or a reset          the pairing is keyed on the column's parity, bit 0 runs with random freezes, ``tb_reset_*``
     of one cycle                                              of the write address, not on a toggle
E6   The Late rows text of the specification and its  Medium   R(y) stays an upper bound on when a row's words    ``tb_seam_short_blank_future``,
     example figures count the second row of a pair            are ready, so the bound holds. The example figures ``tb_out_hold_shift_down_future`` (a
     ready 2W after the first, while the read-out now          of the specification and the README come from runs release test)
     hands on a word every cycle                               of the named tests in CI
E7   If the two streams write in cycles of different  Low      Open. The read-out then hands on about 8 words in  ``tb_seam_group_down4_up4_small``
     parity, the read-out loses a cycle whenever it            9 cycles
     falls into step with them
E8   A width that is not a multiple of 4 leaves an    Low      The specification requires W to be a multiple of   none
     even column without a partner at the end of a             4. No elaboration check enforces it
     row
==== ================================================ ======== ================================================== ==========================================

Eight vote slots
----------------

These findings come from a review of refinement's eight vote slots and its tail
that starts on a free slot, which worked the plan through on paper and ran
the cases named here, and from the unit runs written for the slots.

==== ================================================ ======== ================================================== ==========================================
ID   Failing case                                     Severity Fix or reason                                      Covered by
==== ================================================ ======== ================================================== ==========================================
T1   A frame of odd height whose last 16 rows fill    High     A tail job starts only once a slot is free, so the ``refine_w16_h19_slot_wait`` (every
     the ring under output backpressure: the oldest            one-row job waits for the read-out. A pair job     frame's last job waits),
     job with one row left, seven full jobs and the            needs no guard, because when pair p starts its job ``refine_w12_h9_*``, ``refine_w12_h15_*``,
     one-row last job make nine jobs for eight slots           rows 2p - 8 to 2p + 1 are in the ring besides the  ``a_job_slot``, ``a_vote_slots``, cover
                                                               waiting jobs' rows, which leaves room for six jobs point ``c_tail_waits_for_slot``, mutant
                                                               at most                                            M53
T2   The last two rows of a frame of odd height and   Low      Not a fault. The tail job waits for a slot there   ``refine_w48_h13_tail_busy``,
     all 13 rows of the next at 48 x 13: two one-row           too, which needs 15 or 16 ring rows and never      ``refine_w24_h11_tail_busy`` (up to six
     jobs and the partly read oldest job make nine             holds the pipeline                                 waits a run)
     jobs in 15 ring rows
T3   Nothing holds the next frame's pair k off the    Medium   Not a fault. Tail job k ends about k(W + 2) cycles ``a_tail_lines`` in every run,
     lines that tail jobs 1 to k of the frame before           after the last pair's final column and pair k      ``refine_w12_h9_tail_packed``,
     still read                                                comes at least 4Wk after it, k(3W - 2) cycles      ``tb_seam_hold_odd_row7``
                                                               later, 34 at W = 12. Where tail job 4 waits for a
                                                               slot, the frame has 15 rows left in the ring, and
                                                               the next frame's pair 4 needs it down to 6, so at
                                                               least 9W more
T4   A flat band at 32 x 160, rows 0 to 32 on source  High     Fixed. The band's pairs run 4W apart while its     ``tb_flat_band_top_tall``,
     row 8, then v = y - 24, P = 192,                          deadlines came W apart, so rows waited in          ``tb_band_groups_top_tall``
     ``m_axis_out_tready`` high: 19 rows from row 18           refinement until the ring was full and held the
     on end up to 63 cycles past max(deadline(y),              pipeline, and the pairs fell behind S(p). The
     R(y) + 16)                                                deadline now takes the room bound N (section Room
                                                               bound), so the band's first rows leave as the
                                                               pairs make them
T5   Output held for 30 line periods from row 3 of    Medium   Fixed in the specification. Across a seam the      ``tb_seam_hold_odd_row3``,
     frame A, two identity frames of 25 rows at 64 x           bound counts 20W from rows H - 2 and H - 1 of the  ``tb_seam_hold_odd_row7``,
     25 without blanking: frame B's row 0 ends 372             earlier frame, for B's pairs 0 to 3 and the pair   ``tb_seam_hold_tall``
     cycles past leave(y - 2) + 4W + 16                        of row 0, and B's row 0 ends 652 cycles inside it.
                                                               Before the eight vote slots it ended 607 cycles
                                                               past the old bound, and with the hold from row 7
                                                               557 cycles past
T6   A reset while a tail job waits for a vote slot   Low      Run with all eight slots taken and the frame's     ``tb_seam_hold_odd_reset``
                                                               one-row tail job still voting, a reset of 2 cycles
                                                               in an output hold across a seam of two 25-row
                                                               frames, after which a whole frame is exact and the
                                                               counters read 0 (all but the run overflows, which
                                                               the case does not read). A reset inside a tail
                                                               job's wait for a slot was not run, as the reset
                                                               sweeps run at 12 x 8, where two frames fit the
                                                               ring
==== ================================================ ======== ================================================== ==========================================

Room bound
----------

These findings come from a review of the room bound N in the deadline, which
worked the plan through on the schedule model, and from the cases written for
them.

==== ================================================ ======== ================================================== ==========================================
ID   Failing case                                     Severity Fix or reason                                      Covered by
==== ================================================ ======== ================================================== ==========================================
N1   N from the pair of row y + 16: at 640 x 1200 x   High     Fixed in the specification and the design. N takes ``test_pace`` (room bound cases), every
     32, P = 3,000, r(y) = min(y + 10, H + 3) and 40           the pair p of row y + 20 itself, the later of      ``pace_*`` run (N sets no row),
     line periods of blanking, row 1183 takes N from           S(p - 2) + 4W and A(p) - W, A(p) a bound on S(p)   ``tb_seam_group_down4_up4_small``
     the frame's last pair and its lag falls by 2,360          from the events of p's own frame, with no bound
     cycles where the reach advances by one, and at            where that frame never begins
     seams with 256 to 1,000 cycles of blanking the
     earlier frame's last rows do the same, though
     the ring has room
N2   Rows that share source row H - 1: at 32 x 160,   Medium   Open. A(p) comes from the event three source rows  ``tb_bottom_group13_tall`` (16-line limit,
     P = 192 and v = y + 12, 13 rows share it and the          before the pair's newest, so that it is known 3W   late-row bound and first pixels met, step
     map counts as inside the envelope with the step           ahead, and it can lie three line periods before    not checked)
     promised, but N sets rows 135 to 147 before an            the pair's start. The lag of those rows then
     identity frame that follows after 4 line periods          changes by up to 316 cycles where the reach
     of blanking                                               advances by one. The specification's step promise
                                                               leaves out rows that N sets, and the README lists
                                                               the miss
N3   Narrow frames: N(y) lies before R(y) where W <   Medium   Not a fault where run. At 12 and 24 columns every  ``tb_flat_band_w12``, ``tb_flat_band_w24``
     (4D + 384) / 14, and the ring also waits for the          row of the band ends within max(deadline(y),
     vote of row y + 4, so at 12 and 24 columns a              R(y) + 16) and 16P
     band of 33 rows on one source row might still
     fill the ring with the output ready
N4   At 12 x 8 the pair of row y + 20 lies two frames Medium   Not a fault of the design. The specification gives ``pacer:prove``, ``gsn_top_pairs_checker``
     on, so N never sets a deadline in the proofs              no bound there, since at most two frames are in    in every top-level case
                                                               flight. The pacer proofs take free pair bounds, so
                                                               the room line is proven there, and the tracker is
                                                               checked in simulation only
N5   The tracker sits in the target engine, which     Low      Fixed. The glue holds the bounds back until the    ``a_pairs_reset_hold``, ``a_pairs_cancel``
     leaves reset a cycle after the pacer, and holds           target engine's reset has ended, and a frame       in every top-level case, among them the
     look-ahead rows of a frame that can be cancelled          cancelled after its pair 0 began fails the         reset cases
                                                               tracker's checker
N6   The tracker learns an event only once the events Medium   Open, listed as a weakness. A row whose room line  No case has such a row
     unit has counted the row. A row held in a                 has passed by then leaves on the deadline it would
     framer's FIFO (the start-of-frame pairing                 have without N
     window, the write gate) is counted late, and the
     E(0) term of pair 0 leaves W - 2 cycles against
     about 9 that the tracker needs
==== ================================================ ======== ================================================== ==========================================
