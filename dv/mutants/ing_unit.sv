// ant_ing at the small size of its formal proofs, for the reset-value proofs of its mutants.
`include "ant_params.vh"
`include "ant_sideband.vh"
`include "ant_regs.vh"

module mut_ing_unit (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     s_axis_tvalid,
    input  logic [ANT_IN_DATA_W-1:0] s_axis_tdata,
    input  logic [ANT_S_TUSER_W-1:0] s_axis_tuser,
    input  logic                     s_axis_tlast,
    input  logic [    ANT_CFG_W-1:0] csr_cfg_next,
    output logic                     ing_fs_valid,
    output logic                     ing_fs_parity,
    output logic                     ing_busy,
    output logic [              8:0] ing_ev,
    output logic                     ing_tri_valid,
    output logic [ ANT_TRIPLE_W-1:0] ing_tri_data,
    output logic [     ANT_SB_W-1:0] ing_tri_sb,
    input  logic                     dpc_tri_ready,

    // STATE FOR THE LEMMAS OF THE CHECK
    output logic       frame_open,
    output logic       frame_parity,
    output logic [4:0] aligner_valid
);

  ant_ing #(
      .SLOTS (4),
      .SLOT_W(2),
      .DEPTH (2),
      .ADDR_W(1)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tdata (s_axis_tdata),
      .s_axis_tuser (s_axis_tuser),
      .s_axis_tlast (s_axis_tlast),
      .csr_cfg_next (csr_cfg_next),
      .ing_fs_valid (ing_fs_valid),
      .ing_fs_parity(ing_fs_parity),
      .ing_busy     (ing_busy),
      .ing_ev       (ing_ev),
      .ing_tri_valid(ing_tri_valid),
      .ing_tri_data (ing_tri_data),
      .ing_tri_sb   (ing_tri_sb),
      .dpc_tri_ready(dpc_tri_ready)
  );

  assign frame_open = dut.ing_open;
  assign frame_parity = dut.ing_par;
  assign aligner_valid = {
    dut.u_align.a1_valid_q,
    dut.u_align.desc_valid_q,
    dut.u_align.read_valid_q,
    dut.u_align.rd_valid_q,
    dut.u_align.cur_valid_q
  };

endmodule
