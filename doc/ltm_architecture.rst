###############################
Local tone mapper architecture
###############################

The local tone mapper compresses 20-bit linear Bayer raw to 12-bit raw with a local tone curve taken from a bilateral grid of the scene's log luminance. A frame's grid is built while the frame streams through and is applied to the next frame, so the block needs no frame buffer and no DRAM. One clock domain runs the whole block at 575 MHz (1.739 ns), four pixels per clock.

.. code-block:: text

    s_axis 80b --> ant_ltm_in --> ant_ltm_guide --+--> ant_ltm_splat --> ant_ltm_grid --+ (frame n builds)
    (tready)       repair, line    quad luma,     |                      blur, normalize,|
                   pair buffer     log2           |                      temporal, grids | (frame n-1 applies)
                                                  +--> ant_ltm_slice <-------------------+
                                                            | trilinear base B
                                                            v
                                                       ant_ltm_map --> m_axis 48b
                                                       curve, detail, exp2, FIFO
    APB --> ant_ltm_csr: working set, commit, shadow banks, curve table, counters, interrupt

Budgets
=======

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Figure
   * - Clock
     - 575 MHz, one domain, ``rst_n`` active low and asynchronous, release synchronized in the top
   * - Frame
     - W a multiple of 16 from 256 to 3840, H even from 64 to 2160
   * - Rate
     - one beat of four pixels per clock with no blanking between lines
   * - Pipeline stage
     - at most one 16x16 multiply or one 32-bit add
   * - Grid
     - vertices every S pixels (S of 32, 64 or 128), at most 64 x 40 spatial vertices, 16 intensity vertices
   * - Log format
     - unsigned Q5.8 log2 in 13 bits, log2 of a value below 1 taken as 0, and unsigned Q5.10 in 15 bits on the map's exponent path

Line pairs
==========

The input unit stores each even line in one half of a two-line buffer. While the odd line below it arrives, every odd beat is sent down the pipeline together with the stored even beat of the same index as a *pair beat*. A pair beat carries two Bayer quads, feeds the splat and the slicer, and emits the even line. Once the odd line is complete, the input unit reads it back out of the other half as *odd beats*, which emit the odd line with the values the map stored for its quads during the pair pass. The odd readout overlaps the arrival of the next even line, so each output line costs one pipeline beat and the rate stays at one beat per clock.

Units and interfaces
====================

Units pass beats on a valid strobe. The pipeline from ``ant_ltm_guide`` to the output FIFO has a fixed latency and never stalls. The input unit starts a beat only when ``ant_ltm_map`` grants a credit, which it does while the FIFO count plus the beats in flight stays below the FIFO depth.

Every beat carries the sideband of ``ant_ltm_defs.vh`` (first and last beat of the frame, first and last beat of the output line, beat kind, frame parity, repaired line, frame fault on the last beat, output line number, beat index and the carried TUSER bits). Each unit selects the shadow bank of a beat by its parity.

.. list-table::
   :header-rows: 1
   :widths: 16 42 42

   * - Unit
     - Inputs
     - Outputs
   * - ``ant_ltm_in``
     - ``s_axis_*``, the committed set and its EN from ``ant_ltm_csr``, ``ltm_map_credit``
     - ``s_axis_tready``; ``ltm_in_valid``, ``ltm_in_sb``, ``ltm_in_pix_top`` (even line of a pair beat, odd line of an odd beat), ``ltm_in_pix_bot`` (odd line of a pair beat, zero otherwise); ``ltm_in_open`` and ``ltm_in_open_par`` when a frame opens; ``ltm_in_frame_open``; ``ltm_in_extra`` per extra beat; ``ltm_in_ev`` event pulses
   * - ``ant_ltm_guide``
     - the input stream, both shadow banks
     - the stream delayed, ``ltm_guide_l`` (L of both quads of a pair beat), ``ltm_guide_lf`` (the same in Q5.10), ``ltm_guide_lp`` (Q5.10 log2 of each pixel of ``pix_top``)
   * - ``ant_ltm_splat``
     - the guide stream, both shadow banks; read requests and slot releases from ``ant_ltm_grid``
     - ``ltm_splat_row_done`` with the vertex row, its slot and the frame parity; ``ltm_splat_frame_done`` after the last row; read data of the row accumulators at a fixed latency
   * - ``ant_ltm_grid``
     - splat rows, ``ltm_in_extra``, the slicer's frame marker and reads, both shadow banks
     - active grid words to the slicer at a fixed latency; ``ltm_grid_valid`` for the frame at the slicer; ``ltm_grid_drop``; read requests and slot releases to the splat
   * - ``ant_ltm_slice``
     - the guide stream, active grid words, ``ltm_grid_valid``, both shadow banks
     - the stream delayed with ``ltm_slice_b`` (B of both quads, Q5.10), ``ltm_slice_l`` carrying the Q5.10 L; the frame marker and grid reads to ``ant_ltm_grid``
   * - ``ant_ltm_map``
     - the slice stream, both shadow banks, the curve table
     - ``m_axis_*``, ``ltm_map_credit``, ``ltm_map_frame_done``
   * - ``ant_ltm_csr``
     - APB, event pulses, ``ltm_in_open``, ``ltm_in_frame_open``, ``ltm_grid_valid``
     - both shadow banks, the committed set, the curve table, ``irq``

Memories
========

Every array over 4,096 bits is a single-port SRAM behind the ``ant_ram_sp`` wrapper.

.. list-table::
   :header-rows: 1
   :widths: 18 52 30

   * - Unit
     - Contents
     - Size
   * - ``ant_ltm_in``
     - two lines of W/4 x 80 bits
     - 153,600 bits
   * - ``ant_ltm_map``
     - out_log - L of one odd line, W/2 quads of 16 bits
     - 30,720 bits
   * - ``ant_ltm_splat``
     - sums and counts of four vertex rows, 64 vertices of 16 bins of 38 bits
     - 155,648 bits
   * - ``ant_ltm_grid``
     - two grids of 64 x 40 words of 16 x 13 bits, each in an even-row and an odd-row bank
     - 1,064,960 bits

- The slicer reads one word from each parity bank of the active grid once per vertex column, at most once every S/4 beats. The grid builder reads the active grid for temporal smoothing in the other cycles and writes the build grid, whose banks the slicer never reads.
- The splat keeps the vertex column it is filling in registers and adds it into its row accumulator when the column changes. The first flush into a row slot after reset or after the grid builder freed it writes instead of adding.
- A grid bank is stored as seven 30-bit parts, which the RAM wrapper places in 35 macros of 256x32 per bank. Each bank registers its own enable, address and write data, so no request net reaches the macros of all four banks. A splat slot is stored as two 256-bit parts and one 96-bit part, in two 64x256 and four 64x25 macros. Whole words would take 200 macros of 64x21 per grid bank and 29 per slot.

Frame sequence
==============

- The last line of frame n can still be leaving when frame n+1 arrives, so every beat carries its frame's parity and each unit uses the shadow bank of that parity. A buffered line keeps the W of its frame.
- Frame n builds a grid while the active grid, from an earlier frame, is read by the slicer. The swap or the invalidation takes effect when frame n+1's first pair beat reaches the slicer.
- At most two frames are in flight, one leaving and one arriving, so two shadow banks suffice.

Design decisions
================

- The architecture allowed a late grid to miss its swap and be counted. The grid builder finalizes the last vertex rows of a frame before the earliest possible first pair beat of the next frame, which comes at least W/4 beats after the last pair beat, so the late case cannot arise and the counter is not built. A checker assertion holds the property.
