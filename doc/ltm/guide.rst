Quads, luma and log2
--------------------

Every pair beat carries two Bayer quads. Pixel i of a beat is lane i, bits 20i+19 to 20i of the pixel word. Lanes 0 and 1 form quad 0 and lanes 2 and 3 form quad 1. The top pixels of a quad come from the even line of the pair (``pix_top`` of the pair beat) and the bottom pixels from the odd line (``pix_bot``). Beat b of line pair k holds quads j = 2b and j = 2b + 1 of that pair.

Inside a quad the four positions are numbered 0 top left, 1 top right, 2 bottom left and 3 bottom right. CTRL.CFA gives the position c of R, B sits at position 3 - c, and the two remaining positions are the greens Gr and Gb. Which green is which does not matter, because the luma uses their sum.

Luma
~~~~

The luma of a quad is an integer in 1/256 code steps:

.. code-block:: text

    G     = (Gr + Gb) >> 1
    Y_fix = cR * R + cG * G + cB * B

cR, cG and cB are the 9-bit coefficients of LUMA_RB and LUMA_G. Y_fix is exact and below 2^31 for every input, so it needs no clamp. With cR + cG + cB = 256, a flat quad of value p gives Y_fix = 256 p.

Log2
~~~~

L is the log2 of the luma in stops, in unsigned Q5.8 (13 bits), computed as log2(Y_fix) - 8:

- If Y_fix < 256, L = 0.
- Otherwise let e be the position of the leading one of Y_fix (8 to 30) and let m be the 30-bit mantissa below it, m = (Y_fix << (30 - e)) mod 2^30.
- The segment index is i = m >> 25 (5 bits) and the interpolation fraction is t = (m >> 13) mod 4096 (12 bits). The 13 low bits of m are dropped.
- The table has 33 entries, T[i] = floor(4096 log2(1 + i/32) + 0.5) for i = 0 to 32, so T[0] = 0 and T[32] = 4096.
- The interpolated value is X = 4096 T[i] + (T[i+1] - T[i]) * t, in 1/2^24 stop.
- The fraction is F = (X + 2^15) >> 16, which rounds X to 8 fraction bits, half up. F runs from 0 to 256.
- L = 256 (e - 8) + F. A fraction of 256 carries into the integer part, so L stays exact.

The same X also gives the fine log2 Lf in unsigned Q5.10 (15 bits), which only the map uses:

- Ff = (X + 2^13) >> 14, from 0 to 1024, and Lf = 1024 (e - 8) + Ff.
- If Y_fix < 256, Lf = 0.

Lf is rounded from X on its own, so it is not always 4 L. The splat and the slice coordinates use L, and the map's exponent path uses Lf.

L and Lf are non-decreasing in Y_fix. Against float64, |L / 256 - log2(Y_fix / 256)| < 0.5464 / 256 stop and |Lf / 1024 - log2(Y_fix / 256)| < 0.172 / 256 stop for every Y_fix from 256 to 2^31 - 1, which meets the target of 1/256 stop. The bounds are taken over every 17-bit mantissa prefix at both ends of its interval, and the worst segment is i = 1 for both.

Pixel log2
~~~~~~~~~~

The map needs the log2 of each pixel p of ``pix_top``. It is the fine log2 Lf above applied to Y_fix = 256 p, in Q5.10, so a pixel of code 0 or 1 gives 0, and a flat quad of value p has Lf equal to the pixel log2 of each of its pixels. The pixel log2 is taken on pair beats (the even line) and on odd beats (the odd line) alike.

Parameters
~~~~~~~~~~

CTRL.CFA, cR, cG and cB come from the shadow bank of the beat's frame parity.

Splat
-----

Every frame splats its quads into a grid of vertex cells, whatever its mode, and every line pair of the frame takes part, including repaired and generated lines. S, Bw, Lfloor, W and H come from the shadow bank of the beat's frame parity.

Vertices
~~~~~~~~

A frame of W x H pixels has nx = floor((W - 1) / S) + 2 vertex columns and ny = floor((H - 1) / S) + 2 vertex rows, with vertex (u, v) at pixel (u S, v S). The quad j of line pair k sits at (x, y) = (2j, 2k) and goes to its nearest vertex:

.. code-block:: text

    u = (x + S/2) >> log2(S)
    v = (y + S/2) >> log2(S)

A tie goes to the higher vertex. Every quad lies between vertices 0 and nx - 1 across and 0 and ny - 1 down, and vertex row ny - 1 or column nx - 1 may collect no quad.

Intensity bin
~~~~~~~~~~~~~

Bw is 64, 128, 256 or 512 in Q5.8 units for CTRL.BW of 0 to 3. With the signed difference d = L - Lfloor:

.. code-block:: text

    bin = clamp(floor((d + Bw/2) / Bw), 0, 15)

The floor rounds toward minus infinity, so a quad below Lfloor goes to bin 0 and a tie between two bins goes to the higher one.

Sums and counts
~~~~~~~~~~~~~~~

Each quad adds its L to the sum and 1 to the count of its vertex (u, v) and bin. A vertex cell holds at most 64 x 64 quads, so the 25-bit sum and the 13-bit count never wrap, and they are kept exact.

- The sums and counts of a frame contain the quads of that frame alone. Nothing from an earlier frame, or from before a reset, is ever added in.
- Every vertex row from 0 to ny - 1 is handed to the grid build, in order, including a row that collected no quad. A vertex or bin that collected no quad reads as sum 0 and count 0.
