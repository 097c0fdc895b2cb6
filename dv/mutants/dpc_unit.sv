// ant_dpc_map, for the reset-value proofs of its mutants.
`include "ant_params.vh"
`include "ant_sideband.vh"
`include "ant_regs.vh"
`include "ant_dpc_defs.vh"

module mut_dpc_unit (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           csr_map_we,
    input  logic [  ANT_DPC_MAP_IDX_W-1:0] csr_map_idx,
    input  logic [ANT_DPC_MAP_ENTRY_W-1:0] csr_map_data,
    input  logic                           dpc_walk_start,
    input  logic [    ANT_CFG_WIDTH_W-1:0] dpc_walk_width,
    input  logic [   ANT_CFG_HEIGHT_W-1:0] dpc_walk_height,
    input  logic [    ANT_DPC_MAP_IDX_W:0] dpc_walk_count,
    output logic                           dpc_walk_busy,
    output logic                           dpc_mask_valid,
    output logic [          ANT_LANES-1:0] dpc_mask_data,
    input  logic                           dpc_mask_ready,

    // STATE FOR THE LEMMAS OF THE CHECK
    output logic [ANT_BEAT_W-1:0] walk_beat,

    // MAP RAM PORTS, WHOSE RAMS THE PROOF REPLACES BY FREE READ DATA
    output logic [                    ANT_DPC_MAP_RAMS-1:0] ram_write,
    output logic                                            ram_fetch,
    output logic [                   ANT_DPC_MAP_IDX_W-2:0] ram_fetch_word,
    output logic [ ANT_DPC_MAP_RAMS*ANT_DPC_MAP_ADDR_W-1:0] ram_write_addr,
    output logic [ANT_DPC_MAP_RAMS*ANT_DPC_MAP_ENTRY_W-1:0] ram_write_data
);

  ant_dpc_map dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .csr_map_we     (csr_map_we),
      .csr_map_idx    (csr_map_idx),
      .csr_map_data   (csr_map_data),
      .dpc_walk_start (dpc_walk_start),
      .dpc_walk_width (dpc_walk_width),
      .dpc_walk_height(dpc_walk_height),
      .dpc_walk_count (dpc_walk_count),
      .dpc_walk_busy  (dpc_walk_busy),
      .dpc_mask_valid (dpc_mask_valid),
      .dpc_mask_data  (dpc_mask_data),
      .dpc_mask_ready (dpc_mask_ready)
  );

  assign walk_beat = dut.walk_beat_q;
  assign ram_fetch = dut.fetch;
  assign ram_fetch_word = dut.fetch_word_q;

  genvar ram_index;
  generate
    for (ram_index = 0; ram_index < ANT_DPC_MAP_RAMS; ram_index = ram_index + 1) begin : g_ram
      assign ram_write[ram_index] = dut.g_ram[ram_index].write_pend_q;
      assign ram_write_addr[ram_index*ANT_DPC_MAP_ADDR_W+:ANT_DPC_MAP_ADDR_W] =
          dut.g_ram[ram_index].write_addr_q;
      assign ram_write_data[ram_index*ANT_DPC_MAP_ENTRY_W+:ANT_DPC_MAP_ENTRY_W] =
          dut.g_ram[ram_index].write_data_q;
    end
  endgenerate

endmodule
