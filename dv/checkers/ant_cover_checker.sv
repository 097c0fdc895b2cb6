// Cover points of the test plan, bound into the design.
module ant_cover_checker #(
    parameter int CFG_BITS = 1
) (
    input logic                 clk,
    input logic                 rst_n,
    // sensor stream
    input logic                 s_axis_tvalid,
    input logic [         47:0] s_axis_tdata,
    input logic [          3:0] s_axis_tuser,
    input logic                 s_axis_tlast,
    // output stream
    input logic                 m_axis_tvalid,
    input logic                 m_axis_tready,
    input logic [          7:0] m_axis_tuser,
    // DRAM port
    input logic [         31:0] m_axi_araddr,
    input logic                 m_axi_arvalid,
    input logic                 m_axi_arready,
    input logic                 m_axi_awvalid,
    input logic                 m_axi_awready,
    input logic                 m_axi_rvalid,
    input logic                 m_axi_rready,
    input logic                 m_axi_rlast,
    input logic [          1:0] m_axi_rresp,
    input logic                 m_axi_bvalid,
    input logic                 m_axi_bready,
    input logic [          1:0] m_axi_bresp,
    // register port
    input logic                 psel,
    input logic                 penable,
    input logic                 pwrite,
    input logic [         11:0] paddr,
    input logic [         31:0] pwdata,
    input logic                 pready,
    input logic                 pslverr,
    // unit interfaces
    input logic                 ing_fs_valid,
    input logic                 ing_fs_parity,
    input logic                 ing_busy,
    input logic                 ing_tri_valid,
    input logic                 dpc_tri_ready,
    input logic [        143:0] ing_tri_data,
    input logic [         23:0] ing_tri_sb,
    input logic                 dpc_out_valid,
    input logic                 mrg_tri_ready,
    input logic [        143:0] dpc_out_data,
    input logic [         23:0] dpc_out_sb,
    input logic                 me_out_valid,
    input logic                 tnr_pix_ready,
    input logic [         23:0] me_out_sb,
    input logic [         12:0] me_out_mev,
    input logic                 me_rf_req_valid,
    input logic                 csr_map_we,
    input logic [         23:0] csr_map_data,
    input logic [         17:0] top_ev,
    input logic [CFG_BITS-1:0] csr_cfg_next,
    input logic [CFG_BITS-1:0] csr_cfg_bank0,
    input logic [CFG_BITS-1:0] csr_cfg_bank1
);

  /* verilator lint_off UNUSEDPARAM */
  `include "ant_params.vh"
  `include "ant_regs.vh"
  `include "ant_events.vh"
  `include "ant_sideband.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam logic [11:0] HOT = 12'd4095;
  localparam logic [11:0] COLD = 12'd0;
  localparam int Isolation = 128;  // a pair's outer same-colour neighbour is this far from it
  localparam int DefectStep = 512;  // a lone defect differs this much from its neighbour
  localparam int HistLines = 8;

  // verilog_format: off

  // BUS TERMS
  logic apb_done;
  logic apb_write_ok;
  logic [11:0] apb_word;
  logic out_fire;
  logic out_sof;
  logic ar_fire;
  logic r_fire;
  logic aw_fire;
  logic b_fire;
  logic in_fire;
  logic tri_fire;
  logic dpc_fire;
  logic me_fire;

  assign apb_done = psel && penable && pready;
  assign apb_write_ok = apb_done && pwrite && !pslverr;
  assign apb_word = {paddr[11:2], 2'b00};
  assign out_fire = m_axis_tvalid && m_axis_tready;
  assign out_sof = out_fire && m_axis_tuser[0];
  assign ar_fire = m_axi_arvalid && m_axi_arready;
  assign r_fire = m_axi_rvalid && m_axi_rready;
  assign aw_fire = m_axi_awvalid && m_axi_awready;
  assign b_fire = m_axi_bvalid && m_axi_bready;
  assign in_fire = s_axis_tvalid;
  assign tri_fire = ing_tri_valid && dpc_tri_ready;
  assign dpc_fire = dpc_out_valid && mrg_tri_ready;
  assign me_fire = me_out_valid && tnr_pix_ready;

  // ACTIVE CONFIGURATION
  // The bank captured last is the one of the newest frame, which is close enough for stimulus
  // classification. Beats inside the units use the bank of their own parity.
  logic last_parity_q;
  logic [CFG_BITS-1:0] active;
  logic [CFG_BITS-1:0] tri_cfg;
  logic [CFG_BITS-1:0] dpc_cfg;

  always_ff @(posedge clk) begin
    if (!rst_n) last_parity_q <= 1'b0;
    else if (ing_fs_valid) last_parity_q <= ing_fs_parity;
  end

  assign active = last_parity_q ? csr_cfg_bank1 : csr_cfg_bank0;
  assign tri_cfg = ing_tri_sb[ANT_SB_PAR] ? csr_cfg_bank1 : csr_cfg_bank0;
  assign dpc_cfg = dpc_out_sb[ANT_SB_PAR] ? csr_cfg_bank1 : csr_cfg_bank0;

  function automatic longint field(logic [CFG_BITS-1:0] cfg, int lsb, int width);
    return longint'((cfg >> lsb) & ((64'd1 << width) - 1));
  endfunction

  // REQUIREMENT CORNER CASES
  // A flagged or missing short-exposure line meets a saturated long-exposure pixel in the merge.
  logic long_saturated;
  always_comb begin
    long_saturated = 1'b0;
    for (int l = 0; l < ANT_LANES; l++)
      if (int'(dpc_out_data[ANT_PIX_W*l+:ANT_PIX_W]) >=
          field(dpc_cfg, ANT_CFG_SAT0_LSB, ANT_CFG_SAT_W))
        long_saturated = 1'b1;
  end

  c_crc_short_saturated_long :
  cover property (@(posedge clk) disable iff (!rst_n)
      dpc_fire && field(dpc_cfg, ANT_CFG_EXPN_LSB, ANT_CFG_EXPN_W) == 3 &&
      dpc_out_sb[ANT_SB_UNT_LSB+2] && long_saturated);

  c_ratio_rewritten_mid_frame :
  cover property (@(posedge clk) disable iff (!rst_n)
      apb_write_ok && ing_busy && (apb_word == ANT_REG_RATIO1 || apb_word == ANT_REG_RATIO2));

  // Output frames are numbered like captures, so a restart ordered at capture n shows on
  // output frame n.
  int captures_q;
  int out_frames_q;
  int cut_frame_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      captures_q <= 0;
      out_frames_q <= 0;
      cut_frame_q <= -1;
    end else begin
      if (ing_fs_valid) begin
        captures_q <= captures_q + 1;
        if (captures_q > 0 && csr_cfg_next[ANT_CFG_RESTART_LSB]) cut_frame_q <= captures_q;
      end
      if (out_sof) out_frames_q <= out_frames_q + 1;
    end
  end

  c_first_frame_after_reset :
  cover property (@(posedge clk) disable iff (!rst_n)
      out_sof && out_frames_q == 0 && m_axis_tuser[7]);

  c_first_frame_after_scene_cut :
  cover property (@(posedge clk) disable iff (!rst_n)
      out_sof && out_frames_q == cut_frame_q && m_axis_tuser[7]);

  // DEFECT STIMULUS AT THE CONCEALMENT INPUT
  // Pixels of the last lines are kept per exposure, so pairs and lone defects can be found in
  // the aligned stream by value: a stuck pixel is 0 or 4095.
  logic [11:0] hist[ANT_EXP_N][HistLines][ANT_MAX_WIDTH];
  logic [2:0] tags_q[ANT_EXP_N][HistLines];  // concealed line, per exposure and line
  logic defect_line_q[ANT_EXP_N][HistLines];
  int tri_beat_q;

  logic pair_tile_column;
  logic pair_tile_row;
  logic pair_diagonal;
  logic defect_first_line;
  logic defect_last_line;
  logic defect_first_column;
  logic defect_last_column;
  logic defect_beside_concealed;

  function automatic logic isolated_from(logic [11:0] value, logic [11:0] neighbour);
    return (value == HOT) ? int'(neighbour) + Isolation <= int'(HOT) : 1'b0;
  endfunction

  function automatic logic lone(logic [11:0] value, logic [11:0] neighbour);
    return (value == HOT || value == COLD) &&
        (value > neighbour ? int'(value - neighbour) : int'(neighbour - value)) >= DefectStep;
  endfunction

  always @(posedge clk) begin
    int y, x, w, h, slot, up, up2, e;
    logic [11:0] v;
    logic [11:0] side;
    logic concealed;
    logic found;
    pair_tile_column <= 1'b0;
    pair_tile_row <= 1'b0;
    pair_diagonal <= 1'b0;
    defect_first_line <= 1'b0;
    defect_last_line <= 1'b0;
    defect_first_column <= 1'b0;
    defect_last_column <= 1'b0;
    defect_beside_concealed <= 1'b0;
    if (!rst_n) begin
      tri_beat_q <= 0;
    end else if (tri_fire) begin
      y = int'(ing_tri_sb[ANT_SB_LINE_LSB+:ANT_SB_LINE_W]);
      w = field(tri_cfg, ANT_CFG_WIDTH_LSB, ANT_CFG_WIDTH_W);
      h = field(tri_cfg, ANT_CFG_HEIGHT_LSB, ANT_CFG_HEIGHT_W);
      slot = y % HistLines;
      up = (y + HistLines - 2) % HistLines;
      up2 = (y + HistLines - 4) % HistLines;
      tri_beat_q <= ing_tri_sb[ANT_SB_EOL] ? 0 : tri_beat_q + 1;
      for (e = 0; e < ANT_EXP_N; e++) begin
        concealed = ing_tri_sb[ANT_SB_REP_LSB+e] || ing_tri_sb[ANT_SB_UNT_LSB+e];
        if (ing_tri_sb[ANT_SB_SOL]) begin
          tags_q[e][slot][0] <= concealed;
          defect_line_q[e][slot] = 1'b0;
          if (concealed && y >= 2 && defect_line_q[e][up]) defect_beside_concealed <= 1'b1;
        end
        for (int l = 0; l < ANT_LANES; l++) begin
          x = 4 * (ing_tri_sb[ANT_SB_SOL] ? 0 : tri_beat_q) + l;
          v = ing_tri_data[ANT_IN_DATA_W*e+ANT_PIX_W*l+:ANT_PIX_W];
          hist[e][slot][x] = v;
          if (x >= 4 && v == HOT && hist[e][slot][x-2] == HOT &&
              isolated_from(HOT, hist[e][slot][x-4]) && (x % ANT_TILE) <= 1)
            pair_tile_column <= 1'b1;
          if (y >= 4 && v == HOT && hist[e][up][x] == HOT && isolated_from(HOT, hist[e][up2][x]) &&
              (y % ANT_TILE) <= 1)
            pair_tile_row <= 1'b1;
          if (y >= 4 && x >= 4 && v == HOT && hist[e][up][x-2] == HOT &&
              isolated_from(HOT, hist[e][up2][x-4]))
            pair_diagonal <= 1'b1;
          found = 1'b0;
          if (x >= 2) begin
            side = hist[e][slot][x-2];
            found = lone(v, side);
          end else if (y >= 2) begin
            side = hist[e][up][x];
            found = lone(v, side);
          end
          if (found) begin
            defect_line_q[e][slot] = 1'b1;
            if (y == 0) defect_first_line <= 1'b1;
            if (y == h - 1) defect_last_line <= 1'b1;
            if (x <= 1) defect_first_column <= 1'b1;
            if (x >= w - 2) defect_last_column <= 1'b1;
            if (y >= 2 && tags_q[e][up][0] && !concealed) defect_beside_concealed <= 1'b1;
          end
        end
      end
    end
  end

  c_pair_across_tile_column :
  cover property (@(posedge clk) disable iff (!rst_n) pair_tile_column);
  c_pair_across_tile_row :
  cover property (@(posedge clk) disable iff (!rst_n) pair_tile_row);
  c_pair_diagonal :
  cover property (@(posedge clk) disable iff (!rst_n) pair_diagonal);
  c_defect_first_line :
  cover property (@(posedge clk) disable iff (!rst_n) defect_first_line);
  c_defect_last_line :
  cover property (@(posedge clk) disable iff (!rst_n) defect_last_line);
  c_defect_first_column :
  cover property (@(posedge clk) disable iff (!rst_n) defect_first_column);
  c_defect_last_column :
  cover property (@(posedge clk) disable iff (!rst_n) defect_last_column);
  c_defect_beside_concealed_line :
  cover property (@(posedge clk) disable iff (!rst_n) defect_beside_concealed);

  // READS BY REFERENCE LINE
  // Reads return in order with one ID, so a queue of requested lines names the line of every
  // R beat.
  int reads_q;
  int writes_q;
  int read_line_q[$];
  int slverr_line;
  logic slverr_motion;
  logic read_slverr;

  function automatic int line_of(logic [31:0] addr);
    longint base_a, base_b, pitch, h;
    base_a = field(active, ANT_CFG_BASE_A_LSB, ANT_CFG_BASE_W);
    base_b = field(active, ANT_CFG_BASE_B_LSB, ANT_CFG_BASE_W);
    pitch = field(active, ANT_CFG_PITCH_LSB, ANT_CFG_PITCH_W);
    h = field(active, ANT_CFG_HEIGHT_LSB, ANT_CFG_HEIGHT_W);
    if (pitch == 0) return -1;
    if (addr >= base_b && addr < base_b + pitch * h) return int'((addr - base_b) / pitch);
    if (addr >= base_a && addr < base_a + pitch * h) return int'((addr - base_a) / pitch);
    return -1;
  endfunction

  always_ff @(posedge clk) begin
    read_slverr <= 1'b0;
    if (!rst_n) begin
      reads_q <= 0;
      writes_q <= 0;
      read_line_q.delete();
      slverr_line <= -1;
      slverr_motion <= 1'b0;
    end else begin
      reads_q <= reads_q + int'(ar_fire) - int'(r_fire && m_axi_rlast);
      writes_q <= writes_q + int'(aw_fire) - int'(b_fire);
      if (r_fire && m_axi_rresp == 2'b10 && read_line_q.size() > 0) begin
        read_slverr <= 1'b1;
        slverr_line <= read_line_q[0];
        slverr_motion <= active[ANT_CFG_ME_EN_LSB];
      end
      if (r_fire && m_axi_rlast && read_line_q.size() > 0) void'(read_line_q.pop_front());
      if (ar_fire) read_line_q.push_back(line_of(m_axi_araddr));
    end
  end

  // A tile row is 16 lines, and its middle lines are neither its first nor its last.
  c_slverr_mid_tile_row :
  cover property (@(posedge clk) disable iff (!rst_n)
      read_slverr && slverr_line >= 0 && slverr_line % ANT_TILE != 0 &&
      slverr_line % ANT_TILE != ANT_TILE - 1);

  c_slverr_mid_tile_row_motion :
  cover property (@(posedge clk) disable iff (!rst_n)
      read_slverr && slverr_motion && slverr_line >= 0 && slverr_line % ANT_TILE != 0 &&
      slverr_line % ANT_TILE != ANT_TILE - 1);

  // SENSOR FAULTS BY EXPOSURE
  logic line_open_q;
  logic [1:0] line_exp_q;
  int line_beats_q;
  logic new_line;
  int in_beats;
  int line_beats_expected;

  assign new_line = !line_open_q || s_axis_tuser[0] || s_axis_tuser[2:1] != line_exp_q;
  assign in_beats = new_line ? 1 : line_beats_q + 1;
  assign line_beats_expected = int'(field(active, ANT_CFG_WIDTH_LSB, ANT_CFG_WIDTH_W)) / ANT_LANES;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      line_open_q <= 1'b0;
      line_exp_q <= 2'd0;
      line_beats_q <= 0;
    end else if (in_fire) begin
      line_open_q <= !s_axis_tlast;
      line_exp_q <= s_axis_tuser[2:1];
      line_beats_q <= in_beats;
    end
  end

  c_flag_e0 :
  cover property (@(posedge clk) disable iff (!rst_n)
      in_fire && s_axis_tuser[2:1] == 2'd0 && s_axis_tuser[3]);
  c_short_line_e0 :
  cover property (@(posedge clk) disable iff (!rst_n)
      in_fire && s_axis_tuser[2:1] == 2'd0 && s_axis_tlast && in_beats < line_beats_expected);
  c_long_line_e0 :
  cover property (@(posedge clk) disable iff (!rst_n)
      in_fire && s_axis_tuser[2:1] == 2'd0 && in_beats > line_beats_expected);
  c_line_without_tlast_e0 :
  cover property (@(posedge clk) disable iff (!rst_n)
      in_fire && line_open_q && line_exp_q == 2'd0 && new_line);
  c_concealed_line_e0 :
  cover property (@(posedge clk) disable iff (!rst_n)
      tri_fire && ing_tri_sb[ANT_SB_SOL] && ing_tri_sb[ANT_SB_UNT_LSB+0]);

  c_flag_e1 :
  cover property (@(posedge clk) disable iff (!rst_n)
      in_fire && s_axis_tuser[2:1] == 2'd1 && s_axis_tuser[3]);
  c_short_line_e1 :
  cover property (@(posedge clk) disable iff (!rst_n)
      in_fire && s_axis_tuser[2:1] == 2'd1 && s_axis_tlast && in_beats < line_beats_expected);
  c_long_line_e1 :
  cover property (@(posedge clk) disable iff (!rst_n)
      in_fire && s_axis_tuser[2:1] == 2'd1 && in_beats > line_beats_expected);
  c_line_without_tlast_e1 :
  cover property (@(posedge clk) disable iff (!rst_n)
      in_fire && line_open_q && line_exp_q == 2'd1 && new_line);
  c_concealed_line_e1 :
  cover property (@(posedge clk) disable iff (!rst_n)
      tri_fire && ing_tri_sb[ANT_SB_SOL] && ing_tri_sb[ANT_SB_UNT_LSB+1]);

  c_flag_e2 :
  cover property (@(posedge clk) disable iff (!rst_n)
      in_fire && s_axis_tuser[2:1] == 2'd2 && s_axis_tuser[3]);
  c_short_line_e2 :
  cover property (@(posedge clk) disable iff (!rst_n)
      in_fire && s_axis_tuser[2:1] == 2'd2 && s_axis_tlast && in_beats < line_beats_expected);
  c_long_line_e2 :
  cover property (@(posedge clk) disable iff (!rst_n)
      in_fire && s_axis_tuser[2:1] == 2'd2 && in_beats > line_beats_expected);
  c_line_without_tlast_e2 :
  cover property (@(posedge clk) disable iff (!rst_n)
      in_fire && line_open_q && line_exp_q == 2'd2 && new_line);
  c_concealed_line_e2 :
  cover property (@(posedge clk) disable iff (!rst_n)
      tri_fire && ing_tri_sb[ANT_SB_SOL] && ing_tri_sb[ANT_SB_UNT_LSB+2]);

  c_exposure_index_3 :
  cover property (@(posedge clk) disable iff (!rst_n) in_fire && s_axis_tuser[2:1] == 2'd3);

  // EVENTS
  c_frame_drop : cover property (@(posedge clk) disable iff (!rst_n) top_ev[ANT_EV_FRAME_DROP]);
  c_sof_reject : cover property (@(posedge clk) disable iff (!rst_n) top_ev[ANT_EV_SOF_REJECT]);
  c_line_pad : cover property (@(posedge clk) disable iff (!rst_n) top_ev[ANT_EV_LINE_PAD]);
  c_line_trunc : cover property (@(posedge clk) disable iff (!rst_n) top_ev[ANT_EV_LINE_TRUNC]);
  c_line_missing :
  cover property (@(posedge clk) disable iff (!rst_n) top_ev[ANT_EV_LINE_MISSING]);
  c_frame_timeout :
  cover property (@(posedge clk) disable iff (!rst_n) top_ev[ANT_EV_FRAME_TIMEOUT]);
  c_read_error : cover property (@(posedge clk) disable iff (!rst_n) top_ev[ANT_EV_RD_ERR]);
  c_write_error : cover property (@(posedge clk) disable iff (!rst_n) top_ev[ANT_EV_WR_ERR]);
  c_read_watchdog : cover property (@(posedge clk) disable iff (!rst_n) top_ev[ANT_EV_RD_WDOG]);
  c_write_watchdog :
  cover property (@(posedge clk) disable iff (!rst_n) top_ev[ANT_EV_WR_WDOG]);
  c_dpc_static : cover property (@(posedge clk) disable iff (!rst_n) top_ev[ANT_EV_DPC_STATIC]);
  c_dpc_dynamic :
  cover property (@(posedge clk) disable iff (!rst_n) top_ev[ANT_EV_DPC_DYNAMIC]);

  // REFERENCE AND RESTART CAUSES
  c_frame_with_reference :
  cover property (@(posedge clk) disable iff (!rst_n) out_sof && !m_axis_tuser[7]);
  c_frame_restarted :
  cover property (@(posedge clk) disable iff (!rst_n) out_sof && m_axis_tuser[7]);

  c_capture_width_change :
  cover property (@(posedge clk) disable iff (!rst_n) ing_fs_valid && captures_q > 0 &&
      field(csr_cfg_next, ANT_CFG_WIDTH_LSB, ANT_CFG_WIDTH_W) !=
      field(active, ANT_CFG_WIDTH_LSB, ANT_CFG_WIDTH_W));
  c_capture_height_change :
  cover property (@(posedge clk) disable iff (!rst_n) ing_fs_valid && captures_q > 0 &&
      field(csr_cfg_next, ANT_CFG_HEIGHT_LSB, ANT_CFG_HEIGHT_W) !=
      field(active, ANT_CFG_HEIGHT_LSB, ANT_CFG_HEIGHT_W));
  c_capture_pitch_change :
  cover property (@(posedge clk) disable iff (!rst_n) ing_fs_valid && captures_q > 0 &&
      field(csr_cfg_next, ANT_CFG_PITCH_LSB, ANT_CFG_PITCH_W) !=
      field(active, ANT_CFG_PITCH_LSB, ANT_CFG_PITCH_W));
  c_capture_base_change :
  cover property (@(posedge clk) disable iff (!rst_n) ing_fs_valid && captures_q > 0 &&
      (field(csr_cfg_next, ANT_CFG_BASE_A_LSB, ANT_CFG_BASE_W) !=
      field(active, ANT_CFG_BASE_A_LSB, ANT_CFG_BASE_W) ||
      field(csr_cfg_next, ANT_CFG_BASE_B_LSB, ANT_CFG_BASE_W) !=
      field(active, ANT_CFG_BASE_B_LSB, ANT_CFG_BASE_W)));
  c_capture_frac_change :
  cover property (@(posedge clk) disable iff (!rst_n) ing_fs_valid && captures_q > 0 &&
      field(csr_cfg_next, ANT_CFG_FRAC_LSB, ANT_CFG_FRAC_W) !=
      field(active, ANT_CFG_FRAC_LSB, ANT_CFG_FRAC_W));
  c_capture_restart_command :
  cover property (@(posedge clk) disable iff (!rst_n) ing_fs_valid && captures_q > 0 &&
      csr_cfg_next[ANT_CFG_RESTART_LSB]);

  // DRAM TRAFFIC
  c_reads_16_outstanding : cover property (@(posedge clk) disable iff (!rst_n) reads_q == 16);
  c_read_slverr :
  cover property (@(posedge clk) disable iff (!rst_n) r_fire && m_axi_rresp == 2'b10);
  c_read_decerr :
  cover property (@(posedge clk) disable iff (!rst_n) r_fire && m_axi_rresp == 2'b11);
  c_write_slverr :
  cover property (@(posedge clk) disable iff (!rst_n) b_fire && m_axi_bresp == 2'b10);
  c_full_width_16_reads :
  cover property (@(posedge clk) disable iff (!rst_n)
      reads_q == 16 && field(active, ANT_CFG_WIDTH_LSB, ANT_CFG_WIDTH_W) == ANT_MAX_WIDTH);

  // OUTPUT BACK-PRESSURE
  int stall_q;

  always_ff @(posedge clk) begin
    if (!rst_n) stall_q <= 0;
    else stall_q <= (m_axis_tvalid && !m_axis_tready) ? stall_q + 1 : 0;
  end

  c_long_output_stall_busy :
  cover property (@(posedge clk) disable iff (!rst_n) stall_q == 100 && ing_busy);

  // RESET AND REGISTER ACCESS
  logic rst_n_q;
  logic pready_q;

  always_ff @(posedge clk) begin
    rst_n_q <= rst_n;
    pready_q <= pready;
  end

  c_reset_with_traffic :
  cover property (@(posedge clk) !rst_n && rst_n_q && reads_q > 0 && writes_q > 0);

  c_access_first_cycle_after_reset :
  cover property (@(posedge clk) disable iff (!rst_n) apb_done && !pready_q);

  c_map_write_refused :
  cover property (@(posedge clk) disable iff (!rst_n)
      apb_done && pwrite && pslverr &&
      (apb_word == ANT_REG_DPC_MAP_DATA || apb_word == ANT_REG_DPC_MAP_CTRL) &&
      (csr_cfg_bank0[ANT_CFG_DPCS_EN_LSB] || csr_cfg_bank1[ANT_CFG_DPCS_EN_LSB]));

  // Consecutive map entries in one beat or across a beat boundary.
  logic map_seen_q;
  logic [23:0] map_last_q;
  int map_run_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      map_seen_q <= 1'b0;
      map_last_q <= '0;
      map_run_q <= 0;
    end else if (csr_map_we) begin
      map_seen_q <= 1'b1;
      map_last_q <= csr_map_data;
      map_run_q <= (map_seen_q && csr_map_data[23:14] == map_last_q[23:14]) ? map_run_q + 1 : 1;
    end
  end

  c_map_beat_boundary :
  cover property (@(posedge clk) disable iff (!rst_n)
      csr_map_we && map_seen_q && csr_map_data[23:12] == map_last_q[23:12] &&
      map_last_q[1:0] == 2'd3 && csr_map_data[11:0] == map_last_q[11:0] + 12'd1);

  c_map_five_in_beat :
  cover property (@(posedge clk) disable iff (!rst_n) map_run_q == 5);

  // MOTION VECTORS
  logic signed [ANT_MV_W-1:0] mvx;
  logic signed [ANT_MV_W-1:0] mvy;
  logic me_restarted_q;
  int me_frames_q;

  assign mvx = me_out_mev[ANT_MEV_MVX_LSB+:ANT_MV_W];
  assign mvy = me_out_mev[ANT_MEV_MVY_LSB+:ANT_MV_W];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      me_restarted_q <= 1'b0;
      me_frames_q <= 0;
    end else if (me_fire && me_out_sb[ANT_SB_SOF]) begin
      me_frames_q <= me_frames_q + 1;
      if (me_frames_q > 0 && !me_out_mev[ANT_MEV_USE_REF]) me_restarted_q <= 1'b1;
    end
  end

  c_vector_x_plus_16 : cover property (@(posedge clk) disable iff (!rst_n) me_fire && mvx == 16);
  c_vector_x_minus_16 : cover property (@(posedge clk) disable iff (!rst_n) me_fire && mvx == -16);
  c_vector_x_plus_14 : cover property (@(posedge clk) disable iff (!rst_n) me_fire && mvx == 14);
  c_vector_x_minus_14 : cover property (@(posedge clk) disable iff (!rst_n) me_fire && mvx == -14);
  c_vector_y_plus_16 : cover property (@(posedge clk) disable iff (!rst_n) me_fire && mvy == 16);
  c_vector_y_minus_16 : cover property (@(posedge clk) disable iff (!rst_n) me_fire && mvy == -16);
  c_vector_y_plus_14 : cover property (@(posedge clk) disable iff (!rst_n) me_fire && mvy == 14);
  c_vector_y_minus_14 : cover property (@(posedge clk) disable iff (!rst_n) me_fire && mvy == -14);

  c_motion_after_restart :
  cover property (@(posedge clk) disable iff (!rst_n)
      me_fire && me_restarted_q && me_out_mev[ANT_MEV_USE_REF] && (mvx != 0 || mvy != 0));

  // OBJECTS AT TILE AND FRAME EDGES
  // An object is a group of tiles that share a non-zero vector over a static background, that
  // is a tile row in which most tiles keep the zero vector. The vectors of a tile row are read
  // on its first line, and the row before is kept for pairs across a tile row edge.
  localparam int MaxTiles = ANT_MAX_WIDTH / ANT_TILE;

  typedef struct packed {
    logic signed [ANT_MV_W-1:0] x;
    logic signed [ANT_MV_W-1:0] y;
  } vector_t;

  logic [CFG_BITS-1:0] me_cfg;
  int me_beat_q;
  vector_t row_vectors[MaxTiles];
  vector_t above_vectors_q[MaxTiles];
  logic above_valid_q;
  logic object_at_edge;
  logic object_entering;

  assign me_cfg = me_out_sb[ANT_SB_PAR] ? csr_cfg_bank1 : csr_cfg_bank0;

  function automatic logic moving(vector_t v);
    return v.x != 0 || v.y != 0;
  endfunction

  // The tile's reference block reaches past a frame edge, so the search mirrors it.
  function automatic logic outside(vector_t v, int tx, int ty, int w, int h);
    return ANT_TILE * tx + int'(v.x) < 0 || ANT_TILE * tx + ANT_TILE - 1 + int'(v.x) > w - 1 ||
        ANT_TILE * ty + int'(v.y) < 0 || ANT_TILE * ty + ANT_TILE - 1 + int'(v.y) > h - 1;
  endfunction

  always @(posedge clk) begin
    int y, w, h, tiles, rows, tile_row, still, still_above, edge_tile, next_tile;
    logic pair;
    vector_t v;
    object_at_edge <= 1'b0;
    object_entering <= 1'b0;
    if (!rst_n) begin
      me_beat_q <= 0;
      above_valid_q <= 1'b0;
    end else if (me_fire) begin
      y = int'(me_out_sb[ANT_SB_LINE_LSB+:ANT_SB_LINE_W]);
      w = int'(field(me_cfg, ANT_CFG_WIDTH_LSB, ANT_CFG_WIDTH_W));
      h = int'(field(me_cfg, ANT_CFG_HEIGHT_LSB, ANT_CFG_HEIGHT_W));
      tiles = w / ANT_TILE;
      rows = h / ANT_TILE;
      tile_row = y / ANT_TILE;
      me_beat_q <= me_out_sb[ANT_SB_EOL] ? 0 : me_beat_q + 1;
      if (me_out_sb[ANT_SB_SOF]) above_valid_q <= 1'b0;

      if (y % ANT_TILE == 0 && me_beat_q % 4 == 0 && me_beat_q / 4 < MaxTiles) begin
        v.x = mvx;
        v.y = mvy;
        row_vectors[me_beat_q/4] = v;
      end

      if (y % ANT_TILE == 0 && me_out_sb[ANT_SB_EOL] && me_out_mev[ANT_MEV_USE_REF] &&
          tiles >= 2 && tiles <= MaxTiles) begin
        still = 0;
        still_above = 0;
        for (int t = 0; t < tiles; t++) begin
          if (!moving(row_vectors[t])) still++;
          if (!moving(above_vectors_q[t])) still_above++;
        end

        // Left and right frame edges, across a tile column edge
        if (2 * still > tiles) begin
          for (int side = 0; side < 2; side++) begin
            edge_tile = side ? tiles - 1 : 0;
            next_tile = side ? tiles - 2 : 1;
            pair = moving(row_vectors[edge_tile]) &&
                row_vectors[edge_tile] == row_vectors[next_tile];
            if (pair) object_at_edge <= 1'b1;
            if (pair && outside(row_vectors[edge_tile], edge_tile, tile_row, w, h))
              object_entering <= 1'b1;
          end
        end

        // Top and bottom frame edges, across a tile row edge
        if (above_valid_q && rows >= 2 && (tile_row == 1 || tile_row == rows - 1)) begin
          for (int t = 0; t < tiles; t++) begin
            pair = moving(row_vectors[t]) && row_vectors[t] == above_vectors_q[t];
            if (tile_row == 1 && 2 * still_above > tiles && pair) begin
              object_at_edge <= 1'b1;
              if (outside(above_vectors_q[t], t, 0, w, h)) object_entering <= 1'b1;
            end
            if (tile_row == rows - 1 && 2 * still > tiles && pair) begin
              object_at_edge <= 1'b1;
              if (outside(row_vectors[t], t, tile_row, w, h)) object_entering <= 1'b1;
            end
          end
        end

        for (int t = 0; t < tiles; t++) above_vectors_q[t] <= row_vectors[t];
        above_valid_q <= 1'b1;
      end
    end
  end

  c_object_across_tile_at_frame_edge :
  cover property (@(posedge clk) disable iff (!rst_n) object_at_edge);
  c_object_entering_across_tile_edge :
  cover property (@(posedge clk) disable iff (!rst_n) object_entering);

  // DENOISER THRESHOLDS AT THE CLAMP
  // A beat enters the denoiser in a frame whose EDGE, or with a reference whose OCC, is 1023,
  // the clamp of the normalized difference. The merged pixels are not on these ports, so the
  // test counts from the model whether differences passed the clamp.
  c_edge_at_clamp :
  cover property (@(posedge clk) disable iff (!rst_n)
      me_fire && me_cfg[ANT_CFG_TNR_EN_LSB] &&
      field(me_cfg, ANT_CFG_EDGE_LSB, ANT_CFG_EDGE_W) == 1023);
  c_occ_at_clamp_with_reference :
  cover property (@(posedge clk) disable iff (!rst_n)
      me_fire && me_cfg[ANT_CFG_TNR_EN_LSB] && me_out_mev[ANT_MEV_USE_REF] &&
      field(me_cfg, ANT_CFG_OCC_LSB, ANT_CFG_OCC_W) == 1023);

  // FLAT NOISY SCENE WITH THE SEARCH ON
  // The flat scene is one level per exposure plus noise of up to 12 codes either way, so every
  // trusted pixel of a frame lies within 24 codes of the others on every enabled exposure.
  // Frames leave ingress and ant_me in the same order, so a frame is known by its count.
  localparam int FlatSpread = 24;
  localparam int FrameSlots = 4;

  int tri_frames_q;
  logic [11:0] frame_min_q[ANT_EXP_N];
  logic [11:0] frame_max_q[ANT_EXP_N];
  logic frame_flat_q[FrameSlots];
  logic search_seen_q;
  logic flat_searched;

  always @(posedge clk) begin
    int n, slot;
    logic [11:0] v;
    logic [11:0] low[ANT_EXP_N];
    logic [11:0] high[ANT_EXP_N];
    logic flat;
    if (!rst_n) begin
      tri_frames_q <= 0;
      for (int k = 0; k < FrameSlots; k++) frame_flat_q[k] <= 1'b0;
    end else if (tri_fire) begin
      n = int'(field(tri_cfg, ANT_CFG_EXPN_LSB, ANT_CFG_EXPN_W));
      if (n == 0) n = 1;
      for (int e = 0; e < ANT_EXP_N; e++) begin
        low[e] = ing_tri_sb[ANT_SB_SOF] ? 12'hfff : frame_min_q[e];
        high[e] = ing_tri_sb[ANT_SB_SOF] ? 12'h000 : frame_max_q[e];
        if (!ing_tri_sb[ANT_SB_REP_LSB+e] && !ing_tri_sb[ANT_SB_UNT_LSB+e]) begin
          for (int l = 0; l < ANT_LANES; l++) begin
            v = ing_tri_data[ANT_IN_DATA_W*e+ANT_PIX_W*l+:ANT_PIX_W];
            if (v < low[e]) low[e] = v;
            if (v > high[e]) high[e] = v;
          end
        end
        frame_min_q[e] <= low[e];
        frame_max_q[e] <= high[e];
      end
      if (ing_tri_sb[ANT_SB_EOF]) begin
        flat = 1'b1;
        for (int e = 0; e < n && e < ANT_EXP_N; e++)
          if (high[e] <= low[e] || int'(high[e]) - int'(low[e]) > FlatSpread) flat = 1'b0;
        slot = tri_frames_q % FrameSlots;
        frame_flat_q[slot] <= flat;
        tri_frames_q <= tri_frames_q + 1;
      end
    end
  end

  // Rows after the first are searched while the frame leaves ant_me, and the next frame's
  // search waits for a decision that follows this frame's last write.
  always_ff @(posedge clk) begin
    if (!rst_n) search_seen_q <= 1'b0;
    else if (me_fire && me_out_sb[ANT_SB_SOF]) search_seen_q <= 1'b0;
    else if (me_rf_req_valid) search_seen_q <= 1'b1;
  end

  // The frame and its reference are both flat, searched with ME_EN and a reference.
  assign flat_searched = me_fire && me_out_sb[ANT_SB_EOF] && me_frames_q >= 2 &&
      frame_flat_q[(me_frames_q - 1) % FrameSlots] &&
      frame_flat_q[(me_frames_q - 2) % FrameSlots] &&
      me_cfg[ANT_CFG_ME_EN_LSB] && me_out_mev[ANT_MEV_USE_REF] && search_seen_q;

  c_flat_noise_searched :
  cover property (@(posedge clk) disable iff (!rst_n) flat_searched);

  // verilog_format: on

endmodule

bind ant_top ant_cover_checker #(
    .CFG_BITS(ANT_CFG_W)
) u_cover_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .s_axis_tvalid(s_axis_tvalid),
    .s_axis_tdata (s_axis_tdata),
    .s_axis_tuser (s_axis_tuser),
    .s_axis_tlast (s_axis_tlast),
    .m_axis_tvalid(m_axis_tvalid),
    .m_axis_tready(m_axis_tready),
    .m_axis_tuser (m_axis_tuser),
    .m_axi_araddr (m_axi_araddr),
    .m_axi_arvalid(m_axi_arvalid),
    .m_axi_arready(m_axi_arready),
    .m_axi_awvalid(m_axi_awvalid),
    .m_axi_awready(m_axi_awready),
    .m_axi_rvalid (m_axi_rvalid),
    .m_axi_rready (m_axi_rready),
    .m_axi_rlast  (m_axi_rlast),
    .m_axi_rresp  (m_axi_rresp),
    .m_axi_bvalid (m_axi_bvalid),
    .m_axi_bready (m_axi_bready),
    .m_axi_bresp  (m_axi_bresp),
    .psel         (psel),
    .penable      (penable),
    .pwrite       (pwrite),
    .paddr        (paddr),
    .pwdata       (pwdata),
    .pready       (pready),
    .pslverr      (pslverr),
    .ing_fs_valid (ing_fs_valid),
    .ing_fs_parity(ing_fs_parity),
    .ing_busy     (ing_busy),
    .ing_tri_valid(ing_tri_valid),
    .dpc_tri_ready(dpc_tri_ready),
    .ing_tri_data (ing_tri_data),
    .ing_tri_sb   (ing_tri_sb),
    .dpc_out_valid(dpc_out_valid),
    .mrg_tri_ready(mrg_tri_ready),
    .dpc_out_data (dpc_out_data),
    .dpc_out_sb   (dpc_out_sb),
    .me_out_valid (me_out_valid),
    .tnr_pix_ready(tnr_pix_ready),
    .me_out_sb    (me_out_sb),
    .me_out_mev   (me_out_mev),
    .me_rf_req_valid(me_rf_req_valid),
    .csr_map_we   (csr_map_we),
    .csr_map_data (csr_map_data),
    .top_ev       (top_ev),
    .csr_cfg_next (csr_cfg_next),
    .csr_cfg_bank0(csr_cfg_bank0),
    .csr_cfg_bank1(csr_cfg_bank1)
);

// Ingress pool depth, bound into the pool of ant_ing.
module ant_cover_ing #(
    parameter int SLOTS = 60
) (
    input logic             clk,
    input logic             rst_n,
    input logic             ing_open,
    input logic [      1:0] ing_expn,
    input logic [     12:0] ing_c0,
    input logic [      1:0] ing_started,
    input logic [      1:0] start_moved,
    input logic [SLOTS-1:0] pool_valid,
    input logic             ing_tri_valid,
    input logic             dpc_tri_ready
);

  /* verilator lint_off UNUSEDPARAM */
  `include "ant_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  // At the largest stagger (16 and 32) exposure 2's line y comes one period late, after exposure
  // 1's line of that period, and its on-time line y+1 starts while line y still leaves. Exposure 0
  // then holds lines y to y+33, exposure 1 lines y to y+17 and exposure 2 lines y and y+1.
  localparam int PoolDeepest = 3 * ANT_MAX_STAGGER + 6;

  logic [1:0] started_q;
  logic [12:0] stagger_q[2];
  logic [12:0] stagger[2];
  logic held_q;
  logic held;
  int pool_lines;

  // STAGGER OF THE OPEN FRAME
  // A frame start moved past a virtual start adds one, as in the ingress checker.
  always_comb begin
    for (int e = 0; e < 2; e++)
      stagger[e] = ing_started[e] && !started_q[e] ? ing_c0 - 13'd1 : stagger_q[e];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      started_q <= '0;
      stagger_q <= '{default: '0};
    end else begin
      started_q <= ing_started;
      for (int e = 0; e < 2; e++) stagger_q[e] <= stagger[e] + 13'(start_moved[e]);
    end
  end

  // OUTPUT HELD IN THE FRAME
  // Depth from back-pressure is not depth from stagger and line timing.
  assign held = ing_tri_valid && !dpc_tri_ready;

  always_ff @(posedge clk) begin
    if (!rst_n || !ing_open) held_q <= 1'b0;
    else if (held) held_q <= 1'b1;
  end

  assign pool_lines = $countones(pool_valid);

  c_pool_deepest :
  cover property (@(posedge clk) disable iff (!rst_n)
      ing_open && ing_expn == 2'd3 && ing_started == 2'b11 &&
      stagger[0] == 13'(ANT_MAX_STAGGER) && stagger[1] == 13'(2 * ANT_MAX_STAGGER) &&
      !held_q && !held && pool_lines >= PoolDeepest);

endmodule

// Bound into the pool rather than ant_ing, because a gate-level run of ant_ing has a flat netlist
// without the pool, so the bind is left out there. The frame state comes from ant_ing by an upward
// reference.
bind ant_ing_pool ant_cover_ing #(
    .SLOTS(SLOTS)
) u_cover_ing (
    .clk          (clk),
    .rst_n        (rst_n),
    .ing_open     (ant_ing.ing_open),
    .ing_expn     (ant_ing.ing_expn),
    .ing_c0       (ant_ing.ing_c0),
    .ing_started  (ant_ing.ing_started),
    .start_moved  (ant_ing.u_port.moved),
    .pool_valid   (pool_valid),
    .ing_tri_valid(ant_ing.ing_tri_valid),
    .dpc_tri_ready(ant_ing.dpc_tri_ready)
);
