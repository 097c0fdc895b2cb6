The register block (``ant_ltm_csr``) is an AMBA 3 APB subordinate with a 12-bit byte address and 32-bit word accesses. Frame-level registers (F in the table) are written into a working set and take effect together at the first frame that opens after a commit. Every other register acts at once.

APB access
----------

- The block answers with zero wait states. ``pready`` is low while ``rst_n`` is low and through cycle t0+2 of the Reset section, and high at every other time.
- A transfer is a setup cycle (``psel`` high, ``penable`` low) followed by one access cycle (``psel`` and ``penable`` high). ``paddr[1:0]`` is ignored.
- A write takes effect at the clock edge that ends the access cycle. A read returns the register as it is during the access cycle.
- ``prdata`` and ``pslverr`` are valid in the access cycle only. Outside a read access ``prdata`` is 0.
- Reserved bits read 0 and ignore writes.

``pslverr`` is raised in the access cycle, and the access has no effect and a read returns 0, in exactly these cases:

- the address is not in the table below,
- a write to a read-only register (ID, STATUS, CNT[i]),
- a write of COMMAND with COMMIT set whose working set is not a legal frame (below). Nothing changes, CLEAR_COUNTERS of the same write included.

Commit and shadow banks
-----------------------

- Writing COMMAND with COMMIT set copies the working set into the committed set and sets STATUS.COMMIT_PENDING. Each frame open copies the committed set into the shadow bank of that frame's parity and clears COMMIT_PENDING. A later commit before that frame open replaces the earlier one.
- A commit in the same cycle as a frame open acts after it. The frame takes the committed set from before the commit, and COMMIT_PENDING stays set for the next frame open.
- After reset the working and committed sets hold the reset values.
- Frame-level registers read back the working set, the last value written.
- A working set is a legal frame if W is a multiple of 16 from 256 to 3840, H is even from 64 to 2160, CTRL.S is 0, 1 or 2, and the grid has at most 64 x 40 spatial vertices, with floor((W - 1) / S) + 2 vertices across and floor((H - 1) / S) + 2 down.
- Each unit uses the shadow bank of the frame its beats belong to, so a commit never changes a frame already open or still leaving.

Curve table
-----------

The curve has two banks of 81 entries each. Entry i is the output log2 at B = i/4 stops, as unsigned Q4.8 in bits 11:0. CTRL.CURVE_BANK, a frame-level field, selects the bank a frame uses. Table writes act at once, so software writes the bank that no frame uses and then commits the new bank select. A write to the bank a frame is using changes that frame's output from the next quad that reads the entry, and the order of such a write and a read of the same entry in one cycle is that the read sees the old value.

The reset value of entry i of both banks is floor((3072 i + 40) / 80), which maps 20 stops of input onto 12 stops of output with a slope of 0.6.

Register table
--------------

Access codes: RW read and write, RO read only, WO write only (reads return 0), W1C write 1 to clear, F frame-level.

.. list-table::
   :header-rows: 1
   :widths: 10 18 10 14 48

   * - Address
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ID
     - RO
     - 0x4C544D31
     - identification
   * - 0x004
     - CTRL
     - RW, F
     - 0x00000093
     - bit 0 EN (open frames), bit 1 LOCAL (1 local mode, 0 global), bits 3:2 CFA (position of R in the quad: 0 top left, 1 top right, 2 bottom left, 3 bottom right; B sits diagonally opposite), bits 5:4 S (0: 32, 1: 64, 2: 128 pixels), bits 7:6 BW (Bw of 1/4, 1/2, 1 or 2 stops), bit 8 CURVE_BANK
   * - 0x008
     - COMMAND
     - WO
     - 0
     - bit 0 COMMIT, bit 1 CLEAR_COUNTERS (clears CNT[1..7])
   * - 0x00C
     - FRAME_SIZE
     - RW, F
     - 0x08700F00
     - bits 11:0 W, bits 27:16 H
   * - 0x010
     - FRAME_TIMEOUT
     - RW, F
     - 0x00100000
     - bits 23:0 cycles, 0 disables
   * - 0x014
     - LUMA_RB
     - RW, F
     - 0x00130036
     - bits 8:0 cR, bits 24:16 cB, unsigned in 1/256 steps
   * - 0x018
     - LUMA_G
     - RW, F
     - 0x000000B7
     - bits 8:0 cG, unsigned in 1/256 steps
   * - 0x01C
     - LFLOOR
     - RW, F
     - 0
     - bits 12:0 Lfloor, unsigned Q5.8
   * - 0x020
     - DETAIL
     - RW, F
     - 0x00000040
     - bits 8:0 k in 1/64 steps; values above 256 act as 256
   * - 0x024
     - RATE
     - RW, F
     - 0x00000080
     - bits 8:0 r in 1/256 steps; values above 256 act as 256, and 256 turns temporal smoothing off
   * - 0x030
     - STATUS
     - RO
     - 0
     - bit 0 GRID_VALID, bit 1 COMMIT_PENDING, bit 2 FRAME_OPEN
   * - 0x034
     - IRQ_STATUS
     - W1C
     - 0
     - bit i set by event i
   * - 0x038
     - IRQ_ENABLE
     - RW
     - 0
     - bit i enables bit i of IRQ_STATUS onto ``irq``
   * - 0x044 to 0x05C
     - CNT[1..7]
     - RO
     - 0
     - bits 15:0, count of event i at 0x040 + 4i, saturating at 65535
   * - 0x400 to 0x540
     - CURVE0[0..80]
     - RW
     - see above
     - bits 11:0 entry i at 0x400 + 4i
   * - 0x600 to 0x740
     - CURVE1[0..80]
     - RW
     - see above
     - bits 11:0 entry i at 0x600 + 4i

Events
------

An event sets its IRQ_STATUS bit and, for events 1 to 7, adds one to its counter. A W1C write in the same cycle as an event leaves the bit set. CLEAR_COUNTERS in the same cycle as an event leaves that counter at 0.

.. list-table::
   :header-rows: 1
   :widths: 8 22 70

   * - Bit
     - Event
     - Raised
   * - 0
     - FRAME_DONE
     - when the last beat of a frame enters the output FIFO
   * - 1
     - SHORT_LINE
     - once per short line
   * - 2
     - LONG_LINE
     - once per long line
   * - 3
     - CUT_FRAME
     - once per frame start that arrives while a frame is open
   * - 4
     - TIMEOUT
     - once per frame timeout
   * - 5
     - EXTRA_BEAT
     - once per beat dropped while the frame is complete
   * - 6
     - OUTSIDE_BEAT
     - once per beat dropped with no frame open
   * - 7
     - GRID_DROP
     - at the start of the frame after a frame with a fault
