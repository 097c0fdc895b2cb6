// Bound assertions for ant_ltm_grid: completion at every frame start, swap rules, ports and slots.
module ant_ltm_grid_checker #(
    parameter int SPLAT_RD_LAT = 1
) (
    input logic clk,
    input logic rst_n,
    input logic [113:0] ltm_csr_cfg_bank0,
    input logic [113:0] ltm_csr_cfg_bank1,
    input logic ltm_splat_row_done,
    input logic [5:0] ltm_splat_row,
    input logic [1:0] ltm_splat_slot,
    input logic ltm_splat_frame_done,
    input logic ltm_grid_rd_en,
    input logic [5:0] ltm_grid_rd_col,
    input logic [5:0] ltm_grid_rd_slots,
    input logic [3*16*38-1:0] ltm_splat_rd_data,
    input logic ltm_grid_slot_free,
    input logic [1:0] ltm_grid_free_slot,
    input logic ltm_in_extra,
    input logic ltm_slice_sof,
    input logic ltm_slice_par,
    input logic ltm_slice_eof,
    input logic ltm_slice_fault,
    input logic ltm_slice_rd_en,
    input logic [5:0] ltm_slice_rd_row,
    input logic ltm_grid_valid,
    input logic ltm_grid_drop,
    input logic started_q,
    input logic active_q,
    input logic [1:0] complete_q,
    input logic [1:0] fault_q,
    input logic [40:0] key_q_0,
    input logic [40:0] key_q_1,
    input logic [6:0] frame_nx,
    input logic [6:0] frame_ny,
    input logic [6:0] reported_q,
    input logic [6:0] row_q,
    input logic step,
    input logic prev_en_q,
    input logic slice_en_q,
    input logic wr_en_q,
    input logic wr_req,
    input logic [5:0] wr_req_row,
    input logic [5:0] wr_req_col,
    input logic mem_active
);

  /* verilator lint_off UNUSEDPARAM */
  `include "ant_ltm_defs.vh"
  `include "ant_ltm_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // KEY OF THE FRAME AT THE SLICER
  logic [LTM_CFG_W-1:0] cfg;
  logic [40:0] key_new;
  logic [40:0] key_active;

  assign cfg = ltm_slice_par ? ltm_csr_cfg_bank1 : ltm_csr_cfg_bank0;
  assign key_new = {
    cfg[LTM_CFG_W_LSB+:12],
    cfg[LTM_CFG_H_LSB+:12],
    cfg[LTM_CFG_S_LSB+:2],
    cfg[LTM_CFG_LFLOOR_LSB+:13],
    cfg[LTM_CFG_BW_LSB+:2]
  };
  assign key_active = active_q ? key_q_1 : key_q_0;

  logic [40:0] key_sof_q;
  logic build_fault_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      key_sof_q <= '0;
      build_fault_q <= 1'b0;
    end else begin
      if (ltm_slice_sof) key_sof_q <= key_new;
      if (ltm_slice_sof) build_fault_q <= 1'b0;
      else if (ltm_in_extra || (ltm_slice_eof && ltm_slice_fault)) build_fault_q <= 1'b1;
    end
  end

  // COMPLETION
  // The build of the previous frame has written its last vertex before the next frame start
  // reaches the slicer, so no swap is ever missed.
  a_complete_at_sof :
  assert property (@(posedge clk) disable iff (!rst_n)
      ltm_slice_sof && started_q |-> complete_q[!active_q]);
  a_no_write_after_complete :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_en_q |-> !complete_q[!active_q]);
  a_write_inside_grid :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_req |-> {1'b0, wr_req_row} < frame_ny && {1'b0, wr_req_col} < frame_nx);

  // SWAP RULES
  a_swap_at_sof :
  assert property (@(posedge clk) disable iff (!rst_n)
      active_q != $past(active_q) |-> $past(ltm_slice_sof));
  a_valid_at_sof :
  assert property (@(posedge clk) disable iff (!rst_n)
      ltm_grid_valid != $past(ltm_grid_valid) |-> $past(ltm_slice_sof));
  a_valid_key :
  assert property (@(posedge clk) disable iff (!rst_n)
      $past(ltm_slice_sof) && ltm_grid_valid |-> key_active == key_sof_q);
  a_valid_no_fault :
  assert property (@(posedge clk) disable iff (!rst_n)
      ltm_grid_valid |-> !fault_q[active_q]);
  a_swap_clean :
  assert property (@(posedge clk) disable iff (!rst_n)
      $past(ltm_slice_sof) && active_q != $past(active_q) |-> !$past(build_fault_q) &&
      !$past(ltm_in_extra));
  a_drop_is_fault :
  assert property (@(posedge clk) disable iff (!rst_n)
      ltm_grid_drop |-> $past(ltm_slice_sof) && $past(build_fault_q || ltm_in_extra));

  // GRID PORTS
  a_slicer_reads_active :
  assert property (@(posedge clk) disable iff (!rst_n) slice_en_q |-> !prev_en_q);
  a_build_is_other :
  assert property (@(posedge clk) disable iff (!rst_n) mem_active == active_q);
  a_slicer_row :
  assert property (@(posedge clk) disable iff (!rst_n)
      ltm_slice_rd_en |-> ltm_slice_rd_row < 6'(LTM_GRID_Y_MAX - 1));

  // SLOTS
  // Every reported slot is released exactly once, and only held slots are read.
  logic [3:0] held_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) held_q <= '0;
    else begin
      if (ltm_grid_slot_free) held_q[ltm_grid_free_slot] <= 1'b0;
      if (ltm_splat_row_done) held_q[ltm_splat_slot] <= 1'b1;
    end
  end

  a_report_free_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      ltm_splat_row_done |-> !held_q[ltm_splat_slot] ||
      (ltm_grid_slot_free && ltm_grid_free_slot == ltm_splat_slot));
  a_free_held_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      ltm_grid_slot_free |-> held_q[ltm_grid_free_slot]);
  a_read_held_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      ltm_grid_rd_en |-> held_q[ltm_grid_rd_slots[3:2]]);
  a_rows_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      ltm_splat_row_done |-> {1'b0, ltm_splat_row} == reported_q);
  a_frame_done_rows :
  assert property (@(posedge clk) disable iff (!rst_n)
      ltm_splat_frame_done |-> reported_q + 7'(ltm_splat_row_done) == frame_ny);
  a_step_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      step |-> row_q < frame_ny && (reported_q >= row_q + 7'd2 || reported_q == frame_ny));

  // SPLAT DATA
  // Every bin holds a mean of 13-bit logs, so its sum is at most 8191 times its count. The
  // word of row j is checked, since the neighbour words of rows outside the grid are unused.
  logic [SPLAT_RD_LAT-1:0] read_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) read_q <= '0;
    else read_q <= {read_q, ltm_grid_rd_en};
  end

  logic data_bounded;

  always_comb begin
    data_bounded = 1'b1;
    for (int bin = 0; bin < 16; bin++) begin
      logic [37:0] acc;
      acc = ltm_splat_rd_data[(16+bin)*38+:38];
      if (64'(acc[24:0]) > 64'(acc[37:25]) * 64'd8191) data_bounded = 1'b0;
    end
  end

  a_splat_data_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_q[SPLAT_RD_LAT-1] |-> data_bounded);

  // COVERAGE
  c_swap :
  cover property (@(posedge clk) disable iff (!rst_n)
      $past(ltm_slice_sof) && active_q != $past(active_q));
  c_drop :
  cover property (@(posedge clk) disable iff (!rst_n) ltm_grid_drop);
  c_keep :
  cover property (@(posedge clk) disable iff (!rst_n)
      $past(ltm_slice_sof) && ltm_grid_valid && active_q == $past(active_q));
  c_smooth_stall :
  cover property (@(posedge clk) disable iff (!rst_n) ltm_slice_rd_en && prev_en_q);

endmodule

bind ant_ltm_grid ant_ltm_grid_checker #(
    .SPLAT_RD_LAT(SPLAT_RD_LAT)
) u_grid_checker (
    .clk                 (clk),
    .rst_n               (rst_n),
    .ltm_csr_cfg_bank0   (ltm_csr_cfg_bank0),
    .ltm_csr_cfg_bank1   (ltm_csr_cfg_bank1),
    .ltm_splat_row_done  (ltm_splat_row_done),
    .ltm_splat_row       (ltm_splat_row),
    .ltm_splat_slot      (ltm_splat_slot),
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
    .ltm_slice_rd_row    (ltm_slice_rd_row),
    .ltm_grid_valid      (ltm_grid_valid),
    .ltm_grid_drop       (ltm_grid_drop),
    .started_q           (u_frame.started_q),
    .active_q            (u_frame.active_q),
    .complete_q          (u_frame.complete_q),
    .fault_q             (u_frame.fault_q),
    .key_q_0             (u_frame.key_q[0]),
    .key_q_1             (u_frame.key_q[1]),
    .frame_nx            (frame_nx),
    .frame_ny            (frame_ny),
    .reported_q          (reported_q),
    .row_q               (row_q),
    .step                (step),
    .prev_en_q           (u_mem.prev_en_q),
    .slice_en_q          (u_mem.slice_en_q),
    .wr_en_q             (wr_en_q),
    .wr_req              (t2_valid_q),
    .wr_req_row          (t2_row_q),
    .wr_req_col          (t2_col_q),
    .mem_active          (u_mem.active_q)
);
