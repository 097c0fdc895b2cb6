Reference engine and DRAM
=========================

The reference engine (``ant_ref``) keeps the previous denoised frame in DRAM and serves it back to the denoiser and the motion estimator. Every output beat of ``ant_tnr`` is companded to 16 bits and written to one of two frame buffers. The other buffer, written by the previous frame, is fetched line by line into an on-chip band of 50 lines, from which the motion-compensated reads are served. We alone decide, once per frame, whether the frame runs with its reference or restarts, and we track every burst on the AXI4 manager port so that no late or failed transfer ever reaches the band or marks a buffer valid.

Frame numbering follows ``ant_ing``: accepted frames are numbered 0, 1, 2, ... from reset and frame n has parity p = n mod 2. Frame n writes buffer p (0 is A, 1 is B) and reads buffer 1-p, so a frame never reads the buffer it writes.

Frame-level values
------------------

In the cycle after ``ing_fs_valid`` we copy shadow bank ``ing_fs_parity`` into our own copy for that parity. When we make frame n's decision we take the fields below from that copy into one frame context, which both the fill and the write path of frame n use until the decision of frame n+1. We ignore BASE[11:0] and PITCH[8:0], so bases are 4 KB aligned and the pitch is a multiple of 512 bytes.

.. list-table::
   :header-rows: 1
   :widths: 20 22 58

   * - Field
     - Register
     - Use
   * - W, H
     - FRAME_SIZE
     - Line length in pixels and frame height
   * - F
     - CTRL[4:3]
     - Output fraction bits, 0 to 2, recorded with the buffer. A write of 3 to CTRL.FRAC is stored as 2, so F is never 3
   * - RESTART
     - COMMAND[1], one frame
     - Forces a restarted reference
   * - BASE_A, BASE_B
     - REF_BASE_A, REF_BASE_B
     - Buffer base addresses
   * - PITCH
     - REF_PITCH
     - Bytes from one line to the next, at least 2W
   * - RD_WDOG, WR_WDOG
     - REF_RD_WDOG, REF_WR_WDOG
     - Watchdog limits in cycles, 0 acts as 1
   * - B_DEADLINE
     - REF_B_DEADLINE
     - Cycles allowed for the frame's last write responses

