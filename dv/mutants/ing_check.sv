// Known outputs of ant_ing with one reset value unknown, after the unit went through xprop.
`include "ant_params.vh"
`include "ant_sideband.vh"
`include "ant_regs.vh"

module mut_ing_check (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     s_axis_tvalid,
    input logic [ANT_IN_DATA_W-1:0] s_axis_tdata,
    input logic [ANT_S_TUSER_W-1:0] s_axis_tuser,
    input logic                     s_axis_tlast,
    input logic [    ANT_CFG_W-1:0] csr_cfg_next,
    input logic                     dpc_tri_ready
);

  // Reset is asserted in the first cycle; inputs are free after it, resets included.
  logic init_q = 1'b1;

  always_ff @(posedge clk) init_q <= 1'b0;

  always_comb if (init_q) assume (!rst_n);

  logic                    fs_valid_x;
  logic                    fs_parity_x;
  logic                    busy_x;
  logic [             8:0] ev_x;
  logic                    valid_d;
  logic                    valid_x;
  logic [ANT_TRIPLE_W-1:0] data_x;
  logic [    ANT_SB_W-1:0] sb_x;
  logic                    open_d;
  logic                    open_x;
  logic                    parity_x;
  logic [             4:0] aligner_d;
  logic [             4:0] aligner_x;

  mut_ing_unit unit (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_axis_tvalid  (s_axis_tvalid),
      .s_axis_tdata   (s_axis_tdata),
      .s_axis_tuser   (s_axis_tuser),
      .s_axis_tlast   (s_axis_tlast),
      .csr_cfg_next   (csr_cfg_next),
      .dpc_tri_ready  (dpc_tri_ready),
      .ing_fs_valid_d (),
      .ing_fs_valid_x (fs_valid_x),
      .ing_fs_parity_d(),
      .ing_fs_parity_x(fs_parity_x),
      .ing_busy_d     (),
      .ing_busy_x     (busy_x),
      .ing_ev_d       (),
      .ing_ev_x       (ev_x),
      .ing_tri_valid_d(valid_d),
      .ing_tri_valid_x(valid_x),
      .ing_tri_data_d (),
      .ing_tri_data_x (data_x),
      .ing_tri_sb_d   (),
      .ing_tri_sb_x   (sb_x),
      .frame_open_d   (open_d),
      .frame_open_x   (open_x),
      .frame_parity_d (),
      .frame_parity_x (parity_x),
      .aligner_valid_d(aligner_d),
      .aligner_valid_x(aligner_x)
  );

  // A beat's data and sideband mean nothing while valid is low, and ant_dpc takes them only with
  // a transfer, so they are checked on valid beats. Every other output is checked in every cycle.
  // The lemma makes the proof inductive: an unknown frame parity is one that no frame open has
  // loaded since reset, so no frame is open and the aligner holds nothing.
  always_comb begin
    if (!init_q) begin
      a_control_known : assert (!fs_valid_x && !fs_parity_x && !busy_x && ev_x == '0 && !valid_x);
      a_beat_known : assert (!valid_d || (data_x == '0 && sb_x == '0));
      a_lemma_known : assert (!open_x && aligner_x == '0);
      a_lemma_parity : assert (!parity_x || (!open_d && aligner_d == '0));
    end
  end

endmodule
