// Slicer: base level B of every quad by trilinear interpolation over the active grid.
module ant_ltm_slice (
    clk,
    rst_n,
    ltm_csr_bank0,
    ltm_csr_bank1,
    ltm_guide_valid,
    ltm_guide_sb,
    ltm_guide_l,
    ltm_guide_lf,
    ltm_guide_lp,
    ltm_slice_sof,
    ltm_slice_par,
    ltm_slice_eof,
    ltm_slice_fault,
    ltm_grid_valid,
    ltm_slice_rd_en,
    ltm_slice_rd_col,
    ltm_slice_rd_row,
    ltm_grid_rd_upper,
    ltm_grid_rd_lower,
    ltm_slice_valid,
    ltm_slice_sb,
    ltm_slice_l,
    ltm_slice_lp,
    ltm_slice_b
);

  /* verilator lint_off UNUSEDPARAM */
  // The shared include files define many names this unit does not use.
  `include "ant_ltm_defs.vh"
  `include "ant_ltm_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Grid read latency: words for a read in cycle T are on ltm_grid_rd_* in cycle T + GRID_RD_LAT.
  parameter integer GRID_RD_LAT = 2;

  input wire clk;
  input wire rst_n;
  input wire [LTM_CFG_W-1:0] ltm_csr_bank0;
  input wire [LTM_CFG_W-1:0] ltm_csr_bank1;
  // Guide stream
  input wire ltm_guide_valid;
  input wire [LTM_SB_W-1:0] ltm_guide_sb;
  input wire [LTM_QUADS*LTM_LOG_W-1:0] ltm_guide_l;
  input wire [LTM_QUADS*LTM_LOGF_W-1:0] ltm_guide_lf;
  input wire [LTM_LANES*LTM_LOGF_W-1:0] ltm_guide_lp;
  // Frame markers in stream order. The grid decides the swap on ltm_slice_sof and answers
  // with ltm_grid_valid for that frame from the next cycle on.
  output wire ltm_slice_sof;
  output wire ltm_slice_par;
  output wire ltm_slice_eof;
  output wire ltm_slice_fault;
  input wire ltm_grid_valid;
  // Active grid reads: one vertex column, rows row and row + 1, answered GRID_RD_LAT cycles on
  output wire ltm_slice_rd_en;
  output wire [LTM_GX_W-1:0] ltm_slice_rd_col;
  output wire [LTM_GY_W-1:0] ltm_slice_rd_row;
  input wire [LTM_GRID_WORD_W-1:0] ltm_grid_rd_upper;
  input wire [LTM_GRID_WORD_W-1:0] ltm_grid_rd_lower;
  // Slice stream, the guide stream delayed by SliceLatency cycles (16 + GRID_RD_LAT)
  output wire ltm_slice_valid;
  output wire [LTM_SB_W-1:0] ltm_slice_sb;
  output wire [LTM_QUADS*LTM_LOGF_W-1:0] ltm_slice_l;
  output wire [LTM_LANES*LTM_LOGF_W-1:0] ltm_slice_lp;
  output wire [LTM_QUADS*LTM_LOGF_W-1:0] ltm_slice_b;

  // PIPELINE SHAPE
  // The first quad of a line needs two column fetches that start one cycle after its frame
  // marker, so the words are read at stage ReadStage and B leaves at stage SliceLatency.
  localparam integer ReadStage = 5 + GRID_RD_LAT;
  localparam integer SliceLatency = ReadStage + 11;
  localparam integer LTotalW = LTM_QUADS * LTM_LOG_W;
  localparam integer LfTotalW = LTM_QUADS * LTM_LOGF_W;
  localparam integer LpTotalW = LTM_LANES * LTM_LOGF_W;
  localparam integer Slots = 3;
  localparam [0:0] KindPair = LTM_KIND_PAIR[0:0];

  // INPUT STAGE
  reg                slice_valid_s1;
  reg [LTM_SB_W-1:0] slice_sb_s1;
  reg [ LTotalW-1:0] slice_l_s1;
  reg [LfTotalW-1:0] slice_lf_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slice_valid_s1 <= 1'b0;
    end else begin
      slice_valid_s1 <= ltm_guide_valid;
    end
  end

  always @(posedge clk) begin
    slice_sb_s1 <= ltm_guide_sb;
    slice_l_s1  <= ltm_guide_l;
    slice_lf_s1 <= ltm_guide_lf;
  end

  // BEAT GEOMETRY
  wire [  LTM_CFG_W-1:0] slice_cfg_s1;
  wire                   slice_pair_s1;
  wire                   slice_sol_s1;
  wire [LTM_S_SEL_W-1:0] slice_ssel_s1;
  wire [    LTM_X_W-1:0] slice_x_s1;
  wire [    LTM_Y_W-1:0] slice_y_s1;
  // A legal frame keeps every vertex index below 64, so the upper bits stay unused.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [    LTM_X_W-1:0] slice_vx_wide_s1;
  wire [    LTM_Y_W-1:0] slice_vy_wide_s1;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [    LTM_X_W-1:0] slice_cell_mask_s1;
  wire                   slice_new_col_s1;

  assign slice_cfg_s1 = slice_sb_s1[LTM_SB_PAR] ? ltm_csr_bank1 : ltm_csr_bank0;
  assign slice_pair_s1 = slice_valid_s1 && (slice_sb_s1[LTM_SB_KIND] == KindPair);
  assign slice_sol_s1 = slice_pair_s1 && slice_sb_s1[LTM_SB_SOL];
  assign slice_ssel_s1 = slice_cfg_s1[LTM_CFG_S_LSB+:LTM_S_SEL_W];
  assign slice_x_s1 = {slice_sb_s1[LTM_SB_BEAT_LSB+:LTM_BEAT_IDX_W], 2'b00};
  assign slice_y_s1 = slice_sb_s1[LTM_SB_LINE_LSB+:LTM_Y_W];
  assign slice_vx_wide_s1 = slice_x_s1 >> (5 + slice_ssel_s1);
  assign slice_vy_wide_s1 = slice_y_s1 >> (5 + slice_ssel_s1);
  assign slice_cell_mask_s1 = ~({LTM_X_W{1'b1}} << (5 + slice_ssel_s1));

  // A beat whose x is a multiple of S opens a vertex column.
  assign slice_new_col_s1 = slice_pair_s1 && !slice_sb_s1[LTM_SB_SOL] &&
      ((slice_x_s1 & slice_cell_mask_s1) == {LTM_X_W{1'b0}});

  // COLUMN SLOTS
  // Three slots rotate over the vertex columns of a line. A beat uses slots lo and lo + 1, and
  // the fetch for a new column overwrites the slot of the column two back. Its last beat is at
  // least S/4 beats ahead, so it has passed ReadStage by the time the data lands.
  reg  [1:0] slice_slot_q;
  wire [1:0] slice_slot_s1;
  wire [1:0] slice_slot_next_s1;

  assign slice_slot_next_s1 = (slice_slot_q == 2'd2) ? 2'd0 : slice_slot_q + 2'd1;
  assign slice_slot_s1 = slice_sol_s1 ? 2'd0 : slice_new_col_s1 ? slice_slot_next_s1 : slice_slot_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slice_slot_q <= 2'd0;
    end else if (slice_pair_s1) begin
      slice_slot_q <= slice_slot_s1;
    end
  end

  // FRAME MARKERS
  reg slice_sof_q;
  reg slice_par_q;
  reg slice_eof_q;
  reg slice_fault_q;
  reg slice_sof_seen_q;
  reg slice_grid_ok_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slice_sof_q      <= 1'b0;
      slice_par_q      <= 1'b0;
      slice_eof_q      <= 1'b0;
      slice_fault_q    <= 1'b0;
      slice_sof_seen_q <= 1'b0;
      slice_grid_ok_q  <= 1'b0;
    end else begin
      slice_sof_q      <= slice_valid_s1 && slice_sb_s1[LTM_SB_SOF];
      slice_eof_q      <= slice_valid_s1 && slice_sb_s1[LTM_SB_EOF];
      slice_sof_seen_q <= slice_sof_q;
      if (slice_valid_s1 && slice_sb_s1[LTM_SB_SOF]) begin
        slice_par_q <= slice_sb_s1[LTM_SB_PAR];
      end
      if (slice_valid_s1 && slice_sb_s1[LTM_SB_EOF]) begin
        slice_fault_q <= slice_sb_s1[LTM_SB_FAULT];
      end
      if (slice_sof_seen_q) begin
        slice_grid_ok_q <= ltm_grid_valid;
      end
    end
  end

  assign ltm_slice_sof   = slice_sof_q;
  assign ltm_slice_par   = slice_par_q;
  assign ltm_slice_eof   = slice_eof_q;
  assign ltm_slice_fault = slice_fault_q;

  // COLUMN FETCH
  // A line start fetches columns 0 and 1 in the two cycles after its marker, so the grid has
  // taken its swap decision first. A new column fetches the one after it at once.
  reg                slice_rd_en_q;
  reg [LTM_GX_W-1:0] slice_rd_col_q;
  reg [LTM_GY_W-1:0] slice_rd_row_q;
  reg [         1:0] slice_rd_slot_q;
  reg [         1:0] slice_start_q;  // line start fetches still to issue
  reg [LTM_GY_W-1:0] slice_start_row_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slice_rd_en_q     <= 1'b0;
      slice_rd_col_q    <= {LTM_GX_W{1'b0}};
      slice_rd_row_q    <= {LTM_GY_W{1'b0}};
      slice_rd_slot_q   <= 2'd0;
      slice_start_q     <= 2'd0;
      slice_start_row_q <= {LTM_GY_W{1'b0}};
    end else begin
      slice_start_q <= {slice_start_q[0], slice_sol_s1};
      if (slice_sol_s1) begin
        slice_start_row_q <= slice_vy_wide_s1[LTM_GY_W-1:0];
      end

      slice_rd_en_q <= slice_start_q[0] || slice_start_q[1] || slice_new_col_s1;
      if (slice_start_q[0]) begin
        slice_rd_col_q  <= {LTM_GX_W{1'b0}};
        slice_rd_row_q  <= slice_start_row_q;
        slice_rd_slot_q <= 2'd0;
      end else if (slice_start_q[1]) begin
        slice_rd_col_q  <= {{(LTM_GX_W - 1) {1'b0}}, 1'b1};
        slice_rd_row_q  <= slice_start_row_q;
        slice_rd_slot_q <= 2'd1;
      end else if (slice_new_col_s1) begin
        slice_rd_col_q  <= slice_vx_wide_s1[LTM_GX_W-1:0] + {{(LTM_GX_W - 1) {1'b0}}, 1'b1};
        slice_rd_row_q  <= slice_vy_wide_s1[LTM_GY_W-1:0];
        slice_rd_slot_q <= (slice_slot_s1 == 2'd2) ? 2'd0 : slice_slot_s1 + 2'd1;
      end
    end
  end

  assign ltm_slice_rd_en  = slice_rd_en_q;
  assign ltm_slice_rd_col = slice_rd_col_q;
  assign ltm_slice_rd_row = slice_rd_row_q;

  // WORD CAPTURE
  reg [    GRID_RD_LAT-1:0] slice_land_q;
  reg [                1:0] slice_land_slot_q[0:GRID_RD_LAT-1];
  reg [LTM_GRID_WORD_W-1:0] slice_upper_q    [      0:Slots-1];
  reg [LTM_GRID_WORD_W-1:0] slice_lower_q    [      0:Slots-1];

  always @(posedge clk or negedge rst_n) begin : landing_valid
    integer stage;

    if (!rst_n) begin
      slice_land_q <= {GRID_RD_LAT{1'b0}};
    end else begin
      slice_land_q[0] <= slice_rd_en_q;
      for (stage = 1; stage < GRID_RD_LAT; stage = stage + 1) begin
        slice_land_q[stage] <= slice_land_q[stage-1];
      end
    end
  end

  always @(posedge clk) begin : word_landing
    integer stage;

    slice_land_slot_q[0] <= slice_rd_slot_q;
    for (stage = 1; stage < GRID_RD_LAT; stage = stage + 1) begin
      slice_land_slot_q[stage] <= slice_land_slot_q[stage-1];
    end
    if (slice_land_q[GRID_RD_LAT-1]) begin
      slice_upper_q[slice_land_slot_q[GRID_RD_LAT-1]] <= ltm_grid_rd_upper;
      slice_lower_q[slice_land_slot_q[GRID_RD_LAT-1]] <= ltm_grid_rd_lower;
    end
  end

  // QUAD WEIGHTS
  // The two quads of a beat share the vertex column, since S is a multiple of 4 pixels.
  reg [        1:0] slice_bwsel_s2;
  reg [LTM_LOG_W:0] slice_t_s2     [0:LTM_QUADS-1];
  reg [        7:0] slice_wx_s2    [0:LTM_QUADS-1];
  reg [        7:0] slice_wy_s2;
  reg               slice_local_s2;

  always @(posedge clk) begin : quad_weights
    integer quad;

    slice_bwsel_s2 <= slice_cfg_s1[LTM_CFG_BW_LSB+:LTM_BW_SEL_W];
    slice_local_s2 <= slice_cfg_s1[LTM_CFG_LOCAL];
    for (quad = 0; quad < LTM_QUADS; quad = quad + 1) begin
      slice_t_s2[quad] <= {1'b0, slice_l_s1[quad*LTM_LOG_W+:LTM_LOG_W]} -
          {1'b0, slice_cfg_s1[LTM_CFG_LFLOOR_LSB+:LTM_LOG_W]};
    end
    slice_wx_s2[0] <= slice_x_s1[7:0] << (3 - slice_ssel_s1);
    slice_wx_s2[1] <= (slice_x_s1[7:0] | 8'd2) << (3 - slice_ssel_s1);
    slice_wy_s2 <= slice_y_s1[7:0] << (3 - slice_ssel_s1);
  end

  // INTENSITY POSITION
  reg [LTM_LOG_W:0] slice_t_shift[0:LTM_QUADS-1];
  reg [LTM_BIN_W-1:0] slice_z0_s3[0:LTM_QUADS-1];
  reg [LTM_BIN_W-1:0] slice_z1_s3[0:LTM_QUADS-1];
  reg [8:0] slice_wz_s3[0:LTM_QUADS-1];

  always @(*) begin : intensity_position
    integer quad;

    for (quad = 0; quad < LTM_QUADS; quad = quad + 1) begin
      slice_t_shift[quad] = slice_t_s2[quad] >> (6 + slice_bwsel_s2);
    end
  end

  always @(posedge clk) begin : intensity_register
    integer quad;

    for (quad = 0; quad < LTM_QUADS; quad = quad + 1) begin
      if (slice_t_s2[quad][LTM_LOG_W]) begin
        slice_z0_s3[quad] <= {LTM_BIN_W{1'b0}};
        slice_z1_s3[quad] <= {{(LTM_BIN_W - 1) {1'b0}}, 1'b1};
        slice_wz_s3[quad] <= 9'd0;
      end else if (slice_t_shift[quad] >= 15) begin
        slice_z0_s3[quad] <= 4'd15;
        slice_z1_s3[quad] <= 4'd15;
        slice_wz_s3[quad] <= 9'd0;
      end else begin
        slice_z0_s3[quad] <= slice_t_shift[quad][LTM_BIN_W-1:0];
        slice_z1_s3[quad] <= slice_t_shift[quad][LTM_BIN_W-1:0] + 4'd1;
        slice_wz_s3[quad] <= slice_t_s2[quad][8:0] << (3 - slice_bwsel_s2);
      end
    end
  end

  // BEAT DELAY
  // The beat itself, its fine L and its quad fields ride along to the stages that use them.
  reg                 slice_valid_d[2:SliceLatency];
  reg [ LTM_SB_W-1:0] slice_sb_d   [2:SliceLatency];
  reg [ LfTotalW-1:0] slice_l_d    [2:SliceLatency];
  reg [ LpTotalW-1:0] slice_lp_d   [1:SliceLatency];
  reg [          1:0] slice_slot_d [   2:ReadStage];
  reg                 slice_local_d[3:SliceLatency];
  reg [          7:0] slice_wx_d   [   3:ReadStage] [0:LTM_QUADS-1];
  reg [          7:0] slice_wy_d   [   3:ReadStage];
  reg [LTM_BIN_W-1:0] slice_z0_d   [   4:ReadStage] [0:LTM_QUADS-1];
  reg [LTM_BIN_W-1:0] slice_z1_d   [   4:ReadStage] [0:LTM_QUADS-1];
  reg [          8:0] slice_wz_d   [   4:ReadStage] [0:LTM_QUADS-1];

  always @(posedge clk or negedge rst_n) begin : beat_valid
    integer stage;

    if (!rst_n) begin
      for (stage = 2; stage <= SliceLatency; stage = stage + 1) begin
        slice_valid_d[stage] <= 1'b0;
      end
    end else begin
      slice_valid_d[2] <= slice_valid_s1;
      for (stage = 3; stage <= SliceLatency; stage = stage + 1) begin
        slice_valid_d[stage] <= slice_valid_d[stage-1];
      end
    end
  end

  always @(posedge clk) begin : beat_data
    integer stage;
    integer quad;

    slice_lp_d[1] <= ltm_guide_lp;
    slice_sb_d[2] <= slice_sb_s1;
    slice_l_d[2] <= slice_lf_s1;
    slice_slot_d[2] <= slice_slot_s1;
    slice_local_d[3] <= slice_local_s2;
    slice_wy_d[3] <= slice_wy_s2;
    for (quad = 0; quad < LTM_QUADS; quad = quad + 1) begin
      slice_wx_d[3][quad] <= slice_wx_s2[quad];
      slice_z0_d[4][quad] <= slice_z0_s3[quad];
      slice_z1_d[4][quad] <= slice_z1_s3[quad];
      slice_wz_d[4][quad] <= slice_wz_s3[quad];
    end
    for (stage = 2; stage <= SliceLatency; stage = stage + 1) begin
      slice_lp_d[stage] <= slice_lp_d[stage-1];
    end
    for (stage = 3; stage <= SliceLatency; stage = stage + 1) begin
      slice_sb_d[stage] <= slice_sb_d[stage-1];
      slice_l_d[stage]  <= slice_l_d[stage-1];
    end
    for (stage = 4; stage <= SliceLatency; stage = stage + 1) begin
      slice_local_d[stage] <= slice_local_d[stage-1];
    end
    for (stage = 3; stage <= ReadStage; stage = stage + 1) begin
      slice_slot_d[stage] <= slice_slot_d[stage-1];
    end
    for (stage = 4; stage <= ReadStage; stage = stage + 1) begin
      slice_wy_d[stage] <= slice_wy_d[stage-1];
      for (quad = 0; quad < LTM_QUADS; quad = quad + 1) begin
        slice_wx_d[stage][quad] <= slice_wx_d[stage-1][quad];
      end
    end
    for (stage = 5; stage <= ReadStage; stage = stage + 1) begin
      for (quad = 0; quad < LTM_QUADS; quad = quad + 1) begin
        slice_z0_d[stage][quad] <= slice_z0_d[stage-1][quad];
        slice_z1_d[stage][quad] <= slice_z1_d[stage-1][quad];
        slice_wz_d[stage][quad] <= slice_wz_d[stage-1][quad];
      end
    end
  end

  // WORD SELECT
  wire [1:0] slice_lo_slot;
  wire [1:0] slice_hi_slot;

  assign slice_lo_slot = slice_slot_d[ReadStage];
  assign slice_hi_slot = (slice_lo_slot == 2'd2) ? 2'd0 : slice_lo_slot + 2'd1;

  // INTERPOLATION
  wire [LTM_LOGF_W-1:0] slice_quad_b[0:LTM_QUADS-1];

  genvar quad_index;

  generate
    for (quad_index = 0; quad_index < LTM_QUADS; quad_index = quad_index + 1) begin : g_quad
      ant_ltm_slice_quad u_quad (
          .clk          (clk),
          .quad_upper_lo(slice_upper_q[slice_lo_slot]),
          .quad_lower_lo(slice_lower_q[slice_lo_slot]),
          .quad_upper_hi(slice_upper_q[slice_hi_slot]),
          .quad_lower_hi(slice_lower_q[slice_hi_slot]),
          .quad_z0      (slice_z0_d[ReadStage][quad_index]),
          .quad_z1      (slice_z1_d[ReadStage][quad_index]),
          .quad_wz      (slice_wz_d[ReadStage][quad_index]),
          .quad_wx      (slice_wx_d[ReadStage][quad_index]),
          .quad_wy      (slice_wy_d[ReadStage]),
          .quad_b       (slice_quad_b[quad_index])
      );
    end
  endgenerate

  // BASE SELECT
  // Global mode and a frame without a valid grid take B = Lf.
  reg [LfTotalW-1:0] slice_b_q;
  wire slice_use_grid;

  assign slice_use_grid = slice_local_d[SliceLatency-1] && slice_grid_ok_q;

  always @(posedge clk) begin : base_select
    integer quad;

    for (quad = 0; quad < LTM_QUADS; quad = quad + 1) begin
      slice_b_q[quad*LTM_LOGF_W+:LTM_LOGF_W] <= slice_use_grid ? slice_quad_b[quad] :
          slice_l_d[SliceLatency-1][quad*LTM_LOGF_W+:LTM_LOGF_W];
    end
  end

  assign ltm_slice_valid = slice_valid_d[SliceLatency];
  assign ltm_slice_sb    = slice_sb_d[SliceLatency];
  assign ltm_slice_l     = slice_l_d[SliceLatency];
  assign ltm_slice_lp    = slice_lp_d[SliceLatency];
  assign ltm_slice_b     = slice_b_q;

endmodule
