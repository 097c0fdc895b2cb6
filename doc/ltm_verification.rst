####################################
Local tone mapper verification plan
####################################

We verify ``ant_ltm_top`` at its ports against one transaction-level model written in SystemVerilog classes from the specification (the interface, register, guide, grid build and map sections). The model and the tests were written without reading the RTL. Where the two disagree, the specification decides which one is fixed. A float64 implementation of the same algorithm in Python holds the model to the accuracy targets, and SymbiYosys proves the input unit's geometry and the output FIFO's credit bound.

Model
=====

The model (``dv/ltm/model``, package ``ant_ltm_model_pkg``) follows the block beat by beat, not cycle by cycle. It is fed every accepted input beat, every cycle that counts toward the frame timeout and every APB access, and it predicts each output beat in order, the registers, the counters and the interrupt.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Class
     - Contents
   * - ``ant_ltm_model``
     - Frame handling and repair, line pairs, pair and odd beats, grid ownership at each frame open
   * - ``ant_ltm_model_csr``
     - Working and committed sets, the legality check of a commit, shadow banks, curve banks, events, counters and interrupt
   * - ``ant_ltm_math``
     - Luma, the log2 table and interpolation, nearest-vertex splat, curve and detail, the 2^x table
   * - ``ant_ltm_splat``, ``ant_ltm_build``, ``ant_ltm_grid``
     - Exact sums and counts, the three [1 2 1] passes, the rounded quotient, empty vertices, temporal smoothing and the trilinear slice

The model takes the rounded quotient directly. ``ant_ltm_build_check`` runs the reciprocal table and Newton step of the grid build section on 400,000 quotients and checks that they equal it (test ``ltm_model_arith``).

Testbench
=========

The testbench (``dv/ltm/tb``) is plain classes run in Verilator, with every bound checker of ``dv/ltm/checkers`` compiled in and assertions on.

- ``ant_ltm_stream`` plays frames on ``s_axis`` with gaps, short, long, cut and timed-out lines, extra beats after line H-1 and beats outside a frame.
- ``ant_ltm_sink`` drives ``m_axis_tready`` always high, at random per cycle, or high with long stalls.
- ``ant_ltm_apb`` runs APB accesses, and can start one in the first cycle after a reset.
- ``ant_ltm_env`` samples every port at each edge, feeds the model only what the block took, compares every output beat and APB read with it, and checks that the ports are quiet in reset and in the first cycle after it. Watchdogs end a run with no output progress, an input stuck not ready with the output ready, or an APB access without ``pready``.
- A ready monitor flags every cycle after the reset release in which ``s_axis_tready`` is low in none of the cases of the Back-pressure list. Two of those cases cannot be seen at the ports, room in the output pipeline and the read-out of the odd line before, so any low cycle during an odd line that is not yet complete passes. The end of generated beats cannot be seen either, so a repair passes from the cycle after its cause until the ready first rises again.
- ``ant_ltm_geometry_monitor`` counts the lines and beats of every output frame from the ports alone against the W and H the frame opened with, checks the frame-start bit and TLAST, and keeps the output pixels for tests that look at them.

Every test runs from random initial state (``--x-initial unique`` and ``+verilator+rand+reset+2``), so the RAMs start with random contents. A run is reproduced by its test name and seed.

Tests
=====

