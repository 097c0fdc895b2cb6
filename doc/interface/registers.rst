Registers
=========

The register block (``ant_csr``) is an AMBA 3 APB subordinate with a 12-bit byte address and 32-bit word accesses. It holds two kinds of registers. Frame-level registers configure a whole frame. Software writes them into the working set, and they take effect together at the first exposure-0 frame start after a commit. Every other register (status, interrupts, counters, table and defect-map ports) acts at once.

APB access
----------

- The block answers with zero wait states. ``pready`` is low while ``rst_n`` is low and through cycle t0+2 of the Reset section, and high at every other time.
- A transfer is a setup cycle (``psel`` high, ``penable`` low) followed by one access cycle (``psel`` and ``penable`` high). ``paddr``, ``pwrite`` and ``pwdata`` must hold from the setup cycle to the end of the access cycle.
- ``paddr[1:0]`` is ignored. Every access moves a whole word.
- A write takes effect at the clock edge that ends the access cycle. A read returns the register as it is during the access cycle, so an event or a frame start in that same cycle is not yet seen.
- ``prdata`` and ``pslverr`` are valid in the access cycle only. Outside a read access ``prdata`` is 0, and ``pslverr`` is low outside the access cycle.
- Reserved bits read 0 and ignore writes. A read of a write-only register returns 0 without an error.

``pslverr`` is raised in the access cycle, the access has no effect and a read returns 0, in exactly these cases:

- the address is not in the register table below (read or write),
- a write to a read-only register (ID, STATUS, CNT[i], DPC_MAP_COUNT),
- a write to DPC_MAP_CTRL or DPC_MAP_DATA while DPCS_EN is set in either shadow bank,
- a write to DPC_MAP_DATA while DPC_MAP_COUNT is 4096,
- a write to TBL_DATA while TBL_CTRL.SEL is 3.

Register table
--------------

Access codes: RW read and write, RO read only, WO write only (reads return 0), W1C write 1 to clear, F frame-level (working set, shadowed). Reset values are full 32-bit words.

.. list-table::
   :header-rows: 1
   :widths: 10 18 8 64

   * - Address
     - Name
     - Access
     - Reset
   * - 0x000
     - ID
     - RO
     - 0x414E5431
   * - 0x004
     - CTRL
     - RW, F
     - 0x00001716
   * - 0x008
     - COMMAND
     - RW
     - 0x00000000
   * - 0x00C
     - FRAME_SIZE
     - RW, F
     - 0x08700F00
   * - 0x010
     - FRAME_TIMEOUT
     - RW, F
     - 0x00100000
   * - 0x014
     - LINE_TIMEOUT
     - RW, F
     - 0x00001900
   * - 0x020, 0x024, 0x028
     - BLACK0, BLACK1, BLACK2
     - RW, F
     - 0x00000040
   * - 0x030
     - RATIO1
     - RW, F
     - 0x00000800
   * - 0x034
     - RATIO2
     - RW, F
     - 0x00004000
   * - 0x038
     - GAIN
     - RW, F
     - 0x00000000
   * - 0x040, 0x044, 0x048
     - KNEE0, KNEE1, KNEE2
     - RW, F
     - 0x0FC00C00
   * - 0x04C
     - FLOOR
     - RW, F
     - 0x00000100
   * - 0x050
     - GHOST
     - RW, F
     - 0x00000900
   * - 0x058
     - ME_ZERO
     - RW, F
     - 0x24000040
   * - 0x060
     - TNR_CAP
     - RW, F
     - 0x000000C0
   * - 0x064
     - TNR_OCC
     - RW, F
     - 0x00000030
   * - 0x068
     - TNR_SPATIAL
     - RW, F
     - 0x00010204
   * - 0x06C
     - TNR_EDGE
     - RW, F
     - 0x00000010
   * - 0x070
     - REF_BASE_A
     - RW, F
     - 0x00000000
   * - 0x074
     - REF_BASE_B
     - RW, F
     - 0x01000000
   * - 0x078
     - REF_PITCH
     - RW, F
     - 0x00001E00
   * - 0x07C
     - REF_RD_WDOG
     - RW, F
     - 0x00001000
   * - 0x080
     - REF_WR_WDOG
     - RW, F
     - 0x00001000
   * - 0x084
     - REF_B_DEADLINE
     - RW, F
     - 0x00010000
   * - 0x090
     - DPC_CTRL
     - RW, F
     - 0x00000280
   * - 0x100
     - STATUS
     - RO
     - 0x00000000
   * - 0x104
     - IRQ_STATUS
     - W1C
     - 0x00000000
   * - 0x108
     - IRQ_ENABLE
     - RW
     - 0x00000000
   * - 0x10C
     - CNT_CLEAR
     - WO
     - 0x00000000
   * - 0x140 + 4i, i = 0..17
     - CNT[i]
     - RO
     - 0x00000000
   * - 0x200
     - TBL_CTRL
     - RW
     - 0x00000000
   * - 0x204
     - TBL_DATA
     - WO
     - 0x00000000
   * - 0x210
     - DPC_MAP_CTRL
     - WO
     - 0x00000000
   * - 0x214
     - DPC_MAP_DATA
     - WO
     - 0x00000000
   * - 0x218
     - DPC_MAP_COUNT
     - RO
     - 0x00000000

