Gossan-SGM architecture
=======================

The engine is a chain of line-buffered units that each move one pixel every
two cycles, except the rectifiers, which sample one pixel every cycle so that
they can catch up after a reach stall. There is one clock domain and no frame
buffer. Its latency is a
fixed number of source rows, and ``gsn_top`` paces the output so that the lag
is the same for every row (see the interface specification, Row schedule and
lag).

::

  s_axis_left  -> framer L -> gsn_rect L --+
                                           +-> gsn_census -> gsn_cost -> gsn_agg -> gsn_select -> gsn_lrc -> gsn_refine -> output buffer -> m_axis_out
  s_axis_right -> framer R -> gsn_rect R --+                                                                               |
                                                                                                                           v map words
  s_apb <-> gsn_regs                         gsn_dma <-> m_axi  (map writes, grid and previous-map reads)

Units
-----

============== ======================================================================= ==========================================
Unit           Job                                                                     State it owns
============== ======================================================================= ==========================================
gsn_top        Framing of both inputs, frame acceptance and tags, row sequencer,       Row-event timestamps, 1,024-row reach
               lag targets, pair bounds, output pacer, output stream, lag              look-ahead and 520 of its rows for the
               measurement, pipeline freeze, unit resets and error events              pair bounds, four-row output buffer,
                                                                                       per eye a 512-beat input FIFO and one
                                                                                       line for padding
gsn_regs       APB4 slave, shadow and committed sets, two active banks, status         Registers
gsn_rect       Source line cache, grid fetch, grid interpolation, sampler at one pixel 64-row cache in two copies of four
               a cycle with rows back to back, reach unit with look-ahead, clamp flags banks, 16 grid rows in two copies,
               (two instances)                                                         512-row reach ring (8 and 128 below
                                                                                       128 columns)
gsn_census     9x7 census of both eyes, pair-interleaved slots, edge flags, ring       16-row luma ring per eye, one read and
               writes at one pixel a cycle                                             one write port per row
gsn_cost       64 Hamming lanes (D/2), right-signature windows, left-edge invalidation Two D-entry right windows, two
               temporal bonus, previous-map prefetch                                   16-burst previous-map rings
gsn_agg        Four path recurrences on the two-row wavefront, 10-bit sums             Path-row SRAM, skew buffer, left-path
                                                                                       state per row stream
gsn_select     WTA, uniqueness, subpixel fit, right-view running minimum               Diagonal minima per row stream
gsn_lrc        Left-right check, confidence                                            Delay line and right ring per row stream
gsn_refine     Cross arms, horizontal vote, run-length lines, vertical vote, overflow  Record ring, 18 run-length lines of W // 8
               rule, raster hand-off column by column                                  runs, 18 luma rows, votes of eight jobs
gsn_dma        AXI4 master, map write combining, read arbiter and R routing            Write buffer, open-read count
============== ======================================================================= ==========================================

RAMs sit behind ``gsn_ram_sp`` (one port) and ``gsn_ram_1r1w``. Both have a
one-cycle read latency and hold their read data while not enabled, which is how
a frozen pipeline keeps its RAM outputs. Arrays over 4,096 bits (1,024 for the
run RAMs of the refinement) are tiled from the PDK's macros when ``GSN_MACROS``
is defined, and are behavioral otherwise. ``gsn_ram_1r1w`` takes the 32x46 and
64x64 register files only, because the router cannot reach the pins of the
128x64 one without spacing violations.

Pipeline freeze
---------------

Everything between the read side of the rectifiers and the input side of
``gsn_refine`` advances only in cycles where ``pipe_en`` is high. Every register
of that part updates under ``pipe_en``, and every RAM of it is enabled only
under it, so a freeze is exact and loses nothing. ``gsn_top_glue`` drives
``pipe_en`` from a register, one copy per frozen unit to split the fanout, and
a unit that needs a freeze asserts its hold request early enough to absorb two
more enabled cycles. Only ``gsn_refine`` requests a freeze, when its record
ring cannot take another row because the output buffer is full. The input
framers, the cache write side, the output buffer, the output stream and the
DMA never freeze.

Reset distribution
------------------

Not every unit leaves reset in the same cycle. The units at the ports take
``rst_n`` as it comes, and the others take it through a register of their own
in ``gsn_top_glue``, so they enter and leave reset one cycle later and each of
their reset trees starts at a clock edge:

=================================================== =================================================
Unit                                                Reset
=================================================== =================================================
``gsn_regs``, ``gsn_top_accept``, both framers      ``rst_n``, because the APB and stream ports must
                                                    work in the first cycle after reset
``gsn_dma``                                         ``rst_n``, because ``m_axi_rready`` must be high
                                                    in that cycle
``gsn_top_pacer``                                   ``rst_n``, so that the output port and the frame
                                                    ends keep their timing
Events, sequencer, reach queue, target engine,      Own register, one cycle after ``rst_n``
both rectifiers, census, cost, aggregation,
selection, left-right check, refinement
=================================================== =================================================

