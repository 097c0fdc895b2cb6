##########################
Anteater-ISP interface
##########################

Anteater-ISP takes a line-interleaved three-exposure Bayer stream, merges the exposures into 20-bit linear raw and denoises it with a recursive filter whose reference frame is kept in DRAM. This document gives everything that is seen at the ports and registers, so that the block can be verified from it. Everything runs on one clock (``clk``, 575 MHz nominal) and moves four pixels per beat.

Ports
=====

All ports belong to ``clk``. Inputs are sampled on its rising edge.

.. list-table::
   :header-rows: 1
   :widths: 22 8 8 62

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``clk``
     - in
     - 1
     - Clock
   * - ``rst_n``
     - in
     - 1
     - Reset, active low, asserted asynchronously, released synchronously inside the block. It is also ARESETn of the AXI4 manager port.
   * - ``s_axis_tvalid``
     - in
     - 1
     - Sensor beat valid. There is no TREADY: every beat is taken.
   * - ``s_axis_tdata``
     - in
     - 48
     - Four 12-bit pixels. Pixel k is bits [12k+11:12k] and lies at column 4b+k of beat b.
   * - ``s_axis_tuser``
     - in
     - 4
     - [0] frame start of this exposure, [2:1] exposure index, [3] line error flag
   * - ``s_axis_tlast``
     - in
     - 1
     - Last beat of a line
   * - ``m_axis_tvalid``
     - out
     - 1
     - Output beat valid
   * - ``m_axis_tready``
     - in
     - 1
     - Output beat accepted
   * - ``m_axis_tdata``
     - out
     - 80
     - Four 20-bit pixels. Pixel k is bits [20k+19:20k].
   * - ``m_axis_tuser``
     - out
     - 8
     - [0] first beat of the frame, [3:1] line repaired per exposure, [6:4] line untrusted and concealed per exposure, [7] frame ran with a restarted reference
   * - ``m_axis_tlast``
     - out
     - 1
     - Last beat of a line
   * - ``m_axi_aw*``
     - out/in
     -
     - AXI4 write address: ``awid`` 4, ``awaddr`` 32, ``awlen`` 8, ``awsize`` 3, ``awburst`` 2, ``awcache`` 4, ``awprot`` 3, ``awvalid``, ``awready``
   * - ``m_axi_w*``
     - out/in
     -
     - AXI4 write data: ``wdata`` 256, ``wstrb`` 32, ``wlast``, ``wvalid``, ``wready``
   * - ``m_axi_b*``
     - in/out
     -
     - AXI4 write response: ``bid`` 4, ``bresp`` 2, ``bvalid``, ``bready``
   * - ``m_axi_ar*``
     - out/in
     -
     - AXI4 read address: ``arid`` 4, ``araddr`` 32, ``arlen`` 8, ``arsize`` 3, ``arburst`` 2, ``arcache`` 4, ``arprot`` 3, ``arvalid``, ``arready``
   * - ``m_axi_r*``
     - in/out
     -
     - AXI4 read data: ``rid`` 4, ``rdata`` 256, ``rresp`` 2, ``rlast``, ``rvalid``, ``rready``
   * - ``psel``, ``penable``, ``pwrite``
     - in
     - 1 each
     - APB control
   * - ``paddr``
     - in
     - 12
     - APB byte address. Bits [1:0] are ignored.
   * - ``pwdata``, ``prdata``
     - in, out
     - 32 each
     - APB data
   * - ``pready``, ``pslverr``
     - out
     - 1 each
     - APB completion and error
   * - ``irq``
     - out
     - 1
     - Level interrupt, high while any enabled status bit is set

Input stream
============

The CSI-2 receiver sends each exposure as its own lines, interleaved line by line with the other exposures. Exposure 0 is the long exposure, 1 the medium and 2 the short one. Index 3 is never valid.

- ``tuser[2:1]`` holds the exposure index and is constant within a line.
- ``tuser[0]`` is set on the first beat of line 0 of an exposure. It opens that exposure's frame.
- ``tuser[3]`` flags a line with a receiver error. It may be set on any beat, and the whole line counts as flagged.
- ``tlast`` is set on the last beat of every line.
- A line carries W/4 beats. Anything else is repaired by the ingress rules below.
- Gaps between beats are allowed anywhere. The stream cannot be stalled, and ``s_axis_tvalid`` is ignored while the block is in reset.

Frame geometry is set by FRAME_SIZE. Width W is a multiple of 16 from 16 to 3840 pixels and height H a multiple of 16 from 16 to 2160 lines. Other values are not supported.

Output stream
=============

Every output frame has exactly H lines of W/4 beats, whatever arrived at the input, with ``tuser[0]`` on the first beat of line 0 and ``tlast`` on the last beat of every line. Lines leave in order. Output beats follow the AXI4-Stream rules: once ``m_axis_tvalid`` is high, data and sideband hold until ``m_axis_tready``. ``tuser[6:1]`` is constant within a line and ``tuser[7]`` within a frame. Back-pressure is allowed within the limit given in the ingress section, and beyond it the block drops input lines, never output beats.

Processing
==========

The sections below give each step in the order a beat takes. Each one is exact enough to compute the expected output from the input stream, the register settings and the DRAM responses.

.. include:: interface/ingress.rst

.. include:: interface/conceal.rst

.. include:: interface/merge.rst

.. include:: interface/motion.rst

.. include:: interface/denoise.rst

.. include:: interface/reference.rst

.. include:: interface/registers.rst

Reset
=====

The block has one clock and one reset, so a reset always resets the whole block together with the AXI4 subordinate, which shares ``rst_n`` as ARESETn.

- Control state is cleared asynchronously when ``rst_n`` falls. RAM contents are not cleared and never read before they are written.
- The release of ``rst_n`` passes a two-flop synchronizer. Let ``rst_n`` rise in cycle t0, so that the clock edge ending t0 is the first to sample it high. Cycle t0+2 is then the first cycle after reset.
- While ``rst_n`` is low and through cycle t0+2, no output valid is high (``m_axis_tvalid``, ``m_axi_awvalid``, ``m_axi_wvalid``, ``m_axi_arvalid``) and no ready is high (``m_axi_bready``, ``m_axi_rready``, ``pready``). Sensor beats before t0+2 are ignored.
- A sensor beat in cycle t0+2 is taken, and an APB setup cycle may fall in t0+2. ``pready``, ``m_axi_bready`` and ``m_axi_rready`` are high from cycle t0+3.
- After reset both reference buffers are invalid, so the first frame runs with a restarted reference. Frame numbering restarts at 0, the shadow banks and the working set hold their reset values, and counters and interrupt status are zero.