Every other address in 0x000 to 0xFFC is unmapped.

Fields
------

Frame-level registers read back the working set, that is the last value written, not the value of the frame in flight.

.. list-table::
   :header-rows: 1
   :widths: 18 10 18 10 44

   * - Register
     - Bits
     - Field
     - Reset
     - Meaning
   * - CTRL
     - [0]
     - EN
     - 0
     - Accept frames
   * - CTRL
     - [2:1]
     - EXPN
     - 3
     - Number of exposures, 1 to 3. A write of 0 is stored as 1.
   * - CTRL
     - [4:3]
     - FRAC
     - 2
     - Output fraction bits F, 0 to 2. A write of 3 is stored as 2.
   * - CTRL
     - [5]
     - NBANK
     - 0
     - Noise table bank
   * - CTRL
     - [6]
     - SBANK
     - 0
     - Sigma table bank
   * - CTRL
     - [7]
     - ABANK
     - 0
     - Alpha table bank
   * - CTRL
     - [8]
     - TNR_EN
     - 1
     - Temporal denoise enable
   * - CTRL
     - [9]
     - ME_EN
     - 1
     - Motion search enable
   * - CTRL
     - [10]
     - GHOST_EN
     - 1
     - Ghost test enable
   * - CTRL
     - [11]
     - DPCS_EN
     - 0
     - Static defect correction enable
   * - CTRL
     - [12]
     - DPCD_EN
     - 1
     - Dynamic defect detection enable
   * - COMMAND
     - [0]
     - COMMIT
     - 0
     - Write 1 to mark the working set pending. Reads 1 while a commit is pending.
   * - COMMAND
     - [1]
     - RESTART
     - 0
     - Write 1 to run the next captured frame with a restarted reference. Reads 1 while pending.
   * - FRAME_SIZE
     - [11:0]
     - WIDTH
     - 3840
     - W in pixels, used as written (software keeps it a multiple of 16)
   * - FRAME_SIZE
     - [27:16]
     - HEIGHT
     - 2160
     - H in lines, used as written (software keeps it a multiple of 16)
   * - FRAME_TIMEOUT
     - [23:0]
     - CYCLES
     - 0x100000
     - Frame timeout in cycles without an input beat while the frame owes a line
   * - LINE_TIMEOUT
     - [15:0]
     - CYCLES
     - 6400
     - Exposure-0 line timer in cycles
   * - BLACKe
     - [11:0]
     - LEVEL
     - 64
     - Black level of exposure e
   * - RATIO1, RATIO2
     - [15:0]
     - RATIO
     - 0x0800, 0x4000
     - Exposure ratio to exposure 0, Q8.8
   * - GAIN
     - [2:0], [6:4], [10:8]
     - GAIN0, GAIN1, GAIN2
     - 0
     - Noise-table gain index per exposure
   * - KNEEe
     - [11:0]
     - KNEE
     - 3072
     - Roll-off knee of exposure e
   * - KNEEe
     - [27:16]
     - SAT
     - 4032
     - Saturation level of exposure e
   * - FLOOR
     - [15:0]
     - FLOOR
     - 0x0100
     - Roll-off floor of the shortest enabled exposure
   * - GHOST
     - [15:0]
     - K2
     - 0x0900
     - Ghost test k squared, Q8.8
   * - ME_ZERO
     - [11:0]
     - COARSE
     - 64
     - Fixed margin by which a coarse candidate must beat the zero vector
   * - ME_ZERO
     - [27:16]
     - REFINE
     - 1024
     - Fixed margin by which a refine candidate must beat the zero vector
   * - ME_ZERO
     - [30:28]
     - SHIFT
     - 2
     - The margin also holds the zero vector's own SAD shifted right by SHIFT (0 turns this part off)
   * - TNR_CAP
     - [7:0]
     - CAP
     - 0xC0
     - Alpha cap, Q0.8
   * - TNR_OCC
     - [9:0]
     - OCC
     - 48
     - Occlusion threshold in sigma/16 units
   * - TNR_SPATIAL
     - [7:0], [15:8], [23:16]
     - WC, WE, WD
     - 4, 2, 1
     - Spatial kernel weights of centre, edge and diagonal
   * - TNR_EDGE
     - [9:0]
     - EDGE
     - 16
     - Largest normalized difference of a spatial neighbour that is still averaged, in sigma/16 units
   * - REF_BASE_A, REF_BASE_B
     - [31:12]
     - BASE
     - 0, 0x01000
     - Reference buffer base address in 4 KB units. Bits [11:0] read 0.
   * - REF_PITCH
     - [15:9]
     - PITCH
     - 15
     - Line pitch in 512-byte units (7680 bytes at reset). Bits [8:0] read 0.
   * - REF_RD_WDOG
     - [15:0]
     - CYCLES
     - 4096
     - Fill watchdog
   * - REF_WR_WDOG
     - [15:0]
     - CYCLES
     - 4096
     - Write watchdog
   * - REF_B_DEADLINE
     - [19:0]
     - CYCLES
     - 65536
     - Deadline of a frame's last write response
   * - DPC_CTRL
     - [11:0]
     - THRESHOLD
     - 640
     - Dynamic defect threshold in raw codes. The reset value is about ten times the shot noise at saturation, because bright texture is already flagged at a few times the noise.
   * - STATUS
     - [0]
     - BUSY
     - 0
     - Ingress has a frame open or owes lines
   * - STATUS
     - [1]
     - PARITY
     - 0
     - Parity of the last captured bank (0 after reset)
   * - STATUS
     - [3:2]
     - REF_VALID
     - 0
     - Reference buffer validity {B, A}
   * - STATUS
     - [4]
     - COMMIT_PENDING
     - 0
     - Same as COMMAND[0]
   * - STATUS
     - [5]
     - RESTART_PENDING
     - 0
     - Same as COMMAND[1]
   * - IRQ_STATUS
     - [17:0]
     - EVENTS
     - 0
     - One bit per event, set by the event, cleared by writing 1
   * - IRQ_ENABLE
     - [17:0]
     - EVENTS
     - 0
     - Interrupt enable per event
   * - CNT_CLEAR
     - [17:0]
     - MASK
     - 
     - Write 1 to clear the counter of that event
   * - CNT[i]
     - [15:0]
     - COUNT
     - 0
     - Saturating count of event i
   * - TBL_CTRL
     - [5:0]
     - INDEX
     - 0
     - Entry written by the next TBL_DATA write
   * - TBL_CTRL
     - [8]
     - BANK
     - 0
     - Table bank
   * - TBL_CTRL
     - [13:12]
     - SEL
     - 0
     - Table: 0 noise, 1 sigma, 2 alpha (3 is not a table)
   * - TBL_DATA
     - [31:0]
     - DATA
     - 
     - Entry data
   * - DPC_MAP_CTRL
     - [0]
     - CLEAR
     - 
     - Write 1 to set the map index and count to 0
   * - DPC_MAP_DATA
     - [11:0], [27:16]
     - X, Y
     - 
     - Defect pixel column and line
   * - DPC_MAP_COUNT
     - [12:0]
     - COUNT
     - 0
     - Entries loaded, 0 to 4096

