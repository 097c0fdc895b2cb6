Grid build
----------

Every frame builds a grid from the sums and counts of its own quads, whether or not it is in local mode. The grid has nx x ny spatial vertices with nx = floor((W - 1) / S) + 2 and ny = floor((H - 1) / S) + 2, and 16 intensity vertices (bins) at each spatial vertex. Vertex (i, j, b) sits at x = iS, y = jS and at the log value Lfloor + b Bw. Every vertex row 0 to ny - 1 is built, also the rows that collected no quad.

W, H, S, Lfloor, Bw and RATE are those of the frame whose quads build the grid. We write Bw in Q5.8 steps, so Bw is 64, 128, 256 or 512 for CTRL.BW 0 to 3.

Inputs
~~~~~~

For every vertex the splat delivers Sum(i, j, b), the sum of L over the quads it assigned to that vertex (25 bits), and Cnt(i, j, b), their number (13 bits). A vertex that was assigned no quad has Sum = Cnt = 0. Because every L is at most 8191, Sum <= 8191 Cnt at every vertex.

Blur
~~~~

Sums and counts pass the same three [1 2 1] filters, one along the bins, one along x and one along y. A neighbour outside the grid (b < 0, b > 15, i < 0, i >= nx, j < 0 or j >= ny) counts as zero, so a vertex on an edge sees the weights [2 1] along that axis. For the sums:

- P(i, j, b) = Sum(i, j, b - 1) + 2 Sum(i, j, b) + Sum(i, j, b + 1)
- Q(i, j, b) = P(i - 1, j, b) + 2 P(i, j, b) + P(i + 1, j, b)
- BS(i, j, b) = Q(i, j - 1, b) + 2 Q(i, j, b) + Q(i, j + 1, b)

The counts give BC(i, j, b) in the same way. The filters are exact integer sums without rounding, so their order does not change the result. BS fits in 31 bits and BC in 19 bits, and BS <= 8191 BC still holds.

Normalization
~~~~~~~~~~~~~

A vertex with BC > 0 takes the quotient rounded to nearest with ties upwards:

  Bn = min(floor((2 BS + BC) / (2 BC)), 8191)

The error of Bn against the float64 quotient BS / BC is at most 0.5 in the last place (1/512 stop). The clamp never acts on sums and counts that come from the splat.

A vertex with BC = 0 takes the log value of its own intensity position:

  Bn = min(Lfloor + b Bw, 8191)

The hardware reaches the exact quotient without a divider. The description below is not needed to model the grid, since the rounded quotient above is its result for every BC from 1 to 2^19 - 1 and every BS from 0 to 8191 BC.

- The count is normalized, s = 18 - floor(log2 BC), m = BC << s (2^18 <= m < 2^19), and the sum is shifted alike, n = BS << s (n < 2^32).
- A table of 128 entries of 16 bits is indexed by the seven bits below the leading one of m, k = (m >> 11) mod 128. Entry k is T(k) = floor((2^25 + 257 + 2k) / (514 + 4k)), the reciprocal of the midpoint of its interval rounded to nearest, from 32832 to 65281.
- The Newton step forms t = (m >> 3) T(k) and f = (2^32 - t) >> 16, the factor 2 - m y0 of y1 = y0 (2 - m y0).
- The first quotient is q0 = (n >> 16) T(k), in parallel with t, and the estimate is qa = (((q0 >> 16) f) >> 17). It lies within one of floor(BS / BC).
- The remainder r = BS - qa BC selects the result, Bn = qa - 1 + [2r >= -BC] + [2r >= BC] + [2r >= 3 BC], which equals the rounded quotient whenever the estimate is within one.

The error terms of the estimate (truncated count and sum, the seed, the truncated Newton factor and the final shift) add up to less than one. The table generator (``ant_ltm_grid_recip_table.py --check``) also runs these steps in integers against the rounded quotient, for every count at 51 sums near the ends and the middle of its range and for 10^8 random pairs, and finds no difference.

Temporal smoothing
~~~~~~~~~~~~~~~~~~

Let P(i, j, b) be the vertex of the grid that is active during the building frame, and r = min(RATE, 256). If that grid is valid for the building frame (see Grid ownership), the vertex written is

  B = P + ((r (Bn - P) + 128) >> 8)

where >> is an arithmetic shift, so the term is floor((r (Bn - P) + 128) / 256). Otherwise B = Bn. B always lies between P and Bn, so it fits in 13 bits without a clamp. RATE 256 or above gives B = Bn, and RATE 0 keeps P.

Swap and validity
~~~~~~~~~~~~~~~~~

The rules of Grid ownership apply at the cycle in which the first pair beat of a frame reaches the slicer. We add these details:

- The grid of frame n has a fault if its last beat carries the frame fault bit or an EXTRA_BEAT is counted between its line H-1 and the next frame start.
- The first frame after reset has no previous grid, so it runs without a valid grid and raises no GRID_DROP.
- Every slicer read from the first pair beat of frame n+1 on sees the grid decided for frame n+1. The grid that stops being active becomes the build grid of frame n+1.

Completion bound
~~~~~~~~~~~~~~~~

The builder finalizes vertex row j as soon as the splat reports row j + 1, and row ny - 1 as soon as the splat reports it. It handles one spatial vertex with all 16 bins per cycle and spends nx + 1 cycles on a row. Quad row H - 2 falls into vertex row jl = floor((H - 2 + S/2) / S), so rows jl - 1 to ny - 1 remain when the splat reports row jl at the end of the frame. These are three rows when (H - 2) mod S < S/2 and two otherwise.

The grid is complete at most 3 (nx + 1) + 18 + Ls + R cycles after the splat reports row jl. Ls is the read latency of the splat's row slots (one cycle), and R counts the cycles in which the slicer reads the active grid within that window while temporal smoothing is on, because the builder gives way to those reads. The slicer reads only on pair beats, so R is zero at the end of a frame.

The first pair beat of frame n+1 reaches the slicer at least W/4 + 1 cycles after the last pair beat of frame n, since the W/4 odd beats of line H-1 come in between. The tightest legal case is W = 256 with S = 32 and nx = 9, where the grid is complete 49 cycles after the splat reports row jl, against 65 cycles available. The grid of frame n is therefore complete before frame n+1 starts at the slicer, for every legal geometry and any vertical blanking including none, as long as the splat reports row jl within 16 cycles of the last pair beat at the slicer. The unit testbench runs every frame with that report 6 cycles after the last pair beat and the next frame start W/4 + 1 cycles after it, and three frames of every seed take W = 256, H = 80 and S = 32 with no blanking. With the report moved to 16 cycles those frames still pass when the slicer does not read at the frame end, and at 17 cycles the checker flags the late grid.