``make ltm-test`` runs the list ``dv/ltm/tests/tests.txt`` and the lists ``dv/ltm/tests/area_*.txt``, ``area_cov.txt`` among them. Tests that fail for a reason that is known stand in ``dv/ltm/tests/known_failing.txt``.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Test
     - What it shows
   * - ``ltm_model_arith``
     - The reciprocal table and Newton step equal the rounded quotient.
   * - ``ltm_apb_regs``
     - Reset values, field masks, PSLVERR cases, refused commits, W1C and counter clearing.
   * - ``ltm_clean_global``, ``ltm_clean_local``
     - Clean frames in each mode, bit for bit.
   * - ``ltm_temporal``
     - A moving scene with temporal smoothing in every frame after the first.
   * - ``ltm_backpressure``
     - Random output back-pressure and input gaps, nothing lost or duplicated.
   * - ``ltm_b2b_change``, ``ltm_area_lr1``
     - LR1. Back-to-back frames with zero vertical blanking under output stalls, each frame committed while the one before it streams, changing W (down and up), H, S, CFA phase, curve bank and Lfloor. ``ltm_area_lr1`` changes one setting per frame and checks that a W, H, S or Lfloor change leaves no valid grid while a CFA or bank change keeps the previous frame's grid.
   * - ``ltm_long_stall``, ``ltm_area_lr2``
     - LR2. Output stalls of 2,000 to 5,500 cycles at the first, an odd, the second last and the last line against a timeout of 300 or 500 cycles, vertical blanking of ten timeouts, and no TIMEOUT. ``ltm_area_lr2`` then sends one whole extra line after line H-1 and checks that this frame's grid is never applied and the grid before it stays.
   * - ``ltm_reset_mid_frame``, ``ltm_area_lr3``
     - LR3. A reset inside a line while the splat holds open vertex rows, then two clean frames, the second applying the first one's grid and matching the model.
   * - ``ltm_sizes``, ``ltm_area_lr4``
     - LR4. Widths and heights that are not multiples of S on both axes at every S, with the last quad row in the lower and the upper half of its cell, and 63 vertices across at S = 32, each applying its own grid in the next frame.
   * - ``ltm_area_lr5``
     - LR5. A noise-free ramp of flat quads, 3,840 wide, in global mode with the reset curve and the curve L/2 + 2, dense at 2^19.5. Every quad is flat at the output and no quad is below the one before it.
   * - ``ltm_throughput_4k``
     - W = 3840 with back-to-back lines and the output always ready, ``s_axis_tready`` never low.
   * - ``ltm_reset_stall``, ``ltm_area_reset_apb``
     - Reset under an output stall or under traffic. In ``ltm_area_reset_apb`` the stream keeps offering beats through the reset, a write starts in the first cycle after the release and is read back, and the interrupted frame's tail arrives as beats outside a frame.
   * - ``ltm_fault_*``, ``ltm_area_fault_*``
     - One test per fault of the error table (short, long, cut, timeout, extra, outside). The faulted frame follows two clean frames under random back-pressure. Every output frame has its declared size, the output matches the model, the frame after the fault keeps the last clean grid, the next one applies its own again, GRID_DROP is counted once, and the watchdogs show nothing hangs.
   * - ``ltm_long_ready_even``, ``ltm_long_ready_odd``, ``ltm_long_ready_last``, ``ltm_long_ready_stall``, ``ltm_long_ready_random``
     - Long lines on even lines, odd lines, the last line and at random, with 1 to 80 excess beats, under a random output that is ready 15 to 60% of cycles or stalled for 3,000 cycles at the first excess beat. Every excess beat is taken in the cycle it is first offered, and LONG_LINE and EXTRA_BEAT match the lines sent.
   * - ``ltm_fault_gaps``, ``ltm_random_faults``
     - Random input gaps and random faults over ten frames.
   * - ``ltm_area_random_start``
     - Settings drawn per seed (size, S, Bw, CFA, Lfloor, k, rate, mode, back-pressure) right after reset from random initial state.
   * - ``ltm_cov_smooth_stall``
     - Temporal smoothing at the widest grid at S = 32 (2016 x 66) and at other sizes, with zero blanking, input gaps and output back-pressure, in groups of three frames of one geometry so that every frame after the first smooths.
   * - ``ltm_mutant_clamp_low``
     - Black quads beside full-scale ones with LFLOOR above every L, a zero curve and k = 256, so that the quads near the edge take a base level of many stops and their log gain reaches the lower clamp. Their output is 0.
   * - ``ltm_scene_file``
     - Runs a scene file of the accuracy scripts through the block (``+SCENE=``), bit for bit against the model. It runs from ``make ltm-accuracy``.

Cover points
============

``dv/ltm/checkers/ant_ltm_cover_checker.sv`` is bound to ``ant_ltm_top``. It reads the ports and four sideband strobes of the top (``ltm_in_open``, ``ltm_in_frame_open``, ``ltm_in_ev``, ``ltm_grid_valid`` and ``ltm_grid_drop``), and follows the committed CTRL, FRAME_SIZE, FRAME_TIMEOUT and LFLOOR by watching APB writes.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Cover point
     - Hit when
   * - ``cover_lr1_zero_blanking``
     - a frame start is taken in the cycle after a line's last beat, with the output stalled
   * - ``cover_lr1_width`` to ``cover_lr1_lfloor``
     - a frame opens with another W, H, S, CFA, curve bank or Lfloor than the frame before it, while that frame is still leaving
   * - ``cover_lr2_stall_over_timeout``
     - the output stalls for longer than the frame timeout while a frame is open
   * - ``cover_lr2_blanking_over_timeout``
     - a frame starts after more idle cycles than the timeout with no frame open
   * - ``cover_lr2_extra_line_end``, ``cover_lr2_extra_then_drop``
     - an extra beat carries TLAST, and GRID_DROP follows extra beats
   * - ``cover_lr3_reset_in_frame``, ``cover_lr3_grid_after_reset``
     - reset is asserted while a frame is open, and the second frame after a reset has a valid grid
   * - ``cover_apb_after_reset``, ``cover_stream_after_reset``
     - an APB access or an input beat is offered within three cycles of the reset release
   * - ``cover_lr4_s32``, ``cover_lr4_s64``, ``cover_lr4_s128``
     - a frame opens whose W and H are both not multiples of its S
   * - ``cover_lr5_global_full_width``
     - a frame opens in global mode at W = 3840
   * - ``cover_fault_*``, ``cover_grid_drop``
     - each input fault event, and GRID_DROP
   * - ``cover_grid_back_after_drop``
     - the second frame after a GRID_DROP has a valid grid