Commit and shadow banks
-----------------------

The block keeps four copies of the frame-level configuration: the working set written over APB, two shadow banks (bank 0 and bank 1) and the active set. The active set is the configuration of the last frame that was started, so it is always the shadow bank captured last (bank 0 after reset, when both banks hold the reset values). Two pending flags complete the state, COMMIT_PENDING and RESTART_PENDING.

- A write of 1 to COMMAND.COMMIT sets COMMIT_PENDING, and a write of 1 to COMMAND.RESTART sets RESTART_PENDING. Writing 0 to either bit does nothing, so a pending commit cannot be withdrawn.
- Ingress accepts exposure-0 frame n and pulses its frame start with parity p = n mod 2 (frames are numbered from 0 after reset). In that cycle the block captures into bank p the working set if COMMIT_PENDING is set, otherwise the active set. The RESTART field of the captured bank is RESTART_PENDING. Both pending flags are then cleared, and STATUS.PARITY becomes p.
- The captured bank, and from then on the active set, changes at the edge that ends the frame-start cycle. A unit that latches bank p at a later frame start of parity p sees it.
- Ingress reads the configuration a capture would store now (``csr_cfg_next``) in the cycle of the frame start it raises, so ingress and the bank agree on every field.

Frame-level fields are carried to the units in one bundle per bank whose layout is ``ANT_CFG_*`` in ``ant_regs.vh``. EXPN and FRAC are carried as stored (1 to 3 and 0 to 2). The base addresses and the pitch are carried in bytes with their low bits zero.

