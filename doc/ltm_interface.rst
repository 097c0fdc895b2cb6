###########################
Local tone mapper interface
###########################

The local tone mapper (``ant_ltm_top``) takes 20-bit linear Bayer raw at four pixels per beat and compresses it to 12-bit raw with a local tone curve taken from a bilateral grid of the scene's log luminance. The grid of one frame is built while that frame streams through and is applied to the next frame. The block is usable without Anteater-ISP and shares only the RAM and reset wrappers with it. This document gives everything that is seen at the ports and registers, so that the block can be verified from it. Everything runs on one clock (``clk``, 575 MHz nominal).

Ports
=====

All ports belong to ``clk``. Inputs are sampled on its rising edge.

.. list-table::
   :header-rows: 1
   :widths: 22 8 8 62

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``clk``
     - in
     - 1
     - Clock
   * - ``rst_n``
     - in
     - 1
     - Reset, active low, asserted asynchronously, released synchronously inside the block
   * - ``s_axis_tvalid``
     - in
     - 1
     - Input beat valid
   * - ``s_axis_tready``
     - out
     - 1
     - Input beat accepted when high together with ``s_axis_tvalid``
   * - ``s_axis_tdata``
     - in
     - 80
     - Four 20-bit unsigned pixels, the leftmost in bits 19:0
   * - ``s_axis_tuser``
     - in
     - 8
     - Bit 0 frame start, bits 7:1 carried to the output with the line
   * - ``s_axis_tlast``
     - in
     - 1
     - Last beat of a line
   * - ``m_axis_tvalid``
     - out
     - 1
     - Output beat valid
   * - ``m_axis_tready``
     - in
     - 1
     - Output beat taken when high together with ``m_axis_tvalid``
   * - ``m_axis_tdata``
     - out
     - 48
     - Four 12-bit pixels, the leftmost in bits 11:0
   * - ``m_axis_tuser``
     - out
     - 9
     - Bit 0 frame start, bits 7:1 the line's carried bits, bit 8 repaired line
   * - ``m_axis_tlast``
     - out
     - 1
     - Last beat of a line
   * - ``psel``, ``penable``, ``pwrite``
     - in
     - 1 each
     - APB control
   * - ``paddr``
     - in
     - 12
     - APB byte address
   * - ``pwdata``
     - in
     - 32
     - APB write data
   * - ``prdata``
     - out
     - 32
     - APB read data
   * - ``pready``
     - out
     - 1
     - APB ready
   * - ``pslverr``
     - out
     - 1
     - APB error
   * - ``irq``
     - out
     - 1
     - Level interrupt, high while any enabled interrupt status bit is set

Streams
=======

Both streams follow AXI4-Stream: a beat moves in a cycle where valid and ready are both high, and the output holds ``m_axis_tvalid`` and its payload until the beat is taken. ``s_axis_tready`` may fall at any time, and the sender may offer or withdraw a beat at any time, since the block samples only accepted beats.

Input
-----

- A frame is a sequence of lines. The first beat of a frame carries TUSER bit 0, and the last beat of every line carries TLAST. TUSER bits 7:1 of a line are those of its first beat.
- A line has W/4 beats and a frame H lines, with W, H and the other frame-level registers taken from the committed set when the frame opens (see Registers).
- Beat order inside a line is left to right, and pixel 0 of a beat is its leftmost pixel.

Output
------

- Every output frame has exactly H lines of exactly W/4 beats, whatever arrived. TUSER bit 0 is set on the first beat of the frame and TLAST on the last beat of every line.
- TUSER bits 7:1 of every beat of a line are the carried bits of the input line it came from, and 0 for a line the block generated. TUSER bit 8 is set on every beat of a repaired line (see Input repair).
- Output line y of a frame leaves while input line y+1 arrives when y is even. When y is odd, it leaves once input line y is complete, while input line y+1 arrives. The last line of a frame leaves as soon as it has arrived, so a frame never waits for the next one.
- Output frames leave in the order the frames opened, each whole, with no beat lost or repeated under any pattern of ``m_axis_tready``.

Back-pressure
-------------

