Gossan-SGM interface specification
==================================

Gossan-SGM takes two genlocked luma streams from a stereo camera pair and
returns one disparity and confidence word per pixel of the left view, in
raster order, a fixed number of rows after the source rows it depends on.
It rectifies both views through a calibration grid, matches 9x7 census
signatures over ``NUM_DISP`` disparities, aggregates costs along four
semi-global paths, picks the winner with a 1/16-pixel fit, checks it against
the right view, refines it by cross-based voting and writes the result both to
an output stream and, over AXI4, to a map in memory. This document is what is
seen at the ports and registers. It is the reference for the reference model
and the testbench, so every rule the tests depend on is stated here exactly.

Everything runs on one clock ``clk`` (480 MHz) with one synchronous,
active-low reset ``rst_n``.

Build sizes
-----------

The size of an instance is fixed when it is built.

============== =========================== ========= ========= ==========
Parameter      Meaning                     Full size Layout    Proofs
============== =========================== ========= ========= ==========
``IMG_WIDTH``  W, columns of a frame       1920      640       12
``IMG_HEIGHT`` H, rows of a frame          1200      1200      8
``NUM_DISP``   D, disparities searched     128       32        8
============== =========================== ========= ========= ==========

W must be a multiple of 4 and at least 12, H at least 8 and D a power of two
from 8 to 128. The text below writes W, H and D for these values.

Ports
-----

================================= ===== ====== =========================================
Port                              Dir   Width  Description
================================= ===== ====== =========================================
``clk``                           in    1      Clock
``rst_n``                         in    1      Synchronous reset, active low
``s_axis_left_tdata``             in    16     Left luma, bits 11:0 used (see below)
``s_axis_left_tvalid``            in    1
``s_axis_left_tready``            out   1
``s_axis_left_tuser``             in    1      Start of frame, on the first pixel
``s_axis_left_tlast``             in    1      End of line, on the last pixel of a line
``s_axis_right_*``                             Same as the left input
``m_axis_out_tdata``              out   32     Output word
``m_axis_out_tvalid``             out   1
``m_axis_out_tready``             in    1
``m_axis_out_tuser``              out   1      First pixel of a frame
``m_axis_out_tlast``              out   1      Last pixel of a row
``m_axi_awid``                    out   4      Always 0
``m_axi_awaddr``                  out   32
``m_axi_awlen``                   out   8      Always 3 (four beats)
``m_axi_awsize``                  out   3      Always 4 (16 bytes)
``m_axi_awburst``                 out   2      Always 1 (INCR)
``m_axi_awlock``                  out   1      Always 0
``m_axi_awcache``                 out   4      Always 4'b0011
``m_axi_awprot``                  out   3      Always 0
``m_axi_awqos``                   out   4      Always 0
``m_axi_awvalid``                 out   1
``m_axi_awready``                 in    1
``m_axi_wdata``                   out   128
``m_axi_wstrb``                   out   16
``m_axi_wlast``                   out   1
``m_axi_wvalid``                  out   1
``m_axi_wready``                  in    1
``m_axi_bid``                     in    4
``m_axi_bresp``                   in    2
``m_axi_bvalid``                  in    1
``m_axi_bready``                  out   1
``m_axi_arid``                    out   4      1 left grid, 2 right grid, 3 previous map
``m_axi_araddr``                  out   32
``m_axi_arlen``                   out   8      Always 3
``m_axi_arsize``                  out   3      Always 4
``m_axi_arburst``                 out   2      Always 1
``m_axi_arlock``, ``arcache``,    out          As on the write side
``arprot``, ``arqos``
``m_axi_arvalid``                 out   1
``m_axi_arready``                 in    1
``m_axi_rid``                     in    4
``m_axi_rdata``                   in    128
``m_axi_rresp``                   in    2
``m_axi_rlast``                   in    1
``m_axi_rvalid``                  in    1
``m_axi_rready``                  out   1
``s_apb_psel``                    in    1
``s_apb_penable``                 in    1
``s_apb_paddr``                   in    12     Byte address, bits 1:0 ignored
``s_apb_pwrite``                  in    1
``s_apb_pwdata``                  in    32
``s_apb_pstrb``                   in    4
``s_apb_pprot``                   in    3      Ignored
``s_apb_prdata``                  out   32
``s_apb_pready``                  out   1
``s_apb_pslverr``                 out   1
``irq_done``                      out   1      Level, ``IRQ_STATUS.DONE & IRQ_ENABLE.DONE``
``irq_error``                     out   1      Level, ``IRQ_STATUS.ERROR & IRQ_ENABLE.ERROR``
================================= ===== ====== =========================================

Streams follow the AXI4-Stream rules: a beat moves in a cycle where ``tvalid``
and ``tready`` are both high, and a source holds ``tdata`` and its sideband
steady while ``tvalid`` is high and ``tready`` is low. The AXI4 master follows
the AXI4 protocol with the fixed fields listed.

Input pixels
~~~~~~~~~~~~

An input pixel has ``INPUT_BITS`` significant bits (8 to 12) right-justified in
``tdata``. Higher bits are ignored. Inside the engine a pixel is left-aligned to
12 bits::

    p12 = (tdata & ((1 << INPUT_BITS) - 1)) << (12 - INPUT_BITS)

Every luma value below, thresholds included, is on this 12-bit scale, except
where the text names ``luma8``, which is ``p12 >> 4``.

The engine accepts one pixel per cycle on each input. The sensors deliver at
most one pixel every 2 cycles per eye in line bursts, with at least 128 cycles
of blanking per line. At that rate both ``tready`` outputs stay high, except
while the engine pads a short line or a short frame (see Errors).

Output word
~~~~~~~~~~~

============ ==========================================================
Bits         Field
============ ==========================================================
15:0         Disparity, unsigned 12.4 fixed point. ``16'hFFFF`` is invalid
23:16        Confidence, 0 to 255
31:24        Rectified left luma bits 11:4 of the same pixel
============ ==========================================================

The disparity of a pixel with winning candidate ``d`` (0 to D-1) and subpixel
fraction ``f`` (-8 to 8 sixteenths) is ``(SEARCH_OFFSET + d) * 16 + f``. Words
leave in raster order, one per pixel, W per row and H per frame. ``tuser`` is
set on pixel (0, 0) and ``tlast`` on the last pixel of every row.

Registers
---------

The APB4 slave has zero wait states: ``pready`` is high in the access phase of
every transfer, from the first cycle after reset on. Writes honour ``pstrb``
byte by byte. An access to an address not listed below, or a write to a
read-only register, completes with ``pslverr`` high, returns 0 on a read and
changes nothing. ``pprot`` is ignored. The header ``sw/gsn_regs.h`` carries the
same map for software.

Shadow registers (RW) hold the settings for the next committed set (see Frames).

=========== ============================ ====== ========== ======================================
Offset      Register                     Bits   Reset      Meaning
=========== ============================ ====== ========== ======================================
0x000       ``ID``                       31:0   0x47534E01 Read-only identifier
0x004       ``SIZE``                     11:0   W          Read-only
                                         27:16  H
0x008       ``DISP``                     8:0    D          Read-only
0x010       ``CTRL.GO``                  0      0          Run. A write with bit 0 set commits the shadow set
0x014       ``ENABLE.RECT_EN``           0      0          Rectify through the grids, else identity
            ``ENABLE.TEMPORAL_EN``       1      0          Temporal bonus
            ``ENABLE.UNIQ_EN``           2      1          Uniqueness check
            ``ENABLE.LRC_EN``            3      1          Left-right check
            ``ENABLE.REFINE_EN``         4      1          Cross-based refinement
            ``ENABLE.SUBPIX_EN``         5      1          Subpixel fit
            ``ENABLE.MAP_EN``            6      0          Write the map over AXI4
            ``ENABLE.PATH_EN``           11:8   0xF        Aggregation paths: left, upper-left, upper, upper-right
