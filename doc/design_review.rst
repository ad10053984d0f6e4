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
                                                                                                                   skew-buffer order is proven in ``make
                                                                                                                   formal``, the word order is not closed yet
                                                                                                                   (``formal/README.rst``)
R2   With r(y) = floor(v) + 1 the bottom rows wait    High     Reach is the largest ``ceil(v)``, the start rule    ``tb_planes``, ``tb_random_texture`` (every
     for source row H, and a negative reach at the             clamps it to 0 and H - 1, the last source row       row leaves and frame done fires, identity
     top is undefined                                          satisfies any reach past the frame                  map). Shifted maps need grid rectification,
                                                                                                                   which is not built yet
                                                                                                                   (``tb_rect_misaligned_future``)
R3   A reach that does not advance by one makes two   High     ``deadline(y) = max(E(r(y)+12) + D,                 ``tb_full_width`` and ``tb_lag_latency400``
     rows due in the same cycle (2% zoom)                      deadline(y-1) + 2W)``, and the specification        (lag bound and variation, identity map).
                                                               states the behaviour for stalls and double steps    Zoom and shifted maps are not built yet
R4   The bottom pairs run ahead of the pacer and      High     Bottom pairs start on the virtual row events, and   ``tb_back_to_back``, ``tb_no_blanking``,
     overwrite the two-row output buffer                       the output buffer holds refinement back when full   ``tb_tall_no_blanking`` (last rows of
                                                                                                                   back-to-back frames bit-exact)
R5   P2e = max(P1, P2 >> 1) exceeds P2 when P1 > P2,  Medium   At bank load P2 is clamped to 193, then P1 to P2    ``tb_p1_above_p2``, ``tb_penalty_max``
     and P1 = 220 wraps 8 bits                                                                                     with the path-cost bound assertion on,
                                                                                                                   ``agg_d128`` extremes
R6   A reset in mid-burst leaves the interconnect     High     ``rst_n`` is also the AXI4 interface reset, so      ``tb_reset_mid_frame``
     expecting W beats, shifting every later burst             the interconnect is reset with the engine
R7   A missing ``tlast`` on a frame's last line       Medium   A beat with ``tuser`` always ends the frame and     ``tb_err_l_last_line_no_tlast``,
     swallows the next start of frame and frame                starts a new one, whatever the drop or pad state    ``tb_err_r_last_line_no_tlast``
R8   The vertical vote can only decode closed runs,   Medium   The two rows still being encoded reach the          Not built yet (vertical pass). The lag with
     so row y waits for row y + 8 to end                       vertical pass through an uncompressed delay         refinement on is measured by
                                                                                                                   ``tb_full_width``
==== ================================================ ======== ================================================== ==========================================

Second review
-------------

==== ================================================ ======== ================================================== ==========================================
ID   Failing case                                     Severity Fix or reason                                      Covered by
==== ================================================ ======== ================================================== ==========================================
C1   With a 5% magnification the rectifier falls      High     Rows that the cache has overwritten, or will        Needs grid rectification, not built yet.
     behind and samples rows that the input has                overwrite while the row is read, count as outside   The span floor and its clamp are covered by
     already overwritten, unflagged                            the span, so samples are clamped and flagged        ``rect_forced``
C2   A map with v = y - 4 makes rows 0 to 4 wait for  High     Still open. Rectified rows are produced at one      Listed as a known issue. Needs grid
     source row 0, and the backlog breaks the lag              pixel every 2 cycles, and the pair schedule has     rectification to be shown
     limit for about 50 rows                                   only 224 cycles of slack per pair to catch up
C3   A lost start of frame on one eye pairs images    High     A start of frame without its partner within 1024    ``tb_err_l_missing_tuser``,
     of different frames from then on                          cycles discards the frame on both eyes, raises      ``tb_err_r_missing_tuser``
                                                               ``SOF_UNPAIRED`` and realigns at the next pair
C4   A late first grid fetch reuses the previous      Medium   A grid row from another frame is never used. Until  Needs grid rectification, not built yet
     frame's last grid row, so row 0 waits for                 the first rows arrive the identity map is used,
     source row H - 1                                          pixels are flagged and underruns counted
C5   A start of frame between two register writes     Medium   Shadow registers reach a frame only through the     ``tb_shadow_split``, ``tb_shadow_mid_frame``
     takes half of a new setting                               set committed by a GO write
==== ================================================ ======== ================================================== ==========================================
