Ingress and exposure aligner
============================

The ingress unit (``ant_ing``) takes the sensor beats from ``s_axis``, numbers the lines of each exposure, stores them in a pool of 60 line slots and releases them as aligned triples, line y of every exposure in the same beat. It repairs what it can, declares missing what cannot arrive any more, and emits every frame with exactly H lines of W/4 beats. The rules below decide every output bit and every event count from the input beats, their cycle numbers and the output handshake.

We number cycles by the clock. A beat is a cycle with ``s_axis_tvalid`` high. Cycle t in the rules below is the cycle in which a beat is on ``s_axis``. Decisions about it are made in cycle t+1, and its events pulse in cycle t+2.

Aligned output
--------------

The output is the triple stream to ``ant_dpc`` (``ing_tri_valid``, ``dpc_tri_ready``, ``ing_tri_data``, ``ing_tri_sb``). Beat b of line y carries ``{exp2, exp1, exp0}``, each lane four 12-bit pixels of columns 4b to 4b+3 as they arrived on ``s_axis``.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Field
     - Value
   * - SOF
     - beat 0 of line 0
   * - SOL, EOL
     - beat 0 and beat W/4-1 of every line
   * - EOF
     - beat W/4-1 of line H-1
   * - PAR
     - bit 0 of the frame number (frames accepted since reset, from 0)
   * - LINE
     - y
   * - REP[e], UNT[e]
     - tags of exposure e's line y (below), 0 for disabled exposures
   * - FAULT
     - on the EOF beat only, 1 if the frame had an ingress fault, 0 on every other beat

A lane's data is:

- Stored line: the received beats, with beats at and past the line's received beat count replaced by zeros.
- Missing line: zeros.
- Disabled exposure (e >= N): zeros.

Lines leave in order y = 0 to H-1, one beat per clock while ``dpc_tri_ready`` is high. Line y is released once, for every enabled exposure, line y is either stored and complete or declared missing. Valid and data hold while ``dpc_tri_ready`` is low. ``ing_busy`` is high from cycle t+2 of the opening frame start through the cycle in which the frame's EOF beat transfers.

Frame open and frame drop
-------------------------

A frame is open from its accepted frame start until its EOF beat transfers. Only one frame is open at a time. An exposure-0 beat with ``tuser[0]`` set (frame start) in cycle t does the following:

- No frame open (the previous EOF transferred in cycle t or earlier) and CTRL.EN set in ``csr_cfg_next`` of cycle t+1: the frame opens. ``ing_fs_valid`` pulses in cycle t+1 with ``ing_fs_parity`` = bit 0 of the new frame number. W, H, N (EXPN, 0 read as 1), FRAME_TIMEOUT (FTO) and LINE_TIMEOUT (LTO) are taken from ``csr_cfg_next`` in that cycle and held for the frame. The beat is line 0 of exposure 0.
- No frame open and EN clear: no frame opens, and the line is dropped as a line outside a frame.
- A frame is open: the new frame is dropped whole, EV_FRAME_DROP pulses once (whatever EN is), and the unit enters drop mode.

In drop mode the exposure-0 lines, this frame start included, are discarded without a slot and without EV_LINE_DROP. An exposure e > 0 beat with frame start also puts that exposure into drop mode. Lines of an exposure in drop mode are discarded the same way. Lines of an exposure not yet in drop mode still belong to the open frame and follow the normal rules. Drop mode ends at the next exposure-0 frame start, which is handled by the list above.

Every exposure-0 line start while the frame is open and not timed out counts as an exposure-0 line start of the open frame (see the line timer), whether the line is stored, extra or discarded in drop mode. So in drop mode each exposure-0 line start of the dropped frame advances C0 of the open frame, and the open frame's exposure-0 line with the index it takes is declared missing. The open frame then finishes while the sensor streams on.

Line starts and line ends
-------------------------

The stream is line-interleaved, so one line is in progress at a time. A beat starts a new line if no line is in progress, if it has ``tuser[0]`` set, or if its exposure index differs from that of the line in progress. Otherwise it continues the line in progress.

A line ends:

- with ``tlast`` on its last beat (in the cycle of that beat),
- without ``tlast`` when the next line starts (in the cycle of that beat), or
- without ``tlast`` when the frame times out.

Exposure numbering
------------------