0x018       ``INPUT_BITS``               3:0    8          Significant input bits
0x020       ``GRID_BASE_L``              31:6   0          Left grid base (bits 5:0 read 0)
0x024       ``GRID_BASE_R``              31:6   0          Right grid base
0x028       ``MAP_BASE``                 31:6   0          Map base
0x02C       ``PREV_MAP_BASE``            31:6   0          Previous map base
0x030       ``P1``                       7:0    10         Small penalty
0x034       ``P2``                       7:0    120        Large penalty
0x038       ``EDGE_THRESHOLD``           11:0   256        Luma step that lowers P2
0x03C       ``SEARCH_OFFSET``            11:0   0          Disparity of candidate 0
0x040       ``UNIQUENESS``               7:0    16         Uniqueness ratio in 1/256
0x044       ``LRC_TOLERANCE``            3:0    1          Left-right tolerance
0x048       ``TEMPORAL_BONUS``           5:0    8          Cost lowered by this much
0x04C       ``TEMPORAL_LUMA_THRESHOLD``  7:0    4          Largest luma8 change for the bonus
0x050       ``ARM_THRESHOLD``            7:0    20         Largest luma8 step inside an arm
=========== ============================ ====== ========== ======================================

Status registers:

=========== ============================ ====== ======== ======================================
Offset      Register                     Bits   Reset    Meaning
=========== ============================ ====== ======== ======================================
0x060       ``IRQ_STATUS.DONE``          0      0        W1C, set when a frame is done
            ``IRQ_STATUS.ERROR``         1      0        W1C, set with any error event
0x064       ``IRQ_ENABLE``               1:0    0        RW, enables of the two bits above
0x068       ``ERROR_STATUS``             15:0   0        W1C, one bit per error (table below)
0x070       ``STATUS.GO``                0      0        RO, current GO
            ``STATUS.BUSY``              1      0        RO, a frame is in flight
            ``STATUS.FRAMES``            3:2    0        RO, frames in flight (0 to 2)
0x074       ``FRAME_COUNT``              31:0   0        Frames done
0x078       ``MAX_ROW_LAG``              31:0   0        Largest row lag seen, in cycles
0x07C       ``GRID_UNDERRUNS``           31:0   0        Grid rows not there in time
0x080       ``PREV_UNDERRUNS``           31:0   0        Previous-map words not there in time
0x084       ``RUN_OVERFLOWS``            31:0   0        Rows that ran out of run budget
0x088       ``MAP_DROPS``                31:0   0        Map words dropped
=========== ============================ ====== ======== ======================================

The six counters from 0x074 saturate at all ones and are cleared by a write of
any value (``pstrb`` is ignored for the clear). ``MAX_ROW_LAG`` holds the largest
lag since it was last cleared.

A status bit, counter or interrupt line shows an event no earlier than the
port cycle that causes it and at most 24 cycles after it. A framing error is
raised when the framer takes the beat from the input FIFO, not when the beat
is accepted at the port. Underrun, overflow and drop counts of a frame come
between its acceptance and its done.

============ ======================== =============================================
Error bit    Name                     Event
============ ======================== =============================================
0, 4         ``L_/R_SHORT_LINE``      Line of the left (0) or right (4) eye ended early
1, 5         ``L_/R_LONG_LINE``       Line longer than W
2, 6         ``L_/R_SHORT_FRAME``     Start of frame before H lines
3, 7         ``L_/R_LONG_FRAME``      More than H lines
8            ``SOF_UNPAIRED``         Start of frame on one eye without its partner
9            ``FRAME_SKIPPED``        Start of frame with GO set while two frames were in flight
10           ``AXI_READ``             RRESP not OKAY
11           ``AXI_WRITE``            BRESP not OKAY
12           ``MAP_DROP``             A map word was dropped
13           ``GRID_UNDERRUN``        A grid row was not there in time
14           ``PREV_UNDERRUN``        A previous-map word was not there in time
15           ``RUN_OVERFLOW``         A refine row ran out of run budget
============ ======================== =============================================

Clamps at bank load
~~~~~~~~~~~~~~~~~~~

The shadow registers keep what software wrote. When a committed set is loaded
into an active bank, four fields are limited, in this order:

* ``INPUT_BITS`` below 8 becomes 8 and above 12 becomes 12;
* ``P2`` above 193 becomes 193, so that ``62 + P2`` fits 8 bits;
* ``P1`` above the clamped ``P2`` becomes that ``P2``;
* ``SEARCH_OFFSET`` above ``4095 - D`` becomes ``4095 - D``.

All rules below use the clamped values.

Frames
------

Shadow, committed and active sets
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Software writes shadow registers at any time. A write to ``CTRL`` with bit 0
set copies every shadow register into the committed set in the cycle of the
write, and sets GO. A write with bit 0 clear clears GO and commits nothing.
When a frame is accepted, the committed set, clamped, is copied into one of two
active banks, and a frame tag naming that bank travels with every pixel of the
frame. Each unit uses the bank of the data it is working on, so a frame's
settings follow it to the output while the next frame starts. Because a set is
committed only by the GO write, software can change several registers and
never have a frame take half of them. A typical frame loop writes the new bases
and then writes ``CTRL = 1``.

Acceptance
~~~~~~~~~~

A frame starts with a beat with ``tuser`` on either eye. Acceptance is decided
in the cycle of the first such beat, on whichever eye it comes:

* with GO clear, the frame is discarded on both eyes;
* with GO set and two frames in flight, the frame is discarded on both eyes and
  ``FRAME_SKIPPED`` is raised;
* otherwise the frame is accepted and given the next tag.

The other eye's start-of-frame beat must follow within ``SOF_WINDOW`` (1024)
cycles: a partner up to 1024 cycles after the first start of frame is paired
with it, and one 1025 or more cycles after it is not. A pending start of frame
pairs with the next start of frame taken on the other eye. A second start of
frame taken on its own eye first ends it as unpaired, and that beat is then
decided as a new first start of frame. An unpaired frame is discarded on both
eyes, and ``SOF_UNPAIRED`` is raised if the frame had been accepted (not for
one that GO clear or two frames in flight already discard). Each eye then
drops its input up to its next start of frame, and the engine realigns at the
next pair. A discarded frame produces no output and no map writes, and its
input is still accepted at full rate, so the sensors never stall.

A frame is in flight from its acceptance until it is done. Frames are done in
the order they were accepted. A frame is done when its last pixel has left on
``m_axis_out`` and, with ``MAP_EN`` set, the B responses of every map burst
taken before its last word have arrived, which also covers a frame whose map
words were all dropped. Then ``FRAME_COUNT`` counts and ``IRQ_STATUS.DONE`` is
set.

Clearing GO lets frames in flight finish. After reset the engine waits for GO
and the next start of frame.

Errors
~~~~~~

Each eye's input is framed on its own. Once a frame is accepted, an eye's
input always delivers exactly W pixels per line and H lines per frame to the
engine:

=========================== ================================================================
Input                       Effect
=========================== ================================================================
Line shorter than W         Padded with its last pixel, ``SHORT_LINE`` of that eye
Line longer than W          Pixels past W dropped up to ``tlast``, ``LONG_LINE``
Start of frame before H     A line cut short is padded first and is then the last complete
lines                       line. Missing lines are padded with it, then the new frame
                            starts with that beat, ``SHORT_FRAME``
More than H lines           Lines past H dropped up to the next start of frame, ``LONG_FRAME``
=========================== ================================================================

A line ends at its ``tlast`` beat. Beats past the W-th pixel of a line are
extra pixels, so a line whose ``tlast`` is missing runs into the next line and
is cut there as a long line. A frame's last line needs no ``tlast`` to be
complete, because a start of frame ends it. When a start of frame arrives in
the middle of a line, the partial line is first padded with its last pixel
(``SHORT_LINE``) and then the missing lines are padded (``SHORT_FRAME``).

A beat with ``tuser`` always ends the current frame and starts a new one,
whatever drop or pad state the input is in, so a missing ``tlast`` on a frame's
last line never swallows the next frame. While a short line or a short frame is
padded, one pixel per cycle, that eye's ``tready`` may be low. An input
FIFO of 512 beats per eye takes the beats that arrive meanwhile, and also holds
a frame's first beats while its partner start of frame is awaited. A line
whose first pixel is missing is not detected. A short line of the first line of
a frame pads with its own last pixel.

