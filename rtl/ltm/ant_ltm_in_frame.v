// Input frame handling: line and beat counting, repair, frame timeout and events.
module ant_ltm_in_frame (
    clk,
    rst_n,
    s_axis_tvalid,
    s_axis_tready,
    s_axis_tdata,
    s_axis_tuser,
    s_axis_tlast,
    ltm_csr_cfg_next,
    ltm_csr_en_next,
    ltm_in_room,
    ltm_in_lb_valid,
    ltm_in_lb_data,
    ltm_in_lb_line,
    ltm_in_lb_beat,
    ltm_in_lb_last_beat,
    ltm_in_lb_eol,
    ltm_in_lb_eof,
    ltm_in_lb_par,
    ltm_in_lb_rep,
    ltm_in_lb_carry,
    ltm_in_lb_fault,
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

  input wire clk;
  input wire rst_n;
  input wire s_axis_tvalid;
  output wire s_axis_tready;
  input wire [LTM_BEAT_W-1:0] s_axis_tdata;
  input wire [LTM_TUSER_IN_W-1:0] s_axis_tuser;
  input wire s_axis_tlast;
  /* verilator lint_off UNUSEDSIGNAL */
  // The unit takes W, H and the timeout of the bundle.
  input wire [LTM_CFG_W-1:0] ltm_csr_cfg_next;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire ltm_csr_en_next;
  input wire ltm_in_room;
  output wire ltm_in_lb_valid;
  output wire [LTM_BEAT_W-1:0] ltm_in_lb_data;
  output wire [LTM_Y_W-1:0] ltm_in_lb_line;
  output wire [LTM_BEAT_IDX_W-1:0] ltm_in_lb_beat;
  output wire [LTM_BEAT_IDX_W-1:0] ltm_in_lb_last_beat;
  output wire ltm_in_lb_eol;
  output wire ltm_in_lb_eof;
  output wire ltm_in_lb_par;
  output wire ltm_in_lb_rep;
  output wire [LTM_CARRY_W-1:0] ltm_in_lb_carry;
  output wire ltm_in_lb_fault;
  output wire ltm_in_open;
  output wire ltm_in_open_par;
  output wire ltm_in_frame_open;
  output wire ltm_in_extra;
  output wire [LTM_EV_N-1:0] ltm_in_ev;

  // STATE
  reg                       live_q;
  reg  [LTM_IN_STATE_W-1:0] state_q;
  reg                       par_q;
  reg                       next_par_q;
  reg  [LTM_BEAT_IDX_W-1:0] last_beat_q;  // W/4 - 1 of the open frame
  reg  [       LTM_Y_W-1:0] last_line_q;  // H - 1 of the open frame
  reg                       fto_on_q;  // FRAME_TIMEOUT of the open frame is not 0
  reg  [     LTM_FTO_W-1:0] fto_last_q;  // FRAME_TIMEOUT - 1
  reg  [       LTM_Y_W-1:0] line_q;
  reg  [LTM_BEAT_IDX_W-1:0] beat_q;
  reg                       drop_q;  // rest of a long line
  reg                       pad_q;  // rest of a short line
  reg                       close_q;  // rest of a cut or timed-out frame
  reg                       close_tout_q;
  reg                       line_rep_q;
  reg  [   LTM_CARRY_W-1:0] line_carry_q;
  reg                       frame_fault_q;
  reg  [     LTM_FTO_W-1:0] idle_q;
  reg                       tout_due_q;
  reg  [      LTM_EV_N-1:0] ev_q;

  // CONFIGURATION OF A NEW FRAME
  wire [LTM_BEAT_IDX_W-1:0] cfg_beats;
  wire [       LTM_Y_W-1:0] cfg_height;
  wire [     LTM_FTO_W-1:0] cfg_fto;
  wire [LTM_BEAT_IDX_W-1:0] cfg_last_beat;
  wire [       LTM_Y_W-1:0] cfg_last_line;

  assign cfg_beats = ltm_csr_cfg_next[LTM_CFG_W_LSB+2+:LTM_BEAT_IDX_W];
  assign cfg_height = ltm_csr_cfg_next[LTM_CFG_H_LSB+:LTM_Y_W];
  assign cfg_fto = ltm_csr_cfg_next[LTM_CFG_FTO_LSB+:LTM_FTO_W];
  assign cfg_last_beat = cfg_beats - 1'b1;
  assign cfg_last_line = cfg_height - 1'b1;

  // INPUT DECISION
  wire frame_open;
  wire frame_complete;
  wire listen;
  wire room;
  wire start_offered;
  wire take;
  wire open_now;
  wire cut;
  wire tout_fire;
  wire idle_cycle;

  assign frame_open = (state_q == LTM_IN_OPEN);
  assign frame_complete = (state_q == LTM_IN_COMPLETE);
  assign listen = live_q && !pad_q && !close_q && !tout_due_q;
  assign room = !line_q[0] || ltm_in_room;
  assign start_offered = s_axis_tvalid && s_axis_tuser[0];

  // A frame start offered to an open frame is held off combinationally, so it is never taken.
  // The excess beats of a long line enter nothing, so they need no room.
  assign s_axis_tready = listen && (!frame_open || ((room || drop_q) && !start_offered));
  assign take = s_axis_tvalid && s_axis_tready;
  assign open_now = take && !frame_open && s_axis_tuser[0] && ltm_csr_en_next;
  assign cut = listen && frame_open && start_offered;
  assign tout_fire = tout_due_q;
  assign idle_cycle = frame_open && s_axis_tready && !s_axis_tvalid;

  // LINE BEAT
  // Parity and line length are used on odd lines only, so the opening beat needs no bypass of
  // the new frame's values.
  wire line_take;
  wire generate_beat;
  wire at_last_beat;
  wire at_last_line;
  wire long_now;
  wire short_now;
  wire drop_take;

  assign line_take = take && (open_now || (frame_open && !drop_q));
  assign drop_take = take && frame_open && drop_q;
  assign generate_beat = (pad_q || close_q) && room;
  assign at_last_beat = open_now ? (cfg_beats == 1) : (beat_q == last_beat_q);
  assign at_last_line = open_now ? (cfg_height == 1) : (line_q == last_line_q);
  assign long_now = line_take && at_last_beat && !s_axis_tlast;
  assign short_now = line_take && !at_last_beat && s_axis_tlast;

  assign ltm_in_lb_valid = line_take || generate_beat;
  assign ltm_in_lb_data = line_take ? s_axis_tdata : {LTM_BEAT_W{1'b0}};
  assign ltm_in_lb_line = line_q;
  assign ltm_in_lb_beat = beat_q;
  assign ltm_in_lb_last_beat = last_beat_q;
  assign ltm_in_lb_eol = at_last_beat;
  assign ltm_in_lb_eof = at_last_beat && at_last_line;
  assign ltm_in_lb_par = par_q;
  assign ltm_in_lb_rep = line_rep_q || close_q || long_now || short_now;
  assign ltm_in_lb_carry = (beat_q != {LTM_BEAT_IDX_W{1'b0}}) ? line_carry_q :
      line_take ? s_axis_tuser[LTM_TUSER_IN_W-1:1] : {LTM_CARRY_W{1'b0}};
  assign ltm_in_lb_fault = frame_fault_q || ltm_in_lb_rep;

  // FRAME AND LINE COUNTERS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q        <= 1'b0;
      state_q       <= LTM_IN_NONE;
      par_q         <= 1'b0;
      next_par_q    <= 1'b0;
      last_beat_q   <= {LTM_BEAT_IDX_W{1'b0}};
      last_line_q   <= {LTM_Y_W{1'b0}};
      fto_on_q      <= 1'b0;
      fto_last_q    <= {LTM_FTO_W{1'b0}};
      line_q        <= {LTM_Y_W{1'b0}};
      beat_q        <= {LTM_BEAT_IDX_W{1'b0}};
      drop_q        <= 1'b0;
      pad_q         <= 1'b0;
      close_q       <= 1'b0;
      close_tout_q  <= 1'b0;
      line_rep_q    <= 1'b0;
      line_carry_q  <= {LTM_CARRY_W{1'b0}};
      frame_fault_q <= 1'b0;
    end else begin
      live_q <= 1'b1;

      if (open_now) begin
        state_q       <= LTM_IN_OPEN;
        par_q         <= next_par_q;
        next_par_q    <= !next_par_q;
        last_beat_q   <= cfg_last_beat;
        last_line_q   <= cfg_last_line;
        fto_on_q      <= (cfg_fto != {LTM_FTO_W{1'b0}});
        fto_last_q    <= cfg_fto - 1'b1;
        frame_fault_q <= 1'b0;
      end

      if (drop_take && s_axis_tlast) begin
        drop_q <= 1'b0;
      end

      if (cut || tout_fire) begin
        close_q      <= 1'b1;
        close_tout_q <= tout_fire;
        drop_q       <= 1'b0;
      end

      if (ltm_in_lb_valid) begin
        if (at_last_beat) begin
          beat_q       <= {LTM_BEAT_IDX_W{1'b0}};
          pad_q        <= 1'b0;
          line_rep_q   <= 1'b0;
          line_carry_q <= {LTM_CARRY_W{1'b0}};
          if (at_last_line) begin
            line_q        <= {LTM_Y_W{1'b0}};
            close_q       <= 1'b0;
            close_tout_q  <= 1'b0;
            frame_fault_q <= 1'b0;
            state_q       <= close_tout_q ? LTM_IN_NONE : LTM_IN_COMPLETE;
          end else begin
            line_q        <= line_q + 1'b1;
            drop_q        <= long_now;
            frame_fault_q <= ltm_in_lb_fault;
          end
        end else begin
          beat_q       <= beat_q + 1'b1;
          pad_q        <= pad_q || short_now;
          line_rep_q   <= ltm_in_lb_rep;
          line_carry_q <= ltm_in_lb_carry;
        end
      end
    end
  end

  // FRAME TIMEOUT
  // The count compares against FRAME_TIMEOUT - 1 one cycle ahead, so the timeout cycle starts
  // from a flop and neither the ready path nor the count carries an adder into a compare.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idle_q     <= {LTM_FTO_W{1'b0}};
      tout_due_q <= 1'b0;
    end else begin
      if (take || tout_fire) begin
        idle_q     <= {LTM_FTO_W{1'b0}};
        tout_due_q <= 1'b0;
      end else if (idle_cycle && fto_on_q) begin
        idle_q     <= idle_q + 1'b1;
        tout_due_q <= (idle_q == fto_last_q);
      end
    end
  end

  // EVENTS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ev_q <= {LTM_EV_N{1'b0}};
    end else begin
      ev_q                      <= {LTM_EV_N{1'b0}};
      ev_q[LTM_EV_SHORT_LINE]   <= short_now;
      ev_q[LTM_EV_LONG_LINE]    <= long_now;
      ev_q[LTM_EV_CUT_FRAME]    <= cut;
      ev_q[LTM_EV_TIMEOUT]      <= tout_fire;
      ev_q[LTM_EV_EXTRA_BEAT]   <= take && frame_complete && !open_now;
      ev_q[LTM_EV_OUTSIDE_BEAT] <= take && (state_q == LTM_IN_NONE) && !open_now;
    end
  end

  assign ltm_in_open       = open_now;
  assign ltm_in_open_par   = next_par_q;
  assign ltm_in_frame_open = frame_open;
  assign ltm_in_extra      = ev_q[LTM_EV_EXTRA_BEAT];
  assign ltm_in_ev         = ev_q;

endmodule