Accuracy against float64
========================

``make ltm-accuracy`` builds ``dv/ltm/accuracy/ant_ltm_harness.sv``, which runs the class model alone on a scene file and writes L and B of every quad and every output pixel. ``dv/ltm/accuracy/ltm_accuracy.py`` generates the scenes (``ltm_scenes.py``), runs the harness, computes the same frames in float64 (``ltm_float.py``) and then runs every scene through the RTL testbench (``ltm_scene_file``). ``make ltm-accuracy-model`` does the same without the RTL runs. Each check prints its pass and fail counts, and the target fails on any miss and on any scene that cannot run.

The same scripts hold a fixed-point reading of the arithmetic sections (``ltm_fixed.py``), written apart from the model, and compare the model's L, B and output codes with it exactly. This finds a model error that stays inside the float64 bounds.

The float64 algorithm takes the luma as the specification defines it, which is an exact integer, and then uses exact log2, the nearest-vertex splat with bins from the float L, the three [1 2 1] passes, the exact quotient, the empty-vertex value, temporal smoothing with r / 256, trilinear interpolation with bins clamped to 0 to 15, the linearly interpolated curve, the detail gain k / 64 and exact 2^x with rounding to nearest. Grid ownership follows the same rules.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Scene
     - Contents
   * - ``hdr_s64``, ``hdr_s32_curve``, ``hdr_s128_detail``
     - Four or three frames of a 13-stop gradient, an edge 8 stops high that moves 3 pixels a frame, a dark and a bright patch and a full-range ramp, with shot and read noise and colour gains, local mode. The settings vary S, Bw, Lfloor, CFA phase, luma coefficients, k up to 4, the rate and the curve.
   * - ``dark_random``
     - Noisy codes below 64, then pixels log-uniform over 20 stops with 2% zeros
   * - ``global_hdr``
     - The HDR and random frames in global mode
   * - ``ramp_global``
     - 61,440 flat quads at 3840 x 64, non-decreasing from code 0 to full scale, dense at 2^19.5, with the reset curve, L/2 + 2, a random rising curve and an S-curve
   * - ``halo_s32`` to ``halo_s128``
     - Two flat regions 10 and 18 stops, with colour gains, an edge across or down at a position that is not a multiple of S, three frames in local mode

.. list-table::
   :header-rows: 1
   :widths: 30 35 35

   * - Check
     - Bound
     - Result (seed 7)
   * - L against float64
     - 1/256 stop
     - 1,494,016 quads, worst 0.544/256 stop
   * - Output against float64
     - 2% or one code, whichever is larger
     - 5,976,064 pixels, all within. The worst is one code (11 against 10.00), and the pixel of ``hdr_s128_detail`` (k = 4) that was 96 against 94.0 with a Q5.8 exponent path is now 95.
   * - Global ramp
     - non-decreasing
     - 245,756 steps, 4,864 rises, no fall
   * - Halo
     - 5% beyond S from the edge
     - 1,064,960 pixels, worst deviation 0.0%
   * - Model against fixed-point
     - equal
     - 8,964,096 values of L, B and output, all equal

With the exponent path in Q5.8, the detail term at k = 4 multiplied the error of L by five, and one pixel of ``hdr_s128_detail`` came out at 96 against 94.0 (2.13%). The exponent path now carries L, the pixel log2 and B in Q5.10 (see the guide and map sections), which brings every pixel within the bound. The halo bound needs both levels inside the grid's intensity range, Lfloor to Lfloor + 15 Bw, or at least in bins that are not neighbours. With Bw of 1/4 stop and Lfloor 0, levels of 10 and 18 stops both fall into bin 15, the spatial blur mixes them, and outputs beyond S from the edge deviate by up to 36.6%. The script prints this case and does not count it as a check. Within the halo scenes the deviation is zero even within S of the edge, because the two regions lie 8 bins apart and the blur mixes only neighbouring bins. B differs from float64 by up to 11.5/256 stop where a quad's fixed-point and float64 L fall into different bins of a sparse vertex, which the blur does not hide.

Results
=======

The accuracy figures above come from ``make ltm-accuracy-model`` and do not depend on the RTL. ``make ltm-accuracy`` also runs every scene through the RTL and compares it with the model bit for bit. The results of the whole test list are in the README, from the run of ``make ltm-coverage`` in CI.

Integration found two faults between the splat and the grid builder, the word layout of a bin and the count of reported rows at the frame end (rows LI1 and LI2 of the design review). With them every frame raised GRID_DROP and no grid was ever applied. Both were fixed in the grid builder.