Framing errors are raised for the lines of accepted frames only. A frame
discarded with GO clear or skipped raises none, and one cancelled as unpaired
may raise those of the beats taken before the cancel.

Other error events are listed in the error table above. Each raises its
``ERROR_STATUS`` bit and ``IRQ_STATUS.ERROR``. Events and the data they
concern are otherwise handled as the algorithm sections say.

Reset
~~~~~

While ``rst_n`` is low every port refuses transfers: ``s_axis_*_tready``,
``s_apb_pready``, ``m_axi_bready`` and ``m_axi_rready`` are low, and no
``valid`` output is asserted. ``rst_n`` is also the reset of the AXI4 interface,
as the AXI4 protocol requires one reset for both ends of an interface, so the
interconnect and memory are reset with the engine and no burst survives a reset
half done. All registers return to their reset values. In the first cycle after
reset the APB port accepts an access and the stream inputs accept beats. Input
beats before the next start of frame are dropped.

Concurrent events
~~~~~~~~~~~~~~~~~

======================================================== ==================================================
Events in the same cycle                                 Outcome
======================================================== ==================================================
A ``CTRL`` write with GO set and a frame acceptance      The frame takes the set committed before the write
A shadow write and a frame acceptance                    Shadow writes never reach a frame without a commit
A W1C clear and a new event on the same bit              The bit stays set
A counter read and the counter counting                  The read returns the value before the count
A counter clear and the counter counting                 The counter becomes 0
GO cleared in the cycle of a start of frame              The frame is accepted (GO is taken before the write)
``PREV_MAP_BASE`` equal to ``MAP_BASE``                  Allowed. Every read of a word precedes its overwrite
                                                         by many rows
======================================================== ==================================================

Row schedule and lag
--------------------

Reach
~~~~~

The reach r(y) of output row y is the last source row that a sample of row y
touches with a nonzero weight. With rectification it is taken from the
vertically interpolated grid nodes (see Rectification). With the identity map
r(y) = y. Rectified row y is started once its reach is known from its own grid
rows (or the row has fallen back as an underrun, see Rectification), both eyes
hold every source row above ``Rc(y) = min(max(r(y), 0), H - 1)``, and a pixel of
row Rc(y) has arrived on both eyes. The row then streams behind its newest
source row: a sample that needs a pixel of that row which has not arrived yet
waits for it, and both eyes wait together. The frame's last source row
satisfies any reach at or past H - 1, so the bottom rows never wait for the
next frame.

With the identity map and the sensors at one pixel every 2 cycles, the first
pixel of row y leaves the rectifiers about 2W - 20 cycles before E(Rc(y)) and
the last one about 14 cycles after it. A row that waited for the whole of its
newest source row would leave its first pixel about 20 cycles after E(Rc(y))
and its last about W + 20 after. At 64 columns the first pixel leaves 98 to 106
cycles before and the last 14 cycles after (``make test
ONLY=rect_stream_sensor``), against 20 and 83 cycles after for whole rows
(``make test ONLY=rect_stream_whole``). A map whose rows read the newest source
row right to left can't stream, and its rows leave as whole rows do.

E(s) is the cycle in which source row s of a frame is complete on both eyes,
taken at the ports: the later of the two cycles in which the beat that
completes the row is accepted. A row that the engine pads (see Errors) is
completed by the beat that cut it short, which is the ``tlast`` beat of a short
line or the start of frame that ends a line or a frame early. Every missing
row of a short frame therefore has the E of that start of frame.
For s past H - 1 the engine uses virtual row events,
``E(s) = E(H-1) + (s - H + 1) * P``, where P is the frame's line period
(see Output pacing).

Output pacing
~~~~~~~~~~~~~

Every row is paced to the lag target ``L = 12P + PACE_CONST``, with::

    PACE_CONST = min(7W + 4D + 1344, 8W + 448)

P is the frame's line period, taken as the smallest of its first line periods
``E(k) - E(k - 1)`` for k from 1 to ``min(4, H - 1)``, so one late line does
not raise L for the whole frame. The same P gives the virtual row events past
the frame's last row. Write ``Rc(y) = min(max(r(y), 0), H - 1)`` and
``Ev(y) = E(Rc(y))``. At full size with P = 3968, L = 47,616 + 15,296 =
62,912 cycles, against the limit of 16 line periods (63,488 cycles).

The second term of PACE_CONST is four line periods of the sensors' fastest
line, ``2W + 128``, less 64 cycles. It keeps L at least 64 cycles inside 16
line periods at every size and line period the sensors can deliver, and it is
the smaller term whenever W is below ``4D + 896``. At full size the first term
applies (15,296 against 15,808). At the layout size (640 columns, 32
disparities) PACE_CONST is 5,568, so L = 22,464 against 16P = 22,528 at
P = 1,408, and at the proof size (12 columns, 8 disparities) it is 544, so
L = 2,368 against 2,432 at P = 152.

A row normally leaves at one pixel every 2 cycles and ends on its deadline.
A row that is behind that line, because its data or the output was late or
because its deadline follows the previous row by less than 2W, leaves at one
pixel per cycle until it is back on it. So rows that share one reach can leave
W apart.

Floor
^^^^^

The words of row y are ready about ``4W + 4D + 250`` cycles after source row
``Rc(y + 12)`` is in. The pair that votes row y has rectified row y + 12 as its
newest row, which streams behind its newest source row and is complete about
14 cycles after it. The census takes a pair only once its newest row is
complete, so that a slow or paused line never makes it wait inside a row, and
the pair then takes 4W. The schedule never asks a row to leave before this
floor::

    PACE_FLOOR = 4W + 4D + 384
    F(y) = Ev(y) + max(Rc(min(y + 12, H - 1)) - Rc(y), 0) * P + PACE_FLOOR

At full size PACE_FLOOR is 8,576, so with the identity map the floor lies
12P + 8,576 after a row's source row, 6,720 cycles inside L at P = 3968. A
reach step of two inside the rows y to y + 12 raises the floor by P. At the
layout size PACE_FLOOR is 3,072 and at the proof size 464, 2,496 and 80
cycles inside PACE_CONST, so the floor never decides the target of a row on
the identity map.

Targets
^^^^^^^

The target of output row y is found over a look-ahead of
``A = min(PACE_AHEAD_MAX, W)`` rows, with ``PACE_AHEAD_MAX = 320``. Let
``n = min(y + A - 1, H - 1)``, and say that the reach advances by one at row
i + 1 when ``Rc(i + 1) = Rc(i) + 1``. Starting from ``U(n) = Ev(n) + L`` and
``Lo(n) = F(n)``, for i from n - 1 down to y::

    U(i)  = min(Ev(i) + L,
                U(i+1) - W,
                U(i+1) - Ev(i+1) + Ev(i) + 64)      last term only where the reach advances by one at i + 1
    Lo(i) = max(F(i),
                Lo(i+1) - Ev(i+1) + Ev(i) - 64)     last term only where the reach advances by one at i + 1
    target(y) = max(U(y), Lo(y))

U is the latest schedule with lag at most L, rows at least W apart and a lag
that falls by at most 64 cycles a row where the reach advances by one, so the
rows ahead of a group of rows that share one reach leave early, 64 cycles more
per row, and the group then leaves W apart and its last row meets L. Lo is the
earliest schedule that keeps every row at or after its floor and lets the lag
rise by at most 64 cycles a row where the reach advances by one, so the rows
ahead of a rising floor raise their lag in time. Where the two cross, the
floor wins.

Deadlines
^^^^^^^^^

The deadline of row y, the cycle in which its last pixel is to leave, is::

    deadline(y) = max(min(max(target(y), K(y)), N(y)), leave(y-1) + W)
    K(y) = min(leave(y-1) - Ev(y-1) + Ev(y) - 64, U16(y))
                                                     where y > 0 and the reach advances by one at y
    K(y) = minus infinity                            otherwise
    N(y) = max(S(p - 2) + 4W, A(p) - W)              p the pair that makes rectified row y + 20
    A(p) = max(E(s - 3) + 6W, E(0) + 4W(p + 1)) - 4  s the newest source row of pair p

