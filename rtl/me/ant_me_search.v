// Search control: binning of both frames, tile-row sequencing and the vector table.
module ant_me_search (
    clk,
    rst_n,
    csr_cfg_bank0,
    csr_cfg_bank1,
    in_fire,
    in_data,
    in_sb,
    in_beat,
    in_word,
    ref_fill_valid,
    ref_fill_line,
    ref_fill_word,
    ref_fill_data,
    dec_fire,
    dec_held,
    dec_searched,
    dec_use_ref,
    search_dec_take,
    out_row_end,
    out_row_parity,
    vec_ready,
    vec_zero,
    vec_wr_turn,
    vec_rd_en,
    vec_rd_row,
    vec_rd_addr,
    vec_rdata,
    dl_req,
    dl_word,
    dl_group,
    dl_grant,
    dl_rdata,
    me_rf_req_valid,
    me_rf_req_line0,
    me_rf_req_line1,
    me_rf_req_x,
    ref_rf_req_ready,
    ref_rf_rsp_valid,
    ref_rf_rsp_data0,
    ref_rf_rsp_data1
);

  /* verilator lint_off UNUSEDPARAM */
  // The shared include files define many names this module does not use.
  `include "ant_params.vh"
  `include "ant_sideband.vh"
  `include "ant_regs.vh"
  `include "ant_me_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;

  // CONFIGURATION
  /* verilator lint_off UNUSEDSIGNAL */
  // Only ME_EN, ME_ZERO, W and H are used.
  input wire [ANT_CFG_W-1:0] csr_cfg_bank0;
  input wire [ANT_CFG_W-1:0] csr_cfg_bank1;
  /* verilator lint_on UNUSEDSIGNAL */

  // MERGED STREAM AS IT ENTERS
  input wire in_fire;
  input wire [ANT_MDATA_W-1:0] in_data;
  /* verilator lint_off UNUSEDSIGNAL */
  // Frame start, parity, line number and line end only.
  input wire [ANT_SB_W-1:0] in_sb;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [1:0] in_beat;
  input wire [ANT_ME_ADDR_W-1:0] in_word;

  // FILL STREAM
  input wire ref_fill_valid;
  input wire [ANT_Y_W-1:0] ref_fill_line;
  input wire [ANT_BAND_ADDR_W-1:0] ref_fill_word;
  input wire [ANT_AXI_DATA_W-1:0] ref_fill_data;

  // DECISION
  input wire dec_fire;
  input wire dec_held;
  input wire dec_searched;
  input wire dec_use_ref;
  output wire search_dec_take;

  // VECTOR TABLE
  input wire out_row_end;
  input wire out_row_parity;
  output reg [1:0] vec_ready;
  output reg [1:0] vec_zero;
  input wire vec_wr_turn;
  input wire vec_rd_en;
  input wire vec_rd_row;
  input wire [ANT_ME_ADDR_W-1:0] vec_rd_addr;
  output wire [ANT_ME_VEC_W-1:0] vec_rdata;

  // DELAY-LINE READS
  output wire dl_req;
  output wire [ANT_ME_TILE_W-1:0] dl_word;
  output wire [1:0] dl_group;
  input wire dl_grant;
  input wire [4*ANT_ME_WORD_W-1:0] dl_rdata;

  // REFINE PORT
  output wire me_rf_req_valid;
  output wire [ANT_Y_W-1:0] me_rf_req_line0;
  output wire [ANT_Y_W-1:0] me_rf_req_line1;
  output wire [ANT_X_W:0] me_rf_req_x;
  input wire ref_rf_req_ready;
  input wire ref_rf_rsp_valid;
  input wire [ANT_ME_RF_PIX*ANT_CPIX_W-1:0] ref_rf_rsp_data0;
  input wire [ANT_ME_RF_PIX*ANT_CPIX_W-1:0] ref_rf_rsp_data1;

  integer i;

  // FRAME VALUES AT THE INPUT
  wire [ANT_CFG_W-1:0] in_cfg;
  reg in_me_en_q;
  reg [ANT_X_W-1:2] in_width_q;  // W is a multiple of 16
  reg [ANT_Y_W-1:0] in_height_q;
  reg [ANT_CFG_ME_ZERO_W-1:0] in_zero_coarse_q;
  reg [ANT_CFG_ME_ZERO_W-1:0] in_zero_refine_q;
  reg [ANT_CFG_ZSH_W-1:0] in_zero_shift_q;

  assign in_cfg = in_sb[ANT_SB_PAR] ? csr_cfg_bank1 : csr_cfg_bank0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_me_en_q <= 1'b0;
      in_width_q <= {(ANT_X_W - 2) {1'b0}};
      in_height_q <= {ANT_Y_W{1'b0}};
      in_zero_coarse_q <= {ANT_CFG_ME_ZERO_W{1'b0}};
      in_zero_refine_q <= {ANT_CFG_ME_ZERO_W{1'b0}};
      in_zero_shift_q <= {ANT_CFG_ZSH_W{1'b0}};
    end else if (in_fire && in_sb[ANT_SB_SOF]) begin
      in_me_en_q <= in_cfg[ANT_CFG_ME_EN_LSB];
      in_width_q <= in_cfg[ANT_CFG_WIDTH_LSB+2+:ANT_X_W-2];
      in_height_q <= in_cfg[ANT_CFG_HEIGHT_LSB+:ANT_CFG_HEIGHT_W];
      in_zero_coarse_q <= in_cfg[ANT_CFG_ZC_LSB+:ANT_CFG_ME_ZERO_W];
      in_zero_refine_q <= in_cfg[ANT_CFG_ZR_LSB+:ANT_CFG_ME_ZERO_W];
      in_zero_shift_q <= in_cfg[ANT_CFG_ZSH_LSB+:ANT_CFG_ZSH_W];
    end
  end

  // CURRENT GREENS
  wire [ANT_MDATA_W-1:0] in_greens;
  wire [ANT_CDATA_W-1:0] in_codes;
  reg [1:0] cmp_valid_q;
  reg [ANT_Y_W-1:0] cmp_line_q[0:1];
  reg [1:0] cmp_beat_q[0:1];
  reg [ANT_ME_ADDR_W-1:0] cmp_word_q[0:1];
  reg cmp_eol_q[0:1];
  reg [3*2*ANT_CPIX_W-1:0] green_acc_q;
  wire [2*ANT_CPIX_W-1:0] green_pair;
  wire cur_bin_valid;

  // Even lines hold green at pixels 1 and 3 of a beat, odd lines at 0 and 2.
  // Only the two greens are companded, and the tied-off lanes drop out in synthesis.
  assign in_greens = in_sb[ANT_SB_LINE_LSB]
      ? {{(2 * ANT_MPIX_W) {1'b0}}, in_data[2*ANT_MPIX_W+:ANT_MPIX_W], in_data[0+:ANT_MPIX_W]}
      : {{(2 * ANT_MPIX_W) {1'b0}}, in_data[3*ANT_MPIX_W+:ANT_MPIX_W], in_data[ANT_MPIX_W+:ANT_MPIX_W]};

  ant_ref_compand u_compand (
      .clk         (clk),
      .cmp_in_data (in_greens),
      .cmp_out_data(in_codes)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmp_valid_q <= 2'd0;
    end else begin
      cmp_valid_q <= {cmp_valid_q[0], in_fire};
    end
  end

  always @(posedge clk) begin
    cmp_line_q[0] <= in_sb[ANT_SB_LINE_LSB+:ANT_SB_LINE_W];
    cmp_beat_q[0] <= in_beat;
    cmp_word_q[0] <= in_word;
    cmp_eol_q[0]  <= in_sb[ANT_SB_EOL];
    cmp_line_q[1] <= cmp_line_q[0];
    cmp_beat_q[1] <= cmp_beat_q[0];
    cmp_word_q[1] <= cmp_word_q[0];
    cmp_eol_q[1]  <= cmp_eol_q[0];
  end

  assign green_pair = in_codes[0+:2*ANT_CPIX_W];
  assign cur_bin_valid = cmp_valid_q[1] && (cmp_beat_q[1] == 2'd3);

  always @(posedge clk) begin
    if (cmp_valid_q[1] && (cmp_beat_q[1] != 2'd3)) begin
      green_acc_q[cmp_beat_q[1]*2*ANT_CPIX_W+:2*ANT_CPIX_W] <= green_pair;
    end
  end

  // CURRENT BINNING
  wire cur_out_valid;
  wire [ANT_ME_BCOL_W-1:0] cur_out_row;
  wire [ANT_ME_TILE_W-1:0] cur_out_word;
  wire cur_out_last;
  wire [ANT_ME_BWORD_W-1:0] cur_out_data;

  ant_me_bin u_cur_bin (
      .clk          (clk),
      .rst_n        (rst_n),
      .bin_in_valid (cur_bin_valid),
      .bin_in_line  (cmp_line_q[1]),
      .bin_in_word  (cmp_word_q[1]),
      .bin_in_last  (cmp_eol_q[1]),
      .bin_in_green ({green_pair, green_acc_q}),
      .bin_out_valid(cur_out_valid),
      .bin_out_row  (cur_out_row),
      .bin_out_word (cur_out_word),
      .bin_out_last (cur_out_last),
      .bin_out_data (cur_out_data)
  );

  // FILL STREAM REGISTER
  // The fill arrives straight from the reference unit's flops, which have a
  // large fanout, so every field is registered here before any logic of ours.
  // Only the greens are kept, behind a single line-parity mux.
  // The last-word flag is taken against the width of the arrival cycle.
  reg fill_valid_q;
  reg fill_last_q;
  reg [ANT_Y_W-1:0] fill_line_q;
  reg [ANT_BAND_ADDR_W-1:0] fill_word_q;
  reg [ANT_ME_GREENS*ANT_CPIX_W-1:0] fill_greens_q;
  wire [ANT_ME_GREENS*ANT_CPIX_W-1:0] fill_greens;

  // Even lines hold green at odd pixels, odd lines at even pixels.
  genvar green_index;
  generate
    for (green_index = 0; green_index < ANT_ME_GREENS; green_index = green_index + 1) begin : g_fill
      assign fill_greens[green_index*ANT_CPIX_W+:ANT_CPIX_W] = ref_fill_line[0]
          ? ref_fill_data[(2*green_index)*ANT_CPIX_W+:ANT_CPIX_W]
          : ref_fill_data[(2*green_index+1)*ANT_CPIX_W+:ANT_CPIX_W];
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_valid_q <= 1'b0;
    end else begin
      fill_valid_q <= ref_fill_valid;
    end
  end

  always @(posedge clk) begin
    if (ref_fill_valid) begin
      fill_last_q <= (ref_fill_word == in_width_q[ANT_X_W-1:4] - 1'b1);
      fill_line_q <= ref_fill_line;
      fill_word_q <= ref_fill_word;
      fill_greens_q <= fill_greens;
    end
  end

  // REFERENCE BINNING
  wire fill_take;
  wire fill_stop;
  wire ref_out_valid;
  wire [ANT_ME_BCOL_W-1:0] ref_out_row;
  wire [ANT_ME_TILE_W-1:0] ref_out_word;
  wire ref_out_last;
  wire [ANT_ME_BWORD_W-1:0] ref_out_data;

  assign fill_take = fill_valid_q && (fill_word_q != ANT_ME_FILL_STOP);
  assign fill_stop = fill_valid_q && (fill_word_q == ANT_ME_FILL_STOP);

  ant_me_bin u_ref_bin (
      .clk          (clk),
      .rst_n        (rst_n),
      .bin_in_valid (fill_take),
      .bin_in_line  (fill_line_q),
      .bin_in_word  (fill_word_q),
      .bin_in_last  (fill_last_q),
      .bin_in_green (fill_greens_q),
      .bin_out_valid(ref_out_valid),
      .bin_out_row  (ref_out_row),
      .bin_out_word (ref_out_word),
      .bin_out_last (ref_out_last),
      .bin_out_data (ref_out_data)
  );

  // REFERENCE ROWS RECEIVED
  // Cleared when the reference unit's next decision is taken. That decision follows the last
  // fill beat of the frame before, so every beat counted after it is the new frame's, and it
  // comes before the new frame's fill starts and before its first tile row can be searched.
  // The stop beat goes through as many stages as the binning, so the rows binned before it
  // are counted when the stop is seen.
  reg [ANT_ME_BCOL_W:0] ref_rows_q;
  reg [ANT_ME_BIN_STAGES-1:0] fill_stop_q;
  reg fill_stopped_q;
  wire row_done;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_stop_q <= {ANT_ME_BIN_STAGES{1'b0}};
    end else begin
      fill_stop_q <= {fill_stop_q[ANT_ME_BIN_STAGES-2:0], fill_stop};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_rows_q     <= {(ANT_ME_BCOL_W + 1) {1'b0}};
      fill_stopped_q <= 1'b0;
    end else if (dec_fire) begin
      ref_rows_q     <= {(ANT_ME_BCOL_W + 1) {1'b0}};
      fill_stopped_q <= 1'b0;
    end else begin
      if (ref_out_valid && ref_out_last) begin
        ref_rows_q <= {1'b0, ref_out_row} + 1'b1;
      end
      if (fill_stop_q[ANT_ME_BIN_STAGES-1]) begin
        fill_stopped_q <= 1'b1;
      end
    end
  end

  // PENDING TILE ROW
  // The tile row's lines stay in the delay line until its vectors are
  // ready, so at most one row waits here.
  reg pend_q;
  reg [ANT_ME_TILE_W-1:0] pend_ty_q;
  reg pend_first_q;
  reg pend_me_en_q;
  reg [ANT_X_W-1:2] pend_width_q;
  reg [ANT_Y_W-1:0] pend_height_q;
  reg [ANT_CFG_ME_ZERO_W-1:0] pend_zero_coarse_q;
  reg [ANT_CFG_ME_ZERO_W-1:0] pend_zero_refine_q;
  reg [ANT_CFG_ZSH_W-1:0] pend_zero_shift_q;
  wire row_in;
  wire search_start;

  assign row_in = cur_out_valid && cur_out_last && (cur_out_row[1:0] == 2'd3);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_q <= 1'b0;
    end else if (row_in) begin
      pend_q <= 1'b1;
    end else if (search_start) begin
      pend_q <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (row_in) begin
      pend_ty_q          <= cur_out_row[ANT_ME_BCOL_W-1:2];
      pend_first_q       <= (cur_out_row[ANT_ME_BCOL_W-1:2] == {ANT_ME_TILE_W{1'b0}});
      pend_me_en_q       <= in_me_en_q;
      pend_width_q       <= in_width_q;
      pend_height_q      <= in_height_q;
      pend_zero_coarse_q <= in_zero_coarse_q;
      pend_zero_refine_q <= in_zero_refine_q;
      pend_zero_shift_q  <= in_zero_shift_q;
    end
  end

  // ROW SEQUENCING
  reg busy_q;
  reg row_parity_q;
  reg use_ref_q;
  reg pend_dec_q;
  reg row_zero_q;
  wire dec_ok;
  wire run;
  wire [ANT_ME_BCOL_W:0] rows_needed;
  wire [ANT_ME_BCOL_W:0] rows_limit;
  wire ref_complete;
  wire zero_row;
  wire vec_valid;
  wire [ANT_ME_TILE_W-1:0] vec_tile;
  wire [ANT_MV_W-1:0] vec_mvx;
  wire [ANT_MV_W-1:0] vec_mvy;
  wire vec_last;

  // A frame's decision is taken with its first tile row and kept for the others.
  assign dec_ok = !pend_first_q || pend_dec_q;
  assign search_dec_take = pend_q && pend_first_q && !pend_dec_q && dec_held && !dec_searched;
  assign run = use_ref_q && pend_me_en_q;
  assign rows_needed = {1'b0, pend_ty_q, 2'b00} + 11'd8;
  assign rows_limit = {1'b0, pend_height_q[ANT_Y_W-1:2]};
  assign ref_complete = ref_rows_q >= ((rows_needed < rows_limit) ? rows_needed : rows_limit);
  assign search_start = pend_q && !busy_q && dec_ok && (!run || ref_complete || fill_stopped_q);
  assign zero_row = !run || !ref_complete;
  assign row_done = (busy_q && !row_zero_q && vec_valid && vec_last) || (busy_q && row_zero_q);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q       <= 1'b0;
      use_ref_q    <= 1'b0;
      pend_dec_q   <= 1'b0;
      row_zero_q   <= 1'b0;
      row_parity_q <= 1'b0;
    end else if (search_dec_take) begin
      use_ref_q  <= dec_use_ref;
      pend_dec_q <= 1'b1;
    end else if (search_start) begin
      busy_q       <= 1'b1;
      pend_dec_q   <= 1'b0;
      row_zero_q   <= zero_row;
      row_parity_q <= pend_ty_q[0];
    end else if (row_done) begin
      busy_q <= 1'b0;
    end
  end

  // VECTOR READINESS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vec_ready <= 2'b00;
      vec_zero  <= 2'b00;
    end else begin
      for (i = 0; i < 2; i = i + 1) begin
        if (row_done && (row_parity_q == i[0])) begin
          vec_ready[i] <= 1'b1;
          vec_zero[i]  <= row_zero_q;
        end else if (out_row_end && (out_row_parity == i[0])) begin
          vec_ready[i] <= 1'b0;
        end
      end
    end
  end

  // COARSE SEARCH
  wire crs_start;
  wire crs_busy;
  wire co_take;
  wire co_valid;
  wire [ANT_ME_TILE_W-1:0] co_tile;
  wire [ANT_MV_W-1:0] co_cx;
  wire [ANT_MV_W-1:0] co_cy;
  wire co_last;
  wire [ANT_ME_BROW_W-1:0] crs_fill_bank_unused;
  wire crs_fill_hit;

  assign crs_start = search_start && !zero_row;

  ant_me_coarse u_coarse (
      .clk            (clk),
      .rst_n          (rst_n),
      .cw_valid       (cur_out_valid),
      .cw_row         (cur_out_row[1:0]),
      .cw_word        (cur_out_word),
      .cw_data        (cur_out_data),
      .rw_valid       (ref_out_valid),
      .rw_bank        (ref_out_row[ANT_ME_BROW_W-1:0]),
      .rw_word        (ref_out_word),
      .rw_data        (ref_out_data),
      .crs_start      (crs_start),
      .crs_ty         (pend_ty_q),
      .crs_tiles      (pend_width_q[ANT_X_W-1:4]),
      .crs_wb         (pend_width_q[ANT_X_W-1:2]),
      .crs_hb         (pend_height_q[ANT_Y_W-1:2]),
      .crs_zero_margin(pend_zero_coarse_q),
      .crs_zero_shift (pend_zero_shift_q),
      .crs_busy       (crs_busy),
      .crs_fill_bank  (crs_fill_bank_unused),
      .crs_fill_hit   (crs_fill_hit),
      .co_take        (co_take),
      .co_valid       (co_valid),
      .co_tile        (co_tile),
      .co_cx          (co_cx),
      .co_cy          (co_cy),
      .co_last        (co_last)
  );

  // REFINE
  ant_me_refine u_refine (
      .clk             (clk),
      .rst_n           (rst_n),
      .rf_row_start    (crs_start),
      .rf_ty           (pend_ty_q),
      .rf_height       (pend_height_q),
      .rf_zero_margin  (pend_zero_refine_q),
      .rf_zero_shift   (pend_zero_shift_q),
      .co_valid        (co_valid),
      .co_tile         (co_tile),
      .co_cx           (co_cx),
      .co_cy           (co_cy),
      .co_last         (co_last),
      .co_take         (co_take),
      .dl_req          (dl_req),
      .dl_word         (dl_word),
      .dl_group        (dl_group),
      .dl_grant        (dl_grant),
      .dl_rdata        (dl_rdata),
      .me_rf_req_valid (me_rf_req_valid),
      .me_rf_req_line0 (me_rf_req_line0),
      .me_rf_req_line1 (me_rf_req_line1),
      .me_rf_req_x     (me_rf_req_x),
      .ref_rf_req_ready(ref_rf_req_ready),
      .ref_rf_rsp_valid(ref_rf_rsp_valid),
      .ref_rf_rsp_data0(ref_rf_rsp_data0),
      .ref_rf_rsp_data1(ref_rf_rsp_data1),
      .vec_valid       (vec_valid),
      .vec_tile        (vec_tile),
      .vec_mvx         (vec_mvx),
      .vec_mvy         (vec_mvy),
      .vec_last        (vec_last)
  );

  // VECTOR TABLE
  // Tiles 2k and 2k+1 of one row parity share the word at {k, parity}, which makes one RAM
  // large enough for macros. The RAM has no write mask, so the even tile waits in vec_hold_q
  // for its partner or for the row's end.
  reg [ANT_ME_VEC_W-1:0] vec_hold_q;
  reg vec_pend_q;
  reg [ANT_ME_VEC_ADDR_W-1:0] vec_pend_addr_q;
  reg [2*ANT_ME_VEC_W-1:0] vec_pend_word_q;
  wire vec_pair_done;
  wire vec_pend_fire;
  wire [ANT_ME_VEC_ADDR_W-1:0] vec_rd_word;
  wire [2*ANT_ME_VEC_W-1:0] vec_ram_rdata;

  assign vec_pair_done = vec_valid && (vec_tile[0] || vec_last);
  assign vec_rd_word = {vec_rd_addr[ANT_ME_TILE_W-1:1], vec_rd_row};

  always @(posedge clk) begin
    if (vec_valid && !vec_tile[0]) begin
      vec_hold_q <= {vec_mvy, vec_mvx};
    end
  end

  // A tile's refine takes at least ten request cycles and a word waits at most three cycles
  // for its turn, so one pending word is enough. The upper half of a lone last tile is never read.
  assign vec_pend_fire = vec_pend_q && vec_wr_turn;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vec_pend_q <= 1'b0;
    end else if (vec_pair_done) begin
      vec_pend_q <= 1'b1;
    end else if (vec_pend_fire) begin
      vec_pend_q <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (vec_pair_done) begin
      vec_pend_addr_q <= {vec_tile[ANT_ME_TILE_W-1:1], row_parity_q};
      vec_pend_word_q <= {vec_mvy, vec_mvx, vec_tile[0] ? vec_hold_q : {vec_mvy, vec_mvx}};
    end
  end

  // Writes use the delay line's write turn, in which the read side never issues, so a read and
  // a write never meet on the port.
  ant_ram_sp #(
      .DEPTH (ANT_ME_VEC_DEPTH),
      .WIDTH (2 * ANT_ME_VEC_W),
      .ADDR_W(ANT_ME_VEC_ADDR_W)
  ) u_vec_ram (
      .clk      (clk),
      .ram_en   (vec_pend_fire || vec_rd_en),
      .ram_we   (vec_pend_fire),
      .ram_addr (vec_pend_fire ? vec_pend_addr_q : vec_rd_word),
      .ram_wdata(vec_pend_word_q),
      .ram_rdata(vec_ram_rdata)
  );

  // READ BYPASS
  // Read data leaves the RAM one cycle after vec_rd_en. A row can be read as soon as its last
  // vector is in, before that word has had its write turn, so a read of the pending word takes
  // the register's copy instead. The held even tile needs no bypass, because a row is never
  // read before its last vector.
  reg vec_fwd_s1;
  reg vec_half_s1;
  reg [ANT_ME_VEC_W-1:0] vec_fwd_data_s1;

  always @(posedge clk) begin
    if (vec_rd_en) begin
      vec_fwd_s1      <= vec_pend_q && (vec_pend_addr_q == vec_rd_word);
      vec_half_s1     <= vec_rd_addr[0];
      vec_fwd_data_s1 <= vec_rd_addr[0] ? vec_pend_word_q[ANT_ME_VEC_W+:ANT_ME_VEC_W]
          : vec_pend_word_q[0+:ANT_ME_VEC_W];
    end
  end

  assign vec_rdata = vec_fwd_s1 ? vec_fwd_data_s1
      : vec_half_s1 ? vec_ram_rdata[ANT_ME_VEC_W+:ANT_ME_VEC_W] : vec_ram_rdata[0+:ANT_ME_VEC_W];

  // UNUSED BITS
  /* verilator lint_off UNUSEDSIGNAL */
  // Bank and hit feed the checker, and the coarse busy flag follows the row.
  // The upper compander lanes are tied off.
  wire unused_bits = |crs_fill_bank_unused || crs_fill_hit || crs_busy
      || |in_codes[ANT_CDATA_W-1:2*ANT_CPIX_W];
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
