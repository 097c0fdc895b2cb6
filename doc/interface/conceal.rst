Line concealment and delay line
===============================

Two line-buffer units sit between the aligner and the denoiser. The defect corrector (``ant_dpc``) replaces untrusted and missing lines of each exposure with same-color neighbours before the merge. The motion estimator (``ant_me``) delays the merged stream so that the denoiser sees every line together with the same-color line two below it. After concealment ``ant_dpc`` also corrects defective pixels, from a static map and by dynamic detection. The motion search of ``ant_me`` is specified in its own section. Both keep the stream's order and geometry, and what they output does not depend on the timing of their inputs or outputs.

Both units work on lines as the stream marks them. A line runs from a beat with SOL to the next beat with EOL, a frame from the line whose first beat has SOF to the line whose last beat has EOF. The line number y is the sideband LINE field. A line has W/4 beats with W a multiple of 16, so it fills whole words of four beats.

Sideband
--------

Every output line carries the sideband of the input line it came from, beat for beat.

- PAR, LINE, REP and UNT are taken from the line's first beat and held on every beat of the line.
- SOL is set on the first beat, EOL on the last. SOF is set on the first beat of a line whose first input beat had SOF, EOF on the last beat of a line whose last input beat had EOF.
- FAULT is taken from the line's last beat and shown on the last beat only. It is 0 on every other beat.

Concealed lines keep their REP and UNT bits, so the merge and the output still see them as untrusted. Lanes are never reordered and no line is added or dropped.

Concealment in ``ant_dpc``
--------------------------

Each of the three exposure lanes is handled on its own, with its own UNT bit. For exposure e let R(y) be the input line y of lane e, O(y) the output line, and U(y) bit e of the UNT field of line y. The rule is applied pixel by pixel at the same column x, so the neighbours are the same Bayer color.

- A line with U(y) = 0 is passed through unchanged, O(y) = R(y).
- For a line with U(y) = 1 we look at line y-2 (above) and line y+2 (below). Line y-2 is usable if y >= 2 and U(y-2) = 0. Line y+2 is usable if it lies in the same frame (y+2 <= H-1) and U(y+2) = 0.

.. list-table::
   :header-rows: 1
   :widths: 20 20 60

   * - y-2 usable
     - y+2 usable
     - O(y, x)
   * - yes
     - yes
     - (O(y-2, x) + R(y+2, x) + 1) >> 1, computed on 13 bits
   * - yes
     - no
     - O(y-2, x)
   * - no
     - yes
     - R(y+2, x)
   * - no
     - no
     - O(y-2, x) if y >= 2, else 0

The line above is always taken after its own concealment and the line below always raw. When line y-2 is itself untrusted it is not averaged with line y+2, but if line y+2 is not usable either, the concealed line y-2 is copied. A chain of untrusted lines therefore repeats the last usable line two above it, and a frame whose lane is untrusted throughout comes out as zeros in that lane. The frame edges need no mirroring, because a neighbour outside the frame is simply not usable.

The average rounds half up and never overflows 12 bits. Lanes of disabled exposures carry zeros at the input, and concealment keeps them at zero.

Defect correction in ``ant_dpc``
--------------------------------

Correction works on the concealed lines O of each exposure lane e with e < N, where N is the frame's CTRL.EXPN (0 counts as 1). Lanes of disabled exposures pass unchanged. Every line is corrected, concealed lines included, with the same rule. Output pixel Q(y, x) of lane e is

- M(y, x), the corrected value below, if the pixel is in the static map and CTRL.DPCS_EN is set, or if it is hot or cold and CTRL.DPCD_EN is set,
- O(y, x) otherwise.

CTRL.DPCS_EN, CTRL.DPCD_EN, CTRL.EXPN and DPC_CTRL.THRESHOLD are those of the frame's shadow bank. Detection and M always use the concealed values O, never a value corrected in this frame, so a corrected pixel does not change the result for its neighbours.

Neighbourhood
~~~~~~~~~~~~~

The neighbours of pixel (y, x) are the distinct positions at rows a, y, b and columns x-2, x, x+2, without (y, x) itself. In the middle of the frame these are eight pixels. A column outside the frame is reflected about the pixel, so column x-2 < 0 reads column x+2 and column x+2 >= W reads column x-2. The rows a (above) and b (below) are chosen per lane, from the line number and from U(y+2), the lane's UNT bit of line y+2.

.. list-table::
   :header-rows: 1
   :widths: 50 25 25

   * - line
     - a
     - b
   * - 2 <= y <= H-3, U(y+2) = 0
     - y-2
     - y+2
   * - 2 <= y <= H-3, U(y+2) = 1
     - y-2
     - y-2
   * - y = 1, U(3) = 0
     - 3
     - 3
   * - y = 1, U(3) = 1
     - 1
     - 1
   * - y = 0, U(2) = 0
     - 2
     - 2
   * - y = 0, U(2) = 1
     - 0
     - 0
   * - y = H-2
     - H-4
     - H-4
   * - y = H-1
     - H-3
     - H-3

Rows at the frame edges are reflected about the pixel like the columns, so the row above line 1 is line 3 and the row below line H-2 is line H-4. Where a reflected row or column coincides with another one, its positions count once, so the pixel has five neighbours on an edge line or column (three in a corner), and two when a and b both equal y. A position is never counted twice and the pixel is never its own neighbour, so a same-color pair on line 1, line H-2, column 1 or column W-2, or in a corner, is caught like any other. An untrusted line y+2 is never used for line y, because its concealed value needs line y+4, which the six-line window does not yet hold when line y leaves. Such a row is replaced by the row above, as if it lay outside the frame.