``leave(y-1)`` is the cycle in which the last pixel of the row before it left,
the last row of the previous frame for y = 0, and minus infinity for the first
row after reset. U16 is the recursion of U under Targets with
``Ev(i) + 16P - 64`` in place of ``Ev(i) + L``, over the same look-ahead.
Since the two recursions differ only in where they start,
``U16(y) = U(y) + 16P - 64 - L``, 512 cycles after U(y) at full size with
P = 3968.

K holds the lag of the rows after a late row (at a seam, or behind a group
whose data was late) so that it falls by at most 64 cycles a row where the
reach advances by one. U16 bounds that hold so that the rows after row y,
spaced at least as U spaces them, can still meet 16P - 64. A bound of ``Ev(y) + 16P`` alone would keep row y itself within the
limit but not the group of rows that share source row H - 1 behind it.
Where U16 is the smaller term the lag falls faster than 64 cycles a row.

For example, take r(y) = y + 6 down to row 1182, rows 1183 to 1185 on reach
1189 and r(y) = y + 4 from row 1185 on, so r(H - 1) = H + 3. The map is inside
the envelope, but the pair of rows 1184 and 1185 waits for both of them as
rectified rows, and the pairs after it run back to back. Row 1186's words then
come about 3,800 cycles after its deadline on the stub datapath, and K holds
the rows after it near that lag. Rows 1196 to 1199 share source row H - 1 and
leave W apart, so with a bound of ``Ev(y) + 16P`` row 1199 would leave past
16P. U16 lets rows 1187 to 1195 fall back towards their targets sooner, and
row 1199 leaves at 16P - 64 = 63,424 (``make pace_bottom_late``). Reach stalls
at rows 1150, 1152 and 1158 of r(y) = y + 7 put that map outside the
envelope, with the data bound of row 1158 at 65,408 cycles. Row 1158 leaves
65,128 cycles after its source row, and row 1199 again at 63,424
(``make pace_bottom_stalls``).

N makes room in refinement. A row whose words are ready before its deadline
waits in refinement's record ring of 16 rows and then in the four-row output
buffer, and rectified row y + 20 can enter the ring only once row y has left.
N(y) sends row y early enough that pair p, which makes row y + 20, finds room
even when it starts on its bound S(p) (see Late rows), so rows that wait for
their deadlines never hold a pair past its bound. Pairs are counted on across
frames: for y + 20 > H - 1, p makes row y + 20 - H of the next frame, p - 2
may lie in the frame before p, and S(p - 2) of the first frame after reset is
minus infinity. N(y) has no bound where the frame of pair p never begins, and
in frames of fewer than 21 rows where row y + 20 lies past the next frame,
since at most two frames are in flight.

A(p) bounds S(p) from the events of its own frame up to three source rows
before its newest one, s = Rc(2p + 4), or the virtual row
``max(Rc(2p) + 4, H - 1)`` where 2p + 4 > H - 1. E(0) is that frame's. A sensor
line takes at least 2W cycles, so ``S(p) >= G(p) >= E(s - 3) + 6W``, and
``S(p) >= S(0) + 4Wp >= E(0) + 4W(p + 1)``. The term E(s - 3) is left out where
s < 3. The recursion of S gives ``S(p) >= S(p - 2) + 8W``. Either way ``N(y) + W <= S(p)``, so the two rows
that wait on pair p have both left when it starts. Both terms are known before
they can decide a deadline, which N needs because the first pixel of a row on
N leaves at N(y) - 2(W - 1): S(p - 2) is known 2W + 2 cycles before that, once
pair p - 2 could start, and A(p) 3W - 2 cycles before it, or W - 2 where the
E(0) term of pair 0 decides.

N decides a deadline only where the pairs run back to back while the rows they
make wait, as in a group of many rows on few source rows, or where a frame's
first pairs closely follow the last rows of the frame before. With the
identity map N(y) lies at least ``8P + 5W - 4 - PACE_CONST`` after the
target. Rows that leave on N leave about 2W apart, as the pairs make them, and
their lag falls by more than 64 cycles a row.

Pixel k of the row (0 to W - 1) leaves in the first cycle that is no earlier
than ``deadline(y) - 2(W - 1 - k)`` and later than the cycle in which pixel
k - 1 left, in which its word is ready and ``m_axis_out_tready`` is high. A
row whose data is ready in time therefore ends exactly on its deadline, and a
row whose data or output is late leaves as soon as it can, at up to one pixel
per cycle (see Late rows), and the rule continues from the cycle its last
pixel actually left.

The engine computes the target of row y once source row ``Rc(y)`` has
arrived, the look-ahead has offered rows up to ``min(n + 12, H - 1)``, and the
events that P is taken from, up to ``E(min(4, H - 1))``, are in. It waits for
all three. It takes E of the source rows at or above Rc(y) from the events
and predicts E of every source row s past Rc(y) as
``E(Rc(y)) + (s - Rc(y)) * P``, whether or not it has arrived, so that the
target follows from the port events alone. The prediction is exact when the
line period is constant. The lag promise is made for a
constant line period within a frame, the same for a frame and the one before
it, and grid rows that arrive in time. A row whose grid rows are late is
offered only once the eye holds its source row (see Rectification), so the
rows before it may wait for their targets, and a frame with grid underruns has
no lag promise.

The row lag of row y is the cycle its last pixel leaves minus ``Ev(y)``.
``MAX_ROW_LAG`` holds the largest. With the identity map and a constant line
period every row's lag is L.

Late rows
^^^^^^^^^

A row ends after its deadline only when its words are late. The pairs of a
frame are numbered from 0. Pair p makes rectified rows 2p and 2p + 1 and
votes output rows 2p - 8 and 2p - 7, and the rows after those of the frame's
last pair q are voted by tail jobs right after it, two rows a job. A pair
starts once the pair before it, the previous frame's last pair for pair 0, has
run for 4W, and once its newest rectified row is complete, which for a row
that streams is about 14 cycles after its newest source row is in. Past the
frame it waits for a virtual event instead. Counted from the port events, pair
p starts no later than S(p)::

    G(p) = E(Rc(2p + 4))                             where 2p + 4 <= H - 1
    G(p) = E(max(Rc(2p) + 4, H - 1))                 otherwise, virtual past H - 1
    G(0) = max(E(Rc(k)) + (4 - k) * W) over k from 0 to 4
    S(p) = max(G(p), S(p - 1) + 4W)

S(-1) is the S of the previous frame's last pair, and minus infinity after
reset. Rows 0 to 4 come before the first pair, and the rectifier takes W for
each, hence G(0).

G(p), and the bound on leave(y) below with it, assume lines of at most one
pixel every 2 cycles, which is what the sensors deliver. A row that streams
begins once its newest source row holds the furthest column right of its own
that the row reads, and then walks one pixel a cycle. With faster lines it
therefore completes about as many cycles after its newest source row as that
lead is in columns, and its pair and rows may come later than the bound says.

Refinement hands on the words of the second row of a pair at most 2W after
those of the first, so the words of row y are ready by::

    R(y) = S(p) + PACE_FLOOR                         for y = 2p - 8
    R(y) = S(p) + PACE_FLOOR + 2W                    for y = 2p - 7
    R(y) = S(q) + PACE_FLOOR + 2W(i + 1)             for y = 2q - 6 + i, the tail rows

For a map whose rows read their newest source row right to left, and so
can't stream, R takes PACE_FLOOR + W. Refinement hands the tail rows on at one
word a cycle, each word as soon as the four-row output buffer has room for it,
so tail rows that leave W apart find their words in the buffer. A row that
waits for its words leaves as they come, so every row ends by::

    leave(y) <= max(deadline(y), R(y) + 16)

