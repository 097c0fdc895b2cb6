// Bound assertions for ant_ltm_splat: slot ownership, first flush, row order, RAM port use.
module ant_ltm_splat_checker (
    clk,
    rst_n,
    ltm_csr_cfg_bank0,
    ltm_csr_cfg_bank1,
    ltm_splat_row_done,
    ltm_splat_row,
    ltm_splat_slot,
    ltm_splat_par,
    ltm_splat_frame_done,
    ltm_grid_slot_free,
    ltm_grid_free_slot,
    busy,
    ready,
    row_start,
    empty_take,
    free_any,
    take_mask,
    flush,
    flush_keep,
    flush_first,
    flush_slot,
    flush_data,
    write_valid,
    write_keep,
    write_slot,
    write_data,
    written
);

  `include "ant_ltm_defs.vh"
  `include "ant_ltm_regs.vh"

  localparam integer Slots = LTM_SPLAT_SLOTS;

  input logic clk;
  input logic rst_n;
  input logic [LTM_CFG_W-1:0] ltm_csr_cfg_bank0;
  input logic [LTM_CFG_W-1:0] ltm_csr_cfg_bank1;
  input logic ltm_splat_row_done;
  input logic [LTM_GY_W-1:0] ltm_splat_row;
  input logic [LTM_SLOT_W-1:0] ltm_splat_slot;
  input logic ltm_splat_par;
  input logic ltm_splat_frame_done;
  input logic ltm_grid_slot_free;
  input logic [LTM_SLOT_W-1:0] ltm_grid_free_slot;
  input logic [Slots-1:0] busy;
  input logic [Slots-1:0] ready;
  input logic row_start;
  input logic empty_take;
  input logic free_any;
  input logic [Slots-1:0] take_mask;
  input logic flush;
  input logic flush_keep;
  input logic flush_first;
  input logic [LTM_SLOT_W-1:0] flush_slot;
  input logic [LTM_SPLAT_WORD_W-1:0] flush_data;
  input logic write_valid;
  input logic write_keep;
  input logic [LTM_SLOT_W-1:0] write_slot;
  input logic [LTM_SPLAT_WORD_W-1:0] write_data;
  input logic [Slots*LTM_GRID_X_MAX-1:0] written;

  // ROW COUNT OF THE REPORTED FRAME
  logic [LTM_CFG_W-1:0] row_cfg;
  logic [LTM_S_SEL_W-1:0] row_s_sel;
  logic [LTM_Y_W-1:0] row_height;
  logic [LTM_GY_W:0] rows_expected;

  assign row_cfg = ltm_splat_par ? ltm_csr_cfg_bank1 : ltm_csr_cfg_bank0;
  assign row_s_sel = row_cfg[LTM_CFG_S_LSB+:LTM_S_SEL_W];
  assign row_height = row_cfg[LTM_CFG_H_LSB+:LTM_Y_W];
  assign rows_expected = LTM_GY_W'((row_height - 1'b1) >> (row_s_sel + 3'd5)) + 2'd2;

  logic [LTM_GY_W-1:0] next_row_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_row_q <= '0;
    end else if (ltm_splat_row_done) begin
      next_row_q <= ltm_splat_frame_done ? '0 : ltm_splat_row + 1'b1;
    end
  end

  // SLOT JUST TAKEN
  logic taken_q;
  logic [LTM_SLOT_W-1:0] taken_slot_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken_q <= 1'b0;
      taken_slot_q <= '0;
    end else begin
      taken_q <= |take_mask;
      for (int slot = 0; slot < Slots; slot++) begin
        if (take_mask[slot]) taken_slot_q <= LTM_SLOT_W'(slot);
      end
    end
  end

  // ARMING
  // Nothing is checked before the first reset, so the random power-on state raises no failure.
  logic armed_q = 1'b0;

  always_ff @(posedge clk) begin
    if (!rst_n) armed_q <= 1'b1;
  end

  // The formatter splits the arguments of sampled-value functions one per line, so the
  // properties below keep a hand layout.
  // verilog_format: off

  // ROW ORDER
  a_row_in_order :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_q)
      ltm_splat_row_done |-> ltm_splat_row == next_row_q);

  a_frame_done_on_last_row :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_q)
      ltm_splat_row_done |-> ltm_splat_frame_done ==
      ({1'b0, ltm_splat_row} == rows_expected - 1'b1));

  a_frame_done_with_row :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_q)
      ltm_splat_frame_done |-> ltm_splat_row_done);

  a_reported_slot_held :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_q)
      ltm_splat_row_done |-> busy[ltm_splat_slot] && ready[ltm_splat_slot]);

  // SLOT OWNERSHIP
  a_slot_available :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_q) row_start || empty_take |-> free_any);

  a_one_take_per_cycle :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_q) !(row_start && empty_take));

  a_take_free_slot :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_q) (take_mask & busy) == '0);

  a_release_held_slot :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_q)
      ltm_grid_slot_free |-> busy[ltm_grid_free_slot] && ready[ltm_grid_free_slot]);

  a_flush_into_held_slot :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_q)
      flush && flush_keep |-> busy[flush_slot]);

  // FIRST FLUSH
  a_clear_on_take :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_q)
      taken_q |-> written[taken_slot_q*LTM_GRID_X_MAX+:LTM_GRID_X_MAX] == '0);

  a_first_flush_writes :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_q)
      flush && flush_keep && flush_first |-> ##2 write_valid && write_keep &&
      write_data == $past(flush_data, 2));

  // RAM PORTS
  a_flush_clear_of_write :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_q)
      flush && flush_keep && !flush_first |->
      !(write_valid && write_keep && write_slot == flush_slot));

  // Grid reads reach only the RAMs of reported rows, which take no more flushes.
  a_flush_into_open_row :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_q)
      flush && flush_keep |-> !ready[flush_slot]);

  a_write_into_open_row :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_q)
      write_valid && write_keep |-> !ready[write_slot]);

  // verilog_format: on

endmodule

bind ant_ltm_splat ant_ltm_splat_checker u_splat_checker (
    .clk(clk),
    .rst_n(rst_n),
    .ltm_csr_cfg_bank0(ltm_csr_cfg_bank0),
    .ltm_csr_cfg_bank1(ltm_csr_cfg_bank1),
    .ltm_splat_row_done(ltm_splat_row_done),
    .ltm_splat_row(ltm_splat_row),
    .ltm_splat_slot(ltm_splat_slot),
    .ltm_splat_par(ltm_splat_par),
    .ltm_splat_frame_done(ltm_splat_frame_done),
    .ltm_grid_slot_free(ltm_grid_slot_free),
    .ltm_grid_free_slot(ltm_grid_free_slot),
    .busy(busy_q),
    .ready(ready_q),
    .row_start(row_start),
    .empty_take(empty_take),
    .free_any(free_any),
    .take_mask(take_mask),
    .flush(col_flush),
    .flush_keep(u_rows.rows_flush_keep),
    .flush_first(u_rows.flush_first),
    .flush_slot(u_rows.rows_flush_slot),
    .flush_data(col_flush_data),
    .write_valid(u_rows.f3_valid_q),
    .write_keep(u_rows.f3_keep_q),
    .write_slot(u_rows.f3_slot_q),
    .write_data(u_rows.f3_data_q),
    .written({u_rows.written_q[3], u_rows.written_q[2], u_rows.written_q[1], u_rows.written_q[0]})
);
