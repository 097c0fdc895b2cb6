Top-level verification
======================

We verify ``ant_top`` at its ports with a class-based, self-checking testbench in SystemVerilog, run in Verilator. Every expected value comes from the transaction-level model in ``dv/model`` (package ``ant_model_pkg``). The model and the scoreboard see only what the ports see. Inside the design, ``ant_tb_top`` watches only two signals of ``ant_me``, its refine request valid and the vector of each beat it hands to the denoiser, for the two checks under Motion search probes that the ports cannot give.

Testbench
---------

``dv/tb/ant_tb_top.sv`` holds the clock, the power-on reset, the ``ant_top`` instance, the bound port checker and one ``initial`` that hands the interfaces to the test runner. Everything else is in ``dv/tb/ant_tb_pkg.sv`` and its include files, as plain classes with tasks, queues and semaphores.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Class
     - Job
   * - ``ant_scene``
     - Pixel source. A pixel is a pure function of seed, frame, exposure, line and column, so nothing is stored. Stuck pixels (defects) override it in every frame, and a scene can instead be read from the exposure files of ``dv/accuracy/make_scene.py``. The edge, object and ramp scenes of the merge tests set a level per exposure on the long-exposure scale, with each exposure's own black level. The motion scenes are a random texture of 6 x 6 cells shifted by a set offset per frame, a flat level with noise, and two textured 24 x 20 objects moving over a static texture.
   * - ``ant_sensor_driver``
     - Plays sensor frames on ``s_axis``. A frame is built line by line into a list of line items, each with the earliest cycle it may start. Lines of one period follow each other with a random gap of 0 to 4 cycles.
   * - ``ant_axi_responder``
     - AXI4 subordinate with a sparse word memory. Read latency is drawn from 100 to 400 cycles per burst, R beats have random gaps, and ARREADY, AWREADY and WREADY stall at random. SLVERR or DECERR is returned by address window. A stop window answers nothing and then resumes. It resets with ``rst_n``, and memory contents survive the reset.
   * - ``ant_apb_driver``
     - APB accesses with setup and access phase, waiting on ``pready``.
   * - ``ant_out_sink``
     - Random ``m_axis_tready`` per cycle, with occasional long stalls and an optional minimum gap between them.
   * - ``ant_scoreboard``
     - Compares every output beat and every reference write with the model. On request it also keeps the output frames as received.
   * - ``ant_env``
     - One monitor process that samples every port at each clock edge, feeds the model, runs the scoreboard and the progress watchdog.

Randomness comes from one xorshift stream per component, seeded from the test seed, so a run is reproduced by its name and seed. Per-frame settings of ``clean_random_cfg`` use ``randomize()`` with constraints on W, H, N, F, ratios, black levels, knees and denoise weights, once per test.

Model interface
~~~~~~~~~~~~~~~

The monitor calls the model only for what the block takes:

- ``sensor_beat(cycle, tdata, tuser, tlast)`` for every beat with ``s_axis_tvalid`` high, and ``advance(cycle)`` in every other cycle.
- ``apb_write(addr, data, cycle)`` for every write access that completes (``psel``, ``penable``, ``pready`` and ``pwrite`` high).
- ``split()`` in the first cycle with ``rst_n`` low, which hands the ended epoch to a model of its own and restarts the main model from reset. Beats and accesses are fed again from the third clock edge after ``rst_n`` rises, the first edge at which the block leaves reset.
- ``bus_edge`` at every edge from the same third edge, with the AR, R, AW, W and B handshakes, ARVALID, AWVALID, WVALID, RLAST, WLAST, ARADDR and AWADDR of the manager port, and whether an R beat carried SLVERR or DECERR.
- ``set_read_error`` and ``set_write_error`` with the same windows that the responder answers with an error.
- ``frame_unpredictable(n)`` for the frame in which a test stops the DRAM, whose output and reference writes then depend on where the give-up cut the frame.

The read and write watchdogs and the write-response deadline are timed by ``ant_model_bus`` from these handshakes, with the limits of the frames ingress opened:

- Read watchdog. Reads are outstanding from the AR handshake to the R beat with RLAST. A cycle without an R beat adds one to a count when reads are outstanding, or when none is and ARVALID is high without a handshake. Any other cycle clears it, so an AR handshake does not clear it while reads are outstanding. RD_WDOG is counted when the count reaches the limit (0 taken as 1). The give-up that follows lasts until no read is outstanding and no AR is offered, and no further RD_WDOG is counted in it.
- Write watchdog. A cycle with AWVALID or WVALID high and no AW or W handshake adds one to a count that clears otherwise. WR_WDOG is counted when it reaches the limit, and the give-up lasts until every accepted burst has had its B and no AW is offered. We count no second WR_WDOG in a give-up, as for reads.
- Deadline. A frame's last burst is the AW at the address of the last burst of line H-1 in the frame's buffer. The later of its WLAST beat and its AW handshake, taken outside a write give-up, starts the deadline, and B_DEADLINE is counted B_DEADLINE cycles later unless the burst's B (the responses come in AW order) has arrived by then.

The block takes the limits into its frame context at a decision the ports do not show, so the three counts are exact only while every frame since reset has the same limits. Otherwise the model marks them inexact.

Read give-ups are timed in the model from the manager port alone. The model keeps every read burst with its address, AR cycle, last beat and first error beat, and relies on R data returning in AR order, because every read has ID 0. A frame's decision falls between two cycles after its start beat and the earliest of its first output beat, its first write burst and the first AR for line 0 of its reference. An expiry after the decision belongs to the frame. If the frame uses its reference, its fill fails at the first line whose bursts, taken from the fill start cycle on, had not all ended cleanly before the expiry, and RD_ERR counts only when that line had an error beat first. An expiry in the fill start cycle gives line 0. A frame decided while a give-up is pending, or after an expiry since its reference buffer's writer started its fill, restarts. Where the ports still allow more than one outcome, the model lists each with its range of decision cycles. A test may hold the frame and name the restart bit the block showed on its output (``outcome_by_test``, ``resolve``), and otherwise the model takes the earliest decision and logs it. Tests tell the model nothing about a read give-up.

Stimulus timing
~~~~~~~~~~~~~~~

We keep every test inside the timing limits of the ingress specification, except where a test breaks one on purpose.

- Line period LP = W + 32 cycles, so four lines of W/4 beats fit in one period and a late line never spills into the next one. This is above the N x W/4 minimum. ``throughput_4k`` runs at the 4,259-cycle period of the 60 fps frame instead.
- LINE_TIMEOUT = 1.5 LP and FRAME_TIMEOUT = 16 LP.
- Stagger s1 and s2 - s1 are drawn from 0 to the maximum stagger (16 lines, 6 with ``ANT_REDUCED``) per frame unless a test fixes them. Exposure 0 always starts its period, because its line starts define the periods. The order of exposures 1 and 2 is drawn per period.
- Vertical blanking, from the start of exposure-0 line H-1 to the next frame start, is the smallest whole number of periods above (S(N-1) + 2) x LTO, with S the maximum stagger, + 17 x W/4 cycles, with room for line H-1 starting two lines into its period.
- Pitch is 2W rounded up to 512 bytes. Buffer A is at 0x0010_0000 and B at 0x0020_0000.
- The output sink is ready 80% of cycles with a stall of up to 150 cycles every 500 cycles on average. This stays within the two line periods of back-pressure the ingress specification allows.

Faults
~~~~~~

A sensor frame carries a list of faults, each naming an exposure, a line and an argument.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Fault
     - Effect on the wire
   * - LOST
     - Line never sent
   * - LATE
     - Line sent in the next period, ahead of that exposure's on-time line
   * - SHORT
     - ``tlast`` after the given number of beats
   * - LONG
     - Extra beats past W/4, ``tlast`` on the last
   * - FLAG
     - ``tuser[3]`` on the given beat
   * - NO_TLAST
     - The given number of beats and no ``tlast``
   * - LOST_SOF
     - Line 0 sent without ``tuser[0]``
   * - EXTRA
     - Line H sent after the last line
   * - IDX3
     - One line of exposure index 3 in the given period
   * - CUT
     - Every exposure stops at the given period (runt frame)
   * - PAUSE
     - The stream pauses for the given number of cycles (frame timeout)
   * - EARLY
     - Line sent the given number of periods early, after the lines already in that period

A disabled exposure is a sensor that sends more exposures than CTRL.EXPN, and a frame start while the previous frame is still open is a CUT frame followed at once by the next frame.

Checks
------

Scoreboard
~~~~~~~~~~

