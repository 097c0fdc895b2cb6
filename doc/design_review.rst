#############
Design review
#############

This document records the faults found in the plan. Each row gives a concrete failing case, the fix that changed the plan and the test or run that covers the fix. The first two rounds hold faults found before the RTL was written, the third holds faults in the later changes to the denoiser, the search and the defect detector, and the last section holds faults that tests, proofs and readings found after the RTL was written.

The last column names these checks:

- tests of the top-level lists in ``dv/tests``, which are ``tests.txt`` and the ``area_*.txt`` lists,
- the unit testbenches of ``dv/unit`` (``unit_ing``, ``unit_me``, ``unit_ref``),
- ``denoise_psnr``, which only ``make psnr`` runs,
- ``make accuracy`` and the top-level AXI checker,
- tasks of ``make formal``, marked formal.

Results of the latest run are in the README.

First round
===========

.. list-table::
   :header-rows: 1
   :widths: 5 30 7 30 28

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR1
     - A coarse winner at mvy = -16 makes the refine read line -18, a band slot already refilled, so the vector depends on DRAM timing, and +18 waits for a slot that frees only after the refine.
     - high
     - Refine candidates outside +/-16 are never evaluated.
     - ``motion_global`` (exact +/-16 and +/-14 translations and a flat noisy scene), ``unit_me``
   * - DR2
     - After a 256 x 64 frame the sensor stops. Lines 48 to 63 stay in the delay line and the test hangs.
     - high
     - ``ant_me`` drains the last tile row by line number, and ``ant_dpc`` emits its last two lines without waiting.
     - ``sensor_stop``
   * - DR3
     - At minimum vertical blanking ``ant_me`` and ``ant_tnr`` decide reference validity at different times.
     - high
     - ``ant_ref`` alone decides per frame after the previous frame's last write response and hands the decision to ``ant_me``, which stamps it on every beat.
     - ``min_vblank``
   * - DR4
     - Single-word band and delay-line reads cannot feed the refine at one tile per 16 cycles.
     - medium
     - One band bank per slot in three word-interleaved sub-banks, delay line four beats per word.
     - ``unit_me`` checks every refine request against the rule. ``me_full_width`` (``area_me.txt``) runs W = 3840 at the 4,259-cycle line period with three exposures at full occupancy and random motion of up to 16 pixels. It checks every frame against the model, each non-zero step reaching the denoiser as a vector, POOL_FULL, LINE_DROP, FRAME_DROP and LINE_MISSING at zero, and the vector-time assertion of ``ant_me``, which requires each tile row's vectors within one line period of its last line.
   * - DR5
     - Frame n writes 256 x 64 with a 512-byte pitch and frame n+1 reads it as 512 wide.
     - medium
     - Validity records W, H, base and pitch, and any difference restarts.
     - ``geometry_change``, ``unit_ref``
   * - DR6
     - Exposure 1 loses its frame start, its lines are dropped as extras and the aligner waits forever.
     - high
     - Frame-start window of 16e+1 lines, drops at the port without a slot, missing-line backstop at exposure 0's line y+16e+2. TR1 later changed the window of exposure 2 to follow exposure 1's stagger and moved the backstop to exposure 0's line y + s_e + 2 (C0 = y + s_e + 3).
     - ``repair_lost_sof_e1``, ``repair_lost_sof_e2``, ``expn_change``, ``reset_mid_frame``, ``unit_ing``
   * - DR7
     - A frame cut at line 100 followed at once by the next frame start owes 2,060 lines while the next frame fills the pool.
     - high
     - A frame start while the previous frame is still open (its last line has not left the aligner) drops the new frame whole. At most two frames are in flight.
     - ``runt_frames``, ``unit_ing``
   * - DR8
     - A pixel saturated in every exposure computes 0 x 1/0.
     - high
     - The shortest enabled exposure's roll-off stops at a floor, and variance is clamped to one code.
     - ``ramp_full_scale``, ``saturated_single``, ``crc_short_saturated_long``
   * - DR9
     - A reset with fill bursts and half a write burst outstanding leaves old beats in flight.
     - high
     - ``rst_n`` is ARESETn, ledgers are tagged by frame, accepted bursts are completed with WSTRB zero, late responses are discarded, deadline on the last B.
     - ``reset_axi_traffic``, ``dram_stop_recover``, ``unit_ref``, top-level AXI checker
   * - DR10
     - The knee roll-off makes a noise-free ramp fall by 39 codes.
     - high
     - Clip floor at the clip level times the ratio, and a flat roll-off level near saturation that limits the per-code drop. The flat level is taken from the ratio to the shortest enabled exposure, because the ratio to the next shorter one still left one-code drops with three exposures.
     - ``ramp_full_scale``, ``make accuracy``
   * - DR11
     - 0.5% of a float64 merge at 64 codes is tighter than integer output rounding.
     - high
     - Output carries F fraction bits, accuracy is measured at F = 2, and the F = 0 limit is stated.
     - ``make accuracy``
   * - DR12
     - Concealing line y+2 needs raw y+4 while y is detected, so detection sees a flagged line.
     - medium
     - Six lines per exposure. The built window still replaces an untrusted line y+2 by line y-2 for detection instead of concealing it, which the known-issues list records.
     - ``flag_near_repair``
   * - DR13
     - At 32 lines of stagger the pool has about four spare slots.
     - medium
     - 60 slots.
     - ``max_stagger_stalls``

