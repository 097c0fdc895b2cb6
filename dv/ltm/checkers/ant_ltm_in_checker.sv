// Bound assertions for ant_ltm_in: handshakes, emitted geometry, credits, timeout and the buffer.
module ant_ltm_in_checker (
    input logic        clk,
    input logic        rst_n,
    input logic        s_axis_tvalid,
    input logic        s_axis_tready,
    input logic [ 7:0] s_axis_tuser,
    input logic        ltm_map_credit,
    input logic        ltm_in_valid,
    input logic [36:0] ltm_in_sb,
    input logic [79:0] ltm_in_pix_bot,
    input logic        ltm_in_open,
    input logic        ltm_in_frame_open,
    input logic [ 7:0] ltm_in_ev,
    input logic [ 1:0] state,
    input logic        live,
    input logic        generating,
    input logic        padding,
    input logic        dropping,
    input logic        timeout_due,
    input logic        odd_line,
    input logic        room,
    input logic [ 9:0] cfg_last_beat,
    input logic [11:0] cfg_last_line,
    input logic [11:0] last_line,
    input logic [23:0] fto,
    input logic [ 1:0] acc_use,
    input logic [ 1:0] read_use,
    input logic        push,
    input logic        queue_ready,
    input logic        pair_push,
    input logic        odd_push,
    input logic        readout_start,
    input logic        readout_busy,
    input logic        step
);

  /* verilator lint_off UNUSEDPARAM */
  `include "ant_ltm_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  wire                       take = s_axis_tvalid && s_axis_tready;
  wire                       sof = ltm_in_sb[LTM_SB_SOF];
  wire                       eof = ltm_in_sb[LTM_SB_EOF];
  wire                       sol = ltm_in_sb[LTM_SB_SOL];
  wire                       eol = ltm_in_sb[LTM_SB_EOL];
  wire                       kind = ltm_in_sb[LTM_SB_KIND];
  wire  [       LTM_Y_W-1:0] sb_line = ltm_in_sb[LTM_SB_LINE_LSB+:LTM_Y_W];
  wire  [LTM_BEAT_IDX_W-1:0] sb_beat = ltm_in_sb[LTM_SB_BEAT_LSB+:LTM_BEAT_IDX_W];

  // GEOMETRY OF THE FRAMES OPENED
  // At most three frames sit between their open and their last emitted beat.
  logic [               9:0] geo_beat_q                                                       [4];
  logic [              11:0] geo_line_q                                                       [4];
  logic [               1:0] geo_wr_q;
  logic [               1:0] geo_rd_q;
  logic [               2:0] geo_count_q;
  logic                      in_frame_q;
  logic [               9:0] last_beat_q;
  logic [              11:0] last_line_q;
  logic [               9:0] beat_q;
  logic [              11:0] line_q;

  wire                       frame_start = ltm_in_valid && !in_frame_q;
  wire  [               9:0] cur_last_beat = frame_start ? geo_beat_q[geo_rd_q] : last_beat_q;
  wire  [              11:0] cur_last_line = frame_start ? geo_line_q[geo_rd_q] : last_line_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      geo_wr_q    <= '0;
      geo_rd_q    <= '0;
      geo_count_q <= '0;
      in_frame_q  <= 1'b0;
      last_beat_q <= '0;
      last_line_q <= '0;
      beat_q      <= '0;
      line_q      <= '0;
    end else begin
      if (ltm_in_open) begin
        geo_beat_q[geo_wr_q] <= cfg_last_beat;
        geo_line_q[geo_wr_q] <= cfg_last_line;
        geo_wr_q <= geo_wr_q + 1'b1;
      end
      geo_count_q <= geo_count_q + 3'(ltm_in_open) - 3'(frame_start);
      if (frame_start) begin
        geo_rd_q    <= geo_rd_q + 1'b1;
        last_beat_q <= geo_beat_q[geo_rd_q];
        last_line_q <= geo_line_q[geo_rd_q];
      end
      if (ltm_in_valid) begin
        if (beat_q == cur_last_beat) begin
          beat_q <= '0;
          if (line_q == cur_last_line) begin
            line_q     <= '0;
            in_frame_q <= 1'b0;
          end else begin
            line_q     <= line_q + 1'b1;
            in_frame_q <= 1'b1;
          end
        end else begin
          beat_q     <= beat_q + 1'b1;
          in_frame_q <= 1'b1;
        end
      end
    end
  end

  // INPUT HANDSHAKE AND RESET
  a_ready_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> !s_axis_tready);
  a_ready_low_after_reset :
  assert property (@(posedge clk) rst_n && !$past(rst_n) |-> !s_axis_tready);
  a_no_take_before_live :
  assert property (@(posedge clk) disable iff (!rst_n) !live |-> !take);
  a_ready_outside_frame :
  assert property (@(posedge clk) disable iff (!rst_n)
      live && state != LTM_IN_OPEN |-> s_axis_tready);
  a_start_held_in_frame :
  assert property (@(posedge clk) disable iff (!rst_n)
      state == LTM_IN_OPEN && s_axis_tvalid && s_axis_tuser[0] |-> !s_axis_tready);
  a_frame_open_level :
  assert property (@(posedge clk) disable iff (!rst_n) ltm_in_frame_open == (state == LTM_IN_OPEN));
  a_open_takes_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      ltm_in_open |-> take && s_axis_tuser[0] && state != LTM_IN_OPEN);

  // READY LOW ONLY IN THE LISTED CASES
  wire start_held = state == LTM_IN_OPEN && s_axis_tvalid && s_axis_tuser[0];
  wire odd_wait = state == LTM_IN_OPEN && odd_line && !dropping && !room;
  wire repairing = padding || generating || timeout_due;

  a_ready_low_listed :
  assert property (@(posedge clk) disable iff (!rst_n)
      !s_axis_tready |-> !live || odd_wait || repairing || start_held);
  a_ready_while_dropping :
  assert property (@(posedge clk) disable iff (!rst_n)
      live && state == LTM_IN_OPEN && dropping && !repairing && !start_held |-> s_axis_tready);

  // CREDITS
  a_valid_has_credit :
  assert property (@(posedge clk) disable iff (!rst_n) ltm_in_valid |-> ltm_map_credit);

  // EMITTED GEOMETRY
  a_frame_opened :
  assert property (@(posedge clk) disable iff (!rst_n) frame_start |-> geo_count_q != 3'd0);
  a_sof :
  assert property (@(posedge clk) disable iff (!rst_n)
      ltm_in_valid |-> sof == (beat_q == 10'd0 && line_q == 12'd0));
  a_sol :
  assert property (@(posedge clk) disable iff (!rst_n) ltm_in_valid |-> sol == (beat_q == 10'd0));
  a_eol :
  assert property (@(posedge clk) disable iff (!rst_n)
      ltm_in_valid |-> eol == (beat_q == cur_last_beat));
  a_eof :
  assert property (@(posedge clk) disable iff (!rst_n)
      ltm_in_valid |-> eof == (beat_q == cur_last_beat && line_q == cur_last_line));
  a_line_number :
  assert property (@(posedge clk) disable iff (!rst_n) ltm_in_valid |-> sb_line == line_q);
  a_beat_number :
  assert property (@(posedge clk) disable iff (!rst_n) ltm_in_valid |-> sb_beat == beat_q);
  a_kind_alternates :
  assert property (@(posedge clk) disable iff (!rst_n)
      ltm_in_valid |-> kind == (line_q[0] ? LTM_KIND_ODD[0] : LTM_KIND_PAIR[0]));
  a_odd_bottom_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      ltm_in_valid && kind == LTM_KIND_ODD[0] |-> ltm_in_pix_bot == '0);
  a_fault_on_eof :
  assert property (@(posedge clk) disable iff (!rst_n)
      ltm_in_valid && ltm_in_sb[LTM_SB_FAULT] |-> eof);

  // PAIR BUFFER
  a_port_single_user :
  assert property (@(posedge clk) disable iff (!rst_n) (acc_use & read_use) == 2'b00);
  a_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> queue_ready);
  a_one_push :
  assert property (@(posedge clk) disable iff (!rst_n) !(pair_push && odd_push));
  a_readout_idle_at_start :
  assert property (@(posedge clk) disable iff (!rst_n) readout_start |-> !readout_busy);

  // FRAME TIMEOUT
  // Ready cycles without a beat since the last accepted beat, counted from the ports.
  logic [23:0] idle_q;
  logic [23:0] stall_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idle_q  <= '0;
      stall_q <= '0;
    end else begin
      if (take || state != LTM_IN_OPEN || generating) idle_q <= '0;
      else if (s_axis_tready && !s_axis_tvalid) idle_q <= idle_q + 1'b1;
      if (ltm_map_credit || state != LTM_IN_OPEN) stall_q <= '0;
      else if (stall_q != 24'hFFFFFF) stall_q <= stall_q + 1'b1;
    end
  end

  a_timeout_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      state == LTM_IN_OPEN && fto != 24'd0 |-> idle_q <= fto);
  a_timeout_fires :
  assert property (@(posedge clk) disable iff (!rst_n)
      state == LTM_IN_OPEN && !generating && fto != 24'd0 && idle_q == fto
      |-> !s_axis_tready ##1 generating);

  // PROGRESS
  // With credits, a frame stops waiting within its generated beats, one odd readout and the
  // pipeline, with a factor for the cycles a full pipeline needs to move on.
  logic [23:0] wait_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) wait_q <= '0;
    else if (s_axis_tready) wait_q <= '0;
    else if (live && ltm_map_credit && wait_q != 24'hFFFFFF) wait_q <= wait_q + 1'b1;
  end

  a_progress :
  assert property (@(posedge clk) disable iff (!rst_n)
      wait_q <= 24'd4 * (({12'd0, last_line} + 24'd1) * 24'(LTM_MAX_BEATS) + 24'd1024));

  // With a credit, a wait never passes a cycle without a generated beat, a readout beat or a
  // beat sent.
  logic [2:0] quiet_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) quiet_q <= '0;
    else if (s_axis_tready || step || !ltm_map_credit) quiet_q <= '0;
    else if (quiet_q != 3'd7) quiet_q <= quiet_q + 1'b1;
  end

  a_progress_step :
  assert property (@(posedge clk) disable iff (!rst_n) quiet_q <= 3'd1);

  // COVER
  c_short_line :
  cover property (@(posedge clk) disable iff (!rst_n) ltm_in_ev[LTM_EV_SHORT_LINE]);
  c_long_line :
  cover property (@(posedge clk) disable iff (!rst_n) ltm_in_ev[LTM_EV_LONG_LINE]);
  c_cut_frame :
  cover property (@(posedge clk) disable iff (!rst_n) ltm_in_ev[LTM_EV_CUT_FRAME]);
  c_timeout :
  cover property (@(posedge clk) disable iff (!rst_n) ltm_in_ev[LTM_EV_TIMEOUT]);
  c_extra_beat :
  cover property (@(posedge clk) disable iff (!rst_n) ltm_in_ev[LTM_EV_EXTRA_BEAT]);
  c_outside_beat :
  cover property (@(posedge clk) disable iff (!rst_n) ltm_in_ev[LTM_EV_OUTSIDE_BEAT]);
  c_stall_past_timeout :
  cover property (@(posedge clk) disable iff (!rst_n)
      state == LTM_IN_OPEN && fto != 24'd0 && stall_q > fto);
  c_open_during_readout :
  cover property (@(posedge clk) disable iff (!rst_n) ltm_in_open && readout_busy);
  c_faulty_frame_end :
  cover property (@(posedge clk) disable iff (!rst_n)
      ltm_in_valid && eof && ltm_in_sb[LTM_SB_FAULT]);

endmodule

bind ant_ltm_in ant_ltm_in_checker u_ltm_in_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .s_axis_tvalid    (s_axis_tvalid),
    .s_axis_tready    (s_axis_tready),
    .s_axis_tuser     (s_axis_tuser),
    .ltm_map_credit   (ltm_map_credit),
    .ltm_in_valid     (ltm_in_valid),
    .ltm_in_sb        (ltm_in_sb),
    .ltm_in_pix_bot   (ltm_in_pix_bot),
    .ltm_in_open      (ltm_in_open),
    .ltm_in_frame_open(ltm_in_frame_open),
    .ltm_in_ev        (ltm_in_ev),
    .state            (u_frame.state_q),
    .live             (u_frame.live_q),
    .generating       (u_frame.close_q),
    .padding          (u_frame.pad_q),
    .dropping         (u_frame.drop_q),
    .timeout_due      (u_frame.tout_due_q),
    .odd_line         (u_frame.line_q[0]),
    .room             (u_frame.ltm_in_room),
    .cfg_last_beat    (u_frame.cfg_last_beat),
    .cfg_last_line    (u_frame.cfg_last_line),
    .last_line        (u_frame.last_line_q),
    .fto              (u_frame.fto_on_q ? u_frame.fto_last_q + 24'd1 : 24'd0),
    .acc_use          (u_pair.acc_use),
    .read_use         (u_pair.read_use),
    .push             (u_pair.push),
    .queue_ready      (u_pair.queue_ready),
    .pair_push        (u_pair.s1_valid_q),
    .odd_push         (u_pair.r1_valid_q),
    .readout_start    (u_pair.ltm_in_lb_valid && u_pair.ltm_in_lb_eol && u_pair.lb_odd),
    .readout_busy     (u_pair.rd_busy_q),
    .step             (ltm_in_lb_valid || u_pair.rd_load || u_pair.queue_pop)
);
