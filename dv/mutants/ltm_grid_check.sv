// Known outputs of ant_ltm_grid with one reset value unknown, after the unit went through xprop.
`include "ant_ltm_defs.vh"
`include "ant_ltm_regs.vh"

module mut_ltm_grid_check (
    input logic                                            clk,
    input logic                                            rst_n,
    input logic [                           LTM_CFG_W-1:0] ltm_csr_cfg_bank0,
    input logic [                           LTM_CFG_W-1:0] ltm_csr_cfg_bank1,
    input logic                                            ltm_splat_row_done,
    input logic [                            LTM_GY_W-1:0] ltm_splat_row,
    input logic [                          LTM_SLOT_W-1:0] ltm_splat_slot,
    input logic                                            ltm_splat_par,
    input logic                                            ltm_splat_frame_done,
    input logic [LTM_GRID_SPLAT_ROWS*LTM_SPLAT_WORD_W-1:0] ltm_splat_rd_data,
    input logic                                            ltm_in_extra,
    input logic                                            ltm_slice_sof,
    input logic                                            ltm_slice_par,
    input logic                                            ltm_slice_eof,
    input logic                                            ltm_slice_fault,
    input logic                                            ltm_slice_rd_en,
    input logic [                            LTM_GX_W-1:0] ltm_slice_rd_col,
    input logic [                            LTM_GY_W-1:0] ltm_slice_rd_row
);

  // Reset is asserted in the first cycle; inputs are free after it, resets included.
  logic init_q = 1'b1;

  always_ff @(posedge clk) init_q <= 1'b0;

  always_comb if (init_q) assume (!rst_n);

  logic                                       rd_en_d;
  logic                                       rd_en_x;
  logic [                       LTM_GX_W-1:0] rd_col_x;
  logic [LTM_GRID_SPLAT_ROWS*LTM_SLOT_W-1:0] rd_slots_x;
  logic                                       free_d;
  logic                                       free_x;
  logic [                     LTM_SLOT_W-1:0] free_slot_x;
  logic [                LTM_GRID_WORD_W-1:0] upper_x;
  logic [                LTM_GRID_WORD_W-1:0] lower_x;
  logic                                       valid_x;
  logic                                       drop_x;
  logic                                       active_x;
  logic                                       slice_en_d;
  logic                                       slice_en_x;
  logic [                       LTM_GX_W-1:0] slice_col_x;
  logic [                       LTM_GY_W-1:0] slice_row_x;
  logic                                       prev_en_d;
  logic                                       prev_en_x;
  logic [                       LTM_GX_W-1:0] prev_col_x;
  logic [                       LTM_GY_W-1:0] prev_row_x;
  logic                                       wr_en_d;
  logic                                       wr_en_x;
  logic [                       LTM_GX_W-1:0] wr_col_x;
  logic [                       LTM_GY_W-1:0] wr_row_x;
  logic [                LTM_GRID_WORD_W-1:0] wr_data_x;

  mut_ltm_grid_unit unit (
      .clk                 (clk),
      .rst_n               (rst_n),
      .ltm_csr_cfg_bank0   (ltm_csr_cfg_bank0),
      .ltm_csr_cfg_bank1   (ltm_csr_cfg_bank1),
      .ltm_splat_row_done  (ltm_splat_row_done),
      .ltm_splat_row       (ltm_splat_row),
      .ltm_splat_slot      (ltm_splat_slot),
      .ltm_splat_par       (ltm_splat_par),
      .ltm_splat_frame_done(ltm_splat_frame_done),
      .ltm_splat_rd_data   (ltm_splat_rd_data),
      .ltm_in_extra        (ltm_in_extra),
      .ltm_slice_sof       (ltm_slice_sof),
      .ltm_slice_par       (ltm_slice_par),
      .ltm_slice_eof       (ltm_slice_eof),
      .ltm_slice_fault     (ltm_slice_fault),
      .ltm_slice_rd_en     (ltm_slice_rd_en),
      .ltm_slice_rd_col    (ltm_slice_rd_col),
      .ltm_slice_rd_row    (ltm_slice_rd_row),
      .ltm_grid_rd_en_d    (rd_en_d),
      .ltm_grid_rd_en_x    (rd_en_x),
      .ltm_grid_rd_col_d   (),
      .ltm_grid_rd_col_x   (rd_col_x),
      .ltm_grid_rd_slots_d (),
      .ltm_grid_rd_slots_x (rd_slots_x),
      .ltm_grid_slot_free_d(free_d),
      .ltm_grid_slot_free_x(free_x),
      .ltm_grid_free_slot_d(),
      .ltm_grid_free_slot_x(free_slot_x),
      .ltm_grid_rd_upper_d (),
      .ltm_grid_rd_upper_x (upper_x),
      .ltm_grid_rd_lower_d (),
      .ltm_grid_rd_lower_x (lower_x),
      .ltm_grid_valid_d    (),
      .ltm_grid_valid_x    (valid_x),
      .ltm_grid_drop_d     (),
      .ltm_grid_drop_x     (drop_x),
      .mem_active_d        (),
      .mem_active_x        (active_x),
      .mem_slice_en_d      (slice_en_d),
      .mem_slice_en_x      (slice_en_x),
      .mem_slice_col_d     (),
      .mem_slice_col_x     (slice_col_x),
      .mem_slice_row_d     (),
      .mem_slice_row_x     (slice_row_x),
      .mem_prev_en_d       (prev_en_d),
      .mem_prev_en_x       (prev_en_x),
      .mem_prev_col_d      (),
      .mem_prev_col_x      (prev_col_x),
      .mem_prev_row_d      (),
      .mem_prev_row_x      (prev_row_x),
      .mem_wr_en_d         (wr_en_d),
      .mem_wr_en_x         (wr_en_x),
      .mem_wr_col_d        (),
      .mem_wr_col_x        (wr_col_x),
      .mem_wr_row_d        (),
      .mem_wr_row_x        (wr_row_x),
      .mem_wr_data_d       (),
      .mem_wr_data_x       (wr_data_x)
  );

  // A splat read's column and slots mean nothing without ltm_grid_rd_en, and a released slot
  // nothing without ltm_grid_slot_free, so those are checked with their strobe. The grid RAMs are
  // replaced by free read data, which stands for any content as long as nothing unknown enables,
  // addresses or is written to them, and that is checked too.
  always_comb begin
    if (!init_q) begin
      a_control_known : assert (!rd_en_x && !free_x && !valid_x && !drop_x);
      a_read_known : assert (!rd_en_d || (rd_col_x == '0 && rd_slots_x == '0));
      a_free_known : assert (!free_d || free_slot_x == '0);
      a_words_known : assert (upper_x == '0 && lower_x == '0);
      a_ram_enable_known : assert (!active_x && !slice_en_x && !prev_en_x && !wr_en_x);
      a_ram_address_known :
      assert ((!slice_en_d || (slice_col_x == '0 && slice_row_x == '0))
          && (!prev_en_d || (prev_col_x == '0 && prev_row_x == '0))
          && (!wr_en_d || (wr_col_x == '0 && wr_row_x == '0)));
      a_ram_data_known : assert (!wr_en_d || wr_data_x == '0);
    end
  end

endmodule
