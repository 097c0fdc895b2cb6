Slice and output map
--------------------

Every pair beat takes a base level B for each of its two quads from the active grid, and every output pixel is then formed from B, the quad's fine log2 Lf and the pixel's own log2. All values below are integers. L and Lfloor are unsigned Q5.8 (13 bits, 256 units per stop), and Lf, log2 p and B are unsigned Q5.10 (15 bits, 1024 units per stop), as given in the guide section, and G[vx][vy][z] is the 13-bit value of intensity vertex z of spatial vertex (vx, vy) of the active grid, as given in the grid section. In a grid word, vertex z sits in bits 13z+12 to 13z. We write ``a >> n`` for the floor of a / 2^n, also for negative a, and ``a mod 2^n`` for a - ((a >> n) << n). Each frame uses the shadow bank of its own parity (LOCAL, S, BW, LFLOOR, DETAIL and CURVE_BANK).

Slice
~~~~~

The quads of pair beat b of line pair k are quad 2b and quad 2b+1 at positions (x, y) = (4b, 2k) and (4b + 2, 2k). With s = log2 S (5, 6 or 7) and w = log2 Bw in Q5.8 units (6, 7, 8 or 9 for CTRL.BW of 0, 1, 2 or 3), the coordinates and weights of a quad are:

.. list-table::
   :header-rows: 1
   :widths: 20 50 30

   * - Axis
     - Lower vertex and weight
     - Weight range
   * - x
     - vx0 = x >> s, wx = (x mod 2^s) << (8 - s)
     - 0 to 254, in 1/256
   * - y
     - vy0 = y >> s, wy = (y mod 2^s) << (8 - s)
     - 0 to 254, in 1/256
   * - z
     - t = L - Lfloor. If t < 0, then z0 = 0 and wz = 0. Otherwise z0 = t >> w and wz = (t mod 2^w) << (9 - w), and if z0 >= 15, then z0 = 15 and wz = 0.
     - 0 to 511, in 1/512

The upper vertices are vx0 + 1, vy0 + 1 and z1 = min(z0 + 1, 15). Because every axis has floor((N - 1) / S) + 2 vertices, vx0 + 1 and vy0 + 1 always exist for x <= W - 2 and y <= H - 2, so no spatial clamp is applied.

The coordinates use L in Q5.8. The interpolation runs along z first, then x, then y, with four fraction bits kept beyond Q5.8 in between (Q5.12), and B is rounded to Q5.10:

1. For each of the four spatial vertices (vx, vy) with vx in {vx0, vx0 + 1} and vy in {vy0, vy0 + 1}, with a = G[vx][vy][z0] and c = G[vx][vy][z1]:
   Vz(vx, vy) = (512 a + wz (c - a) + 16) >> 5.
2. For each vy: Vx(vy) = (256 Vz(vx0, vy) + wx (Vz(vx0 + 1, vy) - Vz(vx0, vy)) + 128) >> 8.
3. B = (256 Vx(vy0) + wy (Vx(vy0 + 1) - Vx(vy0)) + 512) >> 10.

Every step rounds half up and stays between its two end points, so Vz and Vx lie in 0 to 131,056 and B in 0 to 32,764.

B = Lf exactly, with no grid read, in every quad of a frame in global mode (CTRL.LOCAL = 0) and of a frame that has no valid active grid (see Grid ownership).

Curve and detail
~~~~~~~~~~~~~~~~

C[i] is entry i (0 to 80, unsigned Q4.8) of the curve bank selected by the frame's CTRL.CURVE_BANK, read from the curve table when the quad passes. The index and fraction are i = B >> 8 and f = B mod 256. If i >= 80 (B of 20 stops or more), then i = 80 and f = 0, and C[81] is not used. The detail gain is k = min(DETAIL, 256) in 1/64 steps.

out_log = (256 C[i] + f (C[i+1] - C[i]) + k (Lf - B) + 32) >> 6

out_log is a signed Q.10 value in 1/1024 stop, rounded half up once from 1/65536 stop. The curve alone is curve(B) = 4 C[i] + ((f (C[i+1] - C[i]) + 32) >> 6), which is out_log for k = 0 or B = Lf. The quad's log gain is then

d = clamp(out_log - Lf, -32768, 32767),

a 16-bit signed Q5.10 value. The clamp never changes an output pixel, because every d outside it gives an exponent below -256 or above 3071 (see below).

Output pixels
~~~~~~~~~~~~~

A pair beat emits the even line. Output lane n (bits 12n+11 to 12n) of the beat comes from input lane n of the even line, pixel p, which belongs to quad 2b + (n >> 1). Its exponent is

e = (d + log2 p + 2) >> 2,

with d of that quad and log2 p taken by the same fine log2 as Lf (the guide section), so a pixel of code 0 or 1 has log2 p = 0. The sum is rounded once, half up, from Q.10 to the Q.8 of e. The pair beat stores d of both of its quads for the odd line.

An odd beat b emits the odd line of the same line pair. It uses the d stored by pair beat b of that line pair, with quad 2b + (n >> 1) for lane n, and the log2 of its own odd-line pixel. No B, L or curve entry of the odd beat enters its output.

The output code is out = exp2(e), with e a signed Q.8 value:

- e < -256 gives 0.
- e >= 3072 gives 4095.
- Otherwise, with n = e >> 8 (from -1 to 11) and f = e mod 256, out = (T[f] + 2^(14 - n)) >> (15 - n).

The fraction table has 256 entries, T[f] = floor(2^(15 + f/256) + 1/2), from T[0] = 32768 to T[255] = 65359. The last case never exceeds 4085, so no other clamp is needed.

Notes
~~~~~

- A flat quad (four equal pixels) in global mode has log2 p = Lf and B = Lf, so e = (curve(Lf) + 2) >> 2 and the output is exp2 of the curve exactly.
- With a non-decreasing curve, curve(B) is non-decreasing in B, because 4 C[i] + ((255 (C[i+1] - C[i]) + 32) >> 6) never exceeds 4 C[i+1]. exp2(e) is non-decreasing in e, because T increases with f and exp2 at the top of one octave, (T[255] + 2^(14 - n)) >> (15 - n), never exceeds exp2 at the bottom of the next, (65536 + 2^(14 - n)) >> (15 - n). The rounding of e is non-decreasing too. A noise-free ramp of flat quads in global mode therefore gives a non-decreasing output.
- A pixel of code 0, including every pixel of a repaired or generated zero beat, is treated like a pixel of code 1. It gives exp2(d), for example 1 for a flat zero quad in global mode with the reset curve, where curve(0) = 0.
- The relative error of T is below 2^-15, so every output stays within half a code plus 0.002 % of round(2^(e/256)).
