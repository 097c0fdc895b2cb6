Line concealment and delay line
===============================

Two line-buffer units sit between the aligner and the denoiser. The defect corrector (``ant_dpc``) replaces untrusted and missing lines of each exposure with same-color neighbours before the merge. The motion estimator (``ant_me``) delays the merged stream so that the denoiser sees every line together with the same-color line two below it. In this build ``ant_dpc`` conceals lines only, and ``ant_me`` runs with zero vectors. Both keep the stream's order and geometry, and what they output does not depend on the timing of their inputs or outputs.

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

Timing of ``ant_dpc``
---------------------

Line y leaves once raw line y+2 has been fully received, so the output lags the input by two lines. The last two lines of a frame leave as soon as the frame's last line (the one with EOF) has been received, without waiting for the next frame. Each lane keeps six lines of 12-bit pixels, one single-port bank per line with four beats per word (240 words of 192 bits). A concealed line is written back into its own bank, so it can serve as line y-2 of a later untrusted line. The unit sustains one beat per clock in both directions while W stays the same from frame to frame. When W changes between frames, either side can idle at that boundary, because the old frame's last lines and the new frame's first lines take different times to pass.

In this build no pixel is corrected from the static defect map or by the dynamic detector, so both ``dpc_ev`` events stay at 0. The defect map bus is accepted and has no effect on the output.

Delay line in ``ant_me``
------------------------

Each output beat of line y carries the merged beat of line y (``me_out_row0``), the same beat of line y+2 (``me_out_row2``), the sideband of line y, and the vector field ``me_out_mev``.

- Lines leave in input order. Line y leaves once line min(y+2, H-1) has been fully received, so at the frame end lines H-2 and H-1 leave without waiting for the next frame.
- For y+2 <= H-1, ``me_out_row2`` is the same beat of line y+2 of the same frame. For y = H-2 and y = H-1 it is all zeros.
- ``me_out_mev`` is {mvy, mvx, use_ref} with mvy = mvx = 0 on every beat in this build.

The unit holds 16 lines of 20-bit pixels, line y in bank y mod 16, four beats per word (240 words of 320 bits). Line y is last read as row0 of its own output line, so line y+16 may enter the bank word by word behind that read. A word is never overwritten before it has been read, so the timing of the writes never changes what is read. Both sides sustain one beat per clock while W stays the same from frame to frame. When W changes, the output can idle at the boundary until the new frame's line 2 has arrived.

Reference decision
------------------

``ant_me`` takes exactly one decision from the reference engine per frame, on the ``ref_dec_valid`` / ``me_dec_ready`` handshake, and the decisions are used in the order they arrive, one per output frame. The decision for a frame is taken before that frame's first output beat. Its ``ref_dec_use_ref`` is placed in bit ``ANT_MEV_USE_REF`` of every beat of the frame. The first output beat of a frame waits for the decision if it has not arrived. We may take the next frame's decision as soon as the current frame's decision has been used, while the current frame is still being output.

The refine request port (``me_rf_req_valid``) stays low with its other fields at 0, and the binned reference fill stream is ignored, because the search is not part of this build.

Reset
-----

In reset, and in the first cycle after it, ``dpc_tri_ready``, ``me_pix_ready`` and ``me_dec_ready`` are low and neither unit has a valid output. Reset empties every line buffer and forgets any decision taken. The first beat after reset must be the first beat of a frame.
