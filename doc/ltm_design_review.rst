###############################
Local tone mapper design review
###############################

This document records the faults found in the tone mapper's plan before any RTL was written, and the faults that integration found between its units. Each row gives a concrete failing case, the fix and the check that covers it. Tests are those of ``dv/ltm/tests`` (``tests.txt`` and the ``area_*.txt`` lists), ``make ltm-accuracy`` runs the Python checks, and formal marks a task of ``make ltm-formal``.

Plan review
===========

.. list-table::
   :header-rows: 1
   :widths: 5 30 7 30 28

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - LR1
     - Frame n at W = 3840 with curve bank 0 is still leaving when frame n+1 commits W = 1920 and bank 1. The readout ends frame n's last line after 480 beats, and its last quads use the new bank and B = L.
     - high
     - Every beat carries its frame's parity, each unit uses the shadow bank of that parity, every buffered line keeps its W, and grid swaps act when the frame marker reaches the slicer.
     - ``ltm_area_lr1``, ``ltm_b2b_change``
   * - LR2
     - The output is held off for 30,000 cycles under a 20,000-cycle timeout, which closes the frame and zeroes the rest. A frame kept open after line H-1 times out in every vertical blanking, so no grid is ever applied.
     - high
     - The timeout counts only cycles that are ready with no beat offered and stops after line H-1. The frame then waits complete for the next start, and beats before it are extra.
     - ``ltm_area_lr2``, ``ltm_long_stall``, formal ``ltm_in_tout``
   * - LR3
     - A reset at line 900 leaves partial sums of vertex rows 12 to 14. Frame 0 flushes row 0 by read, add and write into one of those slots, and its grid becomes active for frame 1.
     - high
     - The first flush into a freed or reset slot writes instead of adding.
     - ``ltm_area_lr3``, ``ltm_reset_mid_frame``, every test from random RAM contents
   * - LR4
     - At 1920 x 1080 with S = 128 the splat reaches vertex row 8, and the last quad row is sliced between rows 8 and 9. Row 9 holds an older grid or unknown values.
     - high
     - Each axis has floor((N - 1) / S) + 2 vertices, and every row is finalized, also rows that collected no quad.
     - ``ltm_area_lr4``, ``ltm_sizes``
   * - LR5
     - With the curve L/2 + 2 near 2^19.5 codes the output rises from 3,444 to 3,453 within one L step and falls to 3,449 at the next, where the gain drops by 1/512 stop.
     - medium
     - Each pixel's own log2 enters the exponent, out = 2^(out_log - Lf + log2 p), with Lf and log2 p the same Q5.10 log2, which gives exactly 2^curve(Lf) for a flat quad.
     - ``ltm_area_lr5``, ``ltm_global_ramp``, ``make ltm-accuracy`` (ramp)

Integration
===========

.. list-table::
   :header-rows: 1
   :widths: 5 30 7 30 28

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - LI1
     - Any clean stream in local mode. The splat packs each bin as count above sum, the grid read it as sum above count, so every blurred vertex was wrong and the grid checker stopped the run.
     - high
     - The grid reads the splat's layout, which the splat's port comment states.
     - ``ltm_clean_local``, ``ltm_temporal``, grid checker ``a_splat_data_bounded``
   * - LI2
     - Any frame. The splat raises its frame end in the cycle of its last row report, while the grid compared its row count before counting that row, so every grid was marked faulted and never applied.
     - high
     - The grid counts the last row before it compares.
     - ``ltm_clean_local``, grid checker ``a_frame_done_rows``

Found in testing
================

.. list-table::
   :header-rows: 1
   :widths: 5 30 7 30 28

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - LT1
     - W = 256, output ready in 30% of cycles. Line 10 arrives with 64 beats and no TLAST, then 8 more. The line counter already holds the odd line 11, so the ready asks for the odd line's output credit, and ``s_axis_tready`` stays low for tens of cycles while beats that enter nothing are offered.
     - medium
     - The ready does not ask for output room while the excess beats of a long line are dropped.
     - ``ltm_long_ready_even``, ``ltm_long_ready_random``, the ready monitor of every test, unit test ``long_line_no_room``, checker ``a_ready_while_dropping``, formal ``ltm_in_tout``