The 16 cycles cover the path from refinement to the port. The bound holds
with ``m_axis_out_tready`` high, in every frame whose grid rows arrive in
time, including frames outside the envelope below. An output hold freezes the
pairs while it lasts, so R does not bound the rows behind it. After the hold
the pairs run back to back, two rows every 4W, and a pair that waits for its
newest source row still starts by S(p). From the first row y whose row y - 2
ended after the hold, the words of row y are therefore ready by X(y)::

    X(y) = max(R(y), min(X(y-2), leave(y-2)) + 4W)
    leave(y) <= max(deadline(y), X(y) + 16)

X(y-2) is left out for the first two such rows. Across a frame seam, rows 0
and 1 take rows H - 2 and H - 1 of the earlier frame as y - 2 and 20W in
place of 4W, because the later frame's pairs 0 to 3 come before the pair that
votes row 0 and vote no row. Counting from the end of the earlier frame's
tail rather than from its last pair also covers the later frame's rows 0 to 4,
which the rectifier makes at W each before pair 0, since the tail rows leave
at least W apart. The rows before the first such row leave as the hold
allows. The rows that were voted already leave W apart on their deadlines
when the hold ends, but the pairs are still behind. Once X(y) = R(y) on two
rows in a row the pairs are back on S, and R(y) + 16 bounds the rows again.
With the deadline rule these bounds give each row's latest end. A row
never ends before its deadline, and it ends exactly on its deadline wherever
its bound is not later.

Behind their source rows the pairs run back to back, and each new source row
gives them P cycles while each row costs 2W, so a backlog falls by
``P - 2W`` cycles a row, and the lag of the late rows with it. That is 128
cycles at full size with P = 3968 and at the layout size with P = 1,408, but
1,160 at P = 5,000 and 2,826 at P = 6,666. Once a row's words are ready by
its deadline the rows are back on the rule, and K takes the lag down from at
most 16P - 64 (the cap U16) to the target at 64 cycles a row where the reach
advances by one. That takes ``(16P - 64 - L) / 64`` rows: 8 at full size
with P = 3968, 72 at P = 5,000, 177 at P = 6,666, none at the layout size
with P = 1,408, where L = 16P - 64, and 37 there with P = 2,000.

For example, an identity frame followed by a frame at v = y - 4 after one line
period of blanking, short of the seam condition under Frame seams, sends rows
0 to 3 of the later frame on their deadlines, W apart. The pairs are behind
by then, so row 4 comes 3,501 cycles after row 3, with a lag of 66,157.
From there each odd row leaves W after the even row above it and each even
row 3W after the odd row above it, so the lag alternates and falls by 256
cycles every two rows: 64,110 on row 5, 65,901 on row 6, and the odd rows are
within 16P from row 11 and the even rows from row 26. K brings the lag down
to L by row 33 (``make test ONLY=tb_seam_short_blank_future``). After 20 line periods of output
backpressure at the layout size with v = y + 4, the rows that were voted
already leave W apart as soon as the output is ready, and the rows behind them
leave 2W apart with their lag falling by 128 cycles a row
(``make test ONLY=tb_out_hold_shift_down_future``).
At 32 x 160 with frames sent back to back at P = 192 and the output held for
26 line periods from frame A's row 136, A's rows 136 to 159 leave W apart
after the hold, row 159 at cycle 35,877. Frame B's row 0 waits for B's pairs 0
to 3 and ends at 36,203, 294 cycles after its deadline, against
``X(0) + 16 = 36,501`` (``make test ONLY=tb_seam_hold_tall``).

Output backpressure holds the output and, once the engine's buffers are full,
the whole pipeline, and finally the inputs. It never loses or reorders data.
While the rows are late each leaves as soon as its words are ready, so the
four-row output buffer holds at most about the two rows of a pair. Once they
are back on the rule, K holds them above their data, whose lag has fallen to
about ``12P + PACE_FLOOR``, and their words wait in the output buffer and
then in refinement's record ring of 16 rows. With ``m_axis_out_tready`` high,
the output holds the pipeline only when that ring is full too, which N (see
Deadlines) leaves for pairs that run ahead of their bounds, so the hold does
not delay a pair past S(p). On the stub datapath, after 10 line periods of output hold at
P = 3968, 5,000 and 6,666, the buffer is full at the end of each row while K
brings the lag down, the ring holds up to 10 rows and the pipeline is never
held (``make test ONLY='pace_hold_p3968 pace_hold_p5000 pace_hold_p6666'``).

Map envelope
~~~~~~~~~~~~

The limit of 16 line periods is promised, with the output ready and a constant
line period, for maps whose rows stream (see Reach) and that meet two
conditions, each computed from the reach and P:

- Ends. The first row reaches no more than 4 rows above the image
  (``r(0) >= -4``) and the last row no more than 4 rows below it
  (``r(H - 1) <= H + 3``).
- Data. The backlog X measures how far the pairs fall behind their source
  rows when the line period is constant. Rows 1 to 4 come before the first
  pair and cost the rectifier W cycles each, every later rectified row costs
  the pair schedule 2W, and each new source row gives back P::

      X(0) = 0
      X(y) = X(y-1)                                      where Rc(y) = Rc(y-1) = H - 1
      X(y) = max(0, X(y-1) + W - (Rc(y) - Rc(y-1)) * P)  for y from 1 to 4
      X(y) = max(0, X(y-1) + 2W - (Rc(y) - Rc(y-1)) * P) for y from 5 on

  The words of row y are then ready by its data bound
  ``B(y) = F(y) + X(min(y + 12, H - 1))``, and B must lie within the limit,
  ``B(y) <= Ev(y) + 16P``, on every row. The rows that share source row
  H - 1 leave X unchanged, because the first condition covers them. With a
  reach that advances by one over the 12 rows below a row, this asks
  ``X <= 4P - PACE_FLOOR`` (7,296 cycles at full size with P = 3968, 2,560 at
  the layout size with P = 1,408), and a step of two among them leaves P
  less. A row whose floor alone lies past 16P, with a reach that gains 14
  rows over the 12 below it at full size with P = 3968, is outside whatever
  its backlog.

A steady magnification of up to 3% stays inside (at P = 3968 the backlog then
never grows), and so do reach stalls at least 31 rows apart, which add 2W to
the backlog that the 30 rows in between work off at 128 cycles each. Both keep
every lag between 60,992 and 62,912 cycles at full size (``make pace_mag3
pace_stall31``). A band of
32 rows that moves from v = y to v = y - 4 has four stalls in 32 rows and
builds a backlog of about 12,000 cycles at P = 3968, so it is outside.

The 64-cycle promise between consecutive rows whose reach advances by one is
made for maps inside the envelope whose reach stalls (two rows with one reach
inside the image) at least 31 rows apart, whose floors lie at or below U16,
``F(y) <= U16(y)``, and whose data bound lies at or below U wherever the
backlog is not zero, ``B(y) <= U(y)`` where ``X(min(y + 12, H - 1)) > 0``.
The last condition has every row's words ready by its deadline. The promise
does not cover rows whose deadline N decides (see Deadlines). A stall costs
the rows ahead of it W, which 30 rows at 64 cycles make up. For example, a
reach of ``y - y // 31`` keeps every lag within L and moves it by at most 64
cycles where the reach advances by one. A floor above U makes the target follow the floor, and K
then holds the rows below it at most 64 cycles a row lower, so their lag can
end above L, by at most ``16P - 64 - L``. A floor above U16 is more than K may
hold, and the lag would fall back by more than 64 cycles a row. A floor
rises above U where the ramp ahead of a group of rows that share source row
H - 1 pulls U below it. With v = y + 4 at full size and P = 3968 the floors
of rows H - 19 to H - 17 lie 64 to 192 cycles above that ramp, within the 512
cycles K may hold. A step of two does not meet the ramp, because U takes the
64-cycle term only where the reach advances by one, so the rows above the
step are not pulled down by the group below it (``make pace_step2``).