The datapath from the line pair buffer to the output is a fixed-latency pipeline that ends in an output FIFO. The input side starts a beat into that pipeline only while the FIFO has room for every beat the pipeline can still deliver, so output back-pressure reaches ``s_axis_tready`` and nothing inside the block is dropped or duplicated. With ``m_axis_tready`` always high, ``s_axis_tready`` stays high through a frame of W = 3840 with back-to-back lines and back-to-back frames, apart from the repair cases below, where the block lowers ``s_axis_tready`` while it generates beats.

``s_axis_tready`` is low only in these cases:

- while ``rst_n`` is low and through cycle t0+2 of the Reset section,
- while an odd line of an open frame waits for room in the output pipeline,
- while an odd line waits until the odd line of the line pair before it has been read out. With the output always ready this happens only when a frame with a smaller W follows a frame with a larger one, because the last line of the earlier frame is read out at its own W,
- while the block generates beats (Input repair) and in the cycle in which a frame times out,
- while a frame is open, in every cycle in which ``s_axis_tvalid`` and TUSER bit 0 are both high.

While no frame is open or the last frame is complete, ``s_axis_tready`` is high, so a beat that is not part of an open frame never waits.

Frame handling
==============

The input side is in one of three states. A frame is *open* from its frame start until its line H-1 is complete or it is closed early, *complete* from then until the next frame start, and there is *no frame* after reset and after a frame timeout.

Opening a frame
---------------

- An accepted beat with TUSER bit 0 while no frame is open or the last frame is complete opens a new frame if CTRL.EN of the committed set is 1. The committed set of the cycle in which the beat is accepted is copied into the shadow bank of the new frame (see Registers), the frame parity toggles (the first frame after reset has parity 0), and the beat is beat 0 of line 0.
- With CTRL.EN 0 in the committed set the beat opens nothing. It is dropped and counted as EXTRA_BEAT when the last frame is complete and as OUTSIDE_BEAT when no frame is open, and the state does not change.
- A beat with TUSER bit 0 while a frame is open is a cut frame. The cut is decided in the first cycle in which the beat is offered while the block is not generating beats, and the frame is closed even if the sender then withdraws the beat. The block lowers ``s_axis_tready`` without accepting that beat, ends the open frame as given in Input repair, and then accepts the beat as the start of a new frame. The frame is complete once its last generated line is done, so the held beat is then handled as any frame start, and is dropped as EXTRA_BEAT when CTRL.EN is 0.

Input repair
------------

.. list-table::
   :header-rows: 1
   :widths: 28 44 14 14

   * - Fault
     - Action
     - Output
     - Event
   * - Short line (TLAST on beat k < W/4 - 1)
     - The line is completed with W/4 - 1 - k generated beats of zero pixels.
     - line repaired
     - SHORT_LINE
   * - Long line (no TLAST on beat W/4 - 1)
     - Beats after beat W/4 - 1, up to and including the next TLAST, are accepted and dropped.
     - line repaired
     - LONG_LINE, once per line
   * - Frame start while the frame is open
     - The line in progress is completed with zero beats, then every line the frame still owes is generated as a line of zero pixels, then the new frame opens.
     - H lines, the completed and generated lines repaired
     - CUT_FRAME
   * - Frame timeout while the frame is open
     - As for a cut frame, after which no frame is open.
     - H lines, the completed and generated lines repaired
     - TIMEOUT
   * - Beat while the frame is complete
     - Dropped, including a beat with TUSER bit 0 that cannot open a frame because CTRL.EN is 0.
     - none
     - EXTRA_BEAT, per beat
   * - Beat with no frame open, other than a frame start that opens one
     - Dropped.
     - none
     - OUTSIDE_BEAT, per beat