Second round
============

.. list-table::
   :header-rows: 1
   :widths: 5 30 7 30 28

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - SR1
     - Exposure 0 loses line 500 without a trace. Numbering by arrival shifts every later row, and two lost lines of exposure 1 at 16 lines of stagger fill the pool.
     - high
     - Exposure 0 gets a line timer with virtual line starts. Exposures 1 and 2 keep a balance of lines against exposure-0 periods, and a single line after a deficit is renumbered. Lines already declared missing are dropped at the port.
     - ``repair_lost_e0``, ``repair_lost_e1``, ``repair_two_lost_e1``, ``unit_ing``
   * - SR2
     - A CRC error on the long exposure makes the concealed long value the ghost reference, which then overrules the intact exposures.
     - high
     - The ghost reference is chosen among intact exposures while one is unsaturated. Untrusted exposures are left out of the comparison and the clip floor.
     - ``ghost_crc_long``, ``ghost_motion``
   * - SR3
     - A short line padded with zeros looks like a dark, unsaturated long exposure and wins the merge.
     - high
     - Padded lines are untrusted as well as repaired.
     - ``repair_short_long``, ``unit_ing``
   * - SR4
     - F changes from 0 to 2 with W, H, base and pitch unchanged, and the reference is blended at a quarter of its scale.
     - medium
     - Buffer validity records F.
     - ``geometry_change``, ``unit_ref``
   * - SR5
     - A frame start between two ratio writes runs a frame with half an update.
     - medium
     - A commit bit. A frame start takes the working set only after a commit, otherwise it repeats the previous frame's set.
     - ``commit_semantics``, ``ratio_mid_frame``

Third round
===========

The plan later changed in three places. The denoiser got an edge-preserving spatial kernel, the motion search a zero-vector margin, and the defect detector and the spatial kernel reflected windows. The faults below were found in those changes.

.. list-table::
   :header-rows: 1
   :widths: 5 30 7 30 28

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - RR1
     - Hot pixels at (1, 100) and (3, 100) on a flat lane. With line 3 reflected into both outer rows, the one defect fills n6 and n7, so (1, 100) is not found.
     - medium
     - Neighbours are the distinct positions (eight inside, five on an edge, three in a corner), and the rank rule uses the second highest, the second lowest and the median of those.
     - ``dpc_edge_pairs``
   * - RR2
     - With a large sigma (inverse sigma 3) and EDGE = 48, a dark tap 1,000,000 codes away is clamped to 65,535 and taken, so an edge is smeared by a quarter of full scale. The occlusion test clamps alike.
     - medium
     - The differences are 20 bits wide and the products 36 bits, split into 16x16 partial products.
     - Every denoiser test against the model. No directed test sets an inverse sigma below 4, so the clamp case itself is not run.
   * - RR3
     - A fixed margin of 64 keeps the zero vector on only 42% of flat noisy tiles at a sigma of 63 codes, because the SAD of noise grows with the noise.
     - medium
     - The margin adds the zero vector's own SAD shifted right by ME_ZERO.SHIFT (reset 2, a quarter of the SAD, after the denoising runs).
     - ``denoise_psnr`` static scenes, ``motion_global`` flat noisy scene
   * - RR4
     - With only the centre taken, w = 4 is divided through recip(0x8000) = 65532, and a full-scale pixel moves by 64 codes.
     - low
     - A power-of-two weight sum is divided by a shift.
     - ``tnr_texture_kept`` (every neighbour left out, every output pixel equal to the merged input)

Found in testing
================

These faults were found by tests and proofs after the RTL was written. They were fixed at the cause, and the specification records the rule.