At the top and bottom of a frame the groups are limited by their data. With
both eyes at v = y - 4, rows 0 to 4 share source row 0, X(4) = 7,680 and
X(12) = 6,656 at full size, and the pairs run back to back until they have
caught up with the source rows. Two maps just past that top show why the top
rows are charged. With a reach stall at row 8 of the same map,
X(12) = 10,624, and the recursion puts the words of row 8 about 65,800 cycles
after its source row. With reaches -4, -3, -2, -2, -1 and 0 on rows 0 to 5 and
``r(y) = y - 5`` below, six rows share source row 0, X(5) = 11,520,
X(12) = 10,624, and the words of row 6 come about 66,000 cycles after its
source row. Both are outside the envelope and past 16P. With both eyes at
v = y + 4, rows H - 5 to H - 1 share source row H - 1, and the 17 rows from
H - 17 on all need it through the census window and the vertical vote. The
rows ahead of that group leave up to 4W early, at 64 cycles a row, so that
the group can leave W apart and its last row meets L. At full size with
P = 3968 the floors of rows H - 19 to H - 17 lie up to 192 cycles above that
ramp, so K holds the rows below them up to 192 cycles later, and the lags lie
between 55,424 and 63,104 cycles (``make pace_up4``). With the left eye at
v = y - 2 and the right one at v = y + 2 they lie between 59,072 and 62,912
(``make pace_split``).

Frame seams
~~~~~~~~~~~

The schedule runs across frames, so the first rows of a frame can follow the
last rows of the one before, and so can its pairs. The worst seam is a frame
with the identity map followed by one at v = y - 4, whose rows 0 to 4 all wait
for source row 0. Count the vertical blanking V from ``E(H-1) + P`` of the
earlier frame to ``E(0)`` of the later one. Two conditions then keep row 4
within the limit. On the output side, the last row of the earlier frame
leaves at ``E(H-1) + L`` and rows 0 to 4 of the later one leave W apart
behind it, so row 4 leaves at ``L + 5W - P - V`` after its source row, which
asks ``V >= PACE_CONST + 5W - 5P``. On the data side, the earlier frame's
last pair waits for the virtual event ``E(H-1) + 3P`` (source row H + 2), and
pair 6 of the later frame, which votes row 4, follows it 28W later at the
earliest (see Late rows), so row 4's words come
``2P + 28W + PACE_FLOOR - V`` after its source row, which asks
``V >= 28W + PACE_FLOOR - 14P``. After a frame whose last rows reach 4 rows
below the image, as with v = y + 4, its last two pairs both wait for
``E(H-1) + 4P``, and the data side asks ``V >= 32W + PACE_FLOOR - 13P``. At
60 frames per second and 1200 lines the blanking is ``8,000,000 - 1200P``
cycles:

==================  ===================  ======================  =====================
Line period P       Seam needs           After v = y + 4         60 fps leaves
==================  ===================  ======================  =====================
3,968               6,784                18,432                  3,238,400
5,000               none                 5,016                   2,000,000
6,000               none                 none                    800,000
6,666               none                 none                    800
==================  ===================  ======================  =====================

So 60 frames per second cover the seam at every line period the sensors can
use. Where row 4 leaves after its target, K brings the rows after it back to
their targets at 64 cycles a row. At P = 6,666 and 800 cycles of blanking, row
4 leaves at L + 2,134, and the lag is back at L by row 38 (``make
pace_down4_seam_p6666``).

The earlier frame's bottom delays the later frame's top rows even where the
later frame starts at v = y. After a frame whose last rows reach 4 rows below
the image, row 0 of the later frame is voted by its pair 4, five pairs after
the earlier frame's last one, so its words come ``3P + 24W + PACE_FLOOR - V``
cycles after its source row. That is past L unless V is at least
``24W + PACE_FLOOR - 9P - PACE_CONST``, 3,648 cycles at full size with
P = 3968. The map of ``make pace_step2`` (v = y at the top, v = y + 4 at the
bottom) keeps the limit with four line periods of blanking.

Beyond the envelope
~~~~~~~~~~~~~~~~~~~

A map that magnifies more asks for source rows faster than the pairs can use
them. Its rows then find their data late, the backlog grows until the frame
ends, and each late row leaves as soon as its data is ready, within the bound
under Late rows. The next frame starts from the cycle the last row actually
left, its rows leave by the same bound while the pairs are behind, and once
they are back on the rule K lets the lag fall by 64 cycles a row, within 16P.
No data is lost, because the input is held rather than a source row
overwritten while it is still needed. A row whose cone breaks the bound leaves
on its floor, past the limit, and the rows ahead of it raise their lag by 64
cycles a row to meet it. With steps of two at rows 604, 608 and 612, row 600
depends on source row 615 and leaves 15P + PACE_FLOOR = 68,096 cycles after
its source row at full size with P = 3968 (``make pace_crowd``).

Frames sent back to back without vertical blanking stay bit-exact and keep
``tready`` high while the output is ready, but without a lag promise. At such
a seam the earlier frame's last rows are still unread while the next frame's
first rows come in, and they hold the input only where their floors reach that
far up (the rule in Rectification). With v = y + 4 the floor of row y is y + 4,
so nothing is held (``make test ONLY=tb_seam_down4_no_blank``), and likewise
with v = y + 5 at P = 6,666 and 800 cycles of blanking (``make test
ONLY=tb_seam_down5_p6666``). A map whose last rows read tens of rows up, for
example through one node column that looks far up, can hold the input at the
seam for any cache of 64 rows.

Algorithm
---------

This section defines the value of every output word. Integer division ``//``
rounds toward minus infinity and ``>>`` is an arithmetic shift.

Rectification
~~~~~~~~~~~~~

With ``RECT_EN`` clear the map is the identity: rectified pixel (x, y) is source
pixel (x, y), unflagged.

With ``RECT_EN`` set each eye reads a grid of source coordinates from memory.
Node (i, j) belongs to output pixel (32i, 32j) and holds a 32-bit word,
``u`` in bits 15:0 and ``v`` in bits 31:16, both signed 12.4 source coordinates.
A grid row has ``NX = ceil(W/32) + 1`` nodes, there are ``NY = ceil(H/32) + 1``
rows, and node (i, j) is at ``GRID_BASE + j * GP + 4i`` with the grid pitch
``GP = 4 * NX`` rounded up to 64 bytes.

For output pixel (x, y), with ``i = x // 32``, ``a = x % 32``, ``j = y // 32``
and ``b = y % 32``, the source coordinate in 1/16384 pixel is::

    U = (32-a)(32-b) u(i,j) + a(32-b) u(i+1,j) + (32-a) b u(i,j+1) + a b u(i+1,j+1)

and likewise V. The reach of row y on one eye is the largest ``ceil(Vn / 16384)``
over the nodes n = 0 to ``(W-1)//32 + 1`` of the vertically interpolated column
``Vn = 32 ((32-b) v(n,j) + b v(n,j+1))``, and r(y) is the larger of the two eyes'
reaches.

The sample is flagged as clamped, and its coordinate limited, when U lies
outside 0 to ``(W-1) * 16384``, when V lies outside 0 to ``(H-1) * 16384``, or when
its upper row ``V // 16384`` is older than ``min(max(r(y), 0), H - 1) - 62``
(the span of the 64-row source cache). In that case U and V are first limited to those ranges,
in that order. Then ``u0 = U // 16384``, ``fu = U % 16384``, likewise ``v0`` and
``fv``, and::

    sample = ((16384-fu)(16384-fv) p(u0,v0) + fu(16384-fv) p(u0+1,v0)
              + (16384-fu) fv p(u0,v0+1) + fu fv p(u0+1,v0+1) + 2^27) >> 28

where a term with zero weight reads no pixel.

While rows are waiting and the census has room, both rectifiers sample in
lockstep at one pixel per cycle per eye, twice the rate of the pairs, so that
they catch up after the rows of a reach stall. The cache takes one source
pixel per eye every 2 cycles at the same time. A sample that reads a pixel of
the source row still arriving on its eye waits until the cache holds it, and
the other eye waits in the same cycles, so the rectified rows of both eyes
keep their columns in step. A row whose newest source row is still arriving
begins only once that row holds the furthest column right of its own that the
row can read, found from the larger u of each node over the row's two grid
rows. From then on, as long as the line arrives at one pixel every 4 cycles or
faster, the row's pixels come at least as fast as the census takes them, so
the census never waits for a row it has begun.

