// Output map: curve, detail gain, 2^x per pixel, odd-line gains and the output FIFO.
module ant_ltm_map (
    clk,
    rst_n,
    ltm_csr_bank0,
    ltm_csr_bank1,
    ltm_csr_curve,
    ltm_in_valid,
    ltm_slice_valid,
    ltm_slice_sb,
    ltm_slice_l,
    ltm_slice_lp,
    ltm_slice_b,
    ltm_map_credit,
    ltm_map_frame_done,
    m_axis_tvalid,
    m_axis_tready,
    m_axis_tdata,
    m_axis_tuser,
    m_axis_tlast
);

  /* verilator lint_off UNUSEDPARAM */
  // The shared include files define many names this unit does not use.
  `include "ant_ltm_defs.vh"
  `include "ant_ltm_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Output FIFO entries. The depth must exceed the latency from ltm_in_valid to the FIFO push
  // by at least two, or the credit drops at one beat per clock with the output always ready.
  parameter integer FIFO_DEPTH = 64;

  input wire clk;
  input wire rst_n;
  input wire [LTM_CFG_W-1:0] ltm_csr_bank0;
  input wire [LTM_CFG_W-1:0] ltm_csr_bank1;
  input wire [LTM_CURVE_BUS_W-1:0] ltm_csr_curve;
  // Credit: ltm_map_credit is high while the FIFO count plus the beats started on ltm_in_valid
  // and not yet pushed is below FIFO_DEPTH. A beat may start only in a cycle with credit.
  input wire ltm_in_valid;
  output wire ltm_map_credit;
  // Slice stream; the beat reaches the FIFO MapLatency (13) cycles after ltm_slice_valid
  input wire ltm_slice_valid;
  input wire [LTM_SB_W-1:0] ltm_slice_sb;
  input wire [LTM_QUADS*LTM_LOGF_W-1:0] ltm_slice_l;
  input wire [LTM_LANES*LTM_LOGF_W-1:0] ltm_slice_lp;
  input wire [LTM_QUADS*LTM_LOGF_W-1:0] ltm_slice_b;
  // High in the cycle the last beat of a frame enters the FIFO
  output wire ltm_map_frame_done;
  output wire m_axis_tvalid;
  input wire m_axis_tready;
  output wire [LTM_OUT_BEAT_W-1:0] m_axis_tdata;
  output wire [LTM_TUSER_OUT_W-1:0] m_axis_tuser;
  output wire m_axis_tlast;

  // PIPELINE SHAPE
  localparam integer GainStage = 7;  // d of both quads, odd-line RAM access
  localparam integer ExpStage = 10;  // exponent per pixel
  localparam integer MapLatency = 13;  // FIFO push
  localparam integer ExpW = 18;
  localparam integer FineExpW = ExpW + 2;
  localparam integer FifoW = LTM_OUT_BEAT_W + LTM_TUSER_OUT_W + 1;
  localparam integer CountW = $clog2(FIFO_DEPTH + 1);
  localparam integer OccW = CountW + 1;
  localparam [0:0] KindPair = LTM_KIND_PAIR[0:0];
  localparam [LTM_K_W-1:0] KMax = 9'd256;
  localparam [OccW-1:0] OccFull = FIFO_DEPTH[OccW-1:0];

  // BEAT DELAY
  reg                            map_valid_d[1:MapLatency];
  reg [            LTM_SB_W-1:0] map_sb_d   [1:MapLatency];
  reg [LTM_LANES*LTM_LOGF_W-1:0] map_lp_d   [1:ExpStage-1];

  always @(posedge clk or negedge rst_n) begin : beat_valid
    integer stage;

    if (!rst_n) begin
      for (stage = 1; stage <= MapLatency; stage = stage + 1) begin
        map_valid_d[stage] <= 1'b0;
      end
    end else begin
      map_valid_d[1] <= ltm_slice_valid;
      for (stage = 2; stage <= MapLatency; stage = stage + 1) begin
        map_valid_d[stage] <= map_valid_d[stage-1];
      end
    end
  end

  always @(posedge clk) begin : beat_data
    integer stage;

    map_sb_d[1] <= ltm_slice_sb;
    map_lp_d[1] <= ltm_slice_lp;
    for (stage = 2; stage <= MapLatency; stage = stage + 1) begin
      map_sb_d[stage] <= map_sb_d[stage-1];
    end
    for (stage = 2; stage < ExpStage; stage = stage + 1) begin
      map_lp_d[stage] <= map_lp_d[stage-1];
    end
  end

  // FRAME SETTINGS
  wire [LTM_CFG_W-1:0] map_cfg;
  wire [  LTM_K_W-1:0] map_k_reg;
  wire [  LTM_K_W-1:0] map_k;

  assign map_cfg   = ltm_slice_sb[LTM_SB_PAR] ? ltm_csr_bank1 : ltm_csr_bank0;
  assign map_k_reg = map_cfg[LTM_CFG_K_LSB+:LTM_K_W];
  assign map_k     = (map_k_reg > KMax) ? KMax : map_k_reg;

  // QUAD GAINS
  wire [LTM_ODD_W-1:0] map_quad_d[0:LTM_QUADS-1];

  genvar quad_index;

  generate
    for (quad_index = 0; quad_index < LTM_QUADS; quad_index = quad_index + 1) begin : g_quad
      ant_ltm_map_quad u_quad (
          .clk          (clk),
          .ltm_csr_curve(ltm_csr_curve),
          .quad_bank    (map_cfg[LTM_CFG_CURVE_BANK]),
          .quad_k       (map_k),
          .quad_l       (ltm_slice_l[quad_index*LTM_LOGF_W+:LTM_LOGF_W]),
          .quad_b       (ltm_slice_b[quad_index*LTM_LOGF_W+:LTM_LOGF_W]),
          .quad_d       (map_quad_d[quad_index])
      );
    end
  endgenerate

  // ODD-LINE GAINS
  // A pair beat writes the gains of its two quads at its beat index and the odd beat of the
  // same index reads them back. Both access the RAM at GainStage, so one port suffices.
  wire                           map_ram_en;
  wire                           map_ram_we;
  wire [     LTM_BEAT_IDX_W-1:0] map_ram_addr;
  wire [LTM_QUADS*LTM_ODD_W-1:0] map_ram_wdata;
  wire [LTM_QUADS*LTM_ODD_W-1:0] map_ram_rdata;

  assign map_ram_en    = map_valid_d[GainStage];
  assign map_ram_we    = (map_sb_d[GainStage][LTM_SB_KIND] == KindPair);
  assign map_ram_addr  = map_sb_d[GainStage][LTM_SB_BEAT_LSB+:LTM_BEAT_IDX_W];
  assign map_ram_wdata = {map_quad_d[1], map_quad_d[0]};

  ant_ram_sp #(
      .DEPTH (LTM_MAX_BEATS),
      .WIDTH (LTM_QUADS * LTM_ODD_W),
      .ADDR_W(LTM_BEAT_IDX_W)
  ) u_odd_ram (
      .clk      (clk),
      .ram_en   (map_ram_en),
      .ram_we   (map_ram_we),
      .ram_addr (map_ram_addr),
      .ram_wdata(map_ram_wdata),
      .ram_rdata(map_ram_rdata)
  );

  reg [LTM_QUADS*LTM_ODD_W-1:0] map_pair_d_q8;
  reg [LTM_QUADS*LTM_ODD_W-1:0] map_gain_q9;

  always @(posedge clk) begin
    map_pair_d_q8 <= map_ram_wdata;
    map_gain_q9 <= (map_sb_d[GainStage+1][LTM_SB_KIND] == KindPair) ? map_pair_d_q8 : map_ram_rdata;
  end

  // PIXEL EXPONENTS
  // The Q.10 sum is rounded half up to the Q.8 exponent of the 2^x table.
  /* verilator lint_off UNUSEDSIGNAL */
  reg [FineExpW-1:0] map_e_fine[0:LTM_LANES-1];
  /* verilator lint_on UNUSEDSIGNAL */
  reg [ExpW-1:0] map_e_q10[0:LTM_LANES-1];

  always @(*) begin : pixel_sums
    integer lane;

    for (lane = 0; lane < LTM_LANES; lane = lane + 1) begin
      map_e_fine[lane] = {
        {(FineExpW - LTM_ODD_W) {map_gain_q9[(lane/2)*LTM_ODD_W+LTM_ODD_W-1]}},
        map_gain_q9[(lane/2)*LTM_ODD_W+:LTM_ODD_W]
      } + {{(FineExpW - LTM_LOGF_W) {1'b0}}, map_lp_d[ExpStage-1][lane*LTM_LOGF_W+:LTM_LOGF_W]} +
          {{(FineExpW - 2) {1'b0}}, 2'd2};
    end
  end

  always @(posedge clk) begin : pixel_exponents
    integer lane;

    for (lane = 0; lane < LTM_LANES; lane = lane + 1) begin
      map_e_q10[lane] <= map_e_fine[lane][FineExpW-1:2];
    end
  end

  // OUTPUT CODES
  wire [LTM_OUT_BEAT_W-1:0] map_pix;

  genvar lane_index;

  generate
    for (lane_index = 0; lane_index < LTM_LANES; lane_index = lane_index + 1) begin : g_lane
      ant_ltm_map_exp2 u_exp2 (
          .clk     (clk),
          .exp2_e  (map_e_q10[lane_index]),
          .exp2_out(map_pix[lane_index*LTM_OUT_PIX_W+:LTM_OUT_PIX_W])
      );
    end
  endgenerate

  // OUTPUT FIFO
  wire                map_push;
  wire [LTM_SB_W-1:0] map_push_sb;
  wire [   FifoW-1:0] map_push_data;
  wire [   FifoW-1:0] map_pop_data;
  wire                map_pop;
  // The bound checker watches the count.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [  CountW-1:0] map_fifo_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign map_push = map_valid_d[MapLatency];
  assign map_push_sb = map_sb_d[MapLatency];
  assign map_push_data = {
    map_push_sb[LTM_SB_EOL],
    map_push_sb[LTM_SB_REP],
    map_push_sb[LTM_SB_CARRY_LSB+:LTM_CARRY_W],
    map_push_sb[LTM_SB_SOF],
    map_pix
  };

  // The credit rule keeps the FIFO from filling, so its ready is not used.
  /* verilator lint_off PINCONNECTEMPTY */
  ant_fifo #(
      .WIDTH  (FifoW),
      .DEPTH  (FIFO_DEPTH),
      .COUNT_W(CountW)
  ) u_fifo (
      .clk           (clk),
      .rst_n         (rst_n),
      .fifo_in_valid (map_push),
      .fifo_in_ready (),
      .fifo_in_data  (map_push_data),
      .fifo_out_valid(m_axis_tvalid),
      .fifo_out_ready(m_axis_tready),
      .fifo_out_data (map_pop_data),
      .fifo_count    (map_fifo_count)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign map_pop = m_axis_tvalid && m_axis_tready;
  assign m_axis_tdata = map_pop_data[LTM_OUT_BEAT_W-1:0];
  assign m_axis_tuser = map_pop_data[LTM_OUT_BEAT_W+:LTM_TUSER_OUT_W];
  assign m_axis_tlast = map_pop_data[FifoW-1];
  assign ltm_map_frame_done = map_push && map_push_sb[LTM_SB_EOF];

  // CREDIT
  // The occupancy counts every started beat until it leaves the FIFO, that is the FIFO count
  // plus the beats in flight.
  reg  [OccW-1:0] map_occ_q;
  reg             map_credit_q;
  wire [OccW-1:0] map_occ_next;

  assign map_occ_next = map_occ_q + {{(OccW - 1) {1'b0}}, ltm_in_valid} -
      {{(OccW - 1) {1'b0}}, map_pop};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      map_occ_q    <= {OccW{1'b0}};
      map_credit_q <= 1'b0;
    end else begin
      map_occ_q    <= map_occ_next;
      map_credit_q <= (map_occ_next < OccFull);
    end
  end

  assign ltm_map_credit = map_credit_q;

endmodule
