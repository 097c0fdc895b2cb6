// Local tone mapper top: reset synchronizer and the seven units.
module ant_ltm_top (
    clk,
    rst_n,
    s_axis_tvalid,
    s_axis_tready,
    s_axis_tdata,
    s_axis_tuser,
    s_axis_tlast,
    m_axis_tvalid,
    m_axis_tready,
    m_axis_tdata,
    m_axis_tuser,
    m_axis_tlast,
    psel,
    penable,
    pwrite,
    paddr,
    pwdata,
    prdata,
    pready,
    pslverr,
    irq
);

  /* verilator lint_off UNUSEDPARAM */
  // The shared include files define many names the top does not use.
  `include "ant_ltm_defs.vh"
  `include "ant_ltm_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;

  // INPUT STREAM
  input wire s_axis_tvalid;
  output wire s_axis_tready;
  input wire [LTM_BEAT_W-1:0] s_axis_tdata;
  input wire [LTM_TUSER_IN_W-1:0] s_axis_tuser;
  input wire s_axis_tlast;

  // OUTPUT STREAM
  output wire m_axis_tvalid;
  input wire m_axis_tready;
  output wire [LTM_OUT_BEAT_W-1:0] m_axis_tdata;
  output wire [LTM_TUSER_OUT_W-1:0] m_axis_tuser;
  output wire m_axis_tlast;

  // APB
  input wire psel;
  input wire penable;
  input wire pwrite;
  input wire [11:0] paddr;
  input wire [31:0] pwdata;
  output wire [31:0] prdata;
  output wire pready;
  output wire pslverr;

  output wire irq;

  // RESET
  wire ltm_rst_n;

  ant_reset_sync u_reset_sync (
      .clk      (clk),
      .rst_in_n (rst_n),
      .rst_out_n(ltm_rst_n)
  );

  // REGISTERS
  wire [LTM_CFG_W-1:0] ltm_csr_cfg_next;
  wire ltm_csr_en_next;
  wire [LTM_CFG_W-1:0] ltm_csr_cfg_bank0;
  wire [LTM_CFG_W-1:0] ltm_csr_cfg_bank1;
  wire [LTM_CURVE_BUS_W-1:0] ltm_csr_curve;

  // INPUT UNIT
  wire ltm_map_credit;
  wire ltm_in_valid;
  wire [LTM_SB_W-1:0] ltm_in_sb;
  wire [LTM_BEAT_W-1:0] ltm_in_pix_top;
  wire [LTM_BEAT_W-1:0] ltm_in_pix_bot;
  wire ltm_in_open;
  wire ltm_in_open_par;
  wire ltm_in_frame_open;
  wire ltm_in_extra;
  wire [LTM_EV_N-1:0] ltm_in_ev;

  ant_ltm_in u_in (
      .clk              (clk),
      .rst_n            (ltm_rst_n),
      .s_axis_tvalid    (s_axis_tvalid),
      .s_axis_tready    (s_axis_tready),
      .s_axis_tdata     (s_axis_tdata),
      .s_axis_tuser     (s_axis_tuser),
      .s_axis_tlast     (s_axis_tlast),
      .ltm_csr_cfg_next (ltm_csr_cfg_next),
      .ltm_csr_en_next  (ltm_csr_en_next),
      .ltm_map_credit   (ltm_map_credit),
      .ltm_in_valid     (ltm_in_valid),
      .ltm_in_sb        (ltm_in_sb),
      .ltm_in_pix_top   (ltm_in_pix_top),
      .ltm_in_pix_bot   (ltm_in_pix_bot),
      .ltm_in_open      (ltm_in_open),
      .ltm_in_open_par  (ltm_in_open_par),
      .ltm_in_frame_open(ltm_in_frame_open),
      .ltm_in_extra     (ltm_in_extra),
      .ltm_in_ev        (ltm_in_ev)
  );

  // GUIDE
  wire ltm_guide_valid;
  wire [LTM_SB_W-1:0] ltm_guide_sb;
  wire [LTM_QUADS*LTM_LOG_W-1:0] ltm_guide_l;
  wire [LTM_QUADS*LTM_LOGF_W-1:0] ltm_guide_lf;
  wire [LTM_LANES*LTM_LOGF_W-1:0] ltm_guide_lp;

  ant_ltm_guide u_guide (
      .clk              (clk),
      .rst_n            (ltm_rst_n),
      .ltm_csr_cfg_bank0(ltm_csr_cfg_bank0),
      .ltm_csr_cfg_bank1(ltm_csr_cfg_bank1),
      .ltm_in_valid     (ltm_in_valid),
      .ltm_in_sb        (ltm_in_sb),
      .ltm_in_pix_top   (ltm_in_pix_top),
      .ltm_in_pix_bot   (ltm_in_pix_bot),
      .ltm_guide_valid  (ltm_guide_valid),
      .ltm_guide_sb     (ltm_guide_sb),
      .ltm_guide_l      (ltm_guide_l),
      .ltm_guide_lf     (ltm_guide_lf),
      .ltm_guide_lp     (ltm_guide_lp)
  );

  // SPLAT
  wire ltm_splat_row_done;
  wire [LTM_GY_W-1:0] ltm_splat_row;
  wire [LTM_SLOT_W-1:0] ltm_splat_slot;
  wire ltm_splat_par;
  wire ltm_splat_frame_done;
  wire ltm_grid_rd_en;
  wire [LTM_GX_W-1:0] ltm_grid_rd_col;
  wire [LTM_SPLAT_RD_ROWS*LTM_SLOT_W-1:0] ltm_grid_rd_slots;
  wire [LTM_SPLAT_RD_ROWS*LTM_SPLAT_WORD_W-1:0] ltm_splat_rd_data;
  wire ltm_grid_slot_free;
  wire [LTM_SLOT_W-1:0] ltm_grid_free_slot;

  ant_ltm_splat u_splat (
      .clk                 (clk),
      .rst_n               (ltm_rst_n),
      .ltm_csr_cfg_bank0   (ltm_csr_cfg_bank0),
      .ltm_csr_cfg_bank1   (ltm_csr_cfg_bank1),
      .ltm_guide_valid     (ltm_guide_valid),
      .ltm_guide_sb        (ltm_guide_sb),
      .ltm_guide_l         (ltm_guide_l),
      .ltm_splat_row_done  (ltm_splat_row_done),
      .ltm_splat_row       (ltm_splat_row),
      .ltm_splat_slot      (ltm_splat_slot),
      .ltm_splat_par       (ltm_splat_par),
      .ltm_splat_frame_done(ltm_splat_frame_done),
      .ltm_grid_rd_en      (ltm_grid_rd_en),
      .ltm_grid_rd_col     (ltm_grid_rd_col),
      .ltm_grid_rd_slots   (ltm_grid_rd_slots),
      .ltm_splat_rd_data   (ltm_splat_rd_data),
      .ltm_grid_slot_free  (ltm_grid_slot_free),
      .ltm_grid_free_slot  (ltm_grid_free_slot)
  );

  // GRID
  wire ltm_slice_sof;
  wire ltm_slice_par;
  wire ltm_slice_eof;
  wire ltm_slice_fault;
  wire ltm_slice_rd_en;
  wire [LTM_GX_W-1:0] ltm_slice_rd_col;
  wire [LTM_GY_W-1:0] ltm_slice_rd_row;
  wire [LTM_GRID_WORD_W-1:0] ltm_grid_rd_upper;
  wire [LTM_GRID_WORD_W-1:0] ltm_grid_rd_lower;
  wire ltm_grid_valid;
  wire ltm_grid_drop;

  ant_ltm_grid #(
      .SPLAT_RD_LAT(LTM_SPLAT_RD_LAT)
  ) u_grid (
      .clk                 (clk),
      .rst_n               (ltm_rst_n),
      .ltm_csr_cfg_bank0   (ltm_csr_cfg_bank0),
      .ltm_csr_cfg_bank1   (ltm_csr_cfg_bank1),
      .ltm_splat_row_done  (ltm_splat_row_done),
      .ltm_splat_row       (ltm_splat_row),
      .ltm_splat_slot      (ltm_splat_slot),
      .ltm_splat_par       (ltm_splat_par),
      .ltm_splat_frame_done(ltm_splat_frame_done),
      .ltm_grid_rd_en      (ltm_grid_rd_en),
      .ltm_grid_rd_col     (ltm_grid_rd_col),
      .ltm_grid_rd_slots   (ltm_grid_rd_slots),
      .ltm_splat_rd_data   (ltm_splat_rd_data),
      .ltm_grid_slot_free  (ltm_grid_slot_free),
      .ltm_grid_free_slot  (ltm_grid_free_slot),
      .ltm_in_extra        (ltm_in_extra),
      .ltm_slice_sof       (ltm_slice_sof),
      .ltm_slice_par       (ltm_slice_par),
      .ltm_slice_eof       (ltm_slice_eof),
      .ltm_slice_fault     (ltm_slice_fault),
      .ltm_slice_rd_en     (ltm_slice_rd_en),
      .ltm_slice_rd_col    (ltm_slice_rd_col),
      .ltm_slice_rd_row    (ltm_slice_rd_row),
      .ltm_grid_rd_upper   (ltm_grid_rd_upper),
      .ltm_grid_rd_lower   (ltm_grid_rd_lower),
      .ltm_grid_valid      (ltm_grid_valid),
      .ltm_grid_drop       (ltm_grid_drop)
  );

  // SLICE
  wire ltm_slice_valid;
  wire [LTM_SB_W-1:0] ltm_slice_sb;
  wire [LTM_QUADS*LTM_LOGF_W-1:0] ltm_slice_l;
  wire [LTM_LANES*LTM_LOGF_W-1:0] ltm_slice_lp;
  wire [LTM_QUADS*LTM_LOGF_W-1:0] ltm_slice_b;

  ant_ltm_slice u_slice (
      .clk              (clk),
      .rst_n            (ltm_rst_n),
      .ltm_csr_bank0    (ltm_csr_cfg_bank0),
      .ltm_csr_bank1    (ltm_csr_cfg_bank1),
      .ltm_guide_valid  (ltm_guide_valid),
      .ltm_guide_sb     (ltm_guide_sb),
      .ltm_guide_l      (ltm_guide_l),
      .ltm_guide_lf     (ltm_guide_lf),
      .ltm_guide_lp     (ltm_guide_lp),
      .ltm_slice_sof    (ltm_slice_sof),
      .ltm_slice_par    (ltm_slice_par),
      .ltm_slice_eof    (ltm_slice_eof),
      .ltm_slice_fault  (ltm_slice_fault),
      .ltm_grid_valid   (ltm_grid_valid),
      .ltm_slice_rd_en  (ltm_slice_rd_en),
      .ltm_slice_rd_col (ltm_slice_rd_col),
      .ltm_slice_rd_row (ltm_slice_rd_row),
      .ltm_grid_rd_upper(ltm_grid_rd_upper),
      .ltm_grid_rd_lower(ltm_grid_rd_lower),
      .ltm_slice_valid  (ltm_slice_valid),
      .ltm_slice_sb     (ltm_slice_sb),
      .ltm_slice_l      (ltm_slice_l),
      .ltm_slice_lp     (ltm_slice_lp),
      .ltm_slice_b      (ltm_slice_b)
  );

  // MAP
  wire ltm_map_frame_done;

  ant_ltm_map u_map (
      .clk               (clk),
      .rst_n             (ltm_rst_n),
      .ltm_csr_bank0     (ltm_csr_cfg_bank0),
      .ltm_csr_bank1     (ltm_csr_cfg_bank1),
      .ltm_csr_curve     (ltm_csr_curve),
      .ltm_in_valid      (ltm_in_valid),
      .ltm_slice_valid   (ltm_slice_valid),
      .ltm_slice_sb      (ltm_slice_sb),
      .ltm_slice_l       (ltm_slice_l),
      .ltm_slice_lp      (ltm_slice_lp),
      .ltm_slice_b       (ltm_slice_b),
      .ltm_map_credit    (ltm_map_credit),
      .ltm_map_frame_done(ltm_map_frame_done),
      .m_axis_tvalid     (m_axis_tvalid),
      .m_axis_tready     (m_axis_tready),
      .m_axis_tdata      (m_axis_tdata),
      .m_axis_tuser      (m_axis_tuser),
      .m_axis_tlast      (m_axis_tlast)
  );

  // REGISTER BLOCK
  ant_ltm_csr u_csr (
      .clk               (clk),
      .rst_n             (ltm_rst_n),
      .psel              (psel),
      .penable           (penable),
      .pwrite            (pwrite),
      .paddr             (paddr),
      .pwdata            (pwdata),
      .prdata            (prdata),
      .pready            (pready),
      .pslverr           (pslverr),
      .ltm_in_open       (ltm_in_open),
      .ltm_in_open_par   (ltm_in_open_par),
      .ltm_in_frame_open (ltm_in_frame_open),
      .ltm_in_ev         (ltm_in_ev),
      .ltm_map_frame_done(ltm_map_frame_done),
      .ltm_grid_valid    (ltm_grid_valid),
      .ltm_grid_drop     (ltm_grid_drop),
      .ltm_csr_cfg_next  (ltm_csr_cfg_next),
      .ltm_csr_en_next   (ltm_csr_en_next),
      .ltm_csr_cfg_bank0 (ltm_csr_cfg_bank0),
      .ltm_csr_cfg_bank1 (ltm_csr_cfg_bank1),
      .ltm_csr_curve     (ltm_csr_curve),
      .irq               (irq)
  );

endmodule
