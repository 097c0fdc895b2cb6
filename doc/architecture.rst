############
Architecture
############

Anteater-ISP merges three staggered exposures of a 12-bit Bayer sensor into 20-bit linear raw and then removes temporal noise with a recursive filter whose reference frame lives in DRAM. One clock domain runs the whole block at 575 MHz (1.739 ns), and every unit moves four pixels per clock. We assume that any input line can be broken and that any reference frame can be lost, so the geometry of the output never depends on what arrives and the reference is thrown away whenever we cannot vouch for it.

.. code-block:: text

    s_axis 48b --> ant_ing --> ant_dpc --> ant_mrg --> ant_me -----------> ant_tnr --> m_axis 80b
    (no ready)     60-slot     3 lanes,    4 lanes,    16-line delay,      blend or       |
                   pool,       6-line      noise-      decision,           5x5 spatial    | output pixels
                   aligner,    windows,    model       (search)            fallback       v
                   repair      conceal     weights        ^                   ^        ant_ref --> m_axi 256b
                                                          |  decision,        | MC     band, compand,
                                                          +--(fill, refine)---+ reads  ping-pong, errors
    APB --> ant_csr: working set, commit, shadow banks, tables, defect map, counters, interrupt

Budgets
=======

.. list-table::
   :header-rows: 1

   * - Item
     - Figure
   * - Clock
     - 575 MHz, one domain, ``rst_n`` asserted asynchronously and released through a two-flop synchronizer
   * - Frame
     - W and H multiples of 16, W up to 3840 and H up to 2160
   * - Line period at 3840 x 2160, 60 fps, 2,250 total lines
     - 4,259 cycles
   * - Input per line period
     - 3 exposures x 960 beats = 2,880 beats, 68% of the cycles
   * - Output per line period
     - 960 beats of four 20-bit pixels
   * - DRAM per line period
     - 240 write beats and 240 read beats of 256 bits
   * - Pipeline rule
     - a stage holds at most one 16x16 multiply or one 32-bit add (1.5 ns and 1.1 ns at the slow corner)
   * - Output format
     - 20-bit linear on the long-exposure scale with F fraction bits, F from 0 to 2 per frame, so the exposure-ratio product must fit in 2^(8-F)
   * - Frames in flight
     - two at most

Units pass beats on valid/ready handshakes. A beat carries four pixels and a sideband defined once in ``ant_sideband.vh`` (frame and line markers, frame parity, line number, per-exposure repaired and untrusted tags, and a frame fault flag on the last beat). Wider multiplies are split into 16x16 partial products over several stages.

Units
=====

.. list-table::
   :header-rows: 1

   * - Unit
     - Input
     - Output
     - State
   * - ``ant_ing``
     - sensor beats
     - aligned triples of three 48-bit beats
     - line pool, per-exposure line counters and loss detection, slot table, line and frame timers
   * - ``ant_dpc``
     - triples
     - triples with untrusted lines concealed (and defects corrected)
     - six-line window per exposure, defect map
   * - ``ant_mrg``
     - triples
     - four 20-bit merged pixels
     - pipeline and noise table
   * - ``ant_me``
     - merged beats, fill stream from ``ant_ref``
     - line y with line y+2, tile vector, reference decision
     - 16-line delay line (binned luma and vectors with the search)
   * - ``ant_tnr``
     - ``ant_me`` beats, MC reference pixels
     - output beats to ``m_axis`` and ``ant_ref``
     - two history lines, sigma and alpha tables
   * - ``ant_ref``
     - output beats, MC and refine requests
     - AXI4 traffic, reference pixels, fill stream, decisions
     - 50-slot band, two-line write buffer, ledgers, buffer validity
   * - ``ant_csr``
     - APB, events
     - configuration banks, table and map writes, interrupt
     - working and active sets, shadow banks, counters

Memories
========

Every large array sits behind one of two RAM wrappers. All but one are single-port SRAMs behind ``ant_ram_sp``. The ``ant_ref`` write buffer is a two-port RAM behind ``ant_ram_1r1w``, with one write port and one read port. Where a single port must serve a write and reads of the same beat, the RAM is four beats wide and the accesses take turns.

