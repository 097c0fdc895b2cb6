Motion estimator
================

The motion estimator in ``ant_me`` finds one vector per 16x16 tile of the merged frame, which the denoiser uses to fetch its reference pixels. We search in two steps. A coarse search compares binned green luma over +/-16 pixels at 4-pixel steps, and a refine compares the full-resolution green samples at 2-pixel steps around the coarse winner. Vectors are even, so a reference pixel always has the color of the current pixel. The delay line that carries the merged stream to ``ant_tnr`` is described with the concealment unit. This note gives what the search computes and when a line may leave.

Notation
--------

W and H are the frame's width and height, both multiples of 16, and Wb = W/4, Hb = H/4. A tile (tx, ty) covers columns 16tx to 16tx+15 and lines 16ty to 16ty+15, for tx = 0 to W/16-1 and ty = 0 to H/16-1. Tile row ty is the set of tiles with that ty.

- C(y, x) is the current frame's merged pixel, companded to 16 bits by the rule in the reference engine's note.
- R(y, x) is the reference frame as the previous frame stored it in DRAM, the same 16-bit codes. We read it only through ``ant_ref``, as the fill stream and the refine port deliver it.
- Green sites are the pixels with y + x odd, that is odd columns of even lines and even columns of odd lines. We assume this CFA phase (RGGB or BGGR).
- All sums are exact unsigned integers, and \|a - b\| is the absolute difference.

Mirroring
---------

A coordinate k outside 0 to N-1 is mirrored about the edge, k < 0 gives -k and k >= N gives 2N-2-k. A coordinate still outside after one mirror (only possible with N = 4 or N = 16 and the largest vectors) is mirrored once more. We write this M_N(k). Full-resolution lines use N = H and columns N = W, so an even vector keeps the color. Binned rows use N = Hb and binned columns N = Wb.

Luma and binning
----------------

For the binned block (u, v), u = 0 to Hb-1 and v = 0 to Wb-1, covering lines 4u to 4u+3 and columns 4v to 4v+3:

- The quad luma of each 2x2 quad is the sum of its two green codes, 17 bits.
- The block sum S is the sum of the four quad lumas of the block, that is of its eight green codes, 19 bits.
- The binned value is B = S >> 3 (truncating), 16 bits.

Bc(u, v) is the binned value of the current frame, Br(u, v) that of the reference frame, both with the same rule. We bin the current frame from the merged stream as it enters, and the reference from the fill stream.

Coarse search
-------------

Tile (tx, ty) holds the 16 blocks u = 4ty + a, v = 4tx + b with a, b = 0 to 3. For each of the 81 candidates (dx, dy) with dx, dy in {-16, -12, ..., 16}:

  SADc(dx, dy) = sum over a, b of \|Bc(4ty+a, 4tx+b) - Br(M_Hb(4ty+a+dy/4), M_Wb(4tx+b+dx/4))\|

SADc has 20 bits. The coarse winner (cx, cy) is the candidate with the smallest SADc under the ordering below.

Refine
------

The refine candidates are (cx + ex, cy + ey) with ex, ey in {-2, 0, 2}. A candidate with \|cx + ex\| > 16 or \|cy + ey\| > 16 is not evaluated, because the reference band holds no line beyond +/-16, so there are 4, 6 or 9 candidates. For each candidate (dx, dy):

  SADr(dx, dy) = sum over the 128 green sites (y, x) of the tile of \|C(y, x) - R(M_H(y+dy), M_W(x+dx))\|

SADr has 23 bits. The tile's vector (mvx, mvy) is the candidate with the smallest SADr under the ordering below. The coarse winner is one of the refine candidates, so the vector always lies within 2 pixels of it in each direction and within +/-16.

Order of candidates
-------------------

Before ranking, the zero candidate is given a head start that grows with its own SAD, because the SAD of noise grows with the noise. With S = ME_ZERO.SHIFT of the frame, let rel(v) = v >> S for S > 0 and rel(v) = 0 for S = 0. In the coarse search SADc(0, 0) is replaced by max(0, SADc(0, 0) - rel(SADc(0, 0)) - ZC), and in the refine, when (0, 0) is a candidate, SADr(0, 0) is replaced by max(0, SADr(0, 0) - rel(SADr(0, 0)) - ZR), with ZC = ME_ZERO.COARSE and ZR = ME_ZERO.REFINE. The zero vector therefore stands unless another candidate beats it by the margin, so noise alone rarely moves a static scene's vectors. The replaced value is used only for the ranking. Once the coarse winner is not zero, the zero vector is no longer a refine candidate.