- Output frames are matched in order with the model's frames. The model's frame number must equal the count of frames the output has started since reset.
- Every beat is compared: four 20-bit pixels, ``tuser[0]`` on beat 0 of line 0 only, ``tuser[3:1]`` and ``tuser[6:4]`` against the line's repaired and untrusted tags, ``tuser[7]`` against the frame's restart decision, and ``tlast`` on beat W/4-1 of every line. A frame start inside a frame ends that frame with a geometry error and starts the next.
- A frame the model marks unpredictable is checked for geometry only.
- When a reset cuts an output frame, the beats the block sent before the reset are kept. The model of the ended epoch goes on taking the sensor stream, which runs on through the reset, with no register write and no bus traffic, and once it predicts the frame every kept beat is compared like any other. The block is causal, so those beats cannot depend on anything after the reset. The first output beat after a reset must be a frame start. ``reset_mid_search`` requires at least one tile row of cut beats compared whenever its reset falls after tile row 0 has left, and even seeds of ``reset_mid_frame`` reset while tile row 0 of frame 1 leaves.
- Reference writes of frame n are checked once output frame n+1 has ended. Frame n's writes fall between the last output beat of frame n-1 and the last output beat of frame n+1, so for every word of the model's expected image we take the last write to its address inside that window. A missing word, a wrong word or a partial strobe is an error. Words inside a write-error window are skipped.
- Write bursts are also compared by position. Frame n's bursts follow frame n-1's, in line order and within a line in address order, so every AW handshake since reset has a known frame, address and length, and each of its W beats must carry the model's word with WSTRB all ones. The first AW of an epoch must follow its first output beat. W beats may come before their AW, and the subordinate attaches them to the burst at its AW handshake, but a W beat more than a whole burst ahead of the AW handshakes is an error. The positional check of an epoch stops at its first write give-up or when the watchdog limits change, because the model does not predict which writes a give-up drops. Bursts inside a write-error window are compared at the bus level, because they are still issued with the frame's data.
- When a reset comes, the bursts issued before it for frames whose reference was not yet checked are compared by position once the model of the ended epoch predicts those frames. This covers the frame before the cut one and the lines the cut frame had written, and a burst that the reset cut short is compared on the beats it had taken. In ``reset_mid_search`` seed 2, 1,024 of the cut frame's 1,536 words are compared, and flipping one bit of one of them, moving its burst to the other buffer or repeating it after the reset fails the test.
- At the end every strobed write must lie in the buffer of a frame whose window holds it, every expected frame must have appeared, and no output beat may be left over.
- A read of a DRAM word that was never written is an error.
- The 18 event counters are read over APB at the end and compared with the model's counts, except those the model marks inexact and those a test excludes. The model marks RD_ERR and WR_ERR inexact once a frame is unpredictable, POOL_FULL, LINE_DROP and LINE_MISSING once its pool overflows, and the two watchdogs and the deadline when the limits change between frames.

Port checker
~~~~~~~~~~~~

``dv/checkers/ant_top_checker.sv`` is bound to ``ant_top`` and sees its ports only.

- Valid and payload hold until ready on AW, W, B, AR, R and the output stream.
- AR and AW: ID 0, size 5, INCR, cache 0011, prot 000, at most 16 beats, 32-byte aligned, no burst across 4 KB.
- WLAST on exactly the last beat of each burst, matched in order against the AW lengths.
- At most 16 read bursts in flight, and no R beat without an outstanding read.
- Output geometry: a frame start only at a line start, every line of a frame as long as its first, ``tuser[6:1]`` constant within a line and ``tuser[7]`` within a frame, no beat before the first frame start, and every finished frame's size equal to one of the last four committed FRAME_SIZE values.
- Reset: no valid and no ready on any port while ``rst_n`` is low and for two edges after it rises, and ``pready`` low while ``rst_n`` is low. The check starts at the second clock edge after power-on, because random initial state gives the internal reset no falling edge at time zero.
- ``pslverr`` only in an access cycle.

Motion search probes
~~~~~~~~~~~~~~~~~~~~

The vectors reach the ports only through the denoiser's reference fetch, so the motion tests use textured scenes in which a wrong vector changes the blended pixels, and the scoreboard checks them through the output and the reference writes. ``ant_tb_top`` also watches two signals inside ``ant_me``, for two checks the ports cannot give.

- Cycles with ``me_rf_req_valid`` high. ``motion_scene_cut`` requires none while the restarted frame passes, and the other motion tests require some.
- Beats into the denoiser counted by vector. A motion test requires beats with the vectors its scene aims at. These counts only show that the stimulus did its job. No expected value comes from them.

Watchdog
~~~~~~~~

A test fails when a frame is expected and no output beat has come for 60,000 cycles, or when it runs past 2,000,000 cycles.

Tests
-----

Each test runs on fixed seeds at W = 64 to 256 and H = 32 to 64, with three exposures unless stated. Unless stated, a test sends a clean frame, the frame under test and two clean frames after it, and the output and DRAM stall at random.