The floor m(y) of row y on one eye is the smallest ``floor(Vn / 16384)`` over
the node columns that give its reach, limited to 0 to H - 1. An identity row
has floor y, and an underrun row takes its floor from the grid rows it uses.
V is linear in x between node columns, so every sample of the row reads source
rows at or above m(y), and the span rule above keeps it at or above
``Rc(y) - 62``. Row y therefore needs only source rows ``F(y) = max(Rc(y) - 62,
m(y))`` to ``Rc(y)``. With v = y + 4, for example, the last five rows need
source row H - 1 alone.

The cache never overwrites a source row that a row not yet read needs. The
source row s that the cache takes, numbered across frames, overwrites row
s - 64, and a source row whose first pixel the cache has taken is always taken
to its end. When the rectifier falls behind, for example under output
backpressure or with a map whose reach runs ahead of its rows, the input is
held instead until the row has been read. Until a row's grid rows have
arrived, the rectifier takes its floor to be ``Rc - 62`` of the last row
decided before it. Rows at and after one whose floor is lower than that of the
row before may also be taken at the ``Rc - 62`` of the next row to start, for
as long as such a row waits to be started. With the output ready and a map
inside the span this never happens. The one exception is a row whose reach is lower
than that of the row before it. Source rows that the cache overwrote before
such a row started count as outside its span.

The hold can be checked at the ports. Write
``B(y) = min(m(y), max(Rc(y) - 62, 0))`` for the eye, with m and Rc taken from
the eye's own map. Apart from the padding of short lines and frames and from
seven starts of frame waiting in the input FIFO, an eye's ``tready`` is low
only when the input FIFO of 512 beats is full, and then some output row y not
yet sent has ``s - 64 >= B(y)``, where s is the source row of the beat 512
beats before the refused one and both are numbered across frames. This holds
for frames whose first row reaches less than 62 rows below row 0.

Grid rows are fetched in order from the frame's acceptance, as far ahead as
the grid buffer allows. Each eye holds at most 16 grid rows (8 below 128
columns), and frees a grid row once no row from the one it started last on
can need it. Each row's grid rows and reach are decided once, in row order,
ahead of the row. Row y needs grid rows ``j = y // 32`` and ``j + 1``. When
both have arrived the row uses them. Otherwise the row waits, and it becomes
an underrun once the eye holds source row ``min(y, H - 1)`` of the frame, or
once the sequencer asks for its reach while the eye's input is held because
the cache is full up to the floor assumed for it. The first rule does
not wait for the sequencer to ask, because the pacer may hold the output,
and with it the sequencer, until it has the reach of that row.
An underrun row uses the identity map, with reach y, if no grid row of its
frame has arrived yet. Otherwise grid rows j and j + 1 are replaced by
``min(j, g)`` and ``min(j + 1, g)``, where g is the newest grid row of the
frame that has arrived. A grid row from another frame is never used. Every
pixel of an underrun row is flagged. ``GRID_UNDERRUNS`` counts once per eye
on which the row is an underrun, when the row starts, so a row that is late
on both eyes counts two.

Which rows become underruns depends on the read latency and on when the
source rows arrive, so it is not fixed by the inputs alone. Note that a frame
is accepted with its first beat, so row 0 is an underrun whenever grid rows 0
and 1 take longer to arrive than source row 0. At 64 columns, for example,
source row 0 is in after 128 cycles, and with a read latency of 400 row 0 of
every frame is an underrun. Each eye decides
on its own. A reference model that follows a run takes the list of underrun
rows from it, and the model's ``grid_identity_rows`` covers the identity case
when both eyes have the same list.

Once grid rows are late, grid rows that only underrun rows would use may be
left unread, and a read issued for a frame that has since ended is completed
and its data dropped. Every grid row that is used is the one at its address.

Census
~~~~~~

The census signature of pixel (x, y) in a rectified image I compares the 62
pixels of the 9-wide, 7-high window around it with the centre. Window
positions are taken in raster order, ``dy`` from -3 to 3 and within it ``dx``
from -4 to 4, skipping the centre. Bit k of the signature belongs to the k-th
position and is 1 when ``I(x+dx, y+dy) < I(x, y)``. Pixels outside the image
take the value of the nearest pixel of the image, coordinates being clamped to
0 to W-1 and 0 to H-1.

The left signature ``L(x)`` is taken at (x, y) of the left image. The right
signature ``R(xr)`` is taken at (xr, y) of the right image for xr from 0 to W-1.

Edge flags
~~~~~~~~~~

Each left pixel has four edge flags, one per path, set when its predecessor q
on that path exists and ``|I(x,y) - I(q)| > EDGE_THRESHOLD``. The
predecessors are (x-1, y) for the left path, (x-1, y-1) upper-left, (x, y-1)
upper and (x+1, y-1) upper-right.

Costs
~~~~~

For candidate d (0 to D-1) of left pixel x, ``xr = x - SEARCH_OFFSET - d``.
The candidate is valid when ``xr >= 0``, and its cost is
``C(x, d) = popcount(L(x) ^ R(xr))``, 0 to 62. An invalid candidate carries
cost 62 into aggregation and is never selected.

With ``TEMPORAL_EN`` set the cost is lowered at last frame's disparity. Let
``P`` be the word of the previous map at (x, y), read from ``PREV_MAP_BASE``.
When P's disparity is valid and ``|P.luma8 - luma8(x, y)| <= TEMPORAL_LUMA_THRESHOLD``,
the candidate ``k = ((P.disp + 8) >> 4) - SEARCH_OFFSET`` gets
``C(x, k) = max(C(x, k) - TEMPORAL_BONUS, 0)`` if k is a valid candidate. If the
word has not arrived when the pixel's costs are formed, no bonus is applied and
``PREV_UNDERRUNS`` counts.

A frame with ``TEMPORAL_EN`` reads its previous map from its acceptance on, in
the order its pixels need the words, and reads each word at most 256 pixels of
the same row parity before its pixel is costed. A frame without ``TEMPORAL_EN``
reads nothing. The engine reads whatever ``PREV_MAP_BASE`` holds, so for the
first frame after GO software either writes a previous map there (a map of
invalid disparities gives no bonus) or leaves ``TEMPORAL_EN`` clear.

``PREV_MAP_BASE`` may equal ``MAP_BASE``. Each word is then read before the
engine overwrites it, because a row's output words are written many rows after
its costs are formed. The word read is the previous frame's only if that frame
has already written it, which holds when consecutive frames start more than 16
line periods plus the read-ahead above apart. Shorter frames sent back to back
need two map buffers used in turn.

A cancelled frame takes no words. Its reads still complete, their data is
dropped, and the next accepted frame reads its own previous map from the start.

Whether a word arrives in time depends on memory timing, so no model predicts
an underrun near the boundary. A word is used if its read beat has reached the
engine a few cycles before its pixel's costs are formed. A missing word gives
no bonus and counts one underrun. Nothing waits for it, and when it arrives it
is dropped, so later words keep their pixels. Tests therefore keep the read
latency well inside the read-ahead, or hold the reads long enough that every
word of the pixels concerned is late. With a read latency of 400 cycles at the
fastest pixel rate, no word is late (``make test ONLY=cost_temporal_rate``),
also across frame seams where both grids fetch the next frame's first rows at
the same time (``make test ONLY=dma_seam``).

Once words are late, for example behind a read address channel held for
thousands of cycles, the reads of previous-map words that can no longer be
used may be skipped, and a burst may be read again. A read issued for a frame
that has since ended is completed and its data dropped. Every word that is
used is the one at its address.

Aggregation
~~~~~~~~~~~

Each enabled path r runs the recurrence, with q the predecessor of p on r::

    Lr(p, d) = C(p, d) + min(Lr(q, d), Lr(q, d-1) + P1, Lr(q, d+1) + P1, Lmin + P2e) - Lmin
    Lmin     = min over d of Lr(q, d)
    P2e      = max(P1, P2 >> 1) if p's edge flag for r is set, else P2

