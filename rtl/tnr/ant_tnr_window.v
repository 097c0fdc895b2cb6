// History lines and the 5x5 same-color window around the beat about to be filtered.
module ant_tnr_window (
    clk,
    rst_n,
    tnr_bf_valid,
    tnr_bf_ready,
    tnr_bf_row0,
    tnr_bf_row2,
    tnr_bf_sb,
    tnr_bf_use_ref,
    tnr_bf_beat,
    tnr_bf_top_sel,
    tnr_bf_bot_sel,
    tnr_win_fire,
    tnr_cur_valid,
    tnr_next_valid,
    tnr_cur_sb,
    tnr_cur_use_ref,
    tnr_cur_sidx,
    tnr_tap_c,
    tnr_tap_n,
    tnr_tap_s,
    tnr_tap_w,
    tnr_tap_e,
    tnr_tap_nw,
    tnr_tap_ne,
    tnr_tap_sw,
    tnr_tap_se
);

  /* verilator lint_off UNUSEDPARAM */
  // The shared include files define many names this module does not use.
  `include "ant_params.vh"
  `include "ant_sideband.vh"
  `include "ant_regs.vh"
  `include "ant_tnr_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer PixW = ANT_MPIX_W;
  localparam integer BeatW = ANT_MDATA_W;
  localparam integer RowsW = 3 * ANT_MDATA_W;
  localparam integer HalfW = 2 * ANT_MPIX_W;

  input wire clk;
  input wire rst_n;
  input wire tnr_bf_valid;
  output wire tnr_bf_ready;
  input wire [BeatW-1:0] tnr_bf_row0;
  input wire [BeatW-1:0] tnr_bf_row2;
  input wire [ANT_SB_W-1:0] tnr_bf_sb;
  input wire tnr_bf_use_ref;
  input wire [ANT_BEAT_W-1:0] tnr_bf_beat;
  input wire tnr_bf_top_sel;
  input wire tnr_bf_bot_sel;
  input wire tnr_win_fire;
  output wire tnr_cur_valid;
  output wire tnr_next_valid;
  output wire [ANT_SB_W-1:0] tnr_cur_sb;
  output wire tnr_cur_use_ref;
  output wire [ANT_LANES*TNR_SIDX_W-1:0] tnr_cur_sidx;
  output wire [BeatW-1:0] tnr_tap_c;
  output wire [BeatW-1:0] tnr_tap_n;
  output wire [BeatW-1:0] tnr_tap_s;
  output wire [BeatW-1:0] tnr_tap_w;
  output wire [BeatW-1:0] tnr_tap_e;
  output wire [BeatW-1:0] tnr_tap_nw;
  output wire [BeatW-1:0] tnr_tap_ne;
  output wire [BeatW-1:0] tnr_tap_sw;
  output wire [BeatW-1:0] tnr_tap_se;

  // STAGE HANDSHAKES
  reg  tnr_valid_h1;
  reg  tnr_valid_q;

  wire tnr_move_h1;
  wire tnr_pop;

  assign tnr_move_h1  = tnr_valid_h1 && (!tnr_valid_q || tnr_win_fire);
  assign tnr_bf_ready = !tnr_valid_h1 || tnr_move_h1;
  assign tnr_pop      = tnr_bf_valid && tnr_bf_ready;

  // HISTORY LINES
  // Line y-2 shares its bank and word with line y. The word is read at the first beat of
  // each group of four and rewritten with line y at the last, so one port serves both.
  wire [1:0] tnr_lane_bf;
  wire tnr_bank_bf;
  wire [TNR_HIST_ADDR_W-1:0] tnr_addr_bf;
  wire tnr_read_bf;
  wire tnr_write_bf;
  wire [TNR_HIST_WORD_W-1:0] tnr_wdata_bf;
  wire [TNR_HIST_WORD_W-1:0] tnr_rdata[0:ANT_TNR_HIST_LINES-1];

  reg [RowsW-1:0] tnr_gather_q;

  assign tnr_lane_bf = tnr_bf_beat[1:0];
  assign tnr_bank_bf = tnr_bf_sb[ANT_SB_LINE_LSB];
  assign tnr_addr_bf = tnr_bf_beat[ANT_BEAT_W-1:2];
  assign tnr_read_bf  = tnr_pop && (tnr_lane_bf == 2'd0)
      && ((tnr_bf_top_sel == TNR_ROW_HIST) || (tnr_bf_bot_sel == TNR_ROW_HIST));
  assign tnr_write_bf = tnr_pop && (tnr_lane_bf == 2'd3);
  assign tnr_wdata_bf = {tnr_bf_row0, tnr_gather_q};

  always @(posedge clk) begin
    if (tnr_pop && (tnr_lane_bf != 2'd3)) begin
      tnr_gather_q[tnr_lane_bf*BeatW+:BeatW] <= tnr_bf_row0;
    end
  end

  genvar bank;
  generate
    for (bank = 0; bank < ANT_TNR_HIST_LINES; bank = bank + 1) begin : g_hist
      ant_ram_sp #(
          .DEPTH (TNR_HIST_DEPTH),
          .WIDTH (TNR_HIST_WORD_W),
          .ADDR_W(TNR_HIST_ADDR_W)
      ) u_hist_ram (
          .clk      (clk),
          .ram_en   ((tnr_read_bf || tnr_write_bf) && (tnr_bank_bf == bank[0])),
          .ram_we   (tnr_write_bf),
          .ram_addr (tnr_addr_bf),
          .ram_wdata(tnr_wdata_bf),
          .ram_rdata(tnr_rdata[bank])
      );
    end
  endgenerate

  // STAGE H1, BEAT WITH ITS HISTORY WORD
  reg [BeatW-1:0] tnr_row0_h1;
  reg [BeatW-1:0] tnr_row2_h1;
  reg [ANT_SB_W-1:0] tnr_sb_h1;
  reg tnr_use_ref_h1;
  reg [1:0] tnr_lane_h1;
  reg tnr_bank_h1;
  reg tnr_top_sel_h1;
  reg tnr_bot_sel_h1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tnr_valid_h1 <= 1'b0;
    end else if (tnr_bf_ready) begin
      tnr_valid_h1 <= tnr_bf_valid;
    end
  end

  always @(posedge clk) begin
    if (tnr_pop) begin
      tnr_row0_h1    <= tnr_bf_row0;
      tnr_row2_h1    <= tnr_bf_row2;
      tnr_sb_h1      <= tnr_bf_sb;
      tnr_use_ref_h1 <= tnr_bf_use_ref;
      tnr_lane_h1    <= tnr_lane_bf;
      tnr_bank_h1    <= tnr_bank_bf;
      tnr_top_sel_h1 <= tnr_bf_top_sel;
      tnr_bot_sel_h1 <= tnr_bf_bot_sel;
    end
  end

  // ROW REFLECTION
  wire [TNR_HIST_WORD_W-1:0] tnr_word_h1;
  wire [BeatW-1:0] tnr_hist_h1;
  wire [BeatW-1:0] tnr_top_h1;
  wire [BeatW-1:0] tnr_bot_h1;
  wire [RowsW-1:0] tnr_rows_h1;

  assign tnr_word_h1 = tnr_bank_h1 ? tnr_rdata[1] : tnr_rdata[0];
  assign tnr_hist_h1 = tnr_word_h1[tnr_lane_h1*BeatW+:BeatW];
  assign tnr_top_h1  = (tnr_top_sel_h1 == TNR_ROW_NEXT) ? tnr_row2_h1 : tnr_hist_h1;
  assign tnr_bot_h1  = (tnr_bot_sel_h1 == TNR_ROW_NEXT) ? tnr_row2_h1 : tnr_hist_h1;
  assign tnr_rows_h1 = {tnr_bot_h1, tnr_row0_h1, tnr_top_h1};

  // SIGMA INDEX OF THE CURRENT PIXELS
  wire [ANT_LANES*TNR_SIDX_W-1:0] tnr_sidx_h1;

  genvar lane;
  generate
    for (lane = 0; lane < ANT_LANES; lane = lane + 1) begin : g_sidx
      ant_tnr_sigma_index u_sigma_index (
          .tnr_pix (tnr_row0_h1[lane*PixW+:PixW]),
          .tnr_sidx(tnr_sidx_h1[lane*TNR_SIDX_W+:TNR_SIDX_W])
      );
    end
  endgenerate

  // CURRENT AND PREVIOUS BEAT
  reg [RowsW-1:0] tnr_rows_q;
  reg [3*HalfW-1:0] tnr_prev_rows_q;  // right half of each row of the previous beat
  reg [ANT_SB_W-1:0] tnr_sb_q;
  reg tnr_use_ref_q;
  reg [ANT_LANES*TNR_SIDX_W-1:0] tnr_sidx_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tnr_valid_q <= 1'b0;
    end else if (tnr_move_h1) begin
      tnr_valid_q <= 1'b1;
    end else if (tnr_win_fire) begin
      tnr_valid_q <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (tnr_move_h1) begin
      tnr_rows_q    <= tnr_rows_h1;
      tnr_sb_q      <= tnr_sb_h1;
      tnr_use_ref_q <= tnr_use_ref_h1;
      tnr_sidx_q    <= tnr_sidx_h1;
    end
    if (tnr_win_fire) begin
      tnr_prev_rows_q <= {
        tnr_rows_q[2*BeatW+HalfW+:HalfW], tnr_rows_q[BeatW+HalfW+:HalfW], tnr_rows_q[HalfW+:HalfW]
      };
    end
  end

  assign tnr_cur_valid   = tnr_valid_q;
  assign tnr_next_valid  = tnr_valid_h1;
  assign tnr_cur_sb      = tnr_sb_q;
  assign tnr_cur_use_ref = tnr_use_ref_q;
  assign tnr_cur_sidx    = tnr_sidx_q;

  // COLUMN TAPS
  // Row r of the packed rows is 0 for line y-2, 1 for line y and 2 for line y+2. A column
  // past the left edge at SOL reads column x+2 and one past the right edge at EOL reads
  // column x-2, both in the current beat.
  wire tnr_sol_q;
  wire tnr_eol_q;
  wire [RowsW-1:0] tnr_west;
  wire [RowsW-1:0] tnr_east;

  assign tnr_sol_q = tnr_sb_q[ANT_SB_SOL];
  assign tnr_eol_q = tnr_sb_q[ANT_SB_EOL];

  genvar row;
  generate
    for (row = 0; row < 3; row = row + 1) begin : g_row
      for (lane = 0; lane < ANT_LANES; lane = lane + 1) begin : g_lane
        localparam integer Base = row * BeatW;
        if (lane < 2) begin : g_left
          assign tnr_west[Base+lane*PixW+:PixW] = tnr_sol_q
              ? tnr_rows_q[Base+(lane+2)*PixW+:PixW] : tnr_prev_rows_q[row*HalfW+lane*PixW+:PixW];
          assign tnr_east[Base+lane*PixW+:PixW] = tnr_rows_q[Base+(lane+2)*PixW+:PixW];
        end else begin : g_right
          assign tnr_west[Base+lane*PixW+:PixW] = tnr_rows_q[Base+(lane-2)*PixW+:PixW];
          assign tnr_east[Base+lane*PixW+:PixW] = tnr_eol_q
              ? tnr_rows_q[Base+(lane-2)*PixW+:PixW] : tnr_rows_h1[Base+(lane-2)*PixW+:PixW];
        end
      end
    end
  endgenerate

  assign tnr_tap_c  = tnr_rows_q[BeatW+:BeatW];
  assign tnr_tap_n  = tnr_rows_q[0+:BeatW];
  assign tnr_tap_s  = tnr_rows_q[2*BeatW+:BeatW];
  assign tnr_tap_w  = tnr_west[BeatW+:BeatW];
  assign tnr_tap_e  = tnr_east[BeatW+:BeatW];
  assign tnr_tap_nw = tnr_west[0+:BeatW];
  assign tnr_tap_ne = tnr_east[0+:BeatW];
  assign tnr_tap_sw = tnr_west[2*BeatW+:BeatW];
  assign tnr_tap_se = tnr_east[2*BeatW+:BeatW];

endmodule
