// ant_ltm_grid, for the reset-value proofs of its mutants.
`include "ant_ltm_defs.vh"
`include "ant_ltm_regs.vh"

module mut_ltm_grid_unit (
    input  logic                                            clk,
    input  logic                                            rst_n,
    input  logic [                           LTM_CFG_W-1:0] ltm_csr_cfg_bank0,
    input  logic [                           LTM_CFG_W-1:0] ltm_csr_cfg_bank1,
    input  logic                                            ltm_splat_row_done,
    input  logic [                            LTM_GY_W-1:0] ltm_splat_row,
    input  logic [                          LTM_SLOT_W-1:0] ltm_splat_slot,
    input  logic                                            ltm_splat_par,
    input  logic                                            ltm_splat_frame_done,
    output logic                                            ltm_grid_rd_en,
    output logic [                            LTM_GX_W-1:0] ltm_grid_rd_col,
    output logic [      LTM_GRID_SPLAT_ROWS*LTM_SLOT_W-1:0] ltm_grid_rd_slots,
    input  logic [LTM_GRID_SPLAT_ROWS*LTM_SPLAT_WORD_W-1:0] ltm_splat_rd_data,
    output logic                                            ltm_grid_slot_free,
    output logic [                          LTM_SLOT_W-1:0] ltm_grid_free_slot,
    input  logic                                            ltm_in_extra,
    input  logic                                            ltm_slice_sof,
    input  logic                                            ltm_slice_par,
    input  logic                                            ltm_slice_eof,
    input  logic                                            ltm_slice_fault,
    input  logic                                            ltm_slice_rd_en,
    input  logic [                            LTM_GX_W-1:0] ltm_slice_rd_col,
    input  logic [                            LTM_GY_W-1:0] ltm_slice_rd_row,
    output logic [                     LTM_GRID_WORD_W-1:0] ltm_grid_rd_upper,
    output logic [                     LTM_GRID_WORD_W-1:0] ltm_grid_rd_lower,
    output logic                                            ltm_grid_valid,
    output logic                                            ltm_grid_drop,

    // GRID MEMORY PORTS, WHOSE RAMS THE PROOF REPLACES BY FREE READ DATA
    output logic                       mem_active,
    output logic                       mem_slice_en,
    output logic [       LTM_GX_W-1:0] mem_slice_col,
    output logic [       LTM_GY_W-1:0] mem_slice_row,
    output logic                       mem_prev_en,
    output logic [       LTM_GX_W-1:0] mem_prev_col,
    output logic [       LTM_GY_W-1:0] mem_prev_row,
    output logic                       mem_wr_en,
    output logic [       LTM_GX_W-1:0] mem_wr_col,
    output logic [       LTM_GY_W-1:0] mem_wr_row,
    output logic [LTM_GRID_WORD_W-1:0] mem_wr_data
);

  ant_ltm_grid dut (
      .clk                 (clk),
      .rst_n               (rst_n),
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

  assign mem_active = dut.u_mem.mem_active_next;
  assign mem_slice_en = dut.u_mem.mem_slice_en;
  assign mem_slice_col = dut.u_mem.mem_slice_col;
  assign mem_slice_row = dut.u_mem.mem_slice_row;
  assign mem_prev_en = dut.u_mem.mem_prev_en;
  assign mem_prev_col = dut.u_mem.mem_prev_col;
  assign mem_prev_row = dut.u_mem.mem_prev_row;
  assign mem_wr_en = dut.u_mem.mem_wr_en;
  assign mem_wr_col = dut.u_mem.mem_wr_col;
  assign mem_wr_row = dut.u_mem.mem_wr_row;
  assign mem_wr_data = dut.u_mem.mem_wr_data;

endmodule