.. list-table::
   :header-rows: 1
   :widths: 5 30 7 30 28

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - TR1
     - Exposure 2 loses its frame start at 6 lines of stagger. The aligner holds every line until exposure 0's line 33, and 62 lines want the 60 slots, so a good line is dropped.
     - high
     - Windows follow the stagger seen. Exposure 2 must start within 17 lines of exposure 1, and the backstop for a started exposure is y + s_e + 3.
     - ``repair_lost_sof_e2``, ``random_faults``, ``unit_ing``, formal ``ing_slots``
   * - TR2
     - A read watchdog expires in the cycle in which the fill decides its next read. The read goes out during the give-up and its data reaches the band.
     - high
     - No read is decided in a cycle with an error beat or a watchdog expiry.
     - formal ``ref_giveup``, ``unit_ref``
   * - TR3
     - A read error stops the fill while a tile row waits for reference rows, and the output hangs.
     - high
     - ``ant_ref`` sends one stop beat on the fill stream, and ``ant_me`` gives the rows that miss a line zero vectors.
     - ``unit_me``, ``unit_ref``
   * - TR4
     - The subordinate accepts AW and W but withholds every B. With 16 bursts in the write ledger no AW is decided, the write buffer fills and the output stops with no event. After a missed deadline, stale entries take the ledger's slots, so the next frame's last W beat is never sent and the decision after it never comes.
     - high
     - A full ledger with no B outside a deadline counts toward the write watchdog, and a given-up frame completes without a deadline.
     - ``fault_b_hold_mid_frame``, ``fault_b_hold_frame_end``, ``unit_ref``, formal ``ref_wdog``, checker ``ap_wr_ledger_bound``
   * - TR5
     - The subordinate holds ARREADY low while no read is outstanding. The fill's first AR waits with no count running, so the fill never fails, tile row 0 of the search waits for reference lines and the input stops with no event.
     - high
     - A cycle in which an offered AR is not accepted and no read is outstanding counts toward the read watchdog. The offered AR stays until accepted and its data is discarded.
     - ``bus_ar_never_accepted``, ``unit_ref``, formal ``ref_count`` and ``ref_giveup``, checker ``ap_rd_wdog_due``
   * - TR6
     - The subordinate raises AWREADY only after it has seen WVALID, which AXI4 allows. W beats were queued at the AW handshake, so neither handshake comes, the write watchdog gives the frame up, and the offered AW keeps the give-up pending, so every later frame restarts.
     - high
     - The W beats of a burst are queued when its AW is decided. A frame's deadline starts at the later of its last W beat and its last AW handshake.
     - ``bus_w_before_aw``, ``unit_ref``, formal ``ref_wdog``, checker ``ap_w_not_waiting``
   * - TR7
     - A read watchdog expiry lands in the cycle after a frame's decision, in which its fill starts. The decision to use the reference stands, the fill waits for the give-up with no stop beat, the output stops, and the fill reads the invalidated buffer once the withheld responses return.
     - high
     - A read error or expiry in a fill start cycle is the new frame's. A fill that uses its reference fails at line 0 with its stop beat, and the frame's buffer is not validated.
     - ``abort_fill_start``, ``unit_ref``, formal ``ref_giveup``, ``ref_stop`` and ``ref_valid_abort``, checkers ``ap_fill_stop_owed``, ``ap_ar_valid_buffer``, ``ap_no_read_tainted``
   * - TR8
     - In the mend of TR5, every AR handshake restarted the read watchdog's count. With R withheld and the subordinate taking an AR every 250 cycles, the fill failed after 4,144 cycles against a limit of 300.
     - medium
     - AR handshakes restart the count only while no read is outstanding.
     - ``bus_r_withheld``, ``unit_ref``, formal ``ref_count``, checker ``ap_rd_wdog_due``
   * - TR9
     - TNR_EDGE and TNR_OCC are 1023 on a texture whose same-colour neighbours lie more than 1023 apart on their noise scale. The edge test and the occlusion test compared the unsaturated difference, so those neighbours were left out and those pixels took the spatial path, where min(1023, nd) takes every neighbour and blends every pixel.
     - medium
     - Both compares take the difference saturated at 1023.
     - ``tnr_thresholds_1023``, cover points ``c_edge_at_clamp`` and ``c_occ_at_clamp_with_reference``
   * - TR10
     - A frame with ME_EN 0 and a reference has its only tile row done as soon as its lines are in, and its fill arrives 600 cycles later. The search cleared its count of reference rows at the frame's last tile row, so the late fill counted for the next frame, whose tile row was searched on the binned rows of the frame before.
     - high
     - The count of reference rows and the fill-stopped flag are cleared at the next decision handshake, which follows the last fill beat of the frame before and precedes the new frame's fill.
     - ``me_late_fill``, ``unit_me``
   * - TR11
     - A line of 1,024 beats or more ends with TLAST, as two lines merged by a lost TLAST at W = 2048 do. The port formed the end beat's total in 10 bits, so it wrapped to 0 and the line was tagged short, padded and untrusted, instead of long and truncated.
     - medium
     - The end beat's total has 11 bits.
     - ``repair_long_lines``, ``unit_ing``
   * - TR12
     - Tile row 0 waits for its reference lines. The fill fails with an error beat one cycle after the beat that completes line 31. The stop beat set the fill-stopped flag three cycles before the binned row of lines 28 to 31 reached the row count, so the row started with its reference incomplete and got zero vectors, although every line it needs had arrived.
     - medium
     - The stop beat passes through as many stages as the binning before it counts.
     - ``me_fill_stop_race``, ``unit_me``, checker ``a_zero_line_missing``
   * - TR13
     - Exposure 2, at staggers 2 and 5 and H = 32, loses lines 29 and 30 and sends line 31 on time. The line takes index 29, which the backstop has declared missing, so it is dropped at the port, and the next period renumbers it to 31. The specification declared only the skipped indices missing, so line 31 had no line and no rule declaring it missing while the frame already owed nothing, and the frame's EV_LINE_MISSING count was not decided. The RTL declares it missing at the renumbering; the top-level model waited for line 31's backstop, one period later, and would have dropped a frame starting in between.
     - low
     - A renumbered line that was dropped at the port has its new number declared missing as well. The top-level model follows.
     - ``ing_renumber_dropped``, ``unit_ing``
