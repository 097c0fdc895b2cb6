// Known outputs of ant_dpc_map with one reset value unknown, after the unit went through xprop.
`include "ant_params.vh"
`include "ant_sideband.vh"
`include "ant_regs.vh"
`include "ant_dpc_defs.vh"

module mut_dpc_check (
    input logic                           clk,
    input logic                           rst_n,
    input logic                           csr_map_we,
    input logic [  ANT_DPC_MAP_IDX_W-1:0] csr_map_idx,
    input logic [ANT_DPC_MAP_ENTRY_W-1:0] csr_map_data,
    input logic                           dpc_walk_start,
    input logic [    ANT_CFG_WIDTH_W-1:0] dpc_walk_width,
    input logic [   ANT_CFG_HEIGHT_W-1:0] dpc_walk_height,
    input logic [    ANT_DPC_MAP_IDX_W:0] dpc_walk_count,
    input logic                           dpc_mask_ready
);

  // Reset is asserted in the first cycle; inputs are free after it, resets included.
  logic init_q = 1'b1;

  always_ff @(posedge clk) init_q <= 1'b0;

  always_comb if (init_q) assume (!rst_n);

  logic                                            busy_d;
  logic                                            busy_x;
  logic                                            valid_x;
  logic [                           ANT_LANES-1:0] data_x;
  logic [                          ANT_BEAT_W-1:0] beat_x;
  logic [                    ANT_DPC_MAP_RAMS-1:0] write_x;
  logic                                            fetch_x;
  logic [                   ANT_DPC_MAP_IDX_W-2:0] fetch_word_x;
  logic [ ANT_DPC_MAP_RAMS*ANT_DPC_MAP_ADDR_W-1:0] write_addr_x;
  logic [ANT_DPC_MAP_RAMS*ANT_DPC_MAP_ENTRY_W-1:0] write_data_x;

  mut_dpc_unit unit (
      .clk             (clk),
      .rst_n           (rst_n),
      .csr_map_we      (csr_map_we),
      .csr_map_idx     (csr_map_idx),
      .csr_map_data    (csr_map_data),
      .dpc_walk_start  (dpc_walk_start),
      .dpc_walk_width  (dpc_walk_width),
      .dpc_walk_height (dpc_walk_height),
      .dpc_walk_count  (dpc_walk_count),
      .dpc_mask_ready  (dpc_mask_ready),
      .dpc_walk_busy_d (busy_d),
      .dpc_walk_busy_x (busy_x),
      .dpc_mask_valid_d(),
      .dpc_mask_valid_x(valid_x),
      .dpc_mask_data_d (),
      .dpc_mask_data_x (data_x),
      .walk_beat_d     (),
      .walk_beat_x     (beat_x),
      .ram_write_d     (),
      .ram_write_x     (write_x),
      .ram_fetch_d     (),
      .ram_fetch_x     (fetch_x),
      .ram_fetch_word_d(),
      .ram_fetch_word_x(fetch_word_x),
      .ram_write_addr_d(),
      .ram_write_addr_x(write_addr_x),
      .ram_write_data_d(),
      .ram_write_data_x(write_data_x)
  );

  // Every output is checked in every cycle. The map RAMs are replaced by free read data, which
  // stands for any content as long as nothing unknown is written to them or addresses them, and
  // that is checked too. The lemma makes the proof inductive: an unknown walk position is one that
  // no walk start has loaded since reset, so no walk is busy.
  always_comb begin
    if (!init_q) begin
      a_outputs_known : assert (!busy_x && !valid_x && data_x == '0);
      a_rams_known :
      assert (write_x == '0 && !fetch_x && fetch_word_x == '0 && write_addr_x == '0
          && write_data_x == '0);
      a_lemma_beat : assert (beat_x == '0 || !busy_d);
    end
  end

endmodule