Both searches rank candidates by, in turn:

#. the smaller SAD,
#. the smaller L1 magnitude \|dx\| + \|dy\|,
#. raster order, the smaller dy first and then the smaller dx.

So every candidate has its own rank and the winner is unique. A flat scene, where every SAD is equal, gives the zero vector.

Which reference lines are used
------------------------------

Tile row ty uses reference lines M_H(y) for y from 16ty-16 to 16ty+31 and nothing else, which are lines the band holds when the row is searched. The refine reads them through the refine port, two lines per request, at columns 16tx-16 to 16tx+31 (``me_rf_req_x`` = 16tx-16, ``ant_ref`` mirrors the columns). For coarse winner cy it asks for the 20 lines 16ty+cy-2+j, j = 0 to 19, in pairs (j = 2m, 2m+1 for request m = 0 to 9). A line below 16ty-16 or above 16ty+31 is clamped to that range before we mirror it. Such a line only feeds candidates that are not evaluated, so its data never reaches a vector.

The vectors therefore depend only on the current frame and the reference frame in DRAM, never on DRAM timing, stalls or the order in which the two streams arrive.

Restarted reference and ME_EN
-----------------------------

Every vector of a frame is zero, and we issue no refine request in that frame, when any of these holds:

- the frame's decision from ``ant_ref`` has ``use_ref`` = 0 (no fill stream arrives then),
- CTRL.ME_EN of the frame is 0.

ME_EN, ME_ZERO, W and H come from the shadow bank of the frame's parity, latched at the first beat of the frame on the merged input, like the other units do.

If the fill of a frame stops before its last line (a read error or read give-up in ``ant_ref``), every tile row that needs a reference line that never arrived gets zero vectors and no refine. The denoiser takes the spatial path for exactly those rows, so these vectors never change the output.

Timing
------

- A line y leaves ``ant_me`` once line min(y+2, H-1) has been fully received and tile row y >> 4 has its vectors.
- A tile row's search starts once its last line (16ty+15) has been received, the frame's decision has been taken, and the reference lines up to min(16ty+31, H-1) have arrived on the fill stream (only with ``use_ref`` = 1 and ME_EN = 1).
- The lines and the stop beat that count are those of the frame's own fill, received from the cycle in which its decision is taken, so a fill or stop beat of the frame before never counts.
- The coarse search and the refine each take one tile per 16 cycles, so a row of W/16 tiles is done about W + 70 cycles after it starts.
- MC reads of ``ant_tnr`` have priority on the band, so a refine request may slip. The row then takes longer, but its vectors do not change.
- Each frame waits, before its first tile row is searched, for ``ant_ref``'s decision for that frame.

A tile row's vectors are ready within one line period of the cycle in which its last line (16ty+15) is accepted at the input, provided the search can start at that cycle. That is the case when the frame's decision has been taken (for tile row 0 it is held by ``ant_me``) and either the reference lines up to min(16ty+31, H-1) have been binned from the fill stream, or the row needs no reference because ``use_ref`` = 0, ME_EN = 0 or the fill has stopped. At 3840 x 2160 and 60 fps the line period is 4,259 cycles at 575 MHz, against about 3,910 cycles for the search, so about 350 cycles are left for refine requests that slip behind MC reads. A row that waits for its decision or for reference lines has no such bound. Its lines stay in the delay line, so the input stalls until the vectors are ready.

Output field
------------

Each output beat carries ``me_out_mev`` = {mvy, mvx, use_ref} (``ANT_MEV_*``), with mvx and mvy the signed 6-bit vector of the beat's tile, even, from -16 to 16. The denoiser reads the reference pixel at (x + mvx, y + mvy).

Sizes
-----

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Store
     - Size
   * - Reference binned rows, 16 rows of Wb values, one bank per row
     - 16 x 240 x 64 bits (0.25 Mbit)
   * - Current binned rows of the tile row
     - 4 x 240 x 64 bits (0.06 Mbit)
   * - Line partial sums for binning, three per stream
     - 2 x 3 x 240 x 68 bits (0.10 Mbit)
   * - Vector table, two tile rows
     - 2 x 240 x 12 bits

The refine takes the current green samples of a tile from the delay line, four lines per cycle, while the tile row waits there for its vectors.