After a reset of one cycle the late units still show, in the first cycle,
the state they had before it. The glue therefore holds back what they hand to
the units on ``rst_n`` until their own reset has ended: the read requests of
both grids and the previous map, refinement's words, the reach queue's rows
and the target engine's entries and pair bounds to the pacer, and the error
events of the grids, the previous map and the run-length overflow. The reset
and ``pipe_en`` registers are kept, because synthesis would join equal
registers into one.

``gsn_top`` holds only unit instances and the nets between them. Every gate
and register between the units sits in ``gsn_top_glue``: the registers and
masks above, the look-ahead join of both eyes for the pacer, the event clear
of the row-event unit, and the error-event register and grid-underrun count of
``gsn_regs``. The flow synthesizes and lays out the glue as it does every
other unit.

Slot streams
------------

From the census to ``gsn_refine`` data moves in slots of two enabled cycles.
Slots alternate between the two rows of a pair: row A = 2p and row B = 2p+1.
Each row stream therefore advances one pixel every four cycles, and every path
recurrence has four cycles to close. Row B trails row A by ``GSN_SKEW`` (8)
pixels, so in one slot pair A is at column x and B at column x - 8. A pair runs
its pixel counter from 0 to W + 7 and the next pair starts no earlier than the
end of the previous one.

Every slot stream carries a ``strobe`` in the first cycle of each slot, whether
or not the slot holds a pixel, so delay lines keep draining between rows. The
sideband is the same on every slot stream:

============ ====== ===============================================================
Signal       Width  Meaning
============ ====== ===============================================================
``strobe``   1      First cycle of a slot (every second enabled cycle)
``slot_b``   1      0 for row A, 1 for row B
``valid``    1      The slot holds a pixel
``row``      12     Row of the pixel
``col``      12     Column of the pixel
``tag``      1      Frame tag (active bank)
``first``    1      Column 0
``last``     1      Column W-1
``last_row`` 1      Row H-1
``luma8``    8      Left rectified luma bits 11:4
``clamp``    1      Left rectified sample was clamped
============ ====== ===============================================================

A unit passes the sideband along with its data and keeps the strobe cadence.
Each unit selects the active bank of its data with ``tag`` from the two
vectors ``cfg_bank0`` and ``cfg_bank1`` (fields ``GSN_CFG_*`` in
``rtl/gsn_defs.vh``).

Unit interfaces
---------------

Framer to rectifier (one per eye, in ``gsn_top``)
  ``src_valid``, ``src_ready``, ``src_luma[11:0]`` (aligned to 12 bits),
  ``src_row``, ``src_col``, ``src_tag``. Exactly W pixels per row and H rows per
  frame, in order. ``src_ready`` is low only when the cache slot of the row
  would overwrite a row that a row not yet read may still need.

Sequencer to rectifiers
  ``row_start`` (pulse), ``row_index``, ``row_tag``. The rectifier reports the
  reach of the next row to be started as ``reach_valid`` and ``reach[12:0]``
  (signed, unclamped), and ``row_done`` when it has emitted a row. Each
  rectifier also gets the other eye's answer as ``peer_reach_valid`` and
  ``peer_reach``. Its span floor uses the larger reach once both eyes answer,
  and so does the write floor of a started row, which is the larger of that
  span floor and the row's node floor on this eye. Both
  rectifiers get the same commands and produce their rows in lockstep, one
  pixel every enabled cycle: ``rect_valid``, ``rect_luma[11:0]``,
  ``rect_clamp``, ``rect_row``, ``rect_col``, ``rect_tag``.

Sequencer to census
  ``pair_start`` (pulse), ``pair_index``, ``pair_tag``. The census reports
  ``census_row_free`` (a ring row is free for the next rectified row) and
  ``census_idle`` (no pair running). The census itself makes sure a slot never
  reads a ring column that the rectifier has not written yet.

Census to cost
  Slot stream plus ``left_sig[61:0]``, ``right_sig[61:0]`` (signature at column
  ``col - SEARCH_OFFSET``), ``right_valid`` (that column is 0 or more) and
  ``edge[3:0]``.

Cost to aggregation
  Slot stream. In the strobe cycle ``cost_data`` holds candidates 0 to D/2-1
  (6 bits each, candidate k at bits 6k+5:6k) and ``cost_invalid`` their invalid
  flags. In the next enabled cycle the same signals hold candidates D/2 to D-1.
  ``edge[3:0]`` travels alongside.

Aggregation to select
  Slot stream plus ``agg_sum[D*10-1:0]`` (candidate d at bits 10d+9:10d) and
  ``agg_invalid[D-1:0]``, once per slot.

Select to left-right check
  Internal to the pair ``gsn_select`` and ``gsn_lrc``. The right-view minima of
  a row stream come out one completed column per slot, and at the end of a row
  all the minima still open come out in parallel, so the row's tail is not held
  up.

Left-right check to refinement
  Slot stream plus ``lrc_disp[15:0]``, ``lrc_conf[7:0]``, ``lrc_ok`` (valid
  pixel) and ``lrc_index`` (``d*``).