Requests in the same cycle
--------------------------

APB accesses are serial, so at most one APB write lands in a cycle. The outcome is defined for every case where it meets another request on one register.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Same cycle
     - Outcome
   * - APB write of a frame-level register and a capture
     - The capture takes the working set as it was before the write. With COMMIT_PENDING set the bank receives the old value and the new value stays in the working set, not pending, until the next commit. Without a pending commit the bank receives the active set and the write lands in the working set.
   * - COMMAND.COMMIT written and a capture
     - The capture uses COMMIT_PENDING as it was before the write, then COMMIT_PENDING is set, so the commit applies at the next frame start. If it was already set the capture takes the working set, and the following capture takes the working set again.
   * - COMMAND.RESTART written and a capture
     - The capture uses RESTART_PENDING as it was before the write, then RESTART_PENDING is set for the next capture.
   * - IRQ_STATUS bit cleared by W1C and its event pulses
     - The bit stays set.
   * - CNT_CLEAR bit and an increment of that counter
     - The counter becomes 1.
   * - TBL_DATA write and a frame using that bank
     - The entry is written anyway. The output of frames using that table bank while the write lands is undefined. Software writes the other bank and flips NBANK, SBANK or ABANK with a commit.
   * - DPC_MAP_DATA or DPC_MAP_CTRL write and a capture that sets DPCS_EN
     - The write is checked against the banks before the capture, so it is accepted when both held DPCS_EN = 0. The map entry reaches ``ant_dpc`` one cycle later, before the first beat of the new frame can, so the new frame is corrected with it.
   * - Event and a read of its counter or of IRQ_STATUS
     - The read returns the value before the event.

Interrupts and counters
-----------------------