Rank rule
~~~~~~~~~

Let k be the number of neighbours, n0 <= n1 <= ... <= n(k-1) their values in ascending order (equal values kept), i = (k-1) >> 1 and j = k >> 1, and T = DPC_CTRL.THRESHOLD. With P = O(y, x):

- the pixel is hot if P > n(k-2) + T,
- the pixel is cold if P + T < n1,
- M(y, x) = (ni + nj + 1) >> 1, the median of the neighbours, for even k the mean of the two middle ones rounded up.

For k = 8 this is n6, n1 and (n3 + n4 + 1) >> 1. A pixel with a single neighbour (k = 1) is never hot or cold, because neither side has a second place, and its M is that neighbour. This happens on line 0 or 1 with line y+2 untrusted, in columns 0, 1, W-2 and W-1.

The sums are exact (13 bits). Because the test uses the second highest and second lowest neighbour, a pixel stays hot or cold when one of its eight neighbours is a defect too, so two adjacent same-color defects are both caught, horizontally, vertically or diagonally. A pixel cannot be hot and cold at once.

Static map
~~~~~~~~~~

The map holds up to 4096 entries (x, y), loaded through DPC_MAP_DATA while CTRL.DPCS_EN is clear in both shadow banks. One map serves every exposure. Software writes the entries in raster order (by y, then by x). Duplicates are allowed. An entry with x >= W or y >= H has no effect.

Entries are applied with a pointer, and the following rule is exact also for a map that is not in raster order. Let K be the number of entries loaded (DPC_MAP_COUNT) and E(i) = (x_i, y_i) for i < K. Neither can change while a frame with DPCS_EN set is in flight, because the map port refuses writes then. Every beat covers the four pixels x = 4j to 4j+3 of line y. At the frame's first beat the pointer i is 0. For each beat of the frame, in raster order:

- while i < K and (y_i, x_i >> 2) <= (y, j), compared as (line, beat) pairs: if (y_i, x_i >> 2) = (y, j), pixel x_i of this beat is in the map. Then i increments.

An entry that arrives behind the pointer's position is passed over without effect. An entry beyond the frame's last beat is never reached, and nor is any entry after it. With DPCS_EN clear the map is not read.

Events
~~~~~~

``dpc_ev[0]`` (EV_DPC_STATIC) pulses once for every output beat in which at least one pixel of an enabled lane is corrected because it is in the static map. ``dpc_ev[1]`` (EV_DPC_DYNAMIC) pulses once for every output beat in which at least one pixel of an enabled lane is hot or cold with CTRL.DPCD_EN set. A pixel both in the map and detected counts in both. Each pulse comes in the cycle after the beat is taken by the merge, so the counters (16-bit, saturating) count beats with a correction, not pixels.

Timing of ``ant_dpc``
---------------------

Line y leaves once raw line y+2 has been fully received, so the output lags the input by two lines. The last two lines of a frame leave as soon as the frame's last line (the one with EOF) has been received, without waiting for the next frame. Each lane keeps six lines of 12-bit pixels, one single-port bank per line with four beats per word (240 words of 192 bits). A concealed line is written back into its own bank, so it can serve as line y-2 of a later untrusted line. The unit sustains one beat per clock in both directions while W stays the same from frame to frame. When W changes between frames, either side can idle at that boundary, because the old frame's last lines and the new frame's first lines take different times to pass.

Corrected beats leave through a short pixel pipeline and an output FIFO, which add a fixed delay and change nothing else. The map is read four entries per access, and the pointer passes up to four entries per cycle while it runs ahead of the output by a few beats. A beat that passes more than four entries (duplicates, or entries outside the frame) costs one extra cycle per further group of four, which only a dense map can make visible at the output.

Delay line in ``ant_me``
------------------------

Each output beat of line y carries the merged beat of line y (``me_out_row0``), the same beat of line y+2 (``me_out_row2``), the sideband of line y, and the vector field ``me_out_mev``.

- Lines leave in input order. Line y leaves once line min(y+2, H-1) has been fully received and the vectors of its tile row are ready, so at the frame end lines H-2 and H-1 leave without waiting for the next frame.
- For y+2 <= H-1, ``me_out_row2`` is the same beat of line y+2 of the same frame. For y = H-2 and y = H-1 it is all zeros.
- ``me_out_mev`` is {mvy, mvx, use_ref}, with the vector of the beat's tile as the motion search section gives it.

The unit holds 16 lines of 20-bit pixels, line y in bank y mod 16, four beats per word (240 words of 320 bits). Line y is last read as row0 of its own output line, so line y+16 may enter the bank word by word behind that read. A word is never overwritten before it has been read, so the timing of the writes never changes what is read. Both sides sustain one beat per clock while W stays the same from frame to frame. When W changes, the output can idle at the boundary until the new frame's line 2 has arrived.

Reference decision
------------------

``ant_me`` takes exactly one decision from the reference engine per frame, on the ``ref_dec_valid`` / ``me_dec_ready`` handshake, and the decisions are used in the order they arrive, one per output frame. The decision for a frame is taken before that frame's first output beat. Its ``ref_dec_use_ref`` is placed in bit ``ANT_MEV_USE_REF`` of every beat of the frame. The first output beat of a frame waits for the decision if it has not arrived. We may take the next frame's decision as soon as the current frame's decision has been used, while the current frame is still being output.

The refine request port and the fill stream are used by the motion search only.

Reset
-----

In reset, and in the first cycle after it, ``dpc_tri_ready``, ``me_pix_ready`` and ``me_dec_ready`` are low and neither unit has a valid output. Reset empties every line buffer and forgets any decision taken. The first beat after reset must be the first beat of a frame.