.. list-table::
   :header-rows: 1

   * - Unit
     - Contents
     - Size
   * - ``ant_ing``
     - 60 line slots of W/4 x 48 bits, one bank per slot
     - 2.76 Mbit
   * - ``ant_dpc``
     - 6 lines per exposure of 12-bit pixels
     - 0.83 Mbit
   * - ``ant_dpc``
     - defect map, 4,096 raster-ordered entries
     - 0.10 Mbit
   * - ``ant_me``
     - delay line, 16 lines of 20-bit pixels, one bank per line
     - 1.23 Mbit
   * - ``ant_me``
     - binned luma, 16 reference rows, one bank per row
     - 0.25 Mbit
   * - ``ant_me``
     - binned luma, current tile row
     - 0.06 Mbit
   * - ``ant_me``
     - line partial sums for binning, three per stream
     - 0.10 Mbit
   * - ``ant_me``
     - tile vectors, two tile rows of W/16 tiles, a pair of tiles per word
     - 5.8 kbit
   * - ``ant_tnr``
     - 2 history lines of 20-bit pixels
     - 0.15 Mbit
   * - ``ant_ref``
     - band, 50 slots of W/16 x 256 bits, one bank per slot
     - 3.07 Mbit
   * - ``ant_ref``
     - write buffer, 2 lines, two-port
     - 0.12 Mbit

The tile vectors sit in one single-port RAM of 240 x 24 bits with a pair of tiles per word. The even tile waits in a register for its partner, a word is written only in the delay line's write turn, and a read of the word still waiting takes the waiting copy, so the vectors are ready in the same cycle as they were from flops.

The band's 50 slots are built as five copies of ``ant_ref_band_group``, each holding ten slots and returning its share of both read selects as partial words. Every group holds its own copy of the band request registers (write slots, sub-bank, address and fill data, both read slot selects and the base word) and its own read-select flops, so each RAM pin is driven from flops of the group and no group input reaches a macro pin. ``ant_ref_band`` decodes the next-state slot numbers that the fill, MC and refine paths hand over and keeps the OR of the groups ahead of the word-order flops. The five copies of the 256-bit fill data cost 1,280 flops. The refine port's 48 pixels are built as six copies of ``ant_ref_rf_group``, each holding the mirroring, the offset pipeline and the output select of eight pixels, with the index of its first pixel as an input. Every copy is the same module, so a layout can place each group as one block.

The coarse search's nine candidate datapaths are built as three copies of ``ant_me_coarse_group``. Each copy takes window rows 0 to 3 of six columns and the current block and returns the sums of absolute differences of three candidates at stage 5. The refine's differences and row sums are built as two copies of ``ant_me_refine_group``, one per current-line parity, each holding its current lines, every other selected column and the sums up to stage 6. ``ant_me_refine`` keeps the line buffer, the pair sum, the accumulators, the margin and the pick.

Each of the three line-buffer lanes of ``ant_dpc`` drives its RAM pins from its own flops. A lane holds its slice of the pending write word and its own copies of the turn and issue registers of ``ant_dpc`` (run flag, phase, pending write, issue bank and word, lines done ahead, queue count, stage valids and the last-line flags), and derives both fires from them, so its input ports reach flop D pins only. The copies must follow the same rule as the unit's, and the checker compares every lane's fires with the unit's.

The pool needs 60 slots. At the largest stagger of 16 and 32 lines it holds 51 lines in steady state, and at most 54 while a line of exposure 2 that came one period late is still leaving as its next line starts. The 6 slots left over are two line periods of input, so the output may be held for up to two line periods without a pool drop.

For block layout only, the define ``ANT_REDUCED`` builds the same RTL with a maximum stagger of 6 lines and 30 slots, 24 for the deepest pool and the same 6 left over, which halves the aligner's selects and the pool's macros. The top-level testbench runs a short list in that configuration (``make test-reduced``).

Ingress
=======

Exposure 0 is the time base. Its accepted frame start opens a frame. Exposure 1 may start at most 16 exposure-0 lines after it, and exposure 2 at most 16 lines after exposure 1, or 32 after exposure 0 when exposure 1 has not started. Lines are numbered per exposure. Once an exposure has started with stagger s_e, its line y is declared missing at the latest when exposure 0 starts line y + s_e + 2, which leaves the line one period to come late. A line that cannot belong to the open frame is dropped at the port without taking a slot. Every other line takes a slot, is padded or truncated to W/4 beats and carries its tags.