The terms ``Lr(q, d-1)`` and ``Lr(q, d+1)`` are left out at d = 0 and d = D-1.
Where p has no predecessor on r (column 0 on the left and upper-left paths,
row 0 on the three upper paths, column W-1 on the upper-right path), 
``Lr(p, d) = C(p, d)``. Every candidate takes part, invalid ones with cost 62.
Every path cost is then at most ``62 + P2`` and fits 8 bits. The aggregated
cost is the 10-bit sum over the paths enabled in ``PATH_EN``,
``S(p, d) = sum Lr(p, d)`` (0 when no path is enabled).

Selection
~~~~~~~~~

The winner ``d*`` is the valid candidate with the smallest S, the lowest d
winning ties. A pixel with no valid candidate is invalid. The second best
``S2`` is the smallest S over the valid candidates with ``|d - d*| > 1``, or
1023 if there is none. With ``UNIQ_EN`` set the pixel is invalid unless
``S(d*) * 256 <= S2 * (256 - UNIQUENESS)``.

With ``SUBPIX_EN`` set and both neighbours ``d* - 1`` and ``d* + 1`` valid
candidates, let ``c0 = S(d*-1)``, ``c1 = S(d*)``, ``c2 = S(d*+1)``,
``n = |c0 - c2|`` and ``m = max(c0, c2) - c1`` (at least 1, because ``c0 > c1``).
The fraction is::

    q = (16n + m) // (2m)          0 to 8
    f = q if c0 > c2, -q if c2 > c0, 0 if c0 = c2

which is the equiangular fit with its magnitude rounded half up to 1/16
pixel, so a fit of -0.5/16 gives f = -1. Otherwise f = 0.

Right view
~~~~~~~~~~

The right-view disparity of right column xr is the candidate d, among those
with ``xr + SEARCH_OFFSET + d <= W - 1``, that minimizes
``S(xr + SEARCH_OFFSET + d, d)``, the lowest d winning ties. It is found from
the left volume, so it needs no cost of its own.

Left-right check and confidence
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

With ``LRC_EN`` set a valid pixel stays valid only if
``|d* - dR(x - SEARCH_OFFSET - d*)| <= LRC_TOLERANCE``, and ``e`` is that
difference. With ``LRC_EN`` clear, e = 0.

The confidence of a valid pixel is::

    conf = max(min(4 * (S2 - S(d*)), 255) - 32 * e, 0)

and 0 when the left rectified sample of the pixel was flagged as clamped. An
invalid pixel has disparity 0xFFFF and confidence 0. After this step the pixel
holds its disparity, its integer candidate ``d*`` (when valid) and its
confidence.

Refinement
~~~~~~~~~~

With ``REFINE_EN`` clear the result of the left-right check is the output.

With it set, each pixel has a cross of arms built on luma8 of the left
rectified image. The right arm of (x, y) is the largest k from 0 to 15 such
that every pixel (x+1..x+k, y) lies in the image and differs from luma8(x, y)
by at most ``ARM_THRESHOLD``. The left arm is found the same way to the left,
and the up and down arms the same way over rows, with up to 8 rows each way.

Refinement votes twice:

1. The horizontal vote ``h(x, y)`` is the most frequent ``d*`` among the valid
   pixels of the horizontal segment from x minus the left arm to x plus the
   right arm, ties going to the lowest. A segment with no valid pixel has no
   vote.
2. The vertical vote ``v(x, y)`` is the most frequent h among the pixels of the
   vertical segment of (x, y) that have a horizontal vote, ties going to the
   lowest.

The final vote is v, or h where the run budget has overflowed (below). The
pixel keeps its own disparity when it is valid and lies at most 16 sixteenths
from ``(SEARCH_OFFSET + vote) * 16``. Otherwise it takes that value with a zero
fraction. A pixel without a vote keeps its own value. Confidence and luma8 are
never changed.

The vertical pass stores the horizontal votes of each row as runs of equal
value (a pixel without a vote is a value of its own). A row has a budget of
W // 8 runs (one at 12 columns). When a row needs more, its remaining columns
store no runs, every pixel whose vertical segment includes that row at such a
column takes h as its final vote, and ``RUN_OVERFLOWS`` counts the row once.

The budget is the line buffer of one eighth of a row that "Hardware Components
for Real-Time Stereo Matching" evaluates in Section 4.4. Its test disparity
maps compress 12 to 20 times without a lost pixel there, so rows of smooth
surfaces fit with room to spare, and only rows with a change of vote every
eight pixels or less on average overflow.

Memory layout
-------------

The map has the output word of pixel (x, y) at ``MAP_BASE + y * MP + 4x``, with
the pitch ``MP = 4W`` rounded up to 64 bytes. With ``MAP_EN`` set every word is
written, in the cycle order in which the words leave on ``m_axis_out``, as
four-beat INCR bursts to 64-byte aligned addresses. Beat k of a burst carries
the words at byte offsets 16k to 16k+15. Word lanes past the end of a row
have their four strobe bits clear and carry zero, and every other strobe is
set. A word is
dropped, ``MAP_DROPS`` counts and ``MAP_DROP`` is raised, when the write buffer
is full. The previous map uses the same layout at ``PREV_MAP_BASE``.

All reads are four-beat INCR bursts of 64 bytes to 64-byte aligned addresses,
with ARID 1 for the left grid, 2 for the right grid and 3 for the previous map.
A read is outstanding from the first cycle it is on AR up to and including the
cycle of its last R beat. Each client has a limit of its own, and the limits
add up to the 16 reads that may be outstanding in all:

=============== ===== ===============================
Client          ARID  Most reads outstanding
=============== ===== ===============================
Left grid       1     2
Right grid      2     2
Both grids      1, 2  3
Previous map    3     13
All together          16
=============== ===== ===============================

The limits hold in every cycle, whether or not the frame has ``TEMPORAL_EN``.
A client at its limit waits, and the other clients are issued meanwhile.
``m_axi_rready`` is high in every cycle out of reset, and R beats of different
IDs may interleave.

Because 13 + 3 = 16, reads that the memory holds for one client never take a
slot from another. The previous map always has its 13, against the 12.5 it
needs at the fastest pixel rate and a read latency of 400 cycles, and the
grids always have their 3.

A grid asks for a read while it has grid rows to fetch. The previous map asks
in every cycle in which the frame it reads has bursts left and its read-ahead
(see Costs) has room for the next one. Among the clients that ask and are below
their limits, the order on AR follows two rules:

* a grid read goes before a previous-map read;
* when both grids could go, the grid that was not issued most recently goes
  first, and the left grid goes first after reset.

For example, with both grids and the previous map asking from a frame's
acceptance and a read latency of 400 cycles, the ARIDs after reset are 1, 2, 1
and then 3 until 16 reads are outstanding (``make test
ONLY=tb_read_order_start``). From then on a grid read that completes is
followed by the next grid read (2, 1, 2, ...) and a previous-map read by a
previous-map read, so the grids never get a fourth read and a frame's grid
fetch can't starve the previous-map reads of the frame before it.

The ports show the order as follows, counting a read from its first cycle on
AR to its last R beat:

* ARIDs 1, 2 and 3 never have more than 2, 2 and 13 reads outstanding,
  ARIDs 1 and 2 together never more than 3, and all IDs together never more
  than 16;
* where every client is known to ask, as from the acceptance of the first
  frame after reset in the example, the ARIDs follow the two rules above.

Whether a grid or the previous map asks in a given cycle depends on its
progress inside the engine, so the ports alone show the two rules only in
such cases.

When the memory holds every left grid read, for example, the left grid
stops at 2 outstanding, the right grid keeps one read in flight and the
previous map still gets its 13. Held previous-map reads stop at 13 and leave
the grids their 3. At the fastest pixel rate and a read latency of 400
cycles no previous-map word is late, even while the memory holds every grid
read (``make test ONLY='tb_read_left_held_prev tb_read_grids_held_prev'``).

An RRESP other than OKAY raises ``AXI_READ`` and the data is
used as returned. A BRESP other than OKAY raises ``AXI_WRITE``.
