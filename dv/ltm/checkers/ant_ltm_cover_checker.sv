// Cover points of the tone mapper test plan, on the ports and the units' sideband strobes.
module ant_ltm_cover_checker (
    input logic clk,
    input logic rst_n,
    input logic s_axis_tvalid,
    input logic s_axis_tready,
    input logic s_axis_sof,
    input logic s_axis_tlast,
    input logic m_axis_tvalid,
    input logic m_axis_tready,
    input logic psel,
    input logic penable,
    input logic pwrite,
    input logic [11:0] paddr,
    input logic [31:0] pwdata,
    input logic pready,
    input logic pslverr,
    input logic in_open,  // a frame opens
    input logic in_frame_open,
    input logic [7:0] in_ev,
    input logic grid_valid,
    input logic grid_drop
);
  /* verilator lint_off UNUSEDPARAM */
  `include "ant_ltm_defs.vh"
  `include "ant_ltm_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  logic in_take;
  logic out_stall;
  logic apb_write;
  assign in_take   = s_axis_tvalid && s_axis_tready;
  assign out_stall = m_axis_tvalid && !m_axis_tready;
  assign apb_write = psel && penable && pready && pwrite && !pslverr;

  // REGISTER SNOOP
  // Working and committed copies of the fields the cover points need.
  logic [LTM_CTRL_W-1:0] work_ctrl, com_ctrl, cur_ctrl, prev_ctrl;
  logic [LTM_Y_W+LTM_X_W-1:0] work_size, com_size, cur_size, prev_size;  // H and W
  logic [LTM_FTO_W-1:0] work_fto, com_fto, cur_fto;
  logic [LTM_LOG_W-1:0] work_lfloor, com_lfloor, cur_lfloor, prev_lfloor;
  logic [LTM_FTO_W-1:0] stall_run;
  logic [LTM_FTO_W-1:0] idle_run;
  logic [3:0] since_reset;
  logic [3:0] frames_after_reset;
  logic extra_seen;
  logic [1:0] frames_after_drop;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      work_ctrl <= LTM_RST_CTRL[LTM_CTRL_W-1:0];
      work_size <= {LTM_RST_FRAME_SIZE[27:16], LTM_RST_FRAME_SIZE[11:0]};
      work_fto <= LTM_RST_FRAME_TIMEOUT[LTM_FTO_W-1:0];
      work_lfloor <= LTM_RST_LFLOOR[LTM_LOG_W-1:0];
      com_ctrl <= LTM_RST_CTRL[LTM_CTRL_W-1:0];
      com_size <= {LTM_RST_FRAME_SIZE[27:16], LTM_RST_FRAME_SIZE[11:0]};
      com_fto <= LTM_RST_FRAME_TIMEOUT[LTM_FTO_W-1:0];
      com_lfloor <= LTM_RST_LFLOOR[LTM_LOG_W-1:0];
      cur_ctrl <= '0;
      cur_size <= '0;
      cur_fto <= '0;
      cur_lfloor <= '0;
      prev_ctrl <= '0;
      prev_size <= '0;
      prev_lfloor <= '0;
      stall_run <= '0;
      idle_run <= '0;
      since_reset <= '0;
      frames_after_reset <= '0;
      extra_seen <= 1'b0;
      frames_after_drop <= 2'd3;
    end else begin
      // Frame open
      if (in_open) begin
        cur_ctrl <= com_ctrl;
        cur_size <= com_size;
        cur_fto <= com_fto;
        cur_lfloor <= com_lfloor;
        prev_ctrl <= cur_ctrl;
        prev_size <= cur_size;
        prev_lfloor <= cur_lfloor;
        if (frames_after_reset != 4'hF) frames_after_reset <= frames_after_reset + 4'd1;
      end

      // APB writes
      if (apb_write) begin
        case (paddr & 12'hFFC)
          LTM_REG_CTRL: work_ctrl <= pwdata[LTM_CTRL_W-1:0];
          LTM_REG_FRAME_SIZE: work_size <= {pwdata[27:16], pwdata[11:0]};
          LTM_REG_FRAME_TIMEOUT: work_fto <= pwdata[LTM_FTO_W-1:0];
          LTM_REG_LFLOOR: work_lfloor <= pwdata[LTM_LOG_W-1:0];
          LTM_REG_COMMAND:
          if (pwdata[LTM_CMD_COMMIT]) begin
            com_ctrl <= work_ctrl;
            com_size <= work_size;
            com_fto <= work_fto;
            com_lfloor <= work_lfloor;
          end
          default: ;
        endcase
      end

      // Runs
      stall_run <= out_stall ? (&stall_run ? stall_run : stall_run + 1'b1) : '0;
      if (in_frame_open || s_axis_tvalid) idle_run <= '0;
      else if (!(&idle_run)) idle_run <= idle_run + 1'b1;
      if (since_reset != 4'hF) since_reset <= since_reset + 4'd1;

      // Events in order
      if (in_ev[LTM_EV_EXTRA_BEAT]) extra_seen <= 1'b1;
      else if (grid_drop) extra_seen <= 1'b0;
      if (grid_drop) frames_after_drop <= '0;
      else if (in_open && frames_after_drop != 2'd3) frames_after_drop <= frames_after_drop + 2'd1;
    end
  end

  // Frame geometry of the frame opened last
  logic [LTM_X_W-1:0] cur_w;
  logic [6:0] cur_h;  // low bits, enough for every S
  logic [1:0] cur_s_sel;
  assign cur_w = cur_size[11:0];
  assign cur_h = cur_size[18:12];
  assign cur_s_sel = cur_ctrl[LTM_CTRL_S_LSB+:2];

  // LR1: BACK-TO-BACK FRAMES WITH CHANGES
  cover_lr1_zero_blanking :
  cover property (@(posedge clk) disable iff (!rst_n)
      in_take && s_axis_tlast ##1 in_take && s_axis_sof && out_stall);
  cover_lr1_width :
  cover property (@(posedge clk) disable iff (!rst_n)
      in_open ##1 cur_size[11:0] != prev_size[11:0] && m_axis_tvalid);
  cover_lr1_height :
  cover property (@(posedge clk) disable iff (!rst_n)
      in_open ##1 cur_size[23:12] != prev_size[23:12] && m_axis_tvalid);
  cover_lr1_spacing :
  cover property (@(posedge clk) disable iff (!rst_n)
      in_open ##1 cur_ctrl[LTM_CTRL_S_LSB+:2] != prev_ctrl[LTM_CTRL_S_LSB+:2] && m_axis_tvalid);
  cover_lr1_cfa :
  cover property (@(posedge clk) disable iff (!rst_n)
      in_open ##1 cur_ctrl[LTM_CTRL_CFA_LSB+:2] != prev_ctrl[LTM_CTRL_CFA_LSB+:2] && m_axis_tvalid);
  cover_lr1_curve_bank :
  cover property (@(posedge clk) disable iff (!rst_n)
      in_open ##1 cur_ctrl[LTM_CTRL_CURVE_BANK] != prev_ctrl[LTM_CTRL_CURVE_BANK] && m_axis_tvalid);
  cover_lr1_lfloor :
  cover property (@(posedge clk) disable iff (!rst_n)
      in_open ##1 cur_lfloor != prev_lfloor && m_axis_tvalid);

  // LR2: FRAME TIMEOUT ON FAULT-FREE STREAMS
  cover_lr2_stall_over_timeout :
  cover property (@(posedge clk) disable iff (!rst_n)
      in_frame_open && cur_fto != 0 && stall_run > cur_fto);
  cover_lr2_blanking_over_timeout :
  cover property (@(posedge clk) disable iff (!rst_n)
      in_take && s_axis_sof && cur_fto != 0 && idle_run > cur_fto);
  cover_lr2_extra_line_end :
  cover property (@(posedge clk) disable iff (!rst_n) in_ev[LTM_EV_EXTRA_BEAT] && s_axis_tlast);
  cover_lr2_extra_then_drop :
  cover property (@(posedge clk) disable iff (!rst_n) extra_seen && grid_drop);

  // LR3: RESET IN MID-FRAME, ACCESSES RIGHT AFTER IT
  cover_lr3_reset_in_frame :
  cover property (@(posedge clk) !rst_n && $past(rst_n) && $past(in_frame_open));
  cover_lr3_grid_after_reset :
  cover property (@(posedge clk) disable iff (!rst_n) frames_after_reset == 4'd2 && grid_valid);
  cover_apb_after_reset :
  cover property (@(posedge clk) disable iff (!rst_n) psel && since_reset <= 4'd3);
  cover_stream_after_reset :
  cover property (@(posedge clk) disable iff (!rst_n) s_axis_tvalid && since_reset <= 4'd3);

  // LR4: PARTIAL CELLS ON BOTH AXES AT EVERY S
  cover_lr4_s32 :
  cover property (@(posedge clk) disable iff (!rst_n)
      in_open ##1 cur_s_sel == 2'd0 && cur_w[4:0] != 0 && cur_h[4:0] != 0);
  cover_lr4_s64 :
  cover property (@(posedge clk) disable iff (!rst_n)
      in_open ##1 cur_s_sel == 2'd1 && cur_w[5:0] != 0 && cur_h[5:0] != 0);
  cover_lr4_s128 :
  cover property (@(posedge clk) disable iff (!rst_n)
      in_open ##1 cur_s_sel == 2'd2 && cur_w[6:0] != 0 && cur_h[6:0] != 0);

  // LR5: GLOBAL MODE AT FULL WIDTH
  cover_lr5_global_full_width :
  cover property (@(posedge clk) disable iff (!rst_n)
      in_open ##1 !cur_ctrl[LTM_CTRL_LOCAL] && cur_w == 12'd3840);

  // INPUT FAULTS AND RECOVERY
  cover_fault_short :
  cover property (@(posedge clk) disable iff (!rst_n) in_ev[LTM_EV_SHORT_LINE]);
  cover_fault_long :
  cover property (@(posedge clk) disable iff (!rst_n) in_ev[LTM_EV_LONG_LINE]);
  cover_fault_cut :
  cover property (@(posedge clk) disable iff (!rst_n) in_ev[LTM_EV_CUT_FRAME]);
  cover_fault_timeout :
  cover property (@(posedge clk) disable iff (!rst_n) in_ev[LTM_EV_TIMEOUT]);
  cover_fault_extra :
  cover property (@(posedge clk) disable iff (!rst_n) in_ev[LTM_EV_EXTRA_BEAT]);
  cover_fault_outside :
  cover property (@(posedge clk) disable iff (!rst_n) in_ev[LTM_EV_OUTSIDE_BEAT]);
  cover_grid_drop :
  cover property (@(posedge clk) disable iff (!rst_n) grid_drop);
  cover_grid_back_after_drop :
  cover property (@(posedge clk) disable iff (!rst_n) frames_after_drop == 2'd2 && grid_valid);

endmodule

bind ant_ltm_top ant_ltm_cover_checker u_ant_ltm_cover_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .s_axis_tvalid(s_axis_tvalid),
    .s_axis_tready(s_axis_tready),
    .s_axis_sof   (s_axis_tuser[0]),
    .s_axis_tlast (s_axis_tlast),
    .m_axis_tvalid(m_axis_tvalid),
    .m_axis_tready(m_axis_tready),
    .psel         (psel),
    .penable      (penable),
    .pwrite       (pwrite),
    .paddr        (paddr),
    .pwdata       (pwdata),
    .pready       (pready),
    .pslverr      (pslverr),
    .in_open      (ltm_in_open),
    .in_frame_open(ltm_in_frame_open),
    .in_ev        (ltm_in_ev),
    .grid_valid   (ltm_grid_valid),
    .grid_drop    (ltm_grid_drop)
);