.. list-table::
   :header-rows: 1
   :widths: 26 44 30

   * - Test
     - Drives
     - Also checks
   * - clean_recursion
     - Six clean frames of a static noisy scene
     - At least four frames run with a reference
   * - clean_random_cfg
     - Five frames with constrained-random settings, a noise or moving scene
     -
   * - repair_lost_e0, repair_lost_e1
     - Line 10 of exposure 0 or 1 lost
     -
   * - repair_two_lost_e1
     - Lines 9 and 10 of exposure 1 lost at s1 = 16
     -
   * - repair_late
     - Exposure 1 line 12 and exposure 2 line 7 one period late
     -
   * - ing_balance_saturate, ing_balance2_saturate
     - H = 160. From its frame start in period 16, exposure 1 (two exposures, s1 = 16) or exposure 2 (three exposures, s1 = 0, s2 = 16) sends two lines a period for 64 periods (EARLY), then one a period
     - The model's balance of that exposure passes +63, no pool overflow in the model, every frame's data checked
   * - ing_balance_high
     - Exposure 1 sends lines 4 to 7, 8 to 11 and 12 to 15 four to a period (EARLY), so it runs nine lines ahead. The ingress rule counts at most two lines a period, so each of those periods adds one to the balance, which reaches 3 and holds until the lines run out. Stagger 16 and 2, line period 2W + 64
     -
   * - ing_edge_losses
     - Five frames. In frame 1 exposure 0 loses the line of the period in which exposure 1's frame start falls (line 6 at stagger 6 and 6), and in frame 3 that of exposure 2's frame start (line 12 at stagger 4 and 8). In frame 2, at stagger 8 and 8, exposures 1 and 2 lose lines H-3 and H-2, which come after exposure 0's last line. With ``ANT_REDUCED`` a stagger of 8 becomes 6
     - In every output frame the lines with a repaired tag are exactly the lost lines. A frame start counted in the wrong period, or a tail loss found at the wrong line, would tag another line
   * - ing_renumber_dropped
     - Four frames at stagger 2 and 3 (s2 = 5), H = 32, the output never stalled. In frame 1 exposure 2 loses lines 29 and 30 and sends line 31 on time. It takes index 29, already past its backstop, so it is dropped at the port and renumbered to 31 at the next period boundary. Frame 2 starts 0.7 periods after that boundary, before line 31's backstop
     - Frame 1 repairs exactly lines 29 to 31 of exposure 2, FRAME_DROP and FRAME_TIMEOUT stay 0, LINE_DROP is 1 and LINE_MISSING 3 in the block and the model, all four frames checked. A model or design that waits for line 31's backstop drops frame 2
   * - ing_held_output
     - Three frames at staggers of at most 2. The output is held off from line period H-16 of frame 1 until two frame timeouts after its last input line, and frame 2 follows once that hold is over
     - FRAME_TIMEOUT and POOL_FULL stay zero, every frame's data checked, and STATUS.BUSY is still high one timeout and two line periods after frame 1's last line, so the output and not the sensor held the frame
   * - repair_short_long
     - Short, long and no-``tlast`` lines, a one-beat last line
     -
   * - repair_long_lines
     - Lines of 1,023, 1,024, 1,025 and 2,049 beats ended by ``tlast``, on each exposure of two frames with three exposures and in one frame with one exposure, at a line period of 2,241 cycles. Then three frames of 3840 x 16 with one exposure, the middle one with lines of 1,023 and 1,024 beats and a line of 960 beats without ``tlast`` that runs into the next as one line of 1,920 beats
     - The lines longer than W/4 seen on ``s_axis`` are exactly those planned, and LINE_PAD stays 0 and LINE_TRUNC counts every long line, in the block and in the model
   * - repair_flag
     - Flagged lines on first, last and middle beats
     -
   * - repair_extra_index3
     - Line H on exposures 0 and 1, a line of index 3
     -
   * - repair_lost_sof_e1, repair_lost_sof_e2, repair_lost_sof_e2_wide
     - Frame start of exposure 1 or 2 lost (the wide case at s1 = 12)
     -
   * - reject_sof_late_e1
     - Stagger 16 and 16. Exposure 1's frame start comes one period late, outside its window, so it is rejected and the exposure stays unstarted and is concealed throughout. Exposure 2 starts within its window for an unstarted exposure 1. Exposure 0's line 20 ends after 9 beats without ``tlast``, at the next line's start
     - EV_SOF_REJECT above zero
   * - repair_timeout
     - Stream paused past FRAME_TIMEOUT at period 12
     -
   * - repair_disabled_exposure
     - Three exposures sent with EXPN = 2
     -
   * - runt_frames
     - Frame cut at line 12 with the next frame start at once, then runt frames with short and long blanking, then clean frames
     -
   * - random_faults
     - Six frames with up to three faults each drawn from the table
     -
   * - sensor_stop
     - Three 256 x 64 frames and the sensor stops
     - Every frame whole
   * - min_vblank
     - Five frames at s1 = 16, s2 = 32 and the minimum blanking
     - At least three frames with a reference
   * - geometry_change
     - W and H, pitch, base B and F changed between frames
     -
   * - expn_change
     - EXPN 2 to 3 and 3 to 2 in mid-stream, one frame with a sensor still sending three
     -
   * - reset_mid_frame
     - Reset at line 11 with the sensor running on, registers written again from the first cycle
     - ID read ends in the first cycle after reset
   * - reset_axi_traffic
     - Reset with at least two reads and one write burst outstanding, H = 64
     - As above
   * - dram_stop_recover
     - DRAM silent for 4,000 cycles while frame n writes and fills, watchdogs at 1,200, H = 64
     - The model counts RD_WDOG and WR_WDOG, frames after n match
   * - slverr_band_fetch
     - SLVERR on words 2 and 3 of line 24 of buffer A
     -
   * - decerr_read
     - DECERR on word 0 of line 5 of buffer B
     -
   * - write_error
     - SLVERR on word 1 of line 5 of buffer B
     -
   * - max_stagger_stalls
     - s1 = 16, s2 = 32, two late exposure-2 lines per frame, output ready 60% with stalls, DRAM ready 40 to 50%
     - POOL_FULL and LINE_DROP zero
   * - ramp_full_scale
     - Noise-free ramp over the full range, 256 x 64
     -
   * - saturated_single
     - Saturated scene with EXPN = 1, then with EXPN = 3
     -
   * - crc_short_saturated_long
     - Bright scene saturating exposure 0, flagged lines on exposure 2
     -
   * - flag_near_repair
     - Flagged lines next to lost and short lines on every exposure
     -
   * - restart_scene_cut
     - COMMAND.restart and a new scene after two frames
     -
   * - ratio_mid_frame
     - RATIO1 written and committed at line 14 of frame 1
     -
   * - commit_semantics
     - Frame-level writes spread over two frame starts without a commit, then the commit
     - COMMAND reads commit pending only after the commit
   * - csr_access
     - Every register read after reset. While frames run, every frame-level register written with all ones, a random word and at a byte offset, CTRL written with EXPN 0 and FRAC 3, unmapped and read-only addresses read and written, TBL_CTRL with SEL 3 and then an index that wraps, IRQ_ENABLE, and the counters read and cleared by CNT_CLEAR while no frame is in flight. No write is committed, so the frames keep their settings
     - Every read value and every PSLVERR equal the model's register state, so a write of EXPN 0 reads back 1 and FRAC 3 reads back 2. A read with PSLVERR returns 0. IRQ_ENABLE reads back bits 17 to 0 as written, STATUS.BUSY is high in mid-frame, and STATUS equals the model's when idle
   * - csr_map_limit
     - The defect map cleared and loaded with 4,096 entries, one more entry, a DPC_MAP_CTRL write without the clear bit, then a clear
     - The extra entry takes PSLVERR, and DPC_MAP_COUNT reads 4,096 after it and after the write without the clear, and 0 after the clear
   * - dpc_dynamic_clusters
     - Dynamic detection at threshold 128 with stuck pixels: a hot pair across tile column 16 and one across tile row 16, clusters of two horizontally, vertically and diagonally (hot and cold), hot and cold defects on the first and last lines and columns and at (1, 1) and (H-2, W-2), defects two lines from a lost exposure-1 line and a flagged exposure-2 line
     - EV_DPC_DYNAMIC above zero in block and model, EV_DPC_STATIC zero
   * - dpc_static_map
     - Map loaded while DPCS_EN is clear and enabled by a commit from frame 1: entries on both sides of a beat boundary, four in one beat, six in one beat with duplicates, the four frame corners, entries beside a lost line, one past the last column and one past the last line. Map writes and a map clear during frames 1 and 3, then DPCS_EN cleared, a second map loaded once both banks are clear and enabled with dynamic detection from frame 5
     - PSLVERR on every write while a bank holds DPCS_EN and none otherwise, DPC_MAP_COUNT equal to the model's after every step, both DPC counters above zero
   * - dpc_random
     - 24 random defects (some in same-color pairs), a random raster map of about 60 entries with duplicates and runs in one beat, random threshold, W and H, four frames with random lost, flagged and short lines, both kinds of correction on
     - EV_DPC_STATIC above zero
   * - irq_w1c
     - IRQ_ENABLE with FRAME_DONE and LINE_MISSING, a clean frame, a frame with a lost line, a frame with nothing enabled
     - irq low after reset and with no enabled event, rises after frame 0's last output beat and before frame 1 has left when a line is missing, falls two cycles after the W1C of the enabled bit, rises when a pending bit is enabled. IRQ_STATUS equals the set of events the model counted since the last clear
   * - ghost_crc_long
     - GHOST_EN = 1, a scene dark up to line 11, bright from 12 to 22 and dark below, with a little noise. CRC errors on exposure-0 lines 10 and 21, so their concealment averages a dark and a bright line
     - In the model's merge of both lines, the concealment error is at least 500 codes and every pixel lies within 10% of it from the mean of the intact exposures
   * - ghost_motion
     - A 24 x 10 object, 8 columns right and one line down in each shorter exposure and moving 4 columns a frame, at 2,500 codes and at 10,000 codes (long exposure saturated) in turn. Three frames with GHOST_EN = 1, then three with GHOST_EN = 0
     - The model's merge of every frame changes with GHOST_EN
   * - merge_knee_ramp
     - Noise-free horizontal ramp at W = 256 in groups of four lines, one group from 48 codes below the knee to 16 above saturation of each enabled exposure, one logarithmic group from one code past every saturation. Random ratios, black levels, knees, saturation levels and F. Two frames with three exposures, then two with two, each pair with flagged and lost lines on every exposure and one line flagged on two. GHOST_EN = 1 on odd seeds
     - At least 256 pixels between knee and saturation on every enabled exposure in every frame. The model's merge is the same with GHOST_EN set and clear
   * - merge_zero_ratio
     - The ``merge_knee_ramp`` settings with three exposures, RATIO1 = 0 for frames 0 and 1 and RATIO2 = 0 for frames 2 and 3, so Q_1 takes the value for a zero ratio. The sensor pixels use the drawn ratio. One flagged line in frame 3
     -
   * - tables_reset
     - No table written after reset for frames 0 and 1. Noise bank 0 written in the blanking before frame 2, and noise, sigma and alpha bank 1 during frame 2 while bank 0 is selected. Bank 1 selected by a commit from frame 4
     - Frames 1 to 5 run with a reference
   * - tnr_thresholds_1023
     - One exposure, F = 2, 64 x 32, TNR_EN and ME_EN on, TNR_CAP 200, spatial weights 3, 4 and 6, inverse sigma entry i = 65536 / sqrt(8 + p / 4) with p = decompand(1024 i + 512), alpha entry i = 230 - 4i and 0 from i = 58. A texture of dark pixels near 0x300 once merged among brighter ones up to 3,600, half of whose pixels take a new level every frame. Six frames with EDGE and OCC committed per frame as 1023 and 1023 (frames 0 and 1), 1022 and 1022, 1023 and 24, 12 and 1023, and 1023 and 1023
     - Every frame checked, only frame 0 restarted. The model met spatial taps and pixels with a reference whose normalized difference passed 1023 before the clamp, both with EDGE and OCC at 1023 and with them at 1022
   * - motion_global
     - ME_EN = 1, 128 x 64. Eight frames of a texture moving by exactly (16, 16), (-16, -16), (14, -14), (-14, 14), (16, -14), (-14, 16) and (2, 0) from frame to frame, then three frames of a flat noisy scene
     - Ten frames with a reference, refine requests seen, beats with each of the six large vectors
   * - motion_object
     - ME_EN = 1, 256 x 64. Eight frames of two textured 24 x 20 objects over a static texture, one moving 14 columns right and 10 lines down a frame from (-10, -8), the other mirrored left to right. Both cross tile edges and enter and leave the frame
     - Seven frames with a reference, beats with vectors (-14, -10), (14, -10) and (0, 0)
   * - motion_scene_cut
     - ME_EN = 1, 128 x 64. Three frames of a moving texture, COMMAND.restart and a new texture, then three frames moving by (-16, 14) and (14, -16)
     - Frames 0 and 3 restarted, no refine request while frame 3 passes, beats with both vectors after the cut
   * - reset_mid_search
     - 256 x 96, every frame-level register at its reset value apart from FRAME_SIZE, the two timeouts and CTRL.EN, so ME_EN, GHOST_EN and DPCD_EN are on. Six frames of a texture moving by a random non-zero even step of up to 16 pixels per axis. rst_n is asserted for 2 to 8 cycles while tile row r of frame 2 is searched, after 1 to 144 of its refine request cycles and 0 to 15 more cycles, with r = 0 on seeds 1, 4, ..., r = 4 on seeds 2, 5, ... and a random middle row otherwise. Read latency 9 to 12 line periods and write responses 8 to 15 periods late, so that reads or write responses are owed at the reset. Registers and tables are written again after the ID read, and frames 3 to 5 follow on the sensor's timeline
     - Frames 0 and 1 closed and searched before the reset. The reset comes before frame 2's last input line with a burst owed. Frame 3 starts after the registers are written again, restarts and issues no refine request, frames 4 and 5 search and reach the denoiser with their own steps as vectors. FRAME_DONE = 3 and REF_RESTART = 1 after the reset
   * - reset_tile_row_end
     - ME_EN = 1, 128 x 64, line period 768 cycles. Eight frames of a texture moving by even steps of up to 16 pixels. Frame 2 has no stagger, and rst_n is asserted for 5 cycles in the line blanking right after line 15 (even seeds) or 31 (odd seeds) of frame 2 has been binned by the motion search, so that the search's first binning stage still holds the last word of a tile row. Registers and tables are written again after the ID read, and frames 3 to 7 follow on the sensor's timeline
     - Frame 3 restarts, frames 4 to 7 search and reach the denoiser with their own steps as vectors. FRAME_DONE = 5 and REF_RESTART = 1 after the reset
   * - throughput_4k
     - W = 3840, H = 48, two frames at the 4,259-cycle period, three exposures of 960 beats a line, s1 = 16, s2 = 32, four exposure-2 lines and one exposure-1 line a period late per frame. Read latency 100 to 400 cycles, 30% R gaps, AWREADY 40%, WREADY 70%, ARREADY 60%. Output ready 70% with stalls of up to 1.5 LP at least 6 LP apart
     - Both frames match, the second with a reference. POOL_FULL, LINE_DROP, FRAME_DROP and LINE_MISSING are zero
   * - fault_slverr_me_row
     - ME_EN = 1, 128 x 96, a texture moving by up to 16 pixels a frame. SLVERR on words 3 and 4 of line 56 of buffer A, the middle of the window of tile row 3, so frame 1's fill stops there and tile rows 2 to 5 take the spatial path. The window is removed once frame 2 has started. Six frames
     - RD_ERR counted once, refine requests in frame 1, no AR offered after the error beat before frame 3 starts, frame 2 restarted and frames 1, 3, 4 and 5 with a reference
   * - fault_decerr_me_row
     - As above with DECERR on line 40 of buffer B (tile row 2), which frame 2 reads, so tile rows 1 to 5 go spatial. Seven frames
     - As above, with frame 3 restarted
   * - fault_recovery
     - ME_EN, GHOST_EN and DPCD_EN on, a texture moving by up to 8 pixels a frame, W = 256 on odd seeds and 512 on even ones, H drawn from 32 and 48, watchdogs at 800 cycles and a B deadline of 1,500. Every fault below once, in random order, each in its own frame followed by a clean one: a flagged, short, long, unterminated (followed on the wire by a line of another exposure, so that the port sees it end), lost and extra line, a line of index 3, the frame start of exposure 0, 1 and 2 lost, a pause past FRAME_TIMEOUT, a runt frame with normal blanking and one followed at once by the next frame start, a reset in mid-frame, SLVERR and DECERR on one fill word and on one written word, and the DRAM stopped for the read watchdog (while reads are owed), the write watchdog (while AWVALID or WVALID is high) and the B deadline (from the W beat of the frame's last word, with B latency 150 to 250 cycles). A stopped frame is unpredictable in the model. ``+WIDTH=n`` and ``+DPCD_EN=0`` change W and the detector for exploration
     - For each fault the counter of its event moves (RD_ERR by exactly one, and for the three stops the model's count), the block's counts of RD_WDOG, WR_WDOG and B_DEADLINE move by exactly the model's in every episode but the reset, and the first frame accepted after the fault frame closes whole, matches the model and restarts. It keeps its reference after a lost exposure-0 frame start, and either is accepted after an extra line or a line of index 3
   * - fault_b_hold_mid_frame
     - ME_EN and TNR_EN on, one exposure, W = 512, H = 64, line period 150, REF_WR_WDOG 300, REF_B_DEADLINE 600, the pitch 1024, 1536 or 2048 bytes by seed. From frame 2's first burst the subordinate accepts every AW and W and withholds every B, and releases them four line periods into frame 5. Eight frames
     - EV_WR_WDOG with exactly 16 bursts awaiting B, its irq WR_WDOG + 2 cycles after the first blocked cycle and 3 after the model's count, no AW after the give-up, frame 2 cut and frames 3 to 5 discarded whole (model hook ``buffer_lost``), every frame whole and matching the model, restarts on frames 3 to 6 only, every held B taken after the release, REF_VALID at each step, every counter against the model
   * - fault_b_hold_frame_end
     - As above with W = 64, H = 32 and a line period of 40, B withheld from frame 2's line 17, so frame 2 misses its deadline with 15 bursts owed and frame 3 meets their stale entries
     - As above, with EV_B_DEADLINE once, frame 3 cut after one burst and frames 4 and 5 discarded whole
   * - bus_ar_never_accepted
     - One exposure, TNR_EN and ME_EN on, F = 2, 64 x 64, line period 40, REF_RD_WDOG 300, the pitch by seed. The subordinate holds ARREADY low from before frame 2 opens, with no read outstanding, and releases it in frame 4 or 5
     - EV_RD_WDOG on irq exactly RD_WDOG + 2 cycles after the first ARVALID, the held AR line 0 of the reference buffer, stable until taken, REF_VALID 00 after the give-up, no AR after the release until the held read has completed, every frame whole and matching the model with frame 2's fill failed at line 0, restarts exactly on frames 0 and 3 to the release, every counter against the model
   * - bus_r_withheld
     - As above. From a random line of frame 2's fill the subordinate withholds every R beat and still takes an AR one cycle in 100 to 250, and returns the data in frame 2, 3 or 4
     - At least one AR handshake inside the watchdog's count, EV_RD_WDOG on irq exactly RD_WDOG + 3 cycles after the last R beat, frame 2 whole with its fill failed at the held line, no AR from the expiry until the withheld data is back, the first AR after it line 0 of the first frame that uses its reference again, every counter against the model
   * - bus_w_before_aw
     - 64 x 32, REF_WR_WDOG 300, REF_B_DEADLINE 32. The subordinate raises AWREADY only after it has seen WVALID for the burst, at once on seeds 2 and 3 (ready 40% of cycles on seed 2) and 8 cycles later on seed 1, with B 28 to 30 cycles after the AW there
     - W beats taken before their AW in every burst, on seed 1 at least one frame whose last AW follows its last W beat, every burst by position and every frame matching the model, WR_WDOG and B_DEADLINE zero, one restart (frame 0), REF_VALID 11 at the end
   * - abort_fill_start
     - 64 x 32, REF_RD_WDOG 6000. Frame 2's fill fails on SLVERR at line 8 with 16 reads owed, and the subordinate then withholds every R beat, so the read watchdog expires 6,000 cycles after the error beat. Frame 4's start beat is moved from 18 cycles before the expiry to 2 after it, one position per reset (21 positions), and the data returns after frame 5 starts to leave
     - At every position frame 4 leaves whole with one of the outcomes the model allows for its decision window (reference kept with its fill failed at line 0, or a restart), exactly one switch between the two across the sweep, no AR from the error beat until frame 6, frames 0 to 7 matching the model, RD_ERR and RD_WDOG once, REF_RESTART 3 plus frame 4's restart, REF_VALID 11 at the end
   * - dpc_edge_pairs
     - DPCD_EN = 1 at threshold 128, 128 x 64, three frames. Hot same-color pairs on exposures 1 and 2 at 2,900 and 2,000 codes, below the knees: on line 1, line H-2, column 1 and column W-2, vertical pairs reaching line 1 and line H-2, three corners, and across the tile edges at lines 15 and 16 and columns 15 and 16
     - The model's correction changes every defect pixel of every frame, EV_DPC_DYNAMIC above zero, EV_DPC_STATIC zero
   * - me_full_width
     - W = 3840, H = 64, three frames at the 4,259-cycle period, three exposures of 960 beats a line, s1 = 16, s2 = 32. ME_EN, GHOST_EN, DPCD_EN and DPCS_EN on, 48 stuck pixels and a map of about 90 entries loaded after reset. A texture moving by a random even vector of up to 16 pixels per axis from frame to frame. DRAM and output as in ``throughput_4k``
     - Every frame matches, two with a reference, refine requests seen, beats with each non-zero step as vector. POOL_FULL, LINE_DROP, FRAME_DROP and LINE_MISSING are zero, both DPC counters above zero
   * - me_enable_toggle
     - Twelve frames, W = 256 on even seeds and 512 on odd ones, H = 128, three exposures. ME_EN committed per frame as 0, 1, 0, 1, 1, 0, 1 and then at random, the reference valid from frame 1 on. A texture with a distinct even global step per frame and a 64 x 48 object with its own motion. Read latency of 4 to 12 line periods with R gaps, and 30 to 40 line periods for the reads of the last 24 lines of every ME_EN = 0 frame, so that its fill ends after its last input line (REF_RD_WDOG at 65535)
     - Every frame matches, frame 0 restarted and no later one, refine requests in ME_EN = 1 frames only, each searched frame's global step and object vector reach the denoiser, and at least one ME_EN = 0 frame had its fill end after its input
   * - me_late_fill
     - One exposure, TNR_EN on, F = 2, 64 x 16, line period 40 with 40 periods of blanking, REF_RD_WDOG 65535. A texture moving 4 pixels right every frame and 2 lines down every other frame, ME_EN committed per frame as 1, 1, 0, 1. ARREADY, AWREADY and WREADY high, R 20 to 40 cycles after its AR and B 5 to 30 cycles after WLAST, except that every R beat is withheld for 1,200 cycles from the first AR of frames 2 and 3, so that both fills arrive after the frame's last input line
     - Every frame matches, frame 0 restarted and no later one, every fill beat of frames 2 and 3 more than one line period after the frame's last input line on the sensor port, and frame 3 has tiles with a non-zero vector in the model
   * - me_late_fill_stop
     - As ``me_late_fill`` with five frames and ME_EN 1, 1, 0, 1, 1. SLVERR on word 2 of line 15 of frame 2's reference, removed when frame 3 starts, and R withheld in frames 2 and 4
     - Every frame matches, the one error beat more than one line period after frame 2's last input line, frame 3 restarted with no AR, every fill beat of frames 2 and 4 more than one line period after the frame's last input line, frame 4 has tiles with a non-zero vector in the model, RD_ERR 1 and REF_RESTART 2
   * - me_fill_stop_race
     - As ``me_late_fill`` with H = 64, eight frames with ME_EN 1 and a texture moving by a random even step per frame. In frames 1, 3, 5 and 7 every R beat is withheld for 700 to 850 cycles (by seed) from the fill's first AR, so that tile row 0 waits for its reference lines, and then flows back to back. SLVERR on word j of line 32 of the reference, j = 0, 1, 2 and 3 in turn, so the error beat comes j + 1 cycles after the last beat of line 31 and the fill fails at line 32
     - Every frame matches, the even frames restarted and the odd ones not. In each odd frame lines 0 to 31 arrive whole with OKAY, the one error beat is j + 1 cycles after line 31's last beat, that beat is at least four line periods after the sensor sent line 15 and before the frame's first output beat, and tile row 0 has tiles with a non-zero vector in the model. RD_ERR 4 and REF_RESTART 4
   * - me_full_frame
     - As ``me_full_width`` at 3840 x 2160 with three frames, buffers at 0x0100_0000 and 0x0200_0000. Run by ``make full-frame``, not in the list
     - As ``me_full_width``

Cover points
------------

The 79 cover points are every SVA ``cover property`` of the ``make coverage`` build. 76 are in ``dv/checkers/ant_cover_checker.sv``. Its main module is bound to ``ant_top`` and sees its ports and the interfaces between the units, and a small one holding ``c_pool_deepest`` is bound into ``ant_ing_pool``. The other three are in the unit checkers of ``ant_ing`` and ``ant_me``. Verilator counts them under ``--coverage-user``. ``make coverage`` fails when a point is never hit in the whole list and ``dv/coverage_waivers.txt`` gives no reason for it in its ``[cover]`` section.

Stimulus is classified by value where the ports carry no label:

- A defect is an aligned pixel of 0 or 4095 that differs by at least 512 from its same-colour neighbour two columns to the left (two lines up in columns 0 and 1). A hot pair is two same-colour pixels of 4095 whose outer same-colour neighbour on the side seen first is at least 128 below.
- A sensor line is short or long against W/4 of the bank captured last, and a reference read is placed on a line by the base and pitch of that bank.
- A tile row is 16 lines, and its middle lines are lines 1 to 14 of it.

.. list-table::
   :header-rows: 1
   :widths: 32 50 18

   * - Cover point
     - Shows
     - Seen at
   * - ``c_crc_short_saturated_long``
     - A merge input beat with three exposures, exposure 2 untrusted (a flagged or missing line) and an exposure-0 pixel at or above SAT0
     - ``dpc_out_*``
   * - ``c_ratio_rewritten_mid_frame``
     - RATIO1 or RATIO2 written while ingress has a frame open
     - APB, ``ing_busy``
   * - ``c_first_frame_after_reset``
     - Output frame 0 after reset starts with the restart bit
     - ``m_axis``
   * - ``c_first_frame_after_scene_cut``
     - The output frame of a capture that took COMMAND.RESTART, other than frame 0, starts with the restart bit
     - ``m_axis``, capture
   * - ``c_pair_across_tile_column``, ``c_pair_across_tile_row``, ``c_pair_diagonal``
     - A hot same-colour pair across a tile column edge, across a tile row edge, and diagonally
     - ``ing_tri_*``
   * - ``c_defect_first_line``, ``c_defect_last_line``, ``c_defect_first_column``, ``c_defect_last_column``
     - A defect on each frame edge (columns 0 and 1, W-2 and W-1)
     - ``ing_tri_*``
   * - ``c_defect_beside_concealed_line``
     - A defect two lines from a concealed line of the same exposure
     - ``ing_tri_*``
   * - ``c_slverr_mid_tile_row``
     - An R beat with SLVERR on a middle line of a tile row
     - AXI R, AR
   * - ``c_slverr_mid_tile_row_motion``
     - The same with ME_EN set in the bank captured last
     - AXI R, AR
   * - ``c_flag_e0`` to ``c_flag_e2``
     - A flagged beat (``tuser[3]``) on each exposure
     - ``s_axis``
   * - ``c_short_line_e0`` to ``c_short_line_e2``, ``c_long_line_e0`` to ``c_long_line_e2``
     - A short line and a long line on each exposure
     - ``s_axis``
   * - ``c_line_without_tlast_e0`` to ``c_line_without_tlast_e2``
     - A line of each exposure ended by the next line instead of ``tlast``
     - ``s_axis``
   * - ``c_concealed_line_e0`` to ``c_concealed_line_e2``
     - An untrusted or missing line of each exposure leaving ingress
     - ``ing_tri_*``
   * - ``c_exposure_index_3``
     - A beat of exposure index 3
     - ``s_axis``
   * - ``c_frame_drop``, ``c_sof_reject``, ``c_line_pad``, ``c_line_trunc``, ``c_line_missing``, ``c_frame_timeout``
     - The ingress events of the same names
     - events
   * - ``c_read_error``, ``c_write_error``, ``c_read_watchdog``, ``c_write_watchdog``
     - The reference engine's error and watchdog events
     - events
   * - ``c_dpc_static``, ``c_dpc_dynamic``
     - A static and a dynamic correction
     - events
   * - ``c_frame_with_reference``, ``c_frame_restarted``
     - Output frames with the restart bit clear and set
     - ``m_axis``
   * - ``c_capture_width_change``, ``c_capture_height_change``, ``c_capture_pitch_change``, ``c_capture_base_change``, ``c_capture_frac_change``, ``c_capture_restart_command``
     - A capture after the first whose configuration changes W, H, the pitch, a base or F against the bank captured before, or carries RESTART
     - capture
   * - ``c_reads_16_outstanding``, ``c_full_width_16_reads``
     - 16 read bursts outstanding, and the same at W = 3840
     - AXI AR, R
   * - ``c_read_slverr``, ``c_read_decerr``, ``c_write_slverr``
     - An R beat with SLVERR and with DECERR, a B with SLVERR
     - AXI R, B
   * - ``c_long_output_stall_busy``
     - The output held for 100 cycles while ingress has a frame open
     - ``m_axis``, ``ing_busy``
   * - ``c_reset_with_traffic``
     - ``rst_n`` falls with reads and writes outstanding
     - AXI
   * - ``c_access_first_cycle_after_reset``
     - An APB access ends in the first cycle with ``pready`` high
     - APB
   * - ``c_map_write_refused``
     - A defect map write refused while a shadow bank has DPCS_EN
     - APB
   * - ``c_map_beat_boundary``, ``c_map_five_in_beat``
     - Consecutive map entries on both sides of a beat boundary, and five entries in one beat
     - ``csr_map_*``
   * - ``c_vector_x_plus_16`` to ``c_vector_y_minus_14``
     - Vectors of exactly +16, -16, +14 and -14 on each axis
     - ``me_out_*``
   * - ``c_motion_after_restart``
     - A non-zero vector in a frame with a reference after a restarted frame other than frame 0
     - ``me_out_*``
   * - ``c_edge_at_clamp``, ``c_occ_at_clamp_with_reference``
     - A beat entering the denoiser with TNR_EN and EDGE = 1023 in the bank of its parity, and one with a reference and OCC = 1023. The pixels are not visible here, and ``tnr_thresholds_1023`` counts the differences that passed the clamp from the model
     - ``me_out_*``, shadow banks
   * - ``c_pool_deepest``
     - The pool holds 54 lines with three exposures at a stagger of 16 and 32 lines, and the aligned output has not been held in the frame. Exposure 2's line y arrives one period late, behind exposure 1's line of that period, and leaves while its line y+1 starts
     - ``ant_ing`` pool, C0, started exposures
   * - ``c_object_across_tile_at_frame_edge``
     - In a frame with a reference, a tile at the frame edge and its neighbour across a tile edge share a non-zero vector, while more than half the tiles of that tile row keep the zero vector
     - ``me_out_*``
   * - ``c_object_entering_across_tile_edge``
     - The same, with the edge tile's reference block reaching past the frame edge, so that the search mirrors it
     - ``me_out_*``
   * - ``c_flat_noise_searched``
     - A frame and the one before it are flat noise (every trusted pixel of every enabled exposure within 24 codes of the others, not all equal), and the frame leaves ``ant_me`` with ``use_ref`` and ME_EN set while a refine request is issued
     - ``ing_tri_*``, ``me_out_*``, ``me_rf_req_valid``
   * - ``c_balance1_saturates``, ``c_balance2_saturates``
     - At an exposure-0 period end, the balance of started exposure 1 (or 2) would pass +63, so it saturates
     - ``ant_ing`` period end and balance
   * - ``c_vector_budget``
     - A tile row timed by the vector-time assertion gets its vectors, so the one-line-period bound is checked at least once
     - ``ant_me`` search row end, merged input

Four points need nets inside the units. ``c_pool_deepest`` is bound into ``ant_ing_pool`` and reads the pool's occupancy. ``c_balance1_saturates`` and ``c_balance2_saturates`` sit in the ingress checker bound into ``ant_ing`` and read the balance sums of its port, and ``c_vector_budget`` sits in the checker bound into ``ant_me`` and reads the search's row end.

Running
-------

``make test`` builds the simulation into ``build/sim``, with the checker of every unit bound (``UNIT_CHECKED``), and runs every test of ``dv/tests/tests.txt`` and then of each ``dv/tests/area_*.txt`` on its seeds, one per core, with ``+verilator+rand+reset+2``. It prints one line per run and ends with ``N passed, M failed``. The target fails when a test fails that ``dv/tests/known_failing.txt`` does not list. A known failing test still runs and is reported with its reason.

``throughput_4k`` is listed first so that it overlaps the short tests. ``ANT_F`` and ``RTL_INC`` point the build at another copy of the RTL and its include files.

One test is run by hand with::

  build/sim/obj/Vant_tb_top +TEST=repair_late +SEED=1 +verilator+rand+reset+2

``+TRACE_AXI`` prints every AXI handshake, ``+TRACE_EVENTS`` every change of the model's event counts, and ``+PROGRESS_LIMIT=n`` changes the watchdog.

Full frame
~~~~~~~~~~

``make full-frame`` runs ``me_full_frame`` once, outside the list, on seed ``FULL_FRAME_SEED`` (1 unless given). The three frames take about 28 million cycles. The binary is first copied to ``build/sim/full_frame``, so a rebuild during the run does not replace it, and the log there ends with the exit status and the wall time. The test prints a progress line every million cycles. The target fails unless the test passes.

Denoising figures
~~~~~~~~~~~~~~~~~

``make psnr`` writes the four sequences of ``make psnr-scenes`` (a textured and a smooth static scene, a block moving over a textured background, and one entering through the top and left frame edges at up to 16 pixels per frame, each 128 x 64 and eight frames), runs ``denoise_psnr`` on each and then ``dv/accuracy/psnr.py``. The test reads ``scene.txt``, sets the frame-level registers from it and plays the exposure files as the sensor, with random stagger and the usual output and DRAM stalls. Every output beat is still checked against the model. The test writes per frame the merged input, computed by the model's concealment, correction and merge stages on the aligned frames the model keeps, and the block's output as received. The target fails when the test fails, when ``psnr.py`` cannot read the results, or when a check misses that the known-miss list (``PSNR_KNOWN``, by default ``dv/accuracy/psnr_known_misses.txt``) does not name. A listed check that misses is printed as a known miss, and a listed check that passes fails the target, so the list cannot outlive the miss. No check is listed, so the file does not exist and every miss fails.

The tables are derived from the scene's noise parameters ``noise_a`` (a, Q8.8) and ``noise_b`` (b):

- Noise table: every entry of both banks is {b, a}, with gain index 0 on every exposure.
- Sigma entry i is 65536 / sigma at the merged level p = decompand(1024 i + 512), the middle of the entry's companded range. Sigma is that of the merge's weighted mean at level L = p / 2^F. Exposure e has variance v_e = R_e^2 (a (L / R_e) / 256 + b) and weight w_e = ro_e / v_e, with ro_e the roll-off (1 up to the knee, linear to 0 at saturation, at least FLOOR / 32768 for the shortest exposure). Then sigma = 2^F sqrt(sum(w_e^2 v_e)) / sum(w_e).
- nd then counts sixteenths of sigma, and alpha entry i serves a difference of i / 4 sigma. Alpha is 240 (so CAP decides) up to 3 sigma, falls linearly to 0 at 5 sigma and stays 0 above. ``+ALPHA_FULL`` and ``+ALPHA_ZERO`` move both points, in quarter sigma.

``make psnr`` runs with ``PSNR_ARGS`` empty, so apart from the tables every register the test does not need for the scene keeps its reset value, CTRL's ME_EN, GHOST_EN and DPCD_EN included. The model writes which pixels took the spatial path (``+PATH_DIR``), and ``psnr.py`` counts them in the moving region and fails a moving sequence in which none did. For exploration ``PSNR_ARGS`` passes ``+OCC``, ``+CAP``, ``+SPATIAL``, ``+EDGE``, ``+ZERO``, ``+ME_EN``, ``+DPCD_EN``, ``+DPC_THR`` and ``+GHOST_EN`` to the test. Without ``+DPC_THR`` the test leaves DPC_CTRL at its reset value.

Results
-------

The figures below come from one run of ``.ci/run`` on a clean clone, with an empty HOME, of the tree with every RTL, model and test change of this plan, on a host shared with layout runs, two unit syntheses and their gate-level runs.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Step
     - Result
   * - ``make test``
     - 95 of 95 runs pass with every unit checker bound, none listed as known failing
   * - ``make test-macros``
     - 4 of 4 runs pass through the macro models
   * - ``make test-reduced``
     - 18 of 18 runs pass in the reduced-size ingress build, 14 top-level tests and the ingress unit testbench on 4 seeds
   * - ``make unit``
     - 9 of 9 runs pass
   * - ``make psnr``
     - see Denoising below

The checks of the new tests failed where they should. Before the edge rule reached ``ant_dpc``, ``dpc_edge_pairs`` failed on both seeds, the block counting 42 beats with a dynamic correction against the model's 78. ``tnr_texture_kept`` fails on a copy of the denoiser with the old linear kernel (4,096 of 4,096 pixels changed in each of three frames). ``fault_recovery`` seeds 2 and 3 failed while ``ant_ing`` lacked the measured tail period and the moved frame start of the ingress specification, and pass with them. ``me_reset_search`` resets the block while frame 2 is searched, a few cycles after a refine request, and checks the restart and the vectors after it. The model's counts of the read watchdog, the write watchdog and the write-response deadline were shown to fail ``dram_stop_recover`` and ``fault_recovery`` seed 3 on a temporary model that counted RD_WDOG twice. The unit case of the write watchdog's expiry in an AW decision fails on the RTL before the fix (``ap_no_aw_in_wr_giveup`` on seeds 1 and 7) and passes after it. ``ing_renumber_dropped`` was run on a copy of the top-level model that declared only the skipped indices of a renumbered line missing: on both seeds the model dropped frame 2 as a frame start in an open frame, which the block opened, and the run failed with 21 errors; with the rule both seeds pass.

Narrow frames
~~~~~~~~~~~~~

``narrow_motion_16`` to ``narrow_motion_128`` send six frames of texture moving by a random even step of up to 16 pixels per frame through the whole block at W = 16, 32, 48, 64 and 128, with H = 64 on odd seeds and 48 on even seeds, whose last tile row has the parity of the next frame's first. At W = 16 and 32 the vector table's pending word is read through its bypass, which no test at W = 64 or more reaches. The unit testbench of ``ant_me`` also builds at other sizes with ``TB_ME_WIDTH`` and ``TB_ME_HEIGHT``, and ``make unit`` runs it at 128 x 64 and at 128 x 16. At 16 lines a frame's only tile row is done before a late fill of the frame can end, so there a frame with ME_EN = 0 whose fill and stop beat come late, followed by a frame whose fill is held back, checks that the search waits for its own frame's reference lines. At 64 lines eight frames stop their fill 1 to 5 cycles after the beat that completes line 31 while tile row 0 waits for it, or 1 to 3 cycles after line 47 while row 1 waits, and the waiting row must still be searched, because it has every line it needs. ``a_vec_pend_kept`` fails on a copy whose pending word misses its write turn, and a copy without the bypass fails ``a_vector_even`` and the scoreboard at W = 16 and 32. ``a_vec_read_idle`` states that no vector is read while a tile row is searched, which the 16-line delay line gives.

Reduced-size build
~~~~~~~~~~~~~~~~~~

``make test-reduced`` builds the testbench with ``ANT_REDUCED`` into ``build/sim_reduced`` and runs the tests of ``dv/tests/reduced.txt``. The model, the ingress checker and the stimulus take the maximum stagger and the pool size from ``ant_params.vh``, so in that build the staggers are drawn from 0 to 6 lines and the exposure windows and the minimum blanking follow.

The same target then runs the unit testbench of ``ant_ing`` built with ``ANT_REDUCED`` (``make unit-ing-reduced``, in ``build/unit/ing_reduced``) on the seeds of ``make unit``, and it fails if either part fails. The testbench takes the pool size and the maximum stagger from the same include file, and its model's windows, the staggers of its scenarios, the frame heights and the blanking follow from them. In the reduced build the maximum-stagger frames run at 6 and 12 lines, and the pool-full frame fills the 30 slots at those staggers with 18 lines under a stalled output. At both sizes the testbench also checks the following.

- The clean frames raise no event.
- The frame whose exposures start past both windows has exposure 1's frame start rejected. Exposure 2's comes after the frame has closed.
- The pool-full frame drops lines for lack of a slot.
- A line that takes an index its backstop has already declared missing is dropped at the port and renumbered at the next period boundary, and its new number is declared missing then: exposure 2 at staggers 2 and 5 loses lines H-3 and H-2 and sends H-1 on time, the missing lanes are exactly those three lines, one line is dropped, and the frame that starts before H-1's own backstop opens.
- No frame times out while the output is held off for ten frame timeouts after its last line has arrived, in a clean frame and in one whose exposure 2 lost line H-1, which the backstop declares missing.
- Lines of 1,023 to 2,049 beats ended by ``tlast`` pulse LINE_TRUNC and never LINE_PAD, with three exposures and with one. With one exposure a line of 1,020 beats without ``tlast`` runs into the next as one line of 1,028 beats.
- Every frame's line 0 leaves the unit within 25 cycles of the cycle the model resolved it. The runs took 7 to 11 cycles at both sizes. An exposure given up late keeps the data right and need not fill a 30-slot pool, so only this timing shows it.

A copy of ``ant_ing_port`` that sets exposure 2's window 16 lines past exposure 1's frame start instead of the maximum stagger passes the full-size testbench, as it should. With ``ANT_REDUCED`` it fails on all four seeds, first in ``a_missing_exp2`` and, with the assertions not stopping the run, in 7 frames whose line 0 left up to 1,008 cycles late and in 22 pool drops at a small stagger.

``ing_balance_saturate`` and ``ing_balance2_saturate`` are still not listed, and in the reduced build they stop with their message as a failure. They drive the balance to its +63 saturation, which takes the climbing exposure 63 lines ahead of its stagger. The windows allow a stagger of 13 lines at most, so about 50 lines of that exposure would wait in a pool of 30 slots. On a copy without the stop, the full climb of 64 periods overflowed the model's pool at 31 of 30 slots on seed 1, so the climbing frame went unchecked, and a climb of 34 periods, as far as the pool reaches for exposure 1, left the balance at +34.

Structural changes for layout
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Four changes moved logic between modules without changing a cycle, and each was checked as follows.

- Band and refine groups of ``ant_ref``: the band's slots went into five copies of ``ant_ref_band_group`` and the refine port's pixels into six copies of ``ant_ref_rf_group``. No equivalence check was run on this split. It rests on the tests of the CI run in Results, the unit testbench of ``ant_ref`` and the top-level lists among them.
- DPC lanes with their own registers: a Yosys induction proof (``equiv_make``, ``equiv_simple``, ``equiv_induct``) of the old against the new ``ant_dpc``, with the RAM wrappers, the map and the pixel path as black boxes, proved all 32,095 points, and a 24-cycle bounded check from reset with free power-up values found no difference in the fires. A copy whose lane leaves the conceal term out of its write-back turn leaves 18 points unproven, fails the bounded check in cycle 19 and fails ``a_lane_fires`` in ``clean_recursion``.
- Band request registers inside the groups: an 8-bit-wide slice of the old and new ``ant_ref_band``, with each RAM replaced by a stub that exposes its pins, was proved equal on all 2,748 points (``equiv_simple -seq 3``), and a copy that drops the MC slot's mod-3 term fails with 1,098 unproven. The proof of the whole ``ant_ref`` did not finish. The next-state outputs of the fill, MC and refine paths were compared with the old register inputs by reading the change only.
- Motion search groups: eqy proved 1,790 of the 1,899 partitions of ``ant_me_coarse``, every one that crosses a group boundary among them. The other 109 are window registers whose code did not change and were not run. The partitioning of ``ant_me_refine`` ran out of memory, so the refine split rests on the tests only.

After each of the other three changes the unit testbenches, the test lists of the unit concerned, ``make test-macros`` and the whole CI run passed (see Results). The move of ``ant_me``'s vector table from flops into a RAM is checked by the narrow motion tests and the assertions described under Narrow frames.

Throughput and full frame
~~~~~~~~~~~~~~~~~~~~~~~~~

``me_full_width`` runs W = 3840 at the 4,259-cycle line period, three exposures at full occupancy with a stagger of 16 and 16 lines, three frames of 64 lines, random motion up to 16 pixels, the ghost test, static and dynamic defect correction, and read latency from 100 to 400 cycles with R gaps and AWREADY stalls. It passes with the drop, pool-full and frame-drop counters at zero, and the vector-time assertion of ``ant_me`` saw every tile row's vectors within one line period of its last line (3,893 cycles at most).

``make full-frame`` ran on seed 1 on the tree with the area changes of ``ant_mrg`` and ``ant_me``, before the defect map's write register. Every one of the 6,220,800 output beats and 1,555,200 reference words matched the model, the drop counters stayed at zero, and the vector-time assertion saw 405 tile rows, the longest 3,893 cycles from the last line to the vectors. The three frames took 28,244,874 cycles and 2,624 s of wall time on a loaded host. It has not been run with the defect map's write register, the vector table's RAM or the band and refine groups of ``ant_ref``, which ``me_full_width``, the static map tests and the narrow motion tests of ``make test`` run at smaller sizes.

Denoising
~~~~~~~~~

``make psnr`` at the register reset values except the scene settings and the noise, sigma and alpha tables from the scene's noise model, on the tree of the Results section:

.. list-table::
   :header-rows: 1
   :widths: 30 35 35

   * - Sequence
     - Result
     - Target
   * - static (textured)
     - +4.94 dB at frame 7 (merged 46.81 dB, output 51.75 dB)
     - at least +4 dB, met
   * - static_smooth
     - +5.68 dB at frame 7 (merged 47.48 dB, output 53.17 dB)
     - at least +4 dB, met
   * - moving
     - -0.00 dB in the moving region, 654 of 2,408 moving-region pixels on the spatial path
     - within 0.5 dB, met
   * - moving_fast
     - -0.00 dB in the moving region, 2,372 of 3,328 on the spatial path
     - within 0.5 dB, met

The old loss of 25.48 dB in the moving region was the linear kernel itself, not a defect of the window or the flow. A separate NumPy version of the old rules reproduced the block's output on every frame, and the same kernel on the noise-free truth gives the same loss, because the moving block's same-color neighbours differ by up to 1,000 to 1. The edge-preserving kernel leaves such neighbours out. The old static gain of 4.25 dB was set by the alpha table, which fell from 240 at 2 sigma to 0 at 3 sigma while the sigma of the noise model read 14 to 26% low on the bright columns. The table now stays full to 3 sigma. An 8-frame mean of the static sequence gains 9.36 dB and a recursion at the cap of 192 about 8.1 dB.

At the former reset threshold of 256 the dynamic detector cost the static scenes more than a dB (+3.33 and +3.62 dB). A Python version of the detection rule of the concealment specification, run on the exposure files, flags the same pixels as the block: 6 to 13 a frame on the textured scene and 3 to 5 on the smooth one, all on texture whose same-color neighbours lie on one side (the last two columns of the steep ramp, the edges of a patch that saturates the medium exposure, the stripes). The same pixels are flagged in every frame with errors of up to about 110,000 codes, which the recursion cannot average out, and in frame 7 eight of them nearly double the output's squared error. On flat noise from 100 to 3,900 codes the rule flags nothing at 256 and 1.05% at 128, so the threshold was not a noise problem. At 512 the scenes have no flag left and at 640 none on either, so DPC_CTRL now resets to 640. With the detector off the static gains are the same as at 640.

The blend itself loses little. Every blended pixel of the static scenes sits at the weight cap of 192, and pixels that never left the blend after frame 0 gain 7.98 dB (textured) and 7.75 dB (smooth), against 8.01 dB for a cap-192 recursion from a raw first frame. The rest of the gap to the 8-frame mean comes from the 1.0 to 3.2% of pixels per frame that take the spatial path at TNR_OCC 48, which carry 47% (textured) and 34% (smooth) of frame 7's output error. A larger TNR_OCC or TNR_EDGE raises the static gains but takes moving_fast below -0.5 dB (-0.60 dB at TNR_OCC 56, -0.62 dB at TNR_EDGE 24, with the detector off), so both keep their reset values. On the smooth scene 5 of 224 tile-frames take a vertical vector of 2 to 14 pixels in dark, vertically flat tiles, with no measurable effect on the figure. The textured scene takes none.

The moving sequences carry single-pixel highlights inside the moving block, which the detector flags at every threshold up to 1,024 (394 and 300 corrections over the two sequences at 640). Merged input and output share that change, so the moving-region figure at the reset values says less about the denoiser than it does with the detector off, where ``make psnr PSNR_ARGS=+DPCD_EN=0`` gives +6.40 dB and -0.43 dB in the two moving regions.

Coverage
--------

``make coverage`` builds the top-level testbench with line and user coverage, runs every test and seed of the list and merges the data. Only files under ``rtl/`` count toward lines and branches. A line point is a block, a case item or a leg of an if chain, and a branch point is either leg of any other ``if`` or ``?:``. The target fails when any of ``ing``, ``dpc``, ``mrg``, ``me``, ``tnr``, ``ref`` and ``csr`` is below 90% of its own lines or branches, when a cover point is never hit and the ``[cover]`` section of ``dv/coverage_waivers.txt`` gives no reason for it, and when that file lacks its ``[lines]`` or ``[cover]`` section or has a line the report cannot read. Line exclusions go in the ``[lines]`` section with a reason.

The figures come from the ``.ci/run`` of the Results section (95 runs, 936 s of run time on 8 cores shared with other jobs). The constant functions of the RAM wrappers, which pick a macro at elaboration, are excluded in the ``[lines]`` section, because Verilator counts their lines but never runs them.

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - Unit
     - Lines
     - Branches
   * - ``rtl/ing``
     - 97.8% (88/90)
     - 97.9% (190/194)
   * - ``rtl/dpc``
     - 100.0% (103/103)
     - 100.0% (152/152)
   * - ``rtl/mrg``
     - 100.0% (150/150)
     - 97.6% (365/374)
   * - ``rtl/me``
     - 97.5% (193/198)
     - 99.6% (265/266)
   * - ``rtl/tnr``
     - 100.0% (84/84)
     - 98.9% (89/90)
   * - ``rtl/ref``
     - 100.0% (125/125)
     - 99.2% (246/248)
   * - ``rtl/csr``
     - 100.0% (125/125)
     - 100.0% (68/68)
   * - ``rtl/common``
     - 100.0% (27/27)
     - 100.0% (118/118)
   * - Total
     - 99.2% (895/902)
     - 98.9% (1493/1510)

All 77 cover points were hit, ``c_slverr_mid_tile_row_motion`` through ``fault_slverr_me_row`` and ``c_balance2_saturates`` through ``ing_balance2_saturate``. The ``[cover]`` section lists none.

Mutants
-------

``dv/mutants/mutants.tsv`` holds one-line RTL faults, drawn by ``scripts/mutants.py draw`` with ``shuf`` over each unit's files and a fixed operator list, half in control logic. Each draw was committed before any run of its rows, and later draws only add rows. Each row names the check that kills it: a test, found by running the suite against the mutant, or a proof. ``make mutants`` applies each row to a copy of the committed tree and runs its check, every row of the table, and ends with ``N passed, M failed, W waived, K known survivors``. A build error, a wall-clock time-out or a proof that does not finish never counts as a kill. Before any mutant is built, every row's check is looked up. A test must be found by the runner of the unmutated simulation build, which ``make mutant-lookup T=<names>`` asks without running the test. An eqy proof must name the module of the row's file as its top, and an x-propagation proof must name a unit whose two harness modules are in ``dv/mutants`` of the committed tree. A row whose check is not found fails as ``no-such-test`` and is not run. A failed test counts as a kill only when its log shows that the runner started it, so the runner's ``no such test`` is never a kill. The target fails on a failed row and on more than two waived rows. A row listed as a known survivor names its check in front of its reason and is run like any other. It counts as a known survivor while it survives, and as failed once its check kills it, so that the list shrinks. No row is listed so now. ``scripts/mutants.py check`` reports every row whose old text is not at its line and every row whose check is not found.

The table holds 45 rows. The first draw had 30. M06 left when the dead clip of exposure 0's flat level was removed from ``ant_mrg_setup`` (the level cannot reach it, because exposure 0's ratio is loaded as 256 at every frame start), and M13 left when the zero extension it widened went from ``ant_tnr_lane`` in the split of the denoiser. Both lines are gone from the design. M23, M24, M26 and M27 left when the ingress line classification moved into new files. Three of those lines had moved rather than gone, so their rows are back with their original faults on the lines that now do the same job: M24 on the timeout of ``ant_ing_timer`` (its ``!tim_beat``), M26 on the virtual start of the same module (the ``&&`` before the line timer's compare) and M27 on the +63 saturation of the balance in ``ant_ing_balance``. M27 had been a known survivor and is now killed by ``ing_balance_saturate``, which also kills M39. M23 dropped the negation of the boundary in front of the balance update, and the update is now a select on ``advance`` without a negation, so its fault has no place on any line. M23, M24 and M26 were killed by tests before they left. M31 to M36 were drawn on the motion search and M37 to M40 on the reworked ingress files. No fault was rewritten and no row redrawn. M41 to M43 were written by hand, one for each bus wait mend of the reference engine, rather than drawn. M41 drops the offered AR from the read watchdog's waiting term and is killed by ``bus_ar_never_accepted``. M42 holds each W job until its AW handshake, which brings back W waiting for AWREADY with the burst length unchanged, and is killed by ``bus_w_before_aw``. M43 removes the stop beat of an abort in a fill start cycle and is killed by ``abort_fill_start``. No test that existed before these mends kills M41 or M43. M44 to M48 were also written by hand, one for each mend of the threshold, late-fill, long-line and stop-beat faults. M44 and M45 compare the unsaturated difference with OCC and with EDGE again, and ``tnr_thresholds_1023`` kills both. M46 clears the search's reference-row count at every tile row's end instead of at the next decision, which for a frame of one tile row is the old clear, and ``me_late_fill`` kills it. M47 forms the end beat's total in 10 bits again and is killed by ``repair_long_lines``. M48 lets the fill's stop beat count as soon as it arrives again, ahead of the rows binned before it, and is killed by ``me_fill_stop_race``.

``make mutants`` on this tree, two rows at a time, ended with ``35 passed, 0 failed, 2 waived, 0 known survivors``: 32 rows killed by their test, M03 proved by eqy and M01 and M38 proved by SymbiYosys. Against the model, M24 failed its test at the FRAME_TIMEOUT counter and M26 and M27 at the output pixels. Five rows are not killed by a test:

- M03 widens a zero extension whose extra bits the assignment drops, and eqy proves it equivalent to the original unit.
- M01 (the reset value of the defect map's walk position in ``ant_dpc_map``) and M38 (the reset value of the ingress frame parity) change a reset value that no output shows, and SymbiYosys proves it. The proof reads the unit, makes every undefined constant a free value and the register's reset value x, which stands for the original value and the mutant's, and ``xprop`` tracks x through the logic. ``abc pdr`` then proves that no output bit is x in any cycle after reset, for any input, further resets included, and any contents of the flops without reset, so the original and the mutant drive the same outputs. ``ant_ing`` is read at the four-slot size of its formal proofs, and its output data and sideband are checked on valid beats only, because a beat means nothing without valid and ``ant_dpc`` takes it only with a transfer. The defect map's RAMs are replaced by free read data, which stands for any contents, and the check asserts that nothing unknown reaches their ports. Each harness (``dv/mutants/<unit>_unit.sv``, ``<unit>_check.sv``) adds a lemma for the register, which the proof checks too. The proof fails, as it should, with x on the reset value of the next frame parity of the port, which ``ing_fs_parity`` shows, and on that of the map's busy flag (the register of M04).
- M17 changes a reset value that the first R beat after reset overwrites with equal values, and is waived with that reason.
- M33 sets the stage-1 valid of the binning in ``ant_me_bin`` at reset, which lets one stale word into each of the two binnings of ``ant_me_search``. It is waived. The stale word can only add a tile row or a reference row before the first frame after the reset, and that frame never searches. The binning shows the word at its own output, so a proof would have to take the whole of ``ant_me``. No test sees it, ``me_reset_search`` and ``reset_mid_search`` included (the latter passes with M33 applied on seeds 1 to 18), and ``reset_tile_row_end``, which resets the block while the stage holds the last word of a tile row (line 15 on seed 2, line 31 on seed 1), passes with M33 applied on both seeds. Before this round M01 was waived in its place, and M33 was a known survivor that the runner skipped.
