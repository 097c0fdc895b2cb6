// ant_ltm_in_pair, for the reset-value proofs of its mutants.
`include "ant_ltm_defs.vh"

module mut_ltm_in_pair_unit (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      ltm_in_lb_valid,
    input  logic [    LTM_BEAT_W-1:0] ltm_in_lb_data,
    input  logic [       LTM_Y_W-1:0] ltm_in_lb_line,
    input  logic [LTM_BEAT_IDX_W-1:0] ltm_in_lb_beat,
    input  logic [LTM_BEAT_IDX_W-1:0] ltm_in_lb_last_beat,
    input  logic                      ltm_in_lb_eol,
    input  logic                      ltm_in_lb_eof,
    input  logic                      ltm_in_lb_par,
    input  logic                      ltm_in_lb_rep,
    input  logic [   LTM_CARRY_W-1:0] ltm_in_lb_carry,
    input  logic                      ltm_in_lb_fault,
    output logic                      ltm_in_room,
    input  logic                      ltm_map_credit,
    output logic                      ltm_in_valid,
    output logic [      LTM_SB_W-1:0] ltm_in_sb,
    output logic [    LTM_BEAT_W-1:0] ltm_in_pix_top,
    output logic [    LTM_BEAT_W-1:0] ltm_in_pix_bot,

    // BUFFER RAM PORTS, WHOSE RAMS THE PROOF REPLACES BY FREE READ DATA
    output logic [                1:0] ram_en,
    output logic [                1:0] ram_we,
    output logic [2*LTM_IN_ADDR_W-1:0] ram_addr,
    output logic [2*LTM_IN_WORD_W-1:0] ram_wdata
);

  ant_ltm_in_pair dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .ltm_in_lb_valid    (ltm_in_lb_valid),
      .ltm_in_lb_data     (ltm_in_lb_data),
      .ltm_in_lb_line     (ltm_in_lb_line),
      .ltm_in_lb_beat     (ltm_in_lb_beat),
      .ltm_in_lb_last_beat(ltm_in_lb_last_beat),
      .ltm_in_lb_eol      (ltm_in_lb_eol),
      .ltm_in_lb_eof      (ltm_in_lb_eof),
      .ltm_in_lb_par      (ltm_in_lb_par),
      .ltm_in_lb_rep      (ltm_in_lb_rep),
      .ltm_in_lb_carry    (ltm_in_lb_carry),
      .ltm_in_lb_fault    (ltm_in_lb_fault),
      .ltm_in_room        (ltm_in_room),
      .ltm_map_credit     (ltm_map_credit),
      .ltm_in_valid       (ltm_in_valid),
      .ltm_in_sb          (ltm_in_sb),
      .ltm_in_pix_top     (ltm_in_pix_top),
      .ltm_in_pix_bot     (ltm_in_pix_bot)
  );

  genvar half;
  generate
    for (half = 0; half < 2; half = half + 1) begin : g_half
      assign ram_en[half] = dut.g_half[half].u_ram.ram_en;
      assign ram_we[half] = dut.g_half[half].u_ram.ram_we;
      assign ram_addr[half*LTM_IN_ADDR_W+:LTM_IN_ADDR_W] = dut.g_half[half].u_ram.ram_addr;
      assign ram_wdata[half*LTM_IN_WORD_W+:LTM_IN_WORD_W] = dut.g_half[half].u_ram.ram_wdata;
    end
  endgenerate

endmodule