Software keeps the two buffers apart (no address of one lies within H x PITCH bytes of the other's base). We do not check this.

DRAM format
-----------

A buffer holds H lines. Line y starts at byte address BASE + y x PITCH. Pixel x of a line is a 16-bit companded code at byte offset 2x, little-endian, so pixel x lies in bits [16(x mod 16)+15 : 16(x mod 16)] of the 256-bit word x/16 of the line. A line is W/16 words. Bytes between 2W and PITCH are never written or read.

The companding rule maps a 20-bit linear pixel p to a code c:

- p < 2^14: c = p.
- p in octave k, that is 2^k <= p < 2^(k+1) with k = 14 to 19: c = min(65535, 16384 + 8192 (k-14) + ((p - 2^k + 2^(k-14)) >> (k-13))).

The rounding adds half a step, so a value just below an octave boundary takes the first code of the next octave, and the top of octave 19 saturates at 65535. Decompanding maps a code back to 20 bits:

- c < 16384: p = c.
- otherwise k = 14 + ((c - 16384) >> 13), m = (c - 16384) mod 8192 and p = 2^k + (m << (k-13)).

Decompanding the largest code gives 1,048,512. A pixel that goes through the DRAM therefore comes back as decompand(compand(p)).

Write traffic
-------------

We take the write stream (``tnr_wr_*``) at up to one beat per clock. Four beats make one 256-bit word (beat b of a line fills lanes 4(b mod 4) to 4(b mod 4)+3 of word b/4). The words collect in a write buffer of two lines (480 words) and leave as INCR bursts of 32-byte beats.

- A line is cut into bursts of 16 words from its start, and the last burst takes the remaining W/16 mod 16 words (or 16). Every burst starts on a 512-byte boundary, so it never crosses 4 KB.
- Bursts leave in line order, and within a line in address order. AWID is 0, AWSIZE 5, AWBURST INCR, AWCACHE 0011 and AWPROT 000.
- An AW is issued only when all its words are in the write buffer. Its W beats are queued in the same cycle, so the AW of a burst never waits for its own W handshakes, nor its W beats for its AW handshake. The W beats of a burst may be offered before, with or after its AW handshake. One AW is offered at a time, and the next burst's AW and W beats are queued only after its AW handshake, so the W beats never run more than one burst ahead of the AW handshakes. The W beats of a burst are in order, with WLAST on the last one. W beats of different bursts never interleave and follow the order of the AWs.
- WSTRB is all ones, except for beats read from the write buffer after a write watchdog give-up, which carry WSTRB zero (their data is no longer wanted, but the accepted AW is still owed its beats).
- At most 16 write bursts wait for their B response. We keep them in the write ledger from the AW handshake to their B, whichever frame they belong to, so the ledger is full when AW handshakes outnumber B handshakes by 16. BREADY is high from cycle t0+3 of the block's Reset section.
- ``ref_wr_ready`` is low while the write buffer has no room, and on the SOF beat of frame n until we have made frame n's decision.

Read traffic
------------

A frame with ``use_ref`` = 1 fetches lines 0 to H-1 of its reference buffer in order, each line cut into bursts exactly like a write. ARID is 0 and ARSIZE, ARBURST, ARCACHE and ARPROT are as for writes. The fill starts at the decision and runs as far ahead as the band allows:

- Line L goes into band slot L mod 50. A slot holding line j is free again once the write stream has taken the last beat of line j+16 of the same frame. So line L may be requested when L < 50, or when at least L-33 lines of the frame have been written.
- At most 16 read bursts are in flight (AR handshake to the last R beat). RREADY is high from cycle t0+3 of the block's Reset section.
- Lines count as filled in order: line L is filled when the last beat of its last burst has arrived with OKAY.
- A frame with ``use_ref`` = 0 issues no read.

Every R beat that is written into the band is copied to ``ref_fill_*`` in the cycle it is written. Beats that are discarded (see below) are not copied.

Order per frame
---------------

For frame n with parity p the traffic is:

#. Frame n opens (``ing_fs_valid``).
#. Once frame n-1's writes have completed, we make frame n's decision and offer it on ``ref_dec_valid``. A frame's writes complete when its last B is back or its deadline has passed. Those of a frame given up or discarded whole complete at the later of its give-up and the taking of its EOF beat on the write stream, with no deadline and no wait for its B responses.
#. With ``use_ref`` = 1 the fill of buffer 1-p starts at once.
#. Frame n's write stream starts after ant_me took the decision. Its writes go to buffer p.
#. After the last W beat of the frame we wait for its B responses, for at most B_DEADLINE cycles.

Frame n's writes to buffer p start only after frame n-1's reads of buffer p have all been filled or abandoned, because frame n's first beat follows frame n-1's last beat, and frame n-1's MC reads needed every line. Frame n's reads of buffer 1-p start only after every write response of frame n-1 has arrived or the deadline has passed. A frame whose writes were given up or discarded leaves its buffer invalid, so the next frame does not read it. A read of an abandoned fill may still be in flight when the next frame writes that buffer. The read data is discarded, so the order of the two at the DRAM does not matter.

Decision and validity
---------------------

We keep for each buffer a valid bit (``ref_buf_valid`` = {B, A}) and a record {W, H, base, PITCH, F} of the frame that wrote it. Reset clears both valid bits.

Frame n's decision is made when frame n has opened and frame n-1's writes have completed, in frame order, one per frame. It is

  use_ref = valid[1-p] and record[1-p] = {W, H, BASE of buffer 1-p, PITCH, F} of frame n and not RESTART of frame n and no read give-up is pending.

We pulse EV_REF_RESTART when use_ref is 0. The decision is held on ``ref_dec_valid`` / ``ref_dec_use_ref`` until ``me_dec_ready``. A change of F restarts the reference, because the stored codes are on the old output scale.

Buffer p becomes invalid when frame n's SOF beat is taken on the write stream. It becomes valid, with frame n's record, when all of these hold:

- every write burst of the frame returned OKAY before the deadline;
- no W data of the frame was dropped (no write give-up during the frame);
- FAULT was 0 on the frame's EOF beat;
- frame n had no read error and no read watchdog expiry (counted from its fill start cycle, see Errors and watchdogs).

A read error or read watchdog expiry in any frame clears both valid bits at once. If it happens in the same cycle as a validation, the clear wins.

Errors and watchdogs
--------------------

.. list-table::
   :header-rows: 1
   :widths: 22 20 58

   * - Fault
     - Event
     - Outcome
   * - SLVERR or DECERR on a fill R beat of the current frame
     - EV_RD_ERR, once per frame
     - The fill fails at line L, the line of the beat. No further AR this frame. Outstanding reads complete and are discarded. Both buffers invalid. MC responses of tile rows r >= max(0, ceil((L-31)/16)) have ``ok`` = 0.
   * - Read path waiting for RD_WDOG cycles in a row (see below)
     - EV_RD_WDOG
     - Read give-up. Every outstanding read is discarded when it arrives. An AR offered at the expiry stays until accepted, and its data is discarded too. No AR is issued until none is offered or outstanding. If the current frame's fill is running it fails at its first line not yet filled, as for a read error (without EV_RD_ERR). Both buffers invalid. The watchdog does not fire again while the give-up is pending.
   * - SLVERR or DECERR on a B of the current frame
     - EV_WR_ERR, once per response
     - The remaining writes are still issued. The frame's buffer stays invalid.
   * - Write path blocked for WR_WDOG cycles in a row (see below)
     - EV_WR_WDOG
     - Write give-up. The frame's remaining writes are dropped, its stream is still taken and discarded. An AW already offered stays until accepted and gets its W beats. No new AW is issued until every accepted burst has had its W beats and its B. The give-up is pending from the expiry cycle until that has happened and the write buffer is empty, and one cycle more, and the watchdog does not fire again meanwhile. A frame whose SOF beat is taken on the write stream while the give-up is pending is discarded whole. The frame's buffer stays invalid.
   * - Last B of a frame not back B_DEADLINE cycles after its last W beat
     - EV_B_DEADLINE
     - The frame's writes count as completed, so the next decision can go ahead. Its remaining B responses are discarded when they arrive and keep their ledger entries until then. The frame's buffer stays invalid.

The read path waits in a cycle without an R beat in which reads are outstanding, or in which none is outstanding and an offered AR (ARVALID high) is not accepted. An AR that the subordinate never accepts is therefore bounded by RD_WDOG as an R beat that never comes is, and AR handshakes do not restart the count while reads are outstanding.

The write path is blocked in a cycle with no AW or W handshake in which either

- AWVALID or WVALID is high, or
- the write ledger is full, no B arrives and no deadline runs.

With the later of the frame's last W beat and its last AW handshake in cycle w, its last B is in time up to and including cycle w + B_DEADLINE + 1, and the deadline passes at the end of that cycle without it (B_DEADLINE 0 acts as 1). A deadline runs from cycle w+1 up to and including the cycle in which the last B arrives or the deadline passes. A frame given up or discarded whole runs none. Any other cycle starts the count again. The second case bounds every wait for a write response outside a deadline: a frame whose bursts cannot enter the ledger gives up after WR_WDOG cycles, so its stream keeps flowing, the output runs on and its decision, and the next frame's, are not held. While the subordinate withholds B, the give-up stays pending and each frame that starts is discarded whole on the write path, so the next frames run with a restarted reference. Once the withheld responses arrive they are discarded, the give-up ends and writing resumes with the next frame that starts.

Each event of the table pulses on ``ref_ev`` two cycles after the cycle that raises it, which is the cycle of the error beat or the B, or the cycle in which a watchdog's count or the deadline reaches its limit. A read error or a watchdog expiry takes effect in its own cycle. We decide no read in that cycle, so no AR follows an error beat or appears during a give-up, not even one that would have been decided in the same cycle.

Frame n's fill starts in the cycle after its decision. A frame's read errors and read watchdog expiries are those from its fill start cycle up to the cycle before the next frame's fill start. A read error or expiry in the decision cycle gives use_ref = 0. One in the fill start cycle is the new frame's: with use_ref = 1 its fill fails at line 0 before any AR and sends its stop beat in the next cycle, and in either case the frame's buffer does not become valid. So no decision outlives an abort that falls between it and its fill start, and no AR is issued to a buffer an error has invalidated.

A response that belongs to an abandoned fill or to a frame past its deadline or give-up is accepted and discarded without an event, whatever its RESP. The read and write ledgers are in order, so we know for every beat which case applies. A discarded R beat never reaches the band or ``ref_fill_*``.

With a read give-up pending at a frame's decision the frame restarts, because its fill could not start. With a write give-up pending at a frame's SOF the whole frame is discarded, so the bus is never left with a partly written frame whose earlier bursts are still owed.

Motion-compensated read port
----------------------------

ant_tnr sends one request per beat {line y, beat b, mvx, mvy}. The four response pixels are the reference pixels at rows y + mvy and columns 4b + k + mvx (k = 0 to 3), decompanded. Coordinates outside the frame are mirrored with the same color: r < 0 gives -r and r >= H gives 2H-2-r, and columns likewise with W. A coordinate still outside after one mirror (only possible with W or H = 16 and a vector of 16) is mirrored once more.

- Ready. Let t = y >> 4. ``ref_mc_req_ready`` is high when the frame runs without a reference, when its fill has failed, or when lines 0 to min(16t+31, H-1) are filled. It only looks at registered fill state, so it rises at most one cycle after the line that completes the window.
- Latency. The response for a request taken in cycle t is valid in cycle t+6, in request order, with no ready. One request per clock is sustained.
- ok. ``ref_mc_rsp_ok`` is 1 when the frame runs with a reference and its fill has not failed, or has failed at line L and t < max(0, ceil((L-31)/16)). It is decided when the request is taken. A row that was served before a failure never needs a line at or after the failing one, so it never changes its answer.
- A request with ``ok`` = 0 returns unspecified data.
- Requests in a frame with ``use_ref`` = 0 are taken at once and answered with ``ok`` = 0.

Refine read port
----------------

For the search build ant_me reads two band rows per request: {line0, line1, x}, with x a signed multiple of 16 from -16 to W-32. The response carries, for each line, the 48 companded codes at columns x to x+47, column x+i in bits [16i+15:16i]. Columns outside the frame are mirrored as for the MC port. Lines are used as given (ant_me mirrors rows itself).

- ``ref_rf_req_ready`` is low in any cycle in which an MC request is taken, so MC reads have priority and the refine slips a cycle.
- The response is valid 6 cycles after the request was taken, in order, with no ready.
- The data is unspecified for a line that is not in the band (not yet filled or already freed).

Fill stream
-----------

``ref_fill_valid`` pulses for every R beat written into the band, with the line number, the word index within the line (0 to W/16-1) and the 256-bit word as it arrived from DRAM (16 companded pixels). There is no ready.

When a frame's fill fails through a read error or a read give-up, we send one stop beat in the cycle after the failure:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Port
     - Stop beat
   * - ``ref_fill_valid``
     - 1
   * - ``ref_fill_word``
     - 0xFF (REF_FILL_STOP), which no data beat carries because a line has at most 240 words
   * - ``ref_fill_line``
     - L, the first line not filled
   * - ``ref_fill_data``
     - not defined (the last good beat's data is held)

The stop beat is the frame's last fill beat, and the band is not written in its cycle. We send it once per failed fill and never otherwise. A frame whose fill completes, a frame with ``use_ref`` = 0 and a give-up that finds the frame's fill complete or already failed send none. An error or expiry in the cycle in which the next frame's fill starts fails that new fill at line 0 if it uses its reference, and sends the stop beat with L = 0 in the next cycle; it sends none for the fill before. ant_me takes the stop beat as the end of the frame's reference rows, so it stops waiting for lines L onwards.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 30 8 8 54

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``csr_cfg_bank0``, ``csr_cfg_bank1``
     - in
     - ANT_CFG_W
     - Shadow banks
   * - ``ing_fs_valid``, ``ing_fs_parity``
     - in
     - 1, 1
     - Frame opened, and its parity
   * - ``tnr_wr_valid`` / ``ref_wr_ready``
     - in / out
     - 1
     - Write stream handshake
   * - ``tnr_wr_data``, ``tnr_wr_sb``
     - in
     - 80, ANT_SB_W
     - Four 20-bit pixels and the sideband of the beat
   * - ``tnr_mc_req_*`` / ``ref_mc_req_ready``
     - in / out
     - 
     - MC request {line, beat, mvx, mvy}
   * - ``ref_mc_rsp_valid``, ``ref_mc_rsp_data``, ``ref_mc_rsp_ok``
     - out
     - 1, 80, 1
     - MC response
   * - ``ref_dec_valid``, ``ref_dec_use_ref`` / ``me_dec_ready``
     - out / in
     - 1, 1
     - Per-frame decision
   * - ``ref_fill_valid``, ``ref_fill_line``, ``ref_fill_word``, ``ref_fill_data``
     - out
     - 1, 12, 8, 256
     - Fill stream
   * - ``me_rf_req_valid``, ``me_rf_req_line0``, ``me_rf_req_line1``, ``me_rf_req_x`` / ``ref_rf_req_ready``
     - in / out
     - 1, 12, 12, 13
     - Refine request, x signed
   * - ``ref_rf_rsp_valid``, ``ref_rf_rsp_data0``, ``ref_rf_rsp_data1``
     - out
     - 1, 768, 768
     - Refine response
   * - ``m_axi_*``
     - 
     - 
     - AXI4 manager, 256-bit data, 32-bit address
   * - ``ref_buf_valid``
     - out
     - 2
     - {B, A} valid, to STATUS[3:2]
   * - ``ref_ev``
     - out
     - 6
     - Event pulses RD_ERR, WR_ERR, RD_WDOG, WR_WDOG, B_DEADLINE, REF_RESTART (events 9 to 14)

Reset
-----

``rst_n`` is also ARESETn, so the subordinate is reset with us and no transfer survives a reset. With cycles numbered as in the block's Reset section, ARVALID, AWVALID, WVALID, BREADY, RREADY, ``ref_wr_ready``, ``ref_mc_req_ready``, ``ref_rf_req_ready``, ``ref_dec_valid``, ``ref_mc_rsp_valid``, ``ref_rf_rsp_valid`` and ``ref_fill_valid`` are low while ``rst_n`` is low and through cycle t0+2. BREADY and RREADY are high from t0+3, and the three request readies can rise from t0+3, so a request offered in t0+2 is taken in t0+3 at the earliest. Reset clears both valid bits and the frame numbering, and empties both ledgers, the write buffer and the band. Band and write-buffer RAM contents are not reset and are never read before being written.