Coverage
========

``make ltm-coverage`` builds the testbench once with Verilator line and user coverage, runs every test and seed of the ``ltm-test`` list once and merges the data with ``verilator_coverage``. The testbench and the model get no points. ``scripts/ltm_coverage_report.py`` counts the lines and branches of ``rtl/`` per unit. A file ``ant_ltm_<unit>_*.v`` counts in its unit, and a module of ``rtl/common`` counts in the unit whose instance holds it. As in the Anteater flow, a line point is a block, a case item or a leg of an if chain, and a branch point is either leg of any other ``if`` or ``?:``. Toggle and expression coverage are not measured.

The target fails when a unit is below 90% of its own lines or branches, when a run fails or writes no data and the test is not in the known-issues list, when a cover point is never hit and ``dv/ltm/coverage_waivers.txt`` gives no reason for it, and when a waived line is hit after all. It prints the figures, every cover point with its count and the number of checks passed and failed. Two exclusions stand in the ``[lines]`` section:

- the constant functions of ``ant_ram_sp`` that pick a macro at elaboration, which Verilator counts but never runs
- the loop body of ``ant_ltm_grid`` for a splat read latency above one, which runs no pass because the top sets the latency to one

The figures below come from ``make ltm-coverage`` in the CI run given in the README, on the 80 runs of the lists ``tests.txt`` and ``area_*.txt``, all of which passed.

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - Unit
     - Lines
     - Branches
   * - ``ant_ltm_in``
     - 100.0% (23/23)
     - 100.0% (92/92)
   * - ``ant_ltm_guide``
     - 100.0% (50/50)
     - 100.0% (12/12)
   * - ``ant_ltm_splat``
     - 100.0% (29/29)
     - 100.0% (70/70)
   * - ``ant_ltm_grid``
     - 98.1% (52/53)
     - 100.0% (78/78)
   * - ``ant_ltm_slice``
     - 100.0% (57/57)
     - 100.0% (38/38)
   * - ``ant_ltm_map``
     - 100.0% (37/37)
     - 100.0% (34/34)
   * - ``ant_ltm_csr``
     - 100.0% (15/15)
     - 100.0% (72/72)
   * - ``ant_ltm_top``
     - 100.0% (1/1)
     - 100.0% (2/2)

The one line never reached is the clamp of a negative rounded quotient in ``ant_ltm_grid_div``. It is counted as missed, not excluded.

All cover points but ``c_smooth_stall`` of the grid builder's checker are hit. ``c_smooth_stall`` (a slicer read in the cycle after a smoothing read of the grid builder) cannot be hit: the builder's steps for a vertex row follow the row's last pair beat and run while the odd line is read out, when the slicer reads nothing. ``ltm_cov_smooth_stall`` aims at it with the widest grid at S = 32 (2016 x 66), zero blanking, input gaps and output back-pressure, and a monitor in a scratch build found the closest slicer read 32 cycles after a smoothing read. It is waived in ``dv/ltm/coverage_waivers.txt`` with that reason.

Formal
======

SymbiYosys proofs of the input unit's repaired geometry, frame timeout bound and progress, and of the output FIFO's credit bound, sit in ``formal/ltm`` at small sizes. Their properties are also written as concurrent SVA in the units' checkers, which every simulation runs. ``make ltm-formal`` runs the six tasks, and the README gives their results.

Mutants
=======

``dv/mutants/ltm_mutants.tsv`` holds the tone mapper's one-line RTL faults. ``make ltm-mutants`` runs them with ``scripts/mutants.py`` under the rules of the main block's table (see its verification plan), which allow two waived rows. A row names the test that kills it (``ltm-mutant-test``), an x-propagation proof of a reset value (``xprop:`` with its harness in ``dv/mutants``) or a waiver with its reason. Before any mutant is built, every test is looked up in the unmutated build (``make ltm-mutant-lookup``) and every harness in the committed tree. A row whose check is not found fails as ``no-such-test``, and a failed test counts as a kill only when its log shows that the test started. The README gives the results.

Not covered
===========

- Cover points are written as ``cover property`` and are counted only by ``make ltm-coverage``. ``make ltm-test`` does not report them.
- Frames above 640 x 256 run only in ``ltm_throughput_4k``, ``ltm_area_lr5``, ``ltm_area_lr4`` (1968 wide), the accuracy ramp and the halo scenes at S = 128 (1280 x 256 and 512 x 1280). Two frames of 3840 x 2160 run only in ``make ltm-full-frame``, outside CI.
- The halo scenes are noise-free. The halo bound on noisy scenes and on edges of less than 8 stops is not checked.
- A curve table write to the bank a frame is using, and its one-cycle order against a read, is not tested.
