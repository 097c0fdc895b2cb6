// Known outputs of ant_ltm_in_pair with one reset value unknown, after the unit went through xprop.
`include "ant_ltm_defs.vh"

module mut_ltm_in_pair_check (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      ltm_in_lb_valid,
    input logic [    LTM_BEAT_W-1:0] ltm_in_lb_data,
    input logic [       LTM_Y_W-1:0] ltm_in_lb_line,
    input logic [LTM_BEAT_IDX_W-1:0] ltm_in_lb_beat,
    input logic [LTM_BEAT_IDX_W-1:0] ltm_in_lb_last_beat,
    input logic                      ltm_in_lb_eol,
    input logic                      ltm_in_lb_eof,
    input logic                      ltm_in_lb_par,
    input logic                      ltm_in_lb_rep,
    input logic [   LTM_CARRY_W-1:0] ltm_in_lb_carry,
    input logic                      ltm_in_lb_fault,
    input logic                      ltm_map_credit
);

  // Reset is asserted in the first cycle; inputs are free after it, resets included.
  logic init_q = 1'b1;

  always_ff @(posedge clk) init_q <= 1'b0;

  always_comb if (init_q) assume (!rst_n);

  logic                       room_x;
  logic                       valid_d;
  logic                       valid_x;
  logic [       LTM_SB_W-1:0] sb_x;
  logic [     LTM_BEAT_W-1:0] top_x;
  logic [     LTM_BEAT_W-1:0] bot_x;
  logic [                1:0] en_d;
  logic [                1:0] en_x;
  logic [                1:0] we_d;
  logic [                1:0] we_x;
  logic [2*LTM_IN_ADDR_W-1:0] addr_x;
  logic [2*LTM_IN_WORD_W-1:0] wdata_x;

  mut_ltm_in_pair_unit unit (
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
      .ltm_map_credit     (ltm_map_credit),
      .ltm_in_room_d      (),
      .ltm_in_room_x      (room_x),
      .ltm_in_valid_d     (valid_d),
      .ltm_in_valid_x     (valid_x),
      .ltm_in_sb_d        (),
      .ltm_in_sb_x        (sb_x),
      .ltm_in_pix_top_d   (),
      .ltm_in_pix_top_x   (top_x),
      .ltm_in_pix_bot_d   (),
      .ltm_in_pix_bot_x   (bot_x),
      .ram_en_d           (en_d),
      .ram_en_x           (en_x),
      .ram_we_d           (we_d),
      .ram_we_x           (we_x),
      .ram_addr_d         (),
      .ram_addr_x         (addr_x),
      .ram_wdata_d        (),
      .ram_wdata_x        (wdata_x)
  );

  // A beat's sideband and pixels mean nothing while ltm_in_valid is low, and the map takes them
  // only with it, so they are checked on valid beats. The buffer RAMs are replaced by free read
  // data, which stands for any content as long as nothing unknown enables, addresses or is
  // written to them, and that is checked too.
  always_comb begin
    if (!init_q) begin
      a_control_known : assert (!room_x && !valid_x);
      a_beat_known : assert (!valid_d || (sb_x == '0 && top_x == '0 && bot_x == '0));
      a_ram_enable_known : assert (en_x == '0 && we_x == '0);
      a_ram_address_known :
      assert ((addr_x[0+:LTM_IN_ADDR_W] == '0 || !en_d[0])
          && (addr_x[LTM_IN_ADDR_W+:LTM_IN_ADDR_W] == '0 || !en_d[1]));
      a_ram_data_known :
      assert ((wdata_x[0+:LTM_IN_WORD_W] == '0 || !(en_d[0] && we_d[0]))
          && (wdata_x[LTM_IN_WORD_W+:LTM_IN_WORD_W] == '0 || !(en_d[1] && we_d[1])));
    end
  end

endmodule