A line that disappears without a trace is the case that breaks counters in most pipelines. We track it by time. A line timer on exposure 0 makes a virtual line start when exposure 0 misses a line, and exposures 1 and 2 are expected once per exposure-0 period, so a period with no line followed by a period with a single line marks the lost one. A late line is the other case, and it shows as two lines in the following period. A line already declared missing is dropped at the port, so a stale line never holds a slot.

The aligner releases line y of all enabled exposures together once each is complete or declared missing. It never waits on a line that can no longer arrive. A frame start of exposure 0 while the previous frame is still open (its last line has not left the aligner) drops the whole new frame, which keeps at most two frames in flight and turns a runt frame into one dropped frame rather than a broken one.

Padded lines are untrusted as well as repaired. Zero padding looks like a dark, unsaturated exposure with the lowest variance, so it would otherwise win the merge.

Concealment and merge
=====================

``ant_dpc`` replaces an untrusted or missing line with the mean of the same-color lines two above and two below, using only the intact ones. Concealed lines keep their tags so that ``ant_mrg`` can leave them out. The six-line window exists because detection must see concealed neighbours only.

``ant_mrg`` subtracts the black level, scales each exposure to the long-exposure scale and weights it by a saturation-aware roll-off over the shot-plus-read variance R^2 (a P + b). The shortest enabled exposure's roll-off stops at a floor, so the sum of weights is never zero, and a clipped longer exposure floors the merged value at its clip level times its ratio. Reciprocals are a table seed plus one Newton step.

Delay line, decision and blend
==============================

``ant_me`` holds one tile row so that a tile row's vectors exist before ``ant_tnr`` sees its first line. It forwards line y together with line y+2. The search favours the zero vector: another candidate must beat its SAD by a fixed margin plus a share of that SAD, because on a static noisy scene a search that follows the noise misaligns the reference at every edge. The spatial fallback uses a same-color kernel, so line y+1 carries no sample it needs, and line y-2 comes from the two history lines in ``ant_tnr``.

``ant_ref`` alone decides, per frame, whether the frame runs with its reference. The decision waits for the previous frame's last write response or its deadline, and goes to ``ant_me`` on a handshake before the frame's first output beat. ``ant_me`` stamps it on every beat of the frame, which brings it to ``ant_tnr`` in step with the pixels without a second handshake.

``ant_tnr`` normalizes the difference to the reference by 1/sigma from a table indexed by the current level, blends with an alpha from a table that never exceeds the recursion cap, and takes a same-color 3x3 kernel over the 5x5 window when the difference exceeds the occlusion threshold or there is no valid reference. The kernel leaves out every neighbour that lies further than a programmable number of sigmas from the centre and divides by the weight it kept, through the merge's table-plus-Newton reciprocal. A linear kernel lost up to 25 dB in a textured moving region, because it averaged the texture away wherever occlusion sent pixels to the spatial path. Taps outside the frame are reflected about the pixel, in the denoiser as in the defect detector, so a pixel is never its own neighbour.

Reference
=========

Two frame buffers are used in turn by frame parity. A frame writes one and reads the other. Pixels are stored as 16-bit companded codes, exact below 2^14 with 8,192 codes per octave above. A buffer becomes valid only when a whole clean frame was written with every response OKAY, and it records W, H, base, pitch and the output scale F. Any difference from the reading frame restarts the reference, because stored pixels on another scale look like valid but wrong history.

Reads fill a band of 50 line slots as far ahead as free slots allow. Read faults are tied to addresses, so the outcome is predictable. After a read error no further read is issued in that frame, and pixels from the first tile row whose window holds the failing line take the spatial path. Bursts in flight are tracked in in-order ledgers tagged with their frame. An accepted write burst always gets all its beats, with WSTRB zero for dropped data, and late responses of an abandoned frame are taken and discarded.

Registers
=========

A frame uses a coherent register set. Software writes the working set and then sets COMMAND.commit. The next exposure-0 frame start copies the working set into the shadow bank of that frame's parity, and without a commit it copies the set the previous frame used. Each unit latches its frame's bank at its own frame start. The commit bit exists because auto-exposure changes ratios, gains and tables in several writes, and a frame start between two of them would otherwise run a frame with half an update.
