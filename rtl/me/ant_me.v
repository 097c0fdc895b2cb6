// Tile motion estimator: one-tile-row delay line, binned coarse search and full-resolution refine.
module ant_me (
    clk,
    rst_n,
    csr_cfg_bank0,
    csr_cfg_bank1,
    mrg_pix_valid,
    mrg_pix_data,
    mrg_pix_sb,
    me_pix_ready,
    ref_dec_valid,
    ref_dec_use_ref,
    me_dec_ready,
    ref_fill_valid,
    ref_fill_line,
    ref_fill_word,
    ref_fill_data,
    me_rf_req_valid,
    me_rf_req_line0,
    me_rf_req_line1,
    me_rf_req_x,
    ref_rf_req_ready,
    ref_rf_rsp_valid,
    ref_rf_rsp_data0,
    ref_rf_rsp_data1,
    me_out_valid,
    me_out_row0,
    me_out_row2,
    me_out_sb,
    me_out_mev,
    tnr_pix_ready
);

  /* verilator lint_off UNUSEDPARAM */
  // The shared include files define many names this unit does not use.
  `include "ant_params.vh"
  `include "ant_sideband.vh"
  `include "ant_regs.vh"
  `include "ant_me_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;

  // CONFIGURATION
  /* verilator lint_off UNUSEDSIGNAL */
  // The search reads ME_EN, W and H only.
  input wire [ANT_CFG_W-1:0] csr_cfg_bank0;
  input wire [ANT_CFG_W-1:0] csr_cfg_bank1;
  /* verilator lint_on UNUSEDSIGNAL */

  // MERGED STREAM IN
  input wire mrg_pix_valid;
  input wire [ANT_MDATA_W-1:0] mrg_pix_data;
  input wire [ANT_SB_W-1:0] mrg_pix_sb;
  output wire me_pix_ready;

  // REFERENCE DECISION
  input wire ref_dec_valid;
  input wire ref_dec_use_ref;
  output wire me_dec_ready;

  // REFERENCE FILL AND REFINE
  input wire ref_fill_valid;
  input wire [ANT_Y_W-1:0] ref_fill_line;
  input wire [ANT_BAND_ADDR_W-1:0] ref_fill_word;
  input wire [ANT_AXI_DATA_W-1:0] ref_fill_data;
  output wire me_rf_req_valid;
  output wire [ANT_Y_W-1:0] me_rf_req_line0;
  output wire [ANT_Y_W-1:0] me_rf_req_line1;
  output wire [ANT_X_W:0] me_rf_req_x;
  input wire ref_rf_req_ready;
  input wire ref_rf_rsp_valid;
  input wire [48*ANT_CPIX_W-1:0] ref_rf_rsp_data0;
  input wire [48*ANT_CPIX_W-1:0] ref_rf_rsp_data1;

  // DELAYED STREAM OUT
  output wire me_out_valid;
  output wire [ANT_MDATA_W-1:0] me_out_row0;
  output wire [ANT_MDATA_W-1:0] me_out_row2;
  output wire [ANT_SB_W-1:0] me_out_sb;
  output wire [ANT_MEV_W-1:0] me_out_mev;
  input wire tnr_pix_ready;

  // RUN FLAG
  reg run_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q <= 1'b0;
    end else begin
      run_q <= 1'b1;
    end
  end

  // BANK TURNS
  reg [1:0] phase_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q <= 2'd0;
    end else begin
      phase_q <= phase_q + 2'd1;
    end
  end

  // SEARCH SIGNALS
  wire [ANT_ME_VEC_W-1:0] vec_rdata;
  wire [1:0] vec_ready_q;
  wire [1:0] vec_zero_q;
  wire dl_req;
  wire [ANT_ME_TILE_W-1:0] dl_word;
  wire [1:0] dl_group;
  wire dl_grant;

  // INPUT ACCEPT
  wire in_fire;
  wire in_sol;
  wire in_eol;
  wire in_word_done;
  reg [1:0] wr_beat_q;
  reg [ANT_ME_ADDR_W-1:0] wr_word_q;
  reg [ANT_ME_BANK_W-1:0] wr_bank_q;
  reg [ANT_ME_AHEAD_W-1:0] wr_ahead_q;
  reg [ANT_ME_ADDR_W-1:0] iss_word_q;
  wire wr_gate;

  // Line y+16 may enter line y's bank word by word, behind the row0 read of
  // that word, so the writer never waits for a whole line to leave.
  // A line shorter than the one being read can end this way, and the writer
  // then waits one line further ahead.
  assign wr_gate = (wr_ahead_q < ANT_ME_WRITE_AHEAD[ANT_ME_AHEAD_W-1:0])
      || ((wr_ahead_q == ANT_ME_WRITE_AHEAD[ANT_ME_AHEAD_W-1:0]) && (wr_word_q < iss_word_q));
  assign me_pix_ready = run_q && wr_gate;
  assign in_fire = mrg_pix_valid && me_pix_ready;
  assign in_sol = mrg_pix_sb[ANT_SB_SOL];
  assign in_eol = mrg_pix_sb[ANT_SB_EOL];
  assign in_word_done = in_fire && ((wr_beat_q == 2'd3) || in_eol);

  // WORD ASSEMBLY
  reg  [  ANT_MDATA_W-1:0] asm_q    [0:2];
  wire [ANT_ME_WORD_W-1:0] asm_word;

  always @(posedge clk) begin
    if (in_fire && (wr_beat_q != 2'd3)) begin
      asm_q[wr_beat_q] <= mrg_pix_data;
    end
  end

  assign asm_word = {mrg_pix_data, asm_q[2], asm_q[1], asm_q[0]};

  // WRITER POSITION
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_beat_q <= 2'd0;
      wr_word_q <= {ANT_ME_ADDR_W{1'b0}};
      wr_bank_q <= {ANT_ME_BANK_W{1'b0}};
    end else if (in_fire) begin
      if (in_eol) begin
        wr_beat_q <= 2'd0;
        wr_word_q <= {ANT_ME_ADDR_W{1'b0}};
        wr_bank_q <= wr_bank_q + 1'b1;
      end else begin
        wr_beat_q <= wr_beat_q + 2'd1;
        if (wr_beat_q == 2'd3) begin
          wr_word_q <= wr_word_q + 1'b1;
        end
      end
    end
  end

  // PENDING WRITE
  // A word waits at most three cycles for its turn, and the next word needs
  // four beats, so one register is enough.
  reg pend_valid_q;
  reg pend_eol_q;
  reg [ANT_ME_BANK_W-1:0] pend_bank_q;
  reg [ANT_ME_ADDR_W-1:0] pend_addr_q;
  reg [ANT_ME_WORD_W-1:0] pend_word_q;
  wire pend_fire;

  assign pend_fire = pend_valid_q && (phase_q == ANT_ME_WRITE_PHASE);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_valid_q <= 1'b0;
      pend_eol_q   <= 1'b0;
    end else if (in_word_done) begin
      pend_valid_q <= 1'b1;
      pend_eol_q   <= in_eol;
    end else if (pend_fire) begin
      pend_valid_q <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (in_word_done) begin
      pend_bank_q <= wr_bank_q;
      pend_addr_q <= wr_word_q;
      pend_word_q <= asm_word;
    end
  end

  // LINE RECORDS
  // Kept per bank. The record of line y+16 replaces line y's only after the
  // read side has issued line y's first word and latched its record.
  reg [ANT_SB_W-1:0] line_sb_q[0:ANT_ME_LINES-1];
  reg [ANT_ME_ADDR_W-1:0] line_last_word_q[0:ANT_ME_LINES-1];

  always @(posedge clk) begin
    if (in_fire && in_sol) begin
      line_sb_q[wr_bank_q] <= mrg_pix_sb;
    end
    if (in_fire && in_eol) begin
      line_sb_q[wr_bank_q][ANT_SB_EOF] <= mrg_pix_sb[ANT_SB_EOF];
      line_sb_q[wr_bank_q][ANT_SB_FAULT] <= mrg_pix_sb[ANT_SB_FAULT];
      line_last_word_q[wr_bank_q] <= wr_word_q;
    end
  end

  // LINE COUNTS
  reg [ANT_ME_AHEAD_W-1:0] done_ahead_q;
  wire iss_fire;
  wire iss_line_end;
  wire line_written;

  assign line_written = pend_fire && pend_eol_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ahead_q   <= {ANT_ME_AHEAD_W{1'b0}};
      done_ahead_q <= {ANT_ME_AHEAD_W{1'b0}};
    end else begin
      wr_ahead_q <= wr_ahead_q + {{(ANT_ME_AHEAD_W - 1) {1'b0}}, in_fire && in_eol}
          - {{(ANT_ME_AHEAD_W - 1) {1'b0}}, iss_line_end};
      done_ahead_q <= done_ahead_q + {{(ANT_ME_AHEAD_W - 1) {1'b0}}, line_written}
          - {{(ANT_ME_AHEAD_W - 1) {1'b0}}, iss_line_end};
    end
  end

  // READ SIDE, LINE READINESS
  reg [ANT_ME_BANK_W-1:0] iss_bank_q;
  wire [ANT_ME_BANK_W-1:0] bank_next;
  wire [ANT_ME_BANK_W-1:0] bank_below;
  wire [ANT_SB_W-1:0] sb_cur;
  wire cur_last;
  wire next_last;
  wire line_ready;
  wire below_exists;

  assign bank_next = iss_bank_q + 4'd1;
  assign bank_below = iss_bank_q + 4'd2;
  assign sb_cur = line_sb_q[iss_bank_q];
  assign cur_last = sb_cur[ANT_SB_EOF];
  assign next_last = line_sb_q[bank_next][ANT_SB_EOF];
  assign line_ready = (done_ahead_q >= 5'd3) || ((done_ahead_q >= 5'd1) && cur_last)
      || ((done_ahead_q >= 5'd2) && next_last);
  assign below_exists = !cur_last && !next_last;

  // REFERENCE DECISION
  // One decision is held at a time and used by the first line of the next
  // frame to leave, so decisions pair with frames in order.
  reg  dec_held_q;
  reg  dec_use_ref_q;
  reg  dec_searched_q;
  wire dec_fire;
  wire dec_take;
  wire search_dec_take;

  assign me_dec_ready = run_q && !dec_held_q;
  assign dec_fire = ref_dec_valid && me_dec_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dec_held_q     <= 1'b0;
      dec_use_ref_q  <= 1'b0;
      dec_searched_q <= 1'b0;
    end else if (dec_fire) begin
      dec_held_q     <= 1'b1;
      dec_use_ref_q  <= ref_dec_use_ref;
      dec_searched_q <= 1'b0;
    end else begin
      if (dec_take) begin
        dec_held_q     <= 1'b0;
        dec_searched_q <= 1'b0;
      end else if (search_dec_take) begin
        dec_searched_q <= 1'b1;
      end
    end
  end

  // READ SIDE, ISSUE
  reg [ANT_SB_W-1:0] iss_sb_q;
  reg [ANT_ME_ADDR_W-1:0] iss_last_word_q;
  reg iss_below_q;
  reg iss_use_ref_q;
  reg s1_valid_q;
  reg [ANT_ME_QUEUE_PTR_W:0] queue_count_q;
  wire iss_first;
  wire iss_sof;
  wire [ANT_SB_W-1:0] iss_sb;
  wire [ANT_ME_ADDR_W-1:0] iss_last_word;
  wire iss_below;
  wire iss_use_ref;
  wire queue_room;

  assign iss_first = (iss_word_q == {ANT_ME_ADDR_W{1'b0}});
  assign iss_sof = iss_first && sb_cur[ANT_SB_SOF];
  assign iss_sb = iss_first ? sb_cur : iss_sb_q;
  assign iss_last_word = iss_first ? line_last_word_q[iss_bank_q] : iss_last_word_q;
  assign iss_below = iss_first ? below_exists : iss_below_q;
  assign iss_use_ref = iss_sof ? dec_use_ref_q : iss_use_ref_q;
  assign queue_room = ({1'b0, queue_count_q} + {1'b0, s1_valid_q})
      < ANT_ME_QUEUE_DEPTH[ANT_ME_QUEUE_PTR_W+1:0];

  // Reads take the three turns the input writes leave free.
  assign iss_fire = run_q && (phase_q != ANT_ME_WRITE_PHASE) && queue_room && !dl_grant
      && (!iss_first || (line_ready && vec_ready_q[sb_cur[ANT_SB_LINE_LSB+4]]))
      && (!iss_sof || dec_held_q);
  assign iss_line_end = iss_fire && (iss_word_q == iss_last_word);
  assign dec_take = iss_fire && iss_sof;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      iss_bank_q    <= {ANT_ME_BANK_W{1'b0}};
      iss_word_q    <= {ANT_ME_ADDR_W{1'b0}};
      iss_use_ref_q <= 1'b0;
    end else if (iss_fire) begin
      iss_use_ref_q <= iss_use_ref;
      if (iss_line_end) begin
        iss_bank_q <= bank_next;
        iss_word_q <= {ANT_ME_ADDR_W{1'b0}};
      end else begin
        iss_word_q <= iss_word_q + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (iss_fire && iss_first) begin
      iss_sb_q        <= sb_cur;
      iss_last_word_q <= line_last_word_q[iss_bank_q];
      iss_below_q     <= below_exists;
    end
  end

  // BANKS
  wire [ANT_ME_WORD_W-1:0] bank_rdata[0:ANT_ME_LINES-1];

  genvar bank_index;
  generate
    for (bank_index = 0; bank_index < ANT_ME_LINES; bank_index = bank_index + 1) begin : g_bank
      wire bank_wr;
      wire bank_rd;

      assign bank_wr = pend_fire && (pend_bank_q == bank_index);
      assign bank_rd = (iss_fire && ((iss_bank_q == bank_index)
          || (iss_below && (bank_below == bank_index))))
          || (dl_grant && (dl_group == bank_index[3:2]));

      ant_ram_sp #(
          .DEPTH (ANT_ME_DEPTH),
          .WIDTH (ANT_ME_WORD_W),
          .ADDR_W(ANT_ME_ADDR_W)
      ) u_ram (
          .clk      (clk),
          .ram_en   (bank_wr || bank_rd),
          .ram_we   (bank_wr),
          .ram_addr (bank_wr ? pend_addr_q : dl_grant ? dl_word : iss_word_q),
          .ram_wdata(pend_word_q),
          .ram_rdata(bank_rdata[bank_index])
      );
    end
  endgenerate

  // STAGE 1, READ DATA
  reg [ANT_ME_BANK_W-1:0] bank_cur_s1;
  reg [ANT_ME_BANK_W-1:0] bank_below_s1;
  reg below_s1;
  reg use_ref_s1;
  reg [ANT_SB_W-1:0] sb_s1;
  reg first_s1;
  reg last_s1;
  reg vec_zero_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= iss_fire;
    end
  end

  always @(posedge clk) begin
    if (iss_fire) begin
      bank_cur_s1   <= iss_bank_q;
      bank_below_s1 <= bank_below;
      below_s1      <= iss_below;
      use_ref_s1    <= iss_use_ref;
      sb_s1         <= iss_sb;
      first_s1      <= iss_first;
      last_s1       <= (iss_word_q == iss_last_word);
      vec_zero_s1   <= vec_zero_q[iss_sb[ANT_SB_LINE_LSB+4]];
    end
  end

  // OUTPUT QUEUE
  reg [ANT_ME_WORD_W-1:0] queue_row0_q[0:ANT_ME_QUEUE_DEPTH-1];
  reg [ANT_ME_WORD_W-1:0] queue_row2_q[0:ANT_ME_QUEUE_DEPTH-1];
  reg [ANT_SB_W-1:0] queue_sb_q[0:ANT_ME_QUEUE_DEPTH-1];
  reg queue_first_q[0:ANT_ME_QUEUE_DEPTH-1];
  reg queue_last_q[0:ANT_ME_QUEUE_DEPTH-1];
  reg queue_use_ref_q[0:ANT_ME_QUEUE_DEPTH-1];
  reg [ANT_ME_VEC_W-1:0] queue_vec_q[0:ANT_ME_QUEUE_DEPTH-1];
  reg [ANT_ME_QUEUE_PTR_W-1:0] queue_wr_q;
  reg [ANT_ME_QUEUE_PTR_W-1:0] queue_rd_q;
  reg [1:0] out_beat_q;
  wire out_fire;
  wire queue_pop;

  assign out_fire  = me_out_valid && tnr_pix_ready;
  assign queue_pop = out_fire && (out_beat_q == 2'd3);

  always @(posedge clk) begin
    if (s1_valid_q) begin
      queue_row0_q[queue_wr_q] <= bank_rdata[bank_cur_s1];
      queue_row2_q[queue_wr_q] <= below_s1 ? bank_rdata[bank_below_s1] : {ANT_ME_WORD_W{1'b0}};
      queue_sb_q[queue_wr_q] <= sb_s1;
      queue_first_q[queue_wr_q] <= first_s1;
      queue_last_q[queue_wr_q] <= last_s1;
      queue_use_ref_q[queue_wr_q] <= use_ref_s1;
      queue_vec_q[queue_wr_q] <= vec_zero_s1 ? {ANT_ME_VEC_W{1'b0}} : vec_rdata;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_wr_q    <= {ANT_ME_QUEUE_PTR_W{1'b0}};
      queue_rd_q    <= {ANT_ME_QUEUE_PTR_W{1'b0}};
      queue_count_q <= {(ANT_ME_QUEUE_PTR_W + 1) {1'b0}};
      out_beat_q    <= 2'd0;
    end else begin
      if (s1_valid_q) begin
        queue_wr_q <= queue_wr_q + 1'b1;
      end
      if (queue_pop) begin
        queue_rd_q <= queue_rd_q + 1'b1;
      end
      queue_count_q <= queue_count_q + {{ANT_ME_QUEUE_PTR_W{1'b0}}, s1_valid_q}
          - {{ANT_ME_QUEUE_PTR_W{1'b0}}, queue_pop};
      if (out_fire) begin
        out_beat_q <= out_beat_q + 2'd1;
      end
    end
  end

  // OUTPUT BEAT
  wire [ANT_ME_WORD_W-1:0] head_row0;
  wire [ANT_ME_WORD_W-1:0] head_row2;
  wire [ANT_SB_W-1:0] head_sb;
  wire out_sol;
  wire out_eol;

  assign head_row0 = queue_row0_q[queue_rd_q];
  assign head_row2 = queue_row2_q[queue_rd_q];
  assign head_sb = queue_sb_q[queue_rd_q];
  assign out_sol = queue_first_q[queue_rd_q] && (out_beat_q == 2'd0);
  assign out_eol = queue_last_q[queue_rd_q] && (out_beat_q == 2'd3);

  assign me_out_valid = (queue_count_q != {(ANT_ME_QUEUE_PTR_W + 1) {1'b0}});
  assign me_out_row0 = head_row0[out_beat_q*ANT_MDATA_W+:ANT_MDATA_W];
  assign me_out_row2 = head_row2[out_beat_q*ANT_MDATA_W+:ANT_MDATA_W];

  assign me_out_sb[ANT_SB_SOF] = head_sb[ANT_SB_SOF] && out_sol;
  assign me_out_sb[ANT_SB_SOL] = out_sol;
  assign me_out_sb[ANT_SB_EOL] = out_eol;
  assign me_out_sb[ANT_SB_EOF] = head_sb[ANT_SB_EOF] && out_eol;
  assign me_out_sb[ANT_SB_FAULT-1:ANT_SB_PAR] = head_sb[ANT_SB_FAULT-1:ANT_SB_PAR];
  assign me_out_sb[ANT_SB_FAULT] = head_sb[ANT_SB_FAULT] && out_eol;

  assign me_out_mev[ANT_MEV_USE_REF] = queue_use_ref_q[queue_rd_q];
  assign me_out_mev[ANT_MEV_W-1:ANT_MEV_MVX_LSB] = queue_vec_q[queue_rd_q];

  // SEARCH
  reg [1:0] dl_group_s1;
  wire [4*ANT_ME_WORD_W-1:0] dl_rdata;
  wire out_row_end;

  // Refine reads of the current tile take a read turn from the output.
  assign dl_grant = dl_req && !pend_fire;
  assign out_row_end = iss_line_end && (iss_sb[ANT_SB_LINE_LSB+:4] == 4'd15);

  always @(posedge clk) begin
    if (dl_grant) begin
      dl_group_s1 <= dl_group;
    end
  end

  assign dl_rdata = {
    bank_rdata[{dl_group_s1, 2'd3}],
    bank_rdata[{dl_group_s1, 2'd2}],
    bank_rdata[{dl_group_s1, 2'd1}],
    bank_rdata[{dl_group_s1, 2'd0}]
  };

  ant_me_search u_search (
      .clk             (clk),
      .rst_n           (rst_n),
      .csr_cfg_bank0   (csr_cfg_bank0),
      .csr_cfg_bank1   (csr_cfg_bank1),
      .in_fire         (in_fire),
      .in_data         (mrg_pix_data),
      .in_sb           (mrg_pix_sb),
      .in_beat         (wr_beat_q),
      .in_word         (wr_word_q),
      .ref_fill_valid  (ref_fill_valid),
      .ref_fill_line   (ref_fill_line),
      .ref_fill_word   (ref_fill_word),
      .ref_fill_data   (ref_fill_data),
      .dec_fire        (dec_fire),
      .dec_held        (dec_held_q),
      .dec_searched    (dec_searched_q),
      .dec_use_ref     (dec_use_ref_q),
      .search_dec_take (search_dec_take),
      .out_row_end     (out_row_end),
      .out_row_parity  (iss_sb[ANT_SB_LINE_LSB+4]),
      .vec_ready       (vec_ready_q),
      .vec_zero        (vec_zero_q),
      .vec_wr_turn     (phase_q == ANT_ME_WRITE_PHASE),
      .vec_rd_en       (iss_fire),
      .vec_rd_row      (iss_sb[ANT_SB_LINE_LSB+4]),
      .vec_rd_addr     (iss_word_q),
      .vec_rdata       (vec_rdata),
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
      .ref_rf_rsp_data1(ref_rf_rsp_data1)
  );

endmodule