Refinement to output buffer
  A ready/valid raster stream: ``out_valid``, ``out_ready``,
  ``out_word[31:0]``, ``out_row``, ``out_col``, ``out_tag``. The vertical pass
  votes rows y and y + 1 (y even) column by column as the pair of rows y + 8
  and y + 9 goes by, one column per slot pair, and each column of row y leaves
  as soon as its vote is written. Row y + 1 follows at up to one word a cycle
  once row y is out. A word of the record ring holds an even column and the
  odd column after it, and the pipeline writes the two together, in a quarter
  of the enabled cycles. The read-out needs the RAM port only for an even
  column and takes the odd one from the word it read, so it hands on a word
  every cycle while the pairs run, apart from a cycle now and then to fall
  into step with their writes. With one record a word it had only the cycles
  between the pipeline's writes, so a run of rows due W apart emptied the
  output buffer and then left at one pixel every 2 cycles. A frame's bottom
  rows are voted by tail jobs at one column a cycle right after its last
  pair, and a row that is already reserved follows the row before it without
  an idle cycle. ``gsn_refine`` asserts ``refine_hold`` only when its record
  ring is full.

  The votes of a job wait in one of eight slots of the vote RAM until its
  last row has been read out. Waiting jobs cover rows that are still in the
  ring, two rows each but for the oldest and the one-row last job of a frame
  of odd height, so eight slots run out only with 15 or 16 ring rows taken
  and a frame of odd height among them. A tail job starts once a slot is
  free, which delays it only there.
  A pair job needs no guard, because when pair p starts its job, rows 2p - 8
  to 2p + 1 are in the ring besides the rows of the waiting jobs. The next frame's pair k overwrites the lines that tail jobs 1 to k
  read, and it comes at least 4W after the pair before it, while tail job k
  is done about k(W + 2) cycles after the last pair's final column.

