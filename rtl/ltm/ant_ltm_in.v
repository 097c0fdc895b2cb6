// Input unit: stream repair to the declared geometry and the line pair buffer.
module ant_ltm_in (
    clk,
    rst_n,
    s_axis_tvalid,
    s_axis_tready,
    s_axis_tdata,
    s_axis_tuser,
    s_axis_tlast,
    ltm_csr_cfg_next,
    ltm_csr_en_next,
    ltm_map_credit,
    ltm_in_valid,
    ltm_in_sb,
    ltm_in_pix_top,
    ltm_in_pix_bot,
    ltm_in_open,
    ltm_in_open_par,
    ltm_in_frame_open,
    ltm_in_extra,
    ltm_in_ev
);

  /* verilator lint_off UNUSEDPARAM */
  `include "ant_ltm_defs.vh"
  `include "ant_ltm_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  parameter integer WORDS = LTM_IN_WORDS;
  parameter integer ADDR_W = LTM_IN_ADDR_W;

  // PORTS
  // ltm_in_valid is high in a cycle with ltm_map_credit high, one beat per credit, and carries
  // ltm_in_sb, ltm_in_pix_top and ltm_in_pix_bot in that cycle. A pair beat of odd input line y
  // leaves at least three cycles after that input beat is accepted, an odd beat at least four
  // cycles after the line's last beat. ltm_in_open is high, combinationally, in the cycle in
  // which a frame-start beat is accepted and opens a frame, and the frame takes the committed set
  // of that cycle; ltm_in_open_par is the parity of that frame. ltm_in_frame_open is high from
  // the next cycle while the frame is open. ltm_in_ev and ltm_in_extra pulse one cycle after the
  // beat or decision that raises them. FAULT on the EOF beat covers repaired lines, cut and
  // timed-out frames; extra beats after line H-1 are reported on ltm_in_extra alone.
  input wire clk;
  input wire rst_n;
  input wire s_axis_tvalid;
  output wire s_axis_tready;
  input wire [LTM_BEAT_W-1:0] s_axis_tdata;
  input wire [LTM_TUSER_IN_W-1:0] s_axis_tuser;
  input wire s_axis_tlast;
  input wire [LTM_CFG_W-1:0] ltm_csr_cfg_next;
  input wire ltm_csr_en_next;
  input wire ltm_map_credit;
  output wire ltm_in_valid;
  output wire [LTM_SB_W-1:0] ltm_in_sb;
  output wire [LTM_BEAT_W-1:0] ltm_in_pix_top;
  output wire [LTM_BEAT_W-1:0] ltm_in_pix_bot;
  output wire ltm_in_open;
  output wire ltm_in_open_par;
  output wire ltm_in_frame_open;
  output wire ltm_in_extra;
  output wire [LTM_EV_N-1:0] ltm_in_ev;

  // LINE BEATS
  wire                      ltm_in_room;
  wire                      ltm_in_lb_valid;
  wire [    LTM_BEAT_W-1:0] ltm_in_lb_data;
  wire [       LTM_Y_W-1:0] ltm_in_lb_line;
  wire [LTM_BEAT_IDX_W-1:0] ltm_in_lb_beat;
  wire [LTM_BEAT_IDX_W-1:0] ltm_in_lb_last_beat;
  wire                      ltm_in_lb_eol;
  wire                      ltm_in_lb_eof;
  wire                      ltm_in_lb_par;
  wire                      ltm_in_lb_rep;
  wire [   LTM_CARRY_W-1:0] ltm_in_lb_carry;
  wire                      ltm_in_lb_fault;

  ant_ltm_in_frame u_frame (
      .clk                (clk),
      .rst_n              (rst_n),
      .s_axis_tvalid      (s_axis_tvalid),
      .s_axis_tready      (s_axis_tready),
      .s_axis_tdata       (s_axis_tdata),
      .s_axis_tuser       (s_axis_tuser),
      .s_axis_tlast       (s_axis_tlast),
      .ltm_csr_cfg_next   (ltm_csr_cfg_next),
      .ltm_csr_en_next    (ltm_csr_en_next),
      .ltm_in_room        (ltm_in_room),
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
      .ltm_in_open        (ltm_in_open),
      .ltm_in_open_par    (ltm_in_open_par),
      .ltm_in_frame_open  (ltm_in_frame_open),
      .ltm_in_extra       (ltm_in_extra),
      .ltm_in_ev          (ltm_in_ev)
  );

  ant_ltm_in_pair #(
      .WORDS (WORDS),
      .ADDR_W(ADDR_W)
  ) u_pair (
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

endmodule
