// Bound assertions for ant_me: handshakes, output geometry, delay-line ownership, decisions and vectors.
module ant_me_checker #(
    parameter int LINE_PERIOD = 4259  // cycles per line at 3840 x 2160, 60 fps
) (
    clk,
    rst_n,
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
    me_rf_req_valid,
    me_out_valid,
    me_out_row0,
    me_out_row2,
    me_out_sb,
    me_out_mev,
    tnr_pix_ready,
    phase_q,
    wr_ahead_q,
    done_ahead_q,
    pend_fire,
    pend_bank_q,
    pend_addr_q,
    iss_fire,
    iss_bank_q,
    bank_below,
    iss_below,
    line_ready,
    iss_word_q,
    queue_count_q,
    csr_cfg_bank0,
    csr_cfg_bank1,
    search_use_ref,
    search_me_en,
    search_busy,
    search_zero,
    search_row_done,
    search_in_me_en,
    search_in_height,
    search_ref_rows,
    search_fill_stopped,
    search_start,
    search_run,
    search_zero_row,
    search_ty,
    search_height,
    dec_held,
    dec_searched,
    dec_use_ref,
    fill_hit,
    vec_pair_done,
    vec_pend_q,
    vec_pend_fire,
    vec_pend_addr_q,
    vec_rd_en,
    vec_rd_row,
    vec_rd_word,
    row_parity_q
);

  // The shared include files define more names than the checker uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "ant_params.vh"
  `include "ant_sideband.vh"
  `include "ant_regs.vh"
  `include "ant_me_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input logic clk;
  input logic rst_n;
  input logic mrg_pix_valid;
  input logic [ANT_MDATA_W-1:0] mrg_pix_data;
  input logic [ANT_SB_W-1:0] mrg_pix_sb;
  input logic me_pix_ready;
  input logic ref_dec_valid;
  input logic ref_dec_use_ref;
  input logic me_dec_ready;
  input logic ref_fill_valid;
  input logic [ANT_Y_W-1:0] ref_fill_line;
  input logic [ANT_BAND_ADDR_W-1:0] ref_fill_word;
  input logic me_rf_req_valid;
  input logic me_out_valid;
  input logic [ANT_MDATA_W-1:0] me_out_row0;
  input logic [ANT_MDATA_W-1:0] me_out_row2;
  input logic [ANT_SB_W-1:0] me_out_sb;
  input logic [ANT_MEV_W-1:0] me_out_mev;
  input logic tnr_pix_ready;
  input logic [1:0] phase_q;
  input logic [ANT_ME_AHEAD_W-1:0] wr_ahead_q;
  input logic [ANT_ME_AHEAD_W-1:0] done_ahead_q;
  input logic pend_fire;
  input logic [ANT_ME_BANK_W-1:0] pend_bank_q;
  input logic [ANT_ME_ADDR_W-1:0] pend_addr_q;
  input logic iss_fire;
  input logic [ANT_ME_BANK_W-1:0] iss_bank_q;
  input logic [ANT_ME_BANK_W-1:0] bank_below;
  input logic iss_below;
  input logic line_ready;
  input logic [ANT_ME_ADDR_W-1:0] iss_word_q;
  input logic [ANT_ME_QUEUE_PTR_W:0] queue_count_q;
  input logic [ANT_CFG_W-1:0] csr_cfg_bank0;
  input logic [ANT_CFG_W-1:0] csr_cfg_bank1;
  input logic search_use_ref;
  input logic search_me_en;
  input logic search_busy;
  input logic search_zero;
  input logic search_row_done;
  input logic search_in_me_en;
  input logic [ANT_Y_W-1:0] search_in_height;
  input logic [ANT_ME_BCOL_W:0] search_ref_rows;
  input logic search_fill_stopped;
  input logic search_start;
  input logic search_run;
  input logic search_zero_row;
  input logic [ANT_ME_TILE_W-1:0] search_ty;
  input logic [ANT_Y_W-1:0] search_height;
  input logic dec_held;
  input logic dec_searched;
  input logic dec_use_ref;
  input logic fill_hit;
  input logic vec_pair_done;
  input logic vec_pend_q;
  input logic vec_pend_fire;
  input logic [ANT_ME_VEC_ADDR_W-1:0] vec_pend_addr_q;
  input logic vec_rd_en;
  input logic vec_rd_row;
  input logic [ANT_ME_VEC_ADDR_W-1:0] vec_rd_word;
  input logic row_parity_q;

  logic out_fire;
  logic dec_fire;

  assign out_fire = me_out_valid && tnr_pix_ready;
  assign dec_fire = ref_dec_valid && me_dec_ready;

  // RESET
  // Flops take their reset value only at a clock edge when the simulation
  // starts in reset, so the check starts one cycle into reset.
  /* verilator lint_off PROCASSINIT */
  /* verilator lint_off SYNCASYNCNET */
  logic reset_seen = 1'b0;

  always @(posedge clk) begin
    reset_seen <= !rst_n;
  end
  /* verilator lint_on SYNCASYNCNET */
  /* verilator lint_on PROCASSINIT */

  a_reset_quiet :
  assert property (@(posedge clk) !rst_n && reset_seen |->
      !me_pix_ready && !me_dec_ready && !me_out_valid && !me_rf_req_valid)
  else $error("ant_me: handshake active in reset");

  // HANDSHAKES
  a_in_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      mrg_pix_valid && !me_pix_ready |=>
        mrg_pix_valid && $stable(
      mrg_pix_data
  ) && $stable(
      mrg_pix_sb
  ))
  else $error("ant_me: input beat changed while stalled");

  a_dec_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      ref_dec_valid && !me_dec_ready |=> ref_dec_valid && $stable(
      ref_dec_use_ref
  ))
  else $error("ant_me: decision changed while stalled");

  a_out_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      me_out_valid && !tnr_pix_ready |=>
        me_out_valid && $stable(
      me_out_row0
  ) && $stable(
      me_out_row2
  ) && $stable(
      me_out_sb
  ) && $stable(
      me_out_mev
  ))
  else $error("ant_me: output beat changed while stalled");

  a_no_refine :
  assert property (@(posedge clk) disable iff (!rst_n)
      me_rf_req_valid |-> search_use_ref && search_me_en && search_busy && !search_zero)
  else $error("ant_me: refine request in a frame without a search");

  // OUTPUT GEOMETRY
  logic                out_in_line_q;
  logic                out_in_frame_q;
  logic [ANT_SB_W-1:0] out_line_sb_q;
  logic [ ANT_Y_W-1:0] out_last_line_q;
  logic [ANT_BEAT_W:0] out_beat_q;
  logic [ANT_BEAT_W:0] out_line_beats_q;
  logic                out_use_ref_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_in_line_q    <= 1'b0;
      out_in_frame_q   <= 1'b0;
      out_line_sb_q    <= '0;
      out_last_line_q  <= '0;
      out_beat_q       <= '0;
      out_line_beats_q <= '0;
      out_use_ref_q    <= 1'b0;
    end else if (out_fire) begin
      out_in_line_q <= !me_out_sb[ANT_SB_EOL];
      out_beat_q    <= me_out_sb[ANT_SB_EOL] ? '0 : out_beat_q + 1'b1;
      if (me_out_sb[ANT_SB_SOL]) begin
        out_line_sb_q <= me_out_sb;
      end
      if (me_out_sb[ANT_SB_SOF]) begin
        out_in_frame_q <= 1'b1;
        out_use_ref_q  <= me_out_mev[ANT_MEV_USE_REF];
      end
      if (me_out_sb[ANT_SB_EOF]) begin
        out_in_frame_q <= 1'b0;
      end
      if (me_out_sb[ANT_SB_EOL]) begin
        out_last_line_q <= me_out_sb[ANT_SB_LINE_LSB+:ANT_SB_LINE_W];
        if (out_line_sb_q[ANT_SB_SOF] || me_out_sb[ANT_SB_SOF]) begin
          out_line_beats_q <= out_beat_q + 1'b1;
        end
      end
    end
  end

  a_out_sol :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_fire |-> (me_out_sb[ANT_SB_SOL] == !out_in_line_q))
  else $error("ant_me: line start out of place");

  a_out_sof :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_fire && me_out_sb[ANT_SB_SOF] |->
        me_out_sb[ANT_SB_SOL] && !out_in_frame_q
        && (me_out_sb[ANT_SB_LINE_LSB+:ANT_SB_LINE_W] == '0))
  else $error("ant_me: frame start out of place");

  a_out_line_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_fire && me_out_sb[ANT_SB_SOL] && !me_out_sb[ANT_SB_SOF] |->
        out_in_frame_q
        && (me_out_sb[ANT_SB_LINE_LSB+:ANT_SB_LINE_W] == out_last_line_q + 1'b1))
  else $error("ant_me: line number out of order");

  a_out_eof :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_fire && me_out_sb[ANT_SB_EOF] |-> me_out_sb[ANT_SB_EOL])
  else $error("ant_me: frame end off a line end");

  a_out_fault :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_fire && me_out_sb[ANT_SB_FAULT] |-> me_out_sb[ANT_SB_EOL])
  else $error("ant_me: fault flag off a line end");

  a_out_line_const :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_fire && !me_out_sb[ANT_SB_SOL] |->
        me_out_sb[ANT_SB_FAULT-1:ANT_SB_PAR] == out_line_sb_q[ANT_SB_FAULT-1:ANT_SB_PAR])
  else $error("ant_me: line sideband changed within a line");

  a_out_line_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_fire && me_out_sb[ANT_SB_EOL] && !out_line_sb_q[ANT_SB_SOF]
      && !me_out_sb[ANT_SB_SOF] |-> (out_beat_q + 1'b1 == out_line_beats_q))
  else $error("ant_me: line length differs from the frame's first line");

  // VECTORS AND DECISIONS
  localparam logic signed [ANT_MV_W-1:0] MV_MIN = ANT_MV_W'(-ANT_MV_RANGE);
  localparam logic signed [ANT_MV_W-1:0] MV_MAX = ANT_MV_W'(ANT_MV_RANGE);
  logic signed [ANT_MV_W-1:0] out_mvx;
  logic signed [ANT_MV_W-1:0] out_mvy;

  assign out_mvx = me_out_mev[ANT_MEV_MVX_LSB+:ANT_MV_W];
  assign out_mvy = me_out_mev[ANT_MEV_MVY_LSB+:ANT_MV_W];

  a_vector_even :
  assert property (@(posedge clk) disable iff (!rst_n)
      me_out_valid |-> !out_mvx[0] && !out_mvy[0]
        && (out_mvx >= MV_MIN) && (out_mvx <= MV_MAX)
        && (out_mvy >= MV_MIN) && (out_mvy <= MV_MAX))
  else $error("ant_me: vector odd or outside +/-16");

  logic [ANT_MEV_W-1:ANT_MEV_MVX_LSB] out_vec_q;

  a_vector_const :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_fire && !me_out_sb[ANT_SB_SOL] && (out_beat_q[1:0] != 2'd0) |->
        (me_out_mev[ANT_MEV_W-1:ANT_MEV_MVX_LSB] == out_vec_q))
  else $error("ant_me: vector changed within a tile");

  // ME_EN of each frame as latched at its first input beat, in frame order.
  logic [1:0] me_en_fifo_q;
  logic [1:0] me_en_count_q;
  logic       out_me_en_q;
  logic       in_sof_fire;
  logic       in_me_en;

  assign in_sof_fire = mrg_pix_valid && me_pix_ready && mrg_pix_sb[ANT_SB_SOF];
  assign in_me_en = mrg_pix_sb[ANT_SB_PAR] ? csr_cfg_bank1[ANT_CFG_ME_EN_LSB]
      : csr_cfg_bank0[ANT_CFG_ME_EN_LSB];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      me_en_fifo_q  <= 2'b00;
      me_en_count_q <= 2'd0;
      out_me_en_q   <= 1'b0;
      out_vec_q     <= '0;
    end else begin
      if (out_fire) begin
        out_vec_q <= me_out_mev[ANT_MEV_W-1:ANT_MEV_MVX_LSB];
      end
      if (out_fire && me_out_sb[ANT_SB_SOF]) begin
        out_me_en_q <= me_en_fifo_q[0];
      end
      case ({
        in_sof_fire, out_fire && me_out_sb[ANT_SB_SOF]
      })
        2'b10: begin
          me_en_fifo_q[me_en_count_q[0]] <= in_me_en;
          me_en_count_q <= me_en_count_q + 2'd1;
        end
        2'b01: begin
          me_en_fifo_q  <= {1'b0, me_en_fifo_q[1]};
          me_en_count_q <= me_en_count_q - 2'd1;
        end
        2'b11: begin
          me_en_fifo_q <= (me_en_count_q == 2'd1) ? {1'b0, in_me_en} : {in_me_en, me_en_fifo_q[1]};
        end
        default: begin
        end
      endcase
    end
  end

  a_me_en_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      (me_en_count_q <= 2'd2) && (!(out_fire && me_out_sb[ANT_SB_SOF]) || (me_en_count_q != 2'd0)))
  else $error("ant_me: input and output frames out of step");

  a_zero_vector :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_fire && (!me_out_mev[ANT_MEV_USE_REF]
        || (me_out_sb[ANT_SB_SOF] ? !me_en_fifo_q[0] : !out_me_en_q)) |->
        (me_out_mev[ANT_MEV_W-1:ANT_MEV_MVX_LSB] == '0))
  else $error("ant_me: nonzero vector with a restarted reference or ME_EN = 0");

  // VECTOR TIMING
  // A tile row's vectors are due one line period after its last line has
  // arrived, when at that arrival the search could start at once: the
  // frame's decision is taken and the reference lines up to 16ty+31 (or
  // H-1) are binned, or the row needs no reference because the decision
  // restarted the reference, ME_EN is 0 or the fill has stopped. Rows that
  // wait for the decision or for reference lines are not timed.
  // Line 16ty+31 can only enter once row ty has its vectors, so one row at
  // a time is timed.
  logic                   row_arrival;
  logic                   arrival_first;
  logic [    ANT_Y_W-1:0] arrival_line;
  logic [ANT_ME_BCOL_W:0] arrival_rows;
  logic [ANT_ME_BCOL_W:0] height_rows;
  logic [ANT_ME_BCOL_W:0] rows_needed;
  logic                   arrival_use_ref;
  logic                   arrival_dec_ok;
  logic                   arrival_ref_ok;
  logic [           15:0] vec_wait_q;
  logic                   vec_timed_q;

  assign row_arrival = mrg_pix_valid && me_pix_ready && mrg_pix_sb[ANT_SB_EOL]
      && (mrg_pix_sb[ANT_SB_LINE_LSB+:4] == 4'hF);
  assign arrival_line = mrg_pix_sb[ANT_SB_LINE_LSB+:ANT_SB_LINE_W];
  assign arrival_first = (arrival_line[ANT_Y_W-1:4] == '0);
  assign arrival_rows = (ANT_ME_BCOL_W + 1)'(arrival_line[ANT_Y_W-1:4]) * 4 + 8;
  assign height_rows = (ANT_ME_BCOL_W + 1)'(search_in_height >> 2);
  assign rows_needed = (arrival_rows < height_rows) ? arrival_rows : height_rows;
  assign arrival_use_ref = arrival_first ? dec_use_ref : search_use_ref;
  assign arrival_dec_ok = !arrival_first || (dec_held && !dec_searched);
  assign arrival_ref_ok = !arrival_use_ref || !search_in_me_en || search_fill_stopped
      || (search_ref_rows >= rows_needed);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vec_wait_q  <= '0;
      vec_timed_q <= 1'b0;
    end else if (row_arrival) begin
      vec_wait_q  <= '0;
      vec_timed_q <= arrival_dec_ok && arrival_ref_ok;
    end else if (search_row_done) begin
      vec_timed_q <= 1'b0;
    end else if (vec_timed_q && (vec_wait_q != '1)) begin
      vec_wait_q <= vec_wait_q + 1'b1;
    end
  end

  a_vector_budget :
  assert property (@(posedge clk) disable iff (!rst_n)
      vec_timed_q |-> (vec_wait_q < 16'(LINE_PERIOD)))
  else $error("ant_me: tile row vectors later than one line period after its last line");

  a_one_row_timed :
  assert property (@(posedge clk) disable iff (!rst_n) row_arrival |-> !vec_timed_q)
  else $error("ant_me: tile row arrived before the previous row had its vectors");

  // Longest timed row, for the log
  logic [15:0] vec_wait_max_q;
  int unsigned vec_rows_timed_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vec_wait_max_q   <= '0;
      vec_rows_timed_q <= 0;
    end else if (vec_timed_q && search_row_done) begin
      vec_rows_timed_q <= vec_rows_timed_q + 1;
      if (vec_wait_q > vec_wait_max_q) vec_wait_max_q <= vec_wait_q;
    end
  end

  final begin
    if (vec_rows_timed_q != 0)
      $display("ant_me: %0d tile rows timed, longest %0d cycles from the last line to the vectors",
               vec_rows_timed_q, vec_wait_max_q + 1);
  end

  c_vector_budget :
  cover property (@(posedge clk) disable iff (!rst_n) vec_timed_q && search_row_done);

  a_fill_clear_of_search :
  assert property (@(posedge clk) disable iff (!rst_n) !fill_hit)
  else $error("ant_me: fill wrote a binned row the search reads");

  a_use_ref_const :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_fire && !me_out_sb[ANT_SB_SOF] && out_in_frame_q |->
        (me_out_mev[ANT_MEV_USE_REF] == out_use_ref_q))
  else $error("ant_me: use_ref changed within a frame");

  // Decisions taken minus frames started: one decision may wait for the next
  // frame while the current one still leaves.
  logic [1:0] dec_lead_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dec_lead_q <= 2'd0;
    end else begin
      dec_lead_q <= dec_lead_q + {1'b0, dec_fire} - {1'b0, out_fire && me_out_sb[ANT_SB_SOF]};
    end
  end

  a_dec_before_frame :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_fire && me_out_sb[ANT_SB_SOF] |-> (dec_lead_q != 2'd0))
  else $error("ant_me: frame left without its decision");

  a_dec_one_per_frame :
  assert property (@(posedge clk) disable iff (!rst_n) dec_lead_q <= 2'd2)
  else $error("ant_me: more than one decision per frame");

  // OWN FRAME'S FILL
  // Beats on the fill port since the last decision handshake. Decisions pair with frames in
  // order, so the fill's W and H are those of the oldest frame to enter without a decision at
  // the handshake, or of the next frame to enter when its own has not entered yet.
  logic signed [                2:0] in_ahead_q;
  logic        [        ANT_X_W-5:0] in_tiles_q;
  logic        [        ANT_Y_W-1:0] in_lines_q;
  logic        [        ANT_X_W-5:0] fill_tiles_q;
  logic        [        ANT_Y_W-1:0] fill_height_q;
  logic                              fill_tiles_known_q;
  logic                              fill_use_q;
  logic                              fill_any_q;
  logic        [        ANT_Y_W-1:0] fill_line_q;
  logic        [ANT_BAND_ADDR_W-1:0] fill_word_q;
  logic                              fill_stopped_q;
  logic                              fill_stop_beat;
  logic                              fill_data_beat;
  logic                              fill_line_end;
  logic        [        ANT_X_W-1:0] in_width;
  logic        [        ANT_Y_W-1:0] in_height;
  logic        [          ANT_Y_W:0] fill_lines;
  logic                              same_line_ok;
  logic                              next_line_ok;
  logic                              stop_line_ok;
  logic        [          ANT_Y_W:0] lines_needed;

  assign fill_stop_beat = ref_fill_valid && (ref_fill_word == ANT_ME_FILL_STOP);
  assign fill_data_beat = ref_fill_valid && (ref_fill_word != ANT_ME_FILL_STOP);
  assign in_width = mrg_pix_sb[ANT_SB_PAR] ? csr_cfg_bank1[ANT_CFG_WIDTH_LSB+:ANT_X_W]
      : csr_cfg_bank0[ANT_CFG_WIDTH_LSB+:ANT_X_W];
  assign in_height = mrg_pix_sb[ANT_SB_PAR] ? csr_cfg_bank1[ANT_CFG_HEIGHT_LSB+:ANT_Y_W]
      : csr_cfg_bank0[ANT_CFG_HEIGHT_LSB+:ANT_Y_W];
  assign fill_line_end = (fill_word_q == ANT_BAND_ADDR_W'(fill_tiles_q - 1'b1));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_ahead_q         <= '0;
      in_tiles_q         <= '0;
      in_lines_q         <= '0;
      fill_tiles_q       <= '0;
      fill_height_q      <= '0;
      fill_tiles_known_q <= 1'b0;
      fill_use_q         <= 1'b0;
      fill_any_q         <= 1'b0;
      fill_line_q        <= '0;
      fill_word_q        <= '0;
      fill_stopped_q     <= 1'b0;
    end else begin
      in_ahead_q <= in_ahead_q + 3'(in_sof_fire) - 3'(dec_fire);
      if (in_sof_fire) begin
        in_tiles_q <= in_width[ANT_X_W-1:4];
        in_lines_q <= in_height;
      end
      if (dec_fire) begin
        fill_tiles_q       <= (in_ahead_q > 0) ? in_tiles_q : in_width[ANT_X_W-1:4];
        fill_height_q      <= (in_ahead_q > 0) ? in_lines_q : in_height;
        fill_tiles_known_q <= (in_ahead_q > 0) || in_sof_fire;
        fill_use_q         <= ref_dec_use_ref;
        fill_any_q         <= 1'b0;
        fill_stopped_q     <= 1'b0;
      end else begin
        if (in_sof_fire && !fill_tiles_known_q) begin
          fill_tiles_q       <= in_width[ANT_X_W-1:4];
          fill_height_q      <= in_height;
          fill_tiles_known_q <= 1'b1;
        end
        if (fill_stop_beat) begin
          fill_stopped_q <= 1'b1;
        end
        if (fill_data_beat) begin
          fill_any_q  <= 1'b1;
          fill_line_q <= ref_fill_line;
          fill_word_q <= ref_fill_word;
        end
      end
    end
  end

  // Lines filled, the last one counted once its last word is in
  assign fill_lines = !fill_any_q ? '0
      : {1'b0, fill_line_q} + ((fill_tiles_known_q && fill_line_end) ? 1'b1 : 1'b0);

  // The next beat continues the line, or starts the next one after the line's last word. While
  // the fill's W is not known yet either is taken.
  assign same_line_ok = fill_any_q && (ref_fill_line == fill_line_q)
      && (ref_fill_word == fill_word_q + 1'b1) && !(fill_tiles_known_q && fill_line_end);
  assign next_line_ok = !fill_any_q ? (ref_fill_line == '0) && (ref_fill_word == '0)
      : (ref_fill_line == fill_line_q + 1'b1) && (ref_fill_word == '0)
        && (!fill_tiles_known_q || (fill_line_end && (ref_fill_line < fill_height_q)));
  assign stop_line_ok = ({1'b0, ref_fill_line} == fill_lines)
      || (fill_any_q && !fill_tiles_known_q && (ref_fill_line == fill_line_q + 1'b1));

  // Lines 0 to min(16ty+31, H-1) of the row being started
  logic [ANT_Y_W:0] row_lines;

  assign row_lines = (ANT_Y_W + 1)'(search_ty) * 16 + 32;
  assign lines_needed = (row_lines < {1'b0, search_height}) ? row_lines : {1'b0, search_height};

  a_search_own_fill :
  assert property (@(posedge clk) disable iff (!rst_n)
      search_start && search_run && !search_zero_row |-> fill_tiles_known_q
        && (fill_lines >= lines_needed))
  else $error("ant_me: tile row searched before its frame's fill delivered its reference lines");

  a_zero_own_stop :
  assert property (@(posedge clk) disable iff (!rst_n)
      search_start && search_run && search_zero_row |-> fill_stopped_q)
  else $error("ant_me: tile row given zero vectors without a stop beat of its frame's fill");

  a_zero_line_missing :
  assert property (@(posedge clk) disable iff (!rst_n)
      search_start && search_run && search_zero_row |-> (fill_lines < lines_needed))
  else $error("ant_me: tile row given zero vectors although its reference lines were delivered");

  // The count of reference rows is cleared by the decision handshake, which is right only when
  // each fill runs in order from line 0 after its frame's decision and ends, binned, before the
  // next one: no decision is offered while one is held, a fill has delivered its last line or
  // its stop beat at the next handshake, the binning pipeline (five cycles from the port) is
  // empty then, and the beats after it start again at line 0.
  a_dec_offer_free :
  assert property (@(posedge clk) disable iff (!rst_n) ref_dec_valid |-> me_dec_ready)
  else $error("ant_me: decision offered while the one before is held");

  a_fill_done_at_dec :
  assert property (@(posedge clk) disable iff (!rst_n)
      dec_fire && fill_use_q |-> fill_stopped_q
        || (fill_tiles_known_q && (fill_lines == {1'b0, fill_height_q})))
  else $error("ant_me: decision taken before the fill of the frame before ended");

  a_fill_use :
  assert property (@(posedge clk) disable iff (!rst_n) ref_fill_valid |-> fill_use_q)
  else $error("ant_me: fill beat in a frame without its reference");

  a_fill_before_dec :
  assert property (@(posedge clk) disable iff (!rst_n)
      ref_fill_valid |-> !dec_fire ##1 !dec_fire [* 4])
  else $error("ant_me: decision taken while a fill beat is binned");

  a_fill_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      fill_data_beat |-> !fill_stopped_q && (same_line_ok || next_line_ok))
  else $error("ant_me: fill beat out of order or after the frame's stop beat");

  a_fill_stop_line :
  assert property (@(posedge clk) disable iff (!rst_n)
      fill_stop_beat |-> !fill_stopped_q && stop_line_ok)
  else $error("ant_me: stop beat not at the first line not filled");

  // DELAY LINE OWNERSHIP
  a_ahead_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      (wr_ahead_q <= 5'd17) && (done_ahead_q <= wr_ahead_q))
  else $error("ant_me: line counts out of range");

  // Line y+16 shares line y's bank only behind the row0 read of each word.
  a_no_overwrite_row0 :
  assert property (@(posedge clk) disable iff (!rst_n)
      pend_fire && (pend_bank_q == iss_bank_q) && (done_ahead_q != '0) |->
        (pend_addr_q < iss_word_q))
  else $error("ant_me: row0 line overwritten before it was read");

  a_no_overwrite_row2 :
  assert property (@(posedge clk) disable iff (!rst_n)
      pend_fire && iss_below && (line_ready || (iss_word_q != '0)) |->
        (pend_bank_q != bank_below))
  else $error("ant_me: row2 line overwritten");

  // BANK TURNS
  a_turns :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(iss_fire && pend_fire) && (!pend_fire || (phase_q == ANT_ME_WRITE_PHASE)))
  else $error("ant_me: write and read on one cycle");

  a_queue_bound :
  assert property (@(posedge clk) disable iff (!rst_n) queue_count_q <= 2'(ANT_ME_QUEUE_DEPTH))
  else $error("ant_me: output queue overflow");

  // VECTOR RAM
  a_vec_pend_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      vec_pair_done && vec_pend_q |-> vec_pend_fire)
  else $error("ant_me: pending vector word replaced before it was written");

  // The delay line lets line 16ty+31 in only after tile row ty has left, so no vector is read
  // while a row is searched, and the read and the search never share a RAM word.
  a_vec_read_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(vec_rd_en && search_busy && !search_zero))
  else $error("ant_me: vector read while a tile row is searched");

  // Reads served from the pending word, for the log. Only narrow frames reach them.
  int unsigned vec_bypass_q;
  int unsigned vec_rd_busy_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vec_bypass_q  <= 0;
      vec_rd_busy_q <= 0;
    end else begin
      if (vec_rd_en && vec_pend_q && (vec_pend_addr_q == vec_rd_word)) begin
        vec_bypass_q <= vec_bypass_q + 1;
      end
      if (vec_rd_en && search_busy && !search_zero) begin
        vec_rd_busy_q <= vec_rd_busy_q + 1;
      end
    end
  end

  final begin
    if (vec_bypass_q != 0)
      $display("ant_me: %0d vector reads served from the pending word", vec_bypass_q);
    if (vec_rd_busy_q != 0)
      $display("ant_me: %0d vector reads while a tile row was searched", vec_rd_busy_q);
  end

endmodule

bind ant_me ant_me_checker u_me_checker (
    .clk                (clk),
    .rst_n              (rst_n),
    .mrg_pix_valid      (mrg_pix_valid),
    .mrg_pix_data       (mrg_pix_data),
    .mrg_pix_sb         (mrg_pix_sb),
    .me_pix_ready       (me_pix_ready),
    .ref_dec_valid      (ref_dec_valid),
    .ref_dec_use_ref    (ref_dec_use_ref),
    .me_dec_ready       (me_dec_ready),
    .ref_fill_valid     (ref_fill_valid),
    .ref_fill_line      (ref_fill_line),
    .ref_fill_word      (ref_fill_word),
    .me_rf_req_valid    (me_rf_req_valid),
    .me_out_valid       (me_out_valid),
    .me_out_row0        (me_out_row0),
    .me_out_row2        (me_out_row2),
    .me_out_sb          (me_out_sb),
    .me_out_mev         (me_out_mev),
    .tnr_pix_ready      (tnr_pix_ready),
    .phase_q            (phase_q),
    .wr_ahead_q         (wr_ahead_q),
    .done_ahead_q       (done_ahead_q),
    .pend_fire          (pend_fire),
    .pend_bank_q        (pend_bank_q),
    .pend_addr_q        (pend_addr_q),
    .iss_fire           (iss_fire),
    .iss_bank_q         (iss_bank_q),
    .bank_below         (bank_below),
    .iss_below          (iss_below),
    .line_ready         (line_ready),
    .iss_word_q         (iss_word_q),
    .queue_count_q      (queue_count_q),
    .csr_cfg_bank0      (csr_cfg_bank0),
    .csr_cfg_bank1      (csr_cfg_bank1),
    .search_use_ref     (u_search.use_ref_q),
    .search_me_en       (u_search.pend_me_en_q),
    .search_busy        (u_search.busy_q),
    .search_zero        (u_search.row_zero_q),
    .search_row_done    (u_search.row_done),
    .search_in_me_en    (u_search.in_me_en_q),
    .search_in_height   (u_search.in_height_q),
    .search_ref_rows    (u_search.ref_rows_q),
    .search_fill_stopped(u_search.fill_stopped_q),
    .search_start       (u_search.search_start),
    .search_run         (u_search.run),
    .search_zero_row    (u_search.zero_row),
    .search_ty          (u_search.pend_ty_q),
    .search_height      (u_search.pend_height_q),
    .dec_held           (dec_held_q),
    .dec_searched       (dec_searched_q),
    .dec_use_ref        (dec_use_ref_q),
    .fill_hit           (u_search.u_coarse.crs_fill_hit),
    .vec_pair_done      (u_search.vec_pair_done),
    .vec_pend_q         (u_search.vec_pend_q),
    .vec_pend_fire      (u_search.vec_pend_fire),
    .vec_pend_addr_q    (u_search.vec_pend_addr_q),
    .vec_rd_en          (u_search.vec_rd_en),
    .vec_rd_row         (u_search.vec_rd_row),
    .vec_rd_word        (u_search.vec_rd_word),
    .row_parity_q       (u_search.row_parity_q)
);