- Each event of ``ant_events.vh`` (index i, 0 to 17) is a one-cycle pulse from a unit. It increments CNT[i], which stops at 0xFFFF, and sets IRQ_STATUS[i]. Both are seen from the cycle after the pulse.
- A write to CNT_CLEAR zeroes every counter whose mask bit is 1. A write of 1 to an IRQ_STATUS bit clears it.
- ``irq`` is high exactly while (IRQ_STATUS & IRQ_ENABLE) is not zero. It is computed from the registers without a further flop, so it rises in the cycle after the event pulse or after the IRQ_ENABLE write, and falls in the cycle after the clearing write.

.. list-table::
   :header-rows: 1
   :widths: 8 30 62

   * - i
     - Event
     - Counted item
   * - 0
     - FRAME_DROP
     - Frame start while the previous frame is still open (its last line has not left the aligner)
   * - 1
     - LINE_DROP
     - Line dropped at the port
   * - 2
     - SOF_REJECT
     - Exposure frame start outside its window
   * - 3
     - LINE_PAD
     - Short line padded
   * - 4
     - LINE_TRUNC
     - Long line truncated
   * - 5
     - LINE_FLAG
     - Line error flag seen
   * - 6
     - LINE_MISSING
     - Line declared missing
   * - 7
     - POOL_FULL
     - Line dropped for lack of a slot
   * - 8
     - FRAME_TIMEOUT
     - Frame closed by the timeout
   * - 9
     - RD_ERR
     - SLVERR or DECERR on a read
   * - 10
     - WR_ERR
     - SLVERR or DECERR on a write
   * - 11
     - RD_WDOG
     - Fill watchdog expired
   * - 12
     - WR_WDOG
     - Write path blocked past the watchdog (AW or W refused, or a full write ledger with no B)
   * - 13
     - B_DEADLINE
     - Last write response missed its deadline
   * - 14
     - REF_RESTART
     - Frame runs with a restarted reference
   * - 15
     - FRAME_DONE
     - Output frame complete
   * - 16
     - DPC_STATIC
     - Pixel corrected from the static map
   * - 17
     - DPC_DYNAMIC
     - Pixel corrected by dynamic detection

Table port
----------

The noise, sigma and alpha tables are write-only over APB. Software sets TBL_CTRL to the table, bank and first index, then writes TBL_DATA once per entry. Each TBL_DATA write sends one entry to the units and increments TBL_CTRL.INDEX, wrapping from 63 to 0. The index is not checked against the table size, and units ignore entries they do not hold.

.. list-table::
   :header-rows: 1
   :widths: 12 18 70

   * - SEL
     - Table
     - Entry
   * - 0
     - Noise
     - Index 8e + gain (0 to 23), data {b[31:16], a[15:0]}
   * - 1
     - Sigma
     - Index 0 to 63, data[15:0] inverse sigma
   * - 2
     - Alpha
     - Index 0 to 63, data[7:0] alpha

Inside the block the entry travels on ``csr_tbl_we``, a one-cycle pulse in the cycle after the APB access, with ``csr_tbl_sel``, ``csr_tbl_bank``, ``csr_tbl_idx`` (the index before the increment) and ``csr_tbl_data`` (the written word).

Defect map port
---------------

The static defect map holds up to 4096 raster-ordered entries. Software clears the map with DPC_MAP_CTRL, then writes DPC_MAP_DATA once per entry. Each accepted write stores the entry at the current index, and the index and DPC_MAP_COUNT both increase by one. The map can be loaded only while DPCS_EN is 0 in both shadow banks, so the usual sequence is to commit DPCS_EN = 0, wait for two frame starts, load the map, then commit DPCS_EN = 1. A rejected write gets ``pslverr`` and leaves index, count and map unchanged.

Inside the block an accepted entry travels on ``csr_map_we``, a one-cycle pulse in the cycle after the APB access, with ``csr_map_idx`` (the index before the increment) and ``csr_map_data`` = {y[11:0], x[11:0]}. ``csr_map_count`` already shows the new count in the cycle of the pulse, and a DPC_MAP_CTRL clear shows in the cycle after its access.