- A line that is completed early (short line, cut frame, timeout) keeps the pixels it received, and its generated beats carry zero pixels. A generated line carries zero pixels and carried bits 0. Every repaired line has TUSER bit 8 set on all of its output beats.
- A frame *has a fault* if any of its lines was repaired, it was cut or timed out, or an EXTRA_BEAT was counted between its line H-1 and the next frame start. The grid of a frame with a fault is never applied (see Grid ownership).
- A line of the input that ends short only because the frame is cut or times out counts as CUT_FRAME or TIMEOUT alone, not as SHORT_LINE.
- Line H-1 is complete at its beat W/4 - 1, so the frame is complete from then on. A line H-1 without TLAST on that beat is a long line like any other, so it is repaired and counts as LONG_LINE, and its remaining beats up to TLAST count as EXTRA_BEAT, one each.
- A short line's generated beats, and the beats of a cut or timed-out frame, are generated one per cycle with ``s_axis_tready`` low, at the rate the output pipeline admits them.

Frame timeout
-------------

- The timeout counts cycles in which a frame is open, ``s_axis_tready`` is high and ``s_axis_tvalid`` is low. Every accepted beat restarts the count from zero, and so does the frame open. A cycle with ``s_axis_tready`` low neither counts nor restarts the count, so output back-pressure never closes a frame.
- The frame times out in the cycle after the counted cycle that brings the count to FRAME_TIMEOUT. ``s_axis_tready`` is low in that cycle, a beat offered in it is not accepted, and the frame is closed as given in Input repair. FRAME_TIMEOUT 0 disables the timeout.
- The count never exceeds FRAME_TIMEOUT. With the output always ready, an open frame that gets no beats therefore times out within FRAME_TIMEOUT + 1 cycles, and its missing beats are generated after that.
- Nothing is counted once line H-1 is complete. The frame then waits complete for the next frame start, so vertical blanking of any length is not a fault.

Grid ownership
==============

Every frame builds a grid from its own quads, whatever its mode. The grid is applied, if at all, to the next frame. The active grid is the one the slicer reads for the whole of a frame, and the decision is taken when the frame's first quad reaches the slicer.

At the start of frame n+1:

1. If frame n had no fault and frame n+1 has the same W, H, S, Lfloor and Bw as frame n, the grid of frame n becomes active and valid.
2. Otherwise, if the active grid is valid and was built with the W, H, S, Lfloor and Bw of frame n+1, it stays active and valid.
3. Otherwise no grid is valid. After reset no grid is valid.

If frame n had a fault, GRID_DROP pulses at the start of frame n+1. A frame in local mode with a valid active grid takes B from the grid, and every other frame takes B = L, which is the global curve alone. STATUS.GRID_VALID shows the validity decided at the start of the latest frame.

The grid of frame n is complete before the first quad of frame n+1 reaches the slicer for every legal geometry and any vertical blanking, including none (see Grid build for the bound), so step 1 never has to wait and no swap is missed. The architecture allowed for a late grid with a counted missed swap. We dropped that counter because the build always finishes in time, and a checker assertion holds the property instead.

Frame n's temporal smoothing reads the grid that is active and valid during frame n.

Arithmetic
==========

The quad, luma and log2 definitions, the splat, the grid build, the slice and the output map are given bit for bit in the sections below. A quad j of line pair k covers pixels (2j, 2k), (2j+1, 2k), (2j, 2k+1) and (2j+1, 2k+1), and its position for the grid is (x, y) = (2j, 2k).

.. include:: ltm/guide.rst

.. include:: ltm/grid.rst

.. include:: ltm/map.rst

Registers
=========

.. include:: ltm/registers.rst

Reset
=====

- ``rst_n`` resets the whole block. It is asserted asynchronously, and its release is synchronized by two flops inside the block. Let ``rst_n`` rise in cycle t0, so that the clock edge ending t0 is the first to sample it high. Cycle t0+2 is then the first cycle after reset.
- While ``rst_n`` is low and through cycle t0+2, ``s_axis_tready``, ``pready`` and ``m_axis_tvalid`` are low. ``s_axis_tready`` and ``pready`` are high from cycle t0+3, so the first input beat and the first APB access cycle can be taken in t0+3. An APB setup cycle may fall in t0+2.
- Reset empties the line buffers, the pipeline and the output FIFO, leaves no frame open and no valid grid, sets the frame parity to 0, restores every register to its reset value and clears every counter and interrupt status bit. The RAM contents are not cleared, and nothing the block does after reset depends on them.