Exposure 0 is the time base. We keep C0, the number of exposure-0 line starts of the open frame, real or virtual. The opening frame start makes C0 = 1. A real exposure-0 line start gets line index C0 and then increments C0. C0 saturates at 8191.

Exposure e > 0 (e < N):

- Its frame start is accepted if C0 is at most the exposure's window in the cycle of the beat (counting a virtual start in that cycle). The line is line 0, the exposure is started, and its stagger s_e = C0 - 1 is the exposure-0 line index current at its frame start (s_0 = 0), unless the frame start is moved to the next period (below). Otherwise EV_SOF_REJECT and EV_LINE_DROP pulse, the line is dropped, and the exposure stays unstarted for the rest of the frame.
- A second frame start of a started exposure in the same frame is dropped (EV_LINE_DROP) and takes no number.
- Every other line start of a started exposure takes the next index in order (1, 2, ...), even if the line is then dropped.
- A line of an unstarted exposure is dropped (EV_LINE_DROP).

The windows follow the sensor's limit of 16 lines between consecutive exposures:

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - Exposure
     - Frame start accepted while
     - Unstarted, every line missing once
   * - 1
     - C0 <= 17
     - C0 >= 18
   * - 2
     - C0 <= s'_1 + 17
     - C0 >= s'_1 + 18

Here s'_1 = s_1 if exposure 1's frame start has been accepted in this frame, and 16 otherwise.

Line timer and virtual starts
-----------------------------

A line timer runs while a frame is open and not timed out. If the last exposure-0 line start, real or virtual, was in cycle t, a virtual exposure-0 line start happens in cycle t + L unless a real exposure-0 line starts in cycles t+1 to t+L. A virtual start increments C0, so the index it skips is declared missing, and a real exposure-0 line arriving later gets the next index. The timer keeps running after line H-1 until the frame closes. LTO = 0 disables the timer. A beat in the cycle of a virtual start is handled after it, and no virtual start happens in the cycle of a frame timeout.

The interval L is LTO while C0 < H. Once C0 >= H, exposure 0 has no line left to lose, and L becomes the measured line period P if the frame has one. P is the length in cycles of the most recent period of the frame that both began and ended with a real exposure-0 line start (the opening frame start counts as one, and so does every exposure-0 line start of the rules above, extra or discarded lines included). Without such a period L stays LTO. The virtual starts after exposure 0's last line then fall on the sensor's own period boundaries, and the balance below keeps working for the lines of exposures 1 and 2 that follow it.

LTO must exceed the longest exposure-0 line period and stay below twice the shortest. We use 1.5 line periods.

Periods and lost lines of exposures 1 and 2
-------------------------------------------

Period j is the time from exposure-0 line start j to line start j+1 (real or virtual). A started exposure e > 0 expects one line start per period, beginning with the period of its frame start. For each such exposure we keep a balance B, the number of its line starts minus the number of its periods that have ended, and the count c of its line starts in the current period. Its frame start sets B = 0 and c = 1.

A frame start can fall in a period that exposure 0 ended with a virtual start because it lost the line of the frame start's own period. The frame start is then moved to the next period if all of these hold:

- the period began with a real exposure-0 line start in cycle t0 and P is known,
- the frame start came in cycle t0 + P - floor(P/8) or later,
- the period ends with a virtual start.