Output buffer to DMA
  ``map_valid``, ``map_word``, ``map_row``, ``map_col``, ``map_tag`` in the
  cycle a word leaves on ``m_axis_out``. The DMA never pushes back. It reports
  ``dma_drop``, ``dma_write_error``, ``dma_read_error`` and ``dma_frame_done``
  (the B response of a frame's last burst) as pulses.

Read clients to DMA
  Three clients share the read side of ``gsn_dma``: left grid, right grid and
  previous map (bits ``GSN_RD_GRID_L``, ``GSN_RD_GRID_R`` and ``GSN_RD_PREV`` of
  each vector). A client asks for one 64-byte burst with ``rd_req_valid``,
  ``rd_req_addr`` (64-byte aligned) and holds them until ``rd_req_ready``. It
  raises a request only once it has room for the four beats, because the DMA
  keeps ``m_axi_rready`` high and every beat must be taken in the cycle it
  arrives. Beats come back on ``rd_beat_valid`` (one bit, the client),
  ``rd_beat_data[127:0]`` and ``rd_beat_index[1:0]`` (beat 0 to 3 of the burst),
  and the bursts of one client return in the order they were asked for. An
  RRESP other than OKAY is reported by the DMA alone. A read in flight cannot be withdrawn, so a client
  that no longer wants the data of a cancelled frame drops it itself. At most
  ``GSN_AXI_MAX_READS`` (16) bursts are outstanding, and each client has its
  own limit within them in every cycle: ``GSN_AXI_GRID_EYE_READS`` (2) for
  each grid, ``GSN_AXI_GRID_READS`` (3) for both grids and
  ``GSN_AXI_PREV_READS`` (13) for the previous map. The limits add up to 16,
  so reads that the memory holds for one client never take a slot from
  another. Below their limits the grids win over the previous map, so the
  held reads of one eye never keep the other eye's grid off the bus. The two grids take
  turns, and map writes never wait for reads. None of this is frozen by ``pipe_en``.

  A request is taken in a cycle where ``rd_req_valid`` and ``rd_req_ready`` are
  both high. ``rd_req_ready`` is a function of the requests of that cycle, so a
  client must not wait for it before raising its valid. A taken request is on
  AR in the next cycle. An R beat taken at the port in cycle t is on
  ``rd_beat_*`` in cycle t + 1, and ``dma_read_error`` pulses in that same cycle
  when its RRESP is not OKAY. Beats of different clients may interleave, so a
  client counts its beats by ``rd_beat_index`` and never by a global order. In
  reset ``rd_req_ready`` and ``rd_beat_valid`` are low, outstanding reads are
  forgotten together with the interconnect, and a request raised in the first
  cycle after reset is taken in that cycle. A client that is reset must
  therefore also drop the room it had reserved.

Rectifier to DMA and to the pacer
  Each rectifier is a read client for its eye's grid. It learns of frames from
  ``frame_accept`` with ``accept_tag`` and ``frame_cancel`` with ``cancel_tag``
  and starts fetching a frame's first grid rows at its acceptance. Its reach
  unit evaluates the reach of each row ahead of the sequencer and offers it,
  in row order, as ``ahead_valid``, ``ahead_ready``, ``ahead_row``, ``ahead_tag``
  and ``ahead_reach`` (signed, unclamped). The reach a row is started with is
  exactly the one offered for it, so the pacer and the rectifier never disagree.
  ``gsn_top`` takes the larger of the two eyes' offers for the pacer. Only the
  newest frame can be cancelled, and whoever holds look-ahead rows of it drops
  them. With ``RECT_EN`` clear nothing is fetched and the offer of row y is y.

Line cache and sampler (``gsn_rect``)
  The cache holds 64 source rows in four single-port banks, one per row parity
  and column parity, with two pixels of one column parity in a word (columns
  4k and 4k + 2, or 4k + 1 and 4k + 3). A sample reads its 2x2 neighbourhood
  as one word from each bank, and a term of zero weight reads nothing. To
  sample every cycle we keep two copies of the four banks, and samples take
  the copies in turn, so a bank is read at most every second enabled cycle.
  The writer packs each word once and writes it into each copy in the next
  cycle that the copy's bank is not read, which is at most one cycle later.
  The input needs a word per column parity only every fourth cycle, so the
  write side never holds the input for a bank port.

  A started row waits in a pending slot while the row before is still
  walking. Its span floor, cache slot base and underrun flag travel with its
  coordinates, and the coordinate unit works out its first two grid node
  columns in spare cycles of the walk ahead. The walk takes the pending row
  in the cycle that issues the last column of the row before, so with rows
  waiting the first sample of row y + 1 follows the last sample of row y in
  the next enabled cycle, on both eyes (``make test ONLY=rect_rate``, 0 idle
  cycles between rows with the identity map). The write gate keeps the
  lowest floor of the pending row, the walking row, the row whose last
  samples are still reading the cache and the grid unit's bound for the rows
  not started, which it raises to the span floor of the row the sequencer
  asks about, from the larger reach of the two eyes. Every row after that one
  has at least that span floor, and without the raise a row whose node floor
  lies far below its reach could never get its own source rows in. The gate
  keeps that floor after the row has started, because the grid unit's bound
  comes from the eye's own reach, which can lie far below the pair's, and then
  the gate would hold the input where the 63-row gate does not
  (``make test ONLY=tb_lag_layout_left_fall_future``).
  The grid unit sees a row start only when the walk takes the row, because
  it frees the grid rows below that row's top then.

Census ring (``gsn_census_ring``)
  Each of the 16 ring rows is a RAM with one read and one write port, holding
  both eyes' luma of a column. A rectified pixel is written in the enabled
  cycle after it arrives, so the ring takes one pixel a cycle. The left and
  right reads of a slot pair enable only the eight window rows. The newest
  row is the only one that can be written while it is read, and the census
  reads a column of it only after that column is written, so a read never
  meets a write of the same address.

Inside the rectifier (``gsn_rect_grid``)
  Grid rows are numbered across frames and held in a buffer of 16 rows at
  full width, two copies of 128-bit beats, one read by the coordinate walk
  and one by the reach unit. Both sizes follow the pacer's look-ahead
  ``A = min(320, W)``: the buffer has ``A // 32 + 4`` rows rounded up to a
  power of two (at least 8), and the reach ring ``1.5 A`` rounded up
  (512 rows at full width, 128 at 64 columns). A row's slot is reserved when
  its first burst is asked for, and at most 15 bursts are outstanding, so
  every beat has a place when it arrives. A slot is freed when a started row
  no longer needs it, so the fetch runs up to 15 grid rows ahead of the
  oldest row not started (7 with eight slots). Each outstanding burst
  remembers its frame tag, and a cancel marks the bursts of the cancelled
  frame so that their beats are dropped, and rolls the fetch and reach
  counters back to the frame's start.

  A frame stays in the grid unit until its last row has started and all its
  grid rows have arrived. The bursts still out then belong to the two frames
  held there, which differ in tag, so a cancel drops only its own. Only a
  stalled memory can keep a frame's grid rows out past its last row, and if
  a third frame is accepted meanwhile, the oldest one is evicted: its bursts
  still out are dropped and the count of arrived grid rows skips them
  (``make test ONLY='rect_grid_stall_cancel rect_grid_stall_evict
  rect_grid_stall_evict_wide'``).

  The reach unit reads the two grid rows of a row one 128-bit word at a
  time, top then bottom, and ``gsn_rect_reach`` takes the four nodes of a
  word pair every two cycles. A row costs 32 cycles of reads at full width
  plus a seven-stage pipeline. Next to the largest ceiling of the node
  columns it takes the smallest floor, limited to the frame, which is the
  row's node floor. The unit writes the row's reach, its grid slots and its underrun and identity bits into the
  reach ring, which sits in two RAM copies: one is read at the head for the
  sequencer and one at the look-ahead pointer for the pacer. Only the head
  copy also keeps the node floor. The grid buffer limits the lead at full
  width to about 448 rows past the row being started, and the ring limits
  it to 128 rows at 64 columns. A row that the pacer has not taken by the
  time it starts is not offered any more.

  The grid unit also gives the write gate a bound below every source row
  that a row not started can read, in the numbering across frames. For the
  decided rows from the head on it takes the head row's floor, the larger of
  its node floor and its span floor. Rows not decided yet get the span floor
  of the last decided row, or the next frame's first row after the last row
  of a frame. Node floors can fall while the reach rises (a map that looks
  further up at one node column on some grid rows), so the unit remembers
  the newest decided row whose floor fell. While that row is ahead of the
  head, the rows from the first fall on are bounded by the higher of the
  head row's span floor and the bound that held before the first fall,
  because no later row has a lower span floor. The bound runs three stages
  behind the decisions and five behind the head, which is safe because a
  bound taken at an older head covers every row after it. A cancel
  that takes back decided rows treats all rows left in the ring as after a
  fall, under the bound of that cycle. ``make test ONLY='rect_floor_%'``
  checks the floors and the bound against the specification's formulas at
  40 x 160.

  We need that lead because the pacer waits for rows y to ``y + A - 1``
  once source row ``Rc(y)`` is in. At 1920 x 1200 with a read latency of
  400 and the request taken in half the cycles, the rows offered by then
  reach the following distance past y:

  ===================== ====================== ==========================================
  Map                   Rows past y            Make target
  ===================== ====================== ==========================================
  identity              447 to 478             ``make test ONLY=rect_grid_ahead_identity``
  v = y + 4             415 to 479             ``make test ONLY=rect_grid_ahead_down4``
  v = y - 4             444 to 478             ``make test ONLY=rect_grid_ahead_up4``
  ===================== ====================== ==========================================

  The tests ask for at least ``A - 1 + 64`` (383) rows. Rows whose reach is
  one of the first four source rows of a frame are exempt, because the unit
  is still filling there. For them the rows must be offered within four
  line periods of the source row, and took at most 11,194 cycles (identity)
  and 11,346 cycles (v = y - 4).

  A row whose grid rows are late becomes an underrun as soon as the eye
  holds its source row, whether or not the sequencer has asked for it yet.
  We do not wait for the question, because the pacer may be waiting for
  that very row before it lets the output move, and the output must move
  before the sequencer asks again.

  The coordinate walk interpolates two node columns vertically per 32 pixels
  and then adds their difference once per pixel, which gives U and V exactly
  without a multiply per pixel. It needs its first two node columns, about ten
  enabled cycles, before the first pixel of a grid row. An underrun row that
  falls back to the identity map goes through the same steps with its node
  reads off, because the other eye may have the grid rows for that row, and
  both eyes must issue every row in the same cycle
  (``make test ONLY='rect_pair_left_late rect_pair_right_late'``). Only the
  rows of a frame with ``RECT_EN`` clear start without them.

Previous map to cost
  ``gsn_cost`` is the previous-map client. It prefetches the rows of the
  frames whose bank has ``TEMPORAL_EN`` in pair order (burst j of row A, then
  burst j of row B), from ``frame_accept``, into one ring of 16 bursts per row
  stream. The rings are written whether or not the pipeline is frozen, and a
  request goes out only with a ring slot and one of 16 places for bursts in
  flight free. The slots take one word per pixel as they pass. A word that has
  not arrived by then is an underrun, and the slots move on without it.

  The cursor judges each stream's next burst one cycle ahead, from registers,
  and takes the streams in turn, so it can reserve a burst in every cycle and
  its request stays up while the rings have room. With a step every second
  cycle the request dropped after each grant, and before the grid cap a grid
  took the free slot in that cycle, which gave the grids 8 of a frame's first
  16 reads instead of 3.

  Each ring slot keeps the number of the burst it was reserved for, counted per
  row stream, so a beat that arrives after its slot moved on is dropped and a
  slot never answers for another burst. A burst the slots have already passed
  is skipped instead of fetched. On ``frame_cancel`` the cancelled frame's
  burst numbers go back to the next frame, and its bursts in flight are marked
  to be dropped. With 256 pixels of read-ahead per row stream, a 400-cycle read
  latency leaves about 600 cycles of margin at the fastest slot rate. The two
  row streams use a burst every 32 cycles, so at that latency the prefetch
  needs 12.5 bursts in flight.

  At a frame seam the next frame's grids ask for many rows at once (96 bursts
  for 12 grid rows per eye at full width) while the last pairs of the frame
  before still take words. With grids strictly first they took every free
  read for up to 2,836 cycles per seam in the seam test below, and 5,243 of
  92,160 words were late. The grid cap keeps the grids to three reads in
  every cycle, which leaves the previous map 13. ``make test
  ONLY='dma_seam dma_seam_backpressure'`` runs three such seams at 1920
  columns and latency 400 with no word late and at least 550 cycles between a
  word's beat and its pixel, and the grids' first two rows of both eyes come
  back within 2,457 cycles, well before source row 0 is complete (3,840).
  Note that 13 reads carry a read latency of at most 13 x 32 = 416 cycles at
  the fastest slot rate, and the same test at latency 450 loses words at the
  seams.

  The cap must still bring a frame's first grid rows in before they are
  needed. Rectified row 0 needs grid rows 0 and 1, which at 1920 columns are
  8 bursts per eye, 16 in all. With 3 reads in flight at a latency of 400
  cycles that is six rounds of about 410 cycles, so about 2,460 cycles after
  the acceptance, against the 3,840 cycles in which source row 0 arrives at
  the fastest pixel rate. The cap is the same in frames with and without
  ``TEMPORAL_EN``, and previous-map reads never take a grid slot, so the same
  budget holds in the first frame and at every seam. AR and R backpressure
  add to each round, and we keep about 1,400 cycles for it. The worst case
  is the memory holding both reads of one eye. The other eye then has one
  read in flight, and its 8 bursts take 8 x 404 = 3,232 cycles, still inside
  3,840 at latency 400 but with little room beyond it. After row 0 a grid
  row of 4 bursts per eye is needed only every 32 rectified rows, which asks
  far less of the cap.

Registers
  ``gsn_regs`` gives ``go``, ``cfg_bank0``, ``cfg_bank1`` and the two
  interrupts. ``gsn_top`` gives it ``frame_accept`` with ``accept_tag`` (load
  that bank from the committed set), ``frame_done``, ``frames_in_flight``, a
  vector of error pulses indexed by the ``GSN_ERR_*`` bits, one count pulse per
  counter, and ``row_lag_valid`` with ``row_lag``.

Schedule
--------

The sequencer starts rectified row y when both eyes hold source row
``min(max(r(y), 0), H - 1)``, the census has a free ring row and ``pipe_en`` is
high. It starts pair p once rectified row ``min(2p + 4, H - 1)`` has started
and the census is idle. The census takes the pair only when that row is
complete. A sensor may pause inside a line or send pixels more slowly than
one every 4 cycles, and a pair that started earlier would then wait for a
column in the middle of its rows. The left-right check and refinement count
slots rather than census steps, so those bubbles would corrupt them. The lag
budget below already waits for the whole row, so the lag of the normal case
does not change, and the pacer's floor counts the pair from the end of that
row (``PACE_FLOOR = 4W + 4D + 384``). For a pair whose row ``2p + 4`` lies past the frame
it also waits for the event of source row ``Rc(2p) + 4``, virtual when that
lies past the frame too, so the bottom pairs keep the normal cadence instead of
running ahead of the pacer. With the identity map this is ``E(2p + 4)``. We
count from the reach of row 2p rather than from the row number because a map
that shrinks the image reaches the last source row well before its last row.
In the schedule model of the pacing test, counting from the row number held
the bottom pairs of a map with a reach of ``y - y // 60`` back by about 19
rows, a lag of about 131,000 cycles at full size.

A pair of rows takes about ``4 (W + 12) + 8`` enabled cycles, because the
census fills its window four columns ahead of the first slot, and a source pair
takes ``2 (2W + 128)`` at the fastest. The chain therefore keeps up with the
input with about 200 cycles to spare per pair.

The rectifiers number source rows by counting whole frames, so a frame that is
cancelled for a missing partner start of frame must never reach them in part.
Each framer therefore holds its input in a 512-beat FIFO, and the eye whose
start of frame opened the pairing window keeps that beat at the FIFO head until
the partner arrives or the window closes. At one pixel every 2 cycles the
window brings at most 512 beats, so the sensor is never stalled. Up to 16 ring rows in the census and the record ring
of ``gsn_refine`` let the next frame's first rows enter while the last rows of
the previous frame are finished, so back-to-back frames with no vertical
blanking keep ``tready`` high.

A beat may wait in that FIFO for as long as the rectifier holds its input, so
the row events can't be taken where the framer hands a row over. Every beat
enters the FIFO with the cycle it was accepted at the port, 32 bits beside its
16, which still fit the 64-bit words of the FIFO's register files. The
framer hands each row's last pixel over with the stamp of the beat that
completed the row, or, for a padded row, of the ``tlast`` or start of frame
that cut it short. The events unit takes the later of the two eyes' stamps as
E(s). Whichever eye delivers a row first leaves its stamp in a small ring per
tag (128 rows, or the frame height rounded up to a power of two below that),
and the other eye reads it a cycle ahead of its own pulse being counted, so
the event is ready when the counts show it. The ring holds a whole frame of
up to 128 rows, where one eye may deliver every row before the other
starts (the FIFO takes 42 rows at 12 columns). In taller frames the 64-row
cache and the FIFO keep an eye well short of 128 rows ahead of the other,
which ``a_events_lead`` checks in every top-level test.

Lag targets and output buffer
-----------------------------

The pacer gets the target of each row from ``gsn_top_target``. The reach of
every offered row goes, clamped, into a look-ahead buffer of 1,024 rows at
full size, the power of two above 2A + 16. That holds a whole window of A rows
together with the offers that come in while it is walked. Once source row
``Rc(y)`` and the rows up to ``min(y + A - 1, H - 1)`` are in, the engine walks
the window down to y, one row a cycle, through a six-stage pipeline: reach and
ring read, ring word or prediction, E, the gap to the row below, the step term
and the offset. We carry B(i) as its offset from ``E(Rc(i)) + L``, which is
never positive, so the loop of the recursion is one add and a clamp at zero.
For example, a row whose reach advances by one over a line period of 3968
has a gap of 3968, a step term of ``min(3968 - 2W, 64) = 64``, and takes the
offset of the row below plus 64, or zero. E of a source row that has arrived
is read from the event ring, and E of a later one is the newest event plus a
multiple of P, formed as two partial products. A walk steps through the
window and the cone below it, up to A + 12 rows, and takes 14 cycles more, at
most A + 26 cycles (346 at full size), against at least 2W + 128 cycles per
source row. Finished targets wait in a queue, and the pacer takes one as each
row starts, so rows that leave W apart take a target every W cycles. Wherever
a walk is shorter than W, as at full and layout size, the walks keep up and
the queue holds four targets. Where it can be longer, as at 12 and 32
columns, a run of such rows draws on the targets walked ahead of it, and the
queue holds 8. The pace stress at 12 x 8 has runs of up to 14 rows W apart
(``make test ONLY='tb_pace_stress_proof_7 tb_pace_stress_proof_22'``). A frame
cancel restarts the walk and drops the cancelled frame's rows, which sit at
the tail of the buffer.

The walk carries two schedules at once. U is the latest schedule with lag at
most L, rows at least W apart and at most 64 cycles of lag change where the
reach advances by one, so rows ahead of a group that shares a reach leave
early. Lo is the earliest schedule that keeps every row at or after its floor,
``F(y) = E(Rc(y)) + (Rc(y + 12) - Rc(y)) P + PACE_FLOOR``, and lets the lag
rise by at most 64 cycles a row, so rows ahead of a rising floor raise their
lag in time. The target is the later of the two. The late-row term K follows
a row that left after its target: the lag of the next rows falls by at most 64
cycles a row, capped by U16, the same walk started from 16P - 64, which is U
plus the constant 16P - 64 - L and costs one add.

The engine walks each row's window with E(Rc(y)) read from the event ring in
the load step, and predicts every source row past Rc(y) from it, even one
that has come by the time of the walk. The target then depends on the port
events alone and not on when the walk started, which a testbench can't see.
With a constant line period the prediction is exact.

The target engine also follows the pacer's room bound
``N = max(S(p - 2) + 4W, A(p) - W)`` for every pair p, the pair that makes
rectified row y + 20. This is ``gsn_top_pairs``, inside ``gsn_top_target`` so
that the units stay as they are. It keeps the clamped reach of rows 0 to 4 and
of every even row as the engine takes the look-ahead, in a buffer of its own.
That buffer holds 520 rows at full size, half the look-ahead buffer and 8 rows
for the extra rows of the frame starts, so it is never full while the
tracker is at or past the row the engine walks next. It holds an offer back
only when it is full, and the target engine's checker fails a run where it
does.

We split the tracker in two, because A(p) must not wait for S(p). A walk goes
through the pairs in order across frames and takes their rows from the
buffer. At pair 0 of a frame it first reads E(0), which nothing of a
cancelled frame gets past, as such a frame has no events. For each pair it
finds the newest source row s (the reach of row 2p + 4, or the virtual row
``max(Rc(2p) + 4, H - 1)`` past it) and forms ``A(p) - W`` as soon as E(s - 3)
is in. The E(0) term is kept as a running floor that grows by 4W a pair. The
walk hands the terms of S on to a chain through a queue of eight: pair 0's
five rows with ``(4 - k) W`` added, and one row for every other pair, E(H - 1)
plus the line periods past it for the virtual rows. The chain forms S(p) as a
running max that starts from ``S(p - 1) + 4W``, once the event of each term is
in. Both read a second port of the event ring, a copy written with the first,
and the walk goes first where both want it. S(p) + 4W waits in a queue of
four for A(p + 2), and N leaves with its tag and pair in a queue of four as
soon as both parts are known. The first two pairs after reset take A alone,
since S(-2) and S(-1) are minus infinity there.

The running max carries on from a frame's last pair to the next frame's
pair 0. It starts empty after reset and is dropped once it is 2^30 cycles old,
because after 2^31 cycles without frames the wrap-around compare would take it
for a later time. Any part stalls while the queue after it is full, and since
every part reads E from the ring the bounds stay exact when it resumes. A
frame cancel drops the cancelled frame's reaches as the look-ahead buffer
drops its rows, and the tracker's checker fails a run where a frame is
cancelled after its pair 0 began.

The pacer knows nothing of the data beyond the words in its buffer, so a row
whose words are late simply leaves as they come. Late words come from pairs
that fell behind their source rows, at a seam with too little blanking, after
an output hold that froze the pipeline, or on a map outside the envelope.
Those pairs then run back to back, 4W apart, and refinement hands on the
second row of a pair W after the first, so the late rows leave W and 3W apart
in turn, two rows every 4W. Each new source row wins back ``P - 2W`` cycles
of the backlog, 128 at full size with P = 3968,
until the words are ready by their deadlines again, and from there K takes
the lag down at 64 cycles a row. After 20 line periods of output hold at the
layout size that takes about 170 rows. The specification therefore bounds a
late row by the pair schedule counted from the port events, and after an
output hold by the row two above it, rather than by a lag.

The pacer sends a row on its line, one pixel every 2 cycles ending on the
deadline, and a row that is behind its line at one pixel a cycle until it is
back on it. So the rows of a group can leave W apart although
the pairs come 4W apart. The output buffer holds four rows (7,680 words at full size)
and takes a word whenever it has room for one. Refinement's tail jobs vote
one column a cycle right after the frame's last pair, and the read-out hands
their rows on as the buffer takes them, so the tail keeps the output's pace
through the buffer's ready. While the buffer holds the bottom rows of a frame
on their targets, the rows behind them wait in the record ring, and the next
frame's pairs go on until that ring is full. For example, at 12 columns,
with a frame at v = y + 3 and P = 1,024 followed at once by one at P = 152,
the later frame's rows leave
W apart after the earlier frame's last row, and the buffer stays at 47 or 48
words until the last of them (``make test ONLY=tb_tail_rows_after_slow_frame``).
``make test ONLY='pace_identity_p3968 pace_identity_p6666'`` runs the pacer on
a stub datapath that follows this schedule and sees no frozen cycle. The
``pace_hold_*`` runs hold the output for 10 line periods. While K then brings
the lag down the buffer is full at the end of each row and the words wait in
refinement's record ring, up to 10 of its 16 rows, so the pipeline is not held
with the output ready.

The late-row term depends on the cycle in which the previous row's last pixel
leaves, and where K and the target lie at or before that cycle plus 2W - 1
the next row's first pixel is due in the very next cycle. The pacer therefore settles K in
the cycle of that last beat. When an entry is derived, two cycles after its
pop, it also forms two switch points, ``cap - gap + 64`` and
``target - gap + 64``. They are the ends of the previous row at which the sum
``leave + gap - 64`` reaches the cap and the target, so the end never has to
be added before it is compared. In the cycle of the last beat the cycle count
is compared with both points, the sum is formed beside them, and the chosen
lead (target, sum or cap, less 2W - 1) is registered for the next cycle. The
same test lets the first pixel be offered in that last cycle. Where the
entry is derived only after the previous row has ended, its last derive
cycle takes the same path from the stored end (``leave_reg``), so the row is
ready with its lead as soon as the entry is. Each path is one 32-bit add or
compare followed by a two-level select in front of a register. The add from
the cycle count is the latest path of the pacer synthesized alone, which
meets 2083 ps by an estimated 1 ps (``make synth-unit-gsn_top_pacer``), and its
layout meets WC setup with 143.5 ps (``make pnr``).

The pacer takes the room bounds in order. The row it schedules wants N of
the pair that makes its rectified row y + 20, a pair of the next frame where
``y + 20 > H - 1``, and none where that row lies past the next frame too,
which happens only in frames of fewer than 21 rows. An entry of the other tag
or of an earlier pair is older than the wanted one and is dropped, one every
two cycles. Once the wanted entry is at the head the row gets a second line,
the room line, whose first two leads, ``N - (2W - 1)`` and two more, were
formed as the entry landed. Each line keeps its own leads, which step by 2 a
pixel, and a pixel is offered when either is due. So N adds only an OR of two
registered compares to the offer and nothing to the late-row lead, which sets
the pacer's slack.

A row that starts before its bound is known keeps the line it started on,
because N could not have decided its deadline. The walk issues the read of
E(s - 3) in the first cycle that the events unit counts that row, N is in the
pacer's queue 4 cycles later, and the pop, the landing and the match take 4
more. The first pixel on the room line leaves at ``N - 2(W - 1)``, which is at
least ``E(s - 3) + 3W - 2``, so a row may be counted up to 3W - 11 cycles
after its port stamp, 25 cycles at 12 columns. S(p - 2) takes 10 cycles
through the chain, its queue and the head register against a first pixel at
``S(p - 2) + 2W + 2``. Each older entry ahead at the pacer adds two cycles.
The E(0) term of pair 0 decides only where the reach of the frame's row 4 lies below
source row 3, and it leaves W - 2 cycles, while pair 0 reaches its newest
row 5 cycles after it reads E(0). Below about 20 columns such a row can
therefore leave on its deadline although N is earlier. A row event that
waits in a framer's FIFO, at the start of frame pairing window or behind the
write gate, delays the bound by as long, and a row whose room line passed
meanwhile leaves on its deadline as if there were no bound.

For example, the last two rows of a short frame at 64 columns are padded
and share one E, so row 23 has a gap of 0 and its K lies 64 cycles before
row 22's end. Its first pixel is due as soon as row 22 has ended. It leaves
in the next cycle, and row 23 ends exactly W after row 22, at cycle 33,352
of that case (``make test ONLY=tb_late_first_short_frame``).

Budget of the lag at full size, with P = 3968. Refinement votes each column
of row y while row y + 8, the A row of the pair that needs source row y + 12,
goes through, so the last word of row y is ready shortly after the last pixel
of row y + 8:

============================================= ==========
Contribution (row y even)                     Cycles
============================================= ==========
Wait for source row r(y) + 12                 47,616
Row y + 8 through the census, 4W              7,680
Census, aggregation and select pipelines      about 100
Left-right delay, 128 slots of 4 cycles       512
Vertical vote of the last column              about 122
Total                                         about 56,030
Floor, ``12P + 4W + 4D + 384``                 56,192
Lag target L, ``12P + 7W + 4D + 1344``        62,912
Limit, 16P                                    63,488
============================================= ==========

The target leaves about 6,880 cycles between the data and its deadline. Rows
ahead of an isolated reach stall leave up to 3,776 cycles early, so their
first pixels go before the row is complete and must meet the words as they
are voted (``make pace_stall``).

At the layout size (640 columns, 32 disparities) PACE_CONST is the cap
``8W + 448`` = 5,568 of the specification, so L = 22,464 at P = 1,408. The
same budget gives the last word of a row about 12P + 2,910 cycles after its
source row, which leaves about 2,660 cycles, more than the 2W = 1,280 by
which a row ahead of a stall leaves early.