At that virtual start B and c of the exposure keep their values, and its stagger s_e grows by one (for exposure 1 this also widens exposure 2's window). A frame start in the cycle of a virtual start already belongs to the new period and is never moved.

At each exposure-0 line start (the end of a period):

- B becomes B + c - 1.
- If c = 1, the new B is negative and the line's number k is below H - 1, the one line of that period is renumbered from k to min(k - B, H - 1), the skipped indices are declared missing, the next index becomes the new number plus 1, and B becomes 0. If that line was dropped at the port, its new number is declared missing as well.
- c becomes 0.

A lost line therefore leaves the balance at -1 through the following period, whose single line is moved up by one. A late line comes with the on-time line in the same period, the balance returns to 0, and both keep their order. A period split by a virtual start can hold two lines and the next none, which also leaves the balance at 0. In the single-loss case this is the rule "an empty period followed by a period with exactly one line".

Both counts are bounded. c stops at 2, so a period adds at most 1 to B however many lines it holds, and B saturates at -64 and +63. B reaches +63 only when an exposure runs 63 lines ahead of its stagger, and -64 only when it sends no line for 64 periods.

A line that starts with c = 0 while B < 0 is held: the aligner does not release it before the next exposure-0 line start or a second line start of the same exposure in that period, because its number is not final. Lines of exposure 0 are never held.

A started exposure e > 0 also has its line y declared missing once C0 >= y + s_e + 3 (backstop). The line's period is y + s_e and it may start one period late, so it is declared missing at the start of the period after that, in the same cycle as by the balance rule. A line numbered y that arrives after that is dropped (EV_LINE_DROP) and takes no slot. Unstarted exposures follow the window table above.

Both the tail interval P and the moved frame start infer a period boundary from timing. They find the loss only if the sensor keeps its line period after exposure 0's last line and starts the lines of exposures 1 and 2 after the boundary they belong to. If it drifts by more than the free part of a period, a lost line of exposure e can still go undetected and the later lines of that exposure shift by one. The line geometry stays exact and the frame carries FAULT, because a line is then declared missing at the end of the frame.

Port drops
----------

A line is dropped at the port, takes no slot and pulses EV_LINE_DROP once if it is:

- of exposure index 3 (always, drop mode or not),
- not in drop mode and outside an open frame, or in a frame that has timed out,
- of a disabled exposure (e >= N),
- of an exposure without an accepted frame start (a rejected frame start pulses EV_SOF_REJECT as well),
- a second frame start of exposure e > 0,
- numbered H or more (extra line),
- numbered y while its line y is already declared missing by the backstop.

Beats after the first of a dropped line are discarded with it.

Pool and stored lines
---------------------

Every other line takes a free slot at its first beat. If all 60 slots are in use, EV_POOL_FULL pulses, the line is dropped and its index is declared missing at once. A slot is in use from the line start that takes it until the EOL beat of the released line transfers on the output. A line starting in cycle t can use the slots of lines whose EOL beat transferred in cycle t or earlier.

A stored line keeps its first W/4 beats. It is tagged when it ends:

.. list-table::
   :header-rows: 1
   :widths: 30 15 15 40

   * - Line
     - REP
     - UNT
     - Event at the line end
   * - W/4 beats, ``tlast`` on beat W/4-1
     - 0
     - 0
     - none
   * - short: fewer than W/4 beats, or no ``tlast``
     - 1
     - 1
     - EV_LINE_PAD
   * - long: more than W/4 beats
     - 1
     - from the other rows
     - EV_LINE_TRUNC
   * - flagged: ``tuser[3]`` on any beat
     - 1
     - 1
     - EV_LINE_FLAG

The rows combine. A line of 1000 beats without ``tlast`` at W = 3840 is short and long, so it pulses EV_LINE_PAD and EV_LINE_TRUNC in the same cycle. Missing lines carry REP = UNT = 1.

Frame timeout
-------------

A frame owes a line while some line y < H of an enabled exposure is neither final nor declared missing. A line is final once it is stored, has ended and is not held. After the decisions of a cycle the frame owes nothing if every one of these holds:

- exposure 0: C0 >= H,
- each started exposure e > 0: the index its next line would take is H or more, or C0 >= H + s_e + 2 (the backstop of line H-1, with s_e one larger after a moved frame start),
- each unstarted exposure e > 0 with e < N: C0 is past its window (the right column of the window table),
- no stored line is in progress and no line is held.

Disabled exposures (e >= N) owe nothing. Once a frame owes nothing it stays so until it closes, because every later line is dropped at the port as an extra line, a line past its backstop or a line of an exposure without a frame start.

If a frame is open, not timed out and owes a line, and the last beat of any exposure (or the opening frame start) was in cycle t, the frame times out in cycle t + FTO unless a beat arrives in cycles t+1 to t+FTO or the frame owes nothing after the decisions of cycle t+FTO-1. FTO = 0 disables the timeout. On timeout EV_FRAME_TIMEOUT pulses, the line in progress ends without ``tlast``, held lines become final, every line the frame still owes is declared missing, and every later line is dropped at the port until the frame closes. The stored lines are released as usual and free their slots, so the pool is empty when the frame closes.

The output handshake plays no part in the timeout. A frame that owes nothing waits for the output as long as the output is held off, and it closes without EV_FRAME_TIMEOUT when its EOF beat transfers. Every beat and the opening frame start restart the timer, and FTO is taken again at every frame open, so nothing of the timer carries over from one frame to the next.

Frame fault
-----------

FAULT on the EOF beat is 1 if any of these holds:

- a released line of the frame has any REP bit set (this includes every missing line),
- the frame timed out in a cycle t <= c - 3,
- a line of the frame window was dropped at the port (EV_LINE_DROP or EV_POOL_FULL) with its first beat in a cycle t <= c - 3,

where c is the first cycle in which the SOL beat of line H-1 is valid on the output. The window starts with the opening frame start. Discarded lines in drop mode are no fault.

Events
------

``ing_ev[i]`` is a one-cycle pulse of event i of the event list. Each counted item pulses once.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Event
     - Cycle of the pulse
   * - EV_FRAME_DROP
     - t+2, t the cycle of the dropped frame start
   * - EV_LINE_DROP, EV_SOF_REJECT, EV_POOL_FULL
     - t+2, t the cycle of the line's first beat
   * - EV_LINE_PAD, EV_LINE_TRUNC, EV_LINE_FLAG
     - t+2, t the cycle in which the stored line ends (its ``tlast`` beat, the beat that starts the next line, or the timeout)
   * - EV_FRAME_TIMEOUT
     - t+2, t the cycle of the timeout
   * - EV_LINE_MISSING
     - once per missing line of each enabled exposure, at its release: if line y has k missing lanes and its SOL beat transfers in cycle c, the pulses are in cycles c+1 to c+k

A line that starts and ends in the same beat pulses its start and end events in the same cycle. Start and end events of different lines can share a cycle on different bits. Two stored lines can end in the same cycle (a one-beat line ending the line before it). EV_LINE_PAD and EV_LINE_FLAG are therefore queued: each pulses at most once a cycle, in order, from t+2 on or as soon as the earlier pulses of the same event have gone.

Timing limits
-------------

The unit takes one beat per clock without gaps, and emits one beat per clock with no bubble between lines of a frame when lines are ready. The limits below keep the pool from dropping lines.

- Line period. Exposure-0 line starts must be at least N x W/4 cycles apart on average, the input's full occupancy. At 3840 pixels and three exposures this is 2,880 cycles, against the 4,259-cycle period at 60 fps.
- Line order. In each sensor line period exposure 0's line starts first. A line of exposure 1 or 2 that starts before it falls into the previous period.
- Stagger. Exposure e's line y starts in period y + s_e with s_1 <= 16 and s_2 - s_1 <= 16, at most one period late.
- Vertical blanking, measured on exposure 0 from the start of line H-1 to the next frame start. It must cover the stagger of the last exposure s_{N-1}, the backstop that closes a frame whose last lines are lost, the release of line H-1, the drain of the last tile row through the 16-line delay line downstream, and the wait for a frame's last write response, because the next frame's reference decision is made only after it: more than (s_{N-1} + 2) x LTO + 17 x W/4 cycles plus the time from a frame's last W beat to its last write response, which is at most REF_B_DEADLINE cycles. With three exposures at the largest stagger (s_2 = 32), W = 3840, LTO = 6,400 cycles and REF_B_DEADLINE at its reset value of 65,536 cycles this is 299,456 cycles or 71 line periods of 4,259 cycles (the 60 fps frame has 90). A clean frame closes about 2 + s_{N-1} line periods after exposure-0 line H-1, so a shorter blanking works until a frame's last line is lost, and then the next frame is dropped. A late last write response holds the next frame's decision and keeps that frame open at the aligner, so without the write-response term the frame start after it is dropped whole, or with a frame taller than the delay line the pool fills.
- Output back-pressure. At the maximum stagger (16 and 32 lines) the pool holds 2·s_2 - s_1 + 3 = 51 lines in steady state and at most 2·s_2 - s_1 + 6 = 54 while exposure 2's line y, one period late, is still leaving as its line y+1 starts. That leaves 6 slots, two line periods of input, so the output may be held not ready for up to two line periods without a pool drop. It must then run at full rate until the backlog is gone, which at 3840 x 2160 and 60 fps takes about one line period for every 3.4 line periods of free running. At a stagger of 8 and 16 lines the pool holds at most 30 lines and the margin is 30 slots, ten line periods.

Reset
-----

Reset closes any open frame, empties the pool, clears drop mode and restarts frame numbering at 0. No output beat is valid in reset. A beat in the first cycle after reset is taken by the rules above. A sensor that runs on through a reset is mid-line: the first beat after reset starts a line outside a frame and is dropped with EV_LINE_DROP, like every line until the next exposure-0 frame start.
