// Small ant_ltm_in for proofs: lines of 4 or 8 beats, frames of 2 or 4 lines, short timeouts.
module ant_ltm_in_formal (
    input logic        clk,
    input logic        rst_n,
    input logic        s_axis_tvalid,
    input logic [79:0] s_axis_tdata,
    input logic [ 7:0] s_axis_tuser,
    input logic        s_axis_tlast,
    input logic        cfg_wide,
    input logic        cfg_tall,
    input logic [ 2:0] cfg_fto,
    input logic        cfg_en,
    input logic        ltm_map_credit
);

  `include "ant_ltm_defs.vh"
  `include "ant_ltm_regs.vh"

  localparam int MaxBeats = 8;
  localparam int MaxLines = 4;

  // With credits, s_axis_tready stays low for at most this many cycles without a generated beat,
  // a readout beat or a beat sent. Each of those moves a bounded counter of the open frame or the
  // readout forward, and no frame opens while s_axis_tready is low, so no wait lasts forever.
  localparam int QuietBound = 1;

  // ENVIRONMENT
  // Reset comes at any time and is asserted in the first cycle. The stream is free, and the
  // committed set may change in any cycle within the small sizes: W of 16 or 32, H of 2 or 4,
  // and a timeout of 0 to 7 cycles.
  logic init_q = 1'b1;

  always_ff @(posedge clk) init_q <= 1'b0;

  always_comb if (init_q) assume (!rst_n);

`ifdef LTM_IN_PROGRESS
  always_comb assume (ltm_map_credit);
`endif

  logic [LTM_CFG_W-1:0] cfg;

  always_comb begin
    cfg = '0;
    cfg[LTM_CFG_W_LSB+:LTM_X_W] = cfg_wide ? 12'd32 : 12'd16;
    cfg[LTM_CFG_H_LSB+:LTM_Y_W] = cfg_tall ? 12'd4 : 12'd2;
    cfg[LTM_CFG_FTO_LSB+:LTM_FTO_W] = {21'd0, cfg_fto};
  end

  logic                      s_axis_tready;
  logic                      ltm_in_valid;
  logic [      LTM_SB_W-1:0] ltm_in_sb;
  logic [    LTM_BEAT_W-1:0] ltm_in_pix_top;
  logic [    LTM_BEAT_W-1:0] ltm_in_pix_bot;
  logic                      ltm_in_open;
  logic                      ltm_in_open_par;
  logic                      ltm_in_frame_open;
  logic                      ltm_in_extra;
  logic [      LTM_EV_N-1:0] ltm_in_ev;

  ant_ltm_in #(
      .WORDS (4),
      .ADDR_W(2)
  ) dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .s_axis_tvalid    (s_axis_tvalid),
      .s_axis_tready    (s_axis_tready),
      .s_axis_tdata     (s_axis_tdata),
      .s_axis_tuser     (s_axis_tuser),
      .s_axis_tlast     (s_axis_tlast),
      .ltm_csr_cfg_next (cfg),
      .ltm_csr_en_next  (cfg_en),
      .ltm_map_credit   (ltm_map_credit),
      .ltm_in_valid     (ltm_in_valid),
      .ltm_in_sb        (ltm_in_sb),
      .ltm_in_pix_top   (ltm_in_pix_top),
      .ltm_in_pix_bot   (ltm_in_pix_bot),
      .ltm_in_open      (ltm_in_open),
      .ltm_in_open_par  (ltm_in_open_par),
      .ltm_in_frame_open(ltm_in_frame_open),
      .ltm_in_extra     (ltm_in_extra),
      .ltm_in_ev        (ltm_in_ev)
  );

  wire take = s_axis_tvalid && s_axis_tready;
  wire [LTM_FTO_W-1:0] fto = dut.u_frame.fto_on_q ? dut.u_frame.fto_last_q + 1'b1 : '0;
  wire closing = dut.u_frame.close_q;
  wire sof = ltm_in_sb[LTM_SB_SOF];
  wire eof = ltm_in_sb[LTM_SB_EOF];
  wire sol = ltm_in_sb[LTM_SB_SOL];
  wire eol = ltm_in_sb[LTM_SB_EOL];
  wire kind = ltm_in_sb[LTM_SB_KIND];
  wire [LTM_Y_W-1:0] sb_line = ltm_in_sb[LTM_SB_LINE_LSB+:LTM_Y_W];
  wire [LTM_BEAT_IDX_W-1:0] sb_beat = ltm_in_sb[LTM_SB_BEAT_LSB+:LTM_BEAT_IDX_W];

  // GEOMETRY OF THE FRAMES OPENED
  // The observer keeps the size of every frame opened and not yet emitted, and follows the
  // emitted beats through it.
  logic [1:0] geo_wide_q;
  logic [1:0] geo_tall_q;
  logic [1:0] geo_count_q;
  logic in_frame_q;
  logic wide_q;
  logic tall_q;
  logic [2:0] beat_q;
  logic [1:0] line_q;

  wire frame_start = ltm_in_valid && !in_frame_q;
  wire cur_wide = frame_start ? geo_wide_q[0] : wide_q;
  wire cur_tall = frame_start ? geo_tall_q[0] : tall_q;
  wire [2:0] last_beat = cur_wide ? 3'd7 : 3'd3;
  wire [1:0] last_line = cur_tall ? 2'd3 : 2'd1;
  wire at_eol = (beat_q == last_beat);
  wire at_eof = at_eol && (line_q == last_line);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      geo_wide_q  <= '0;
      geo_tall_q  <= '0;
      geo_count_q <= '0;
      in_frame_q  <= 1'b0;
      wide_q      <= 1'b0;
      tall_q      <= 1'b0;
      beat_q      <= '0;
      line_q      <= '0;
    end else begin
      if (frame_start) begin
        wide_q <= geo_wide_q[0];
        tall_q <= geo_tall_q[0];
      end
      case ({
        ltm_in_open, frame_start
      })
        2'b10: begin
          geo_wide_q[geo_count_q[0]] <= cfg_wide;
          geo_tall_q[geo_count_q[0]] <= cfg_tall;
          geo_count_q <= geo_count_q + 1'b1;
        end
        2'b01: begin
          geo_wide_q  <= {1'b0, geo_wide_q[1]};
          geo_tall_q  <= {1'b0, geo_tall_q[1]};
          geo_count_q <= geo_count_q - 1'b1;
        end
        2'b11: begin
          geo_wide_q <= (geo_count_q == 2'd1) ? {1'b0, cfg_wide} : {cfg_wide, geo_wide_q[1]};
          geo_tall_q <= (geo_count_q == 2'd1) ? {1'b0, cfg_tall} : {cfg_tall, geo_tall_q[1]};
        end
        default: ;
      endcase
      if (ltm_in_valid) begin
        in_frame_q <= !at_eof;
        beat_q <= at_eol ? 3'd0 : beat_q + 1'b1;
        if (at_eol) line_q <= at_eof ? 2'd0 : line_q + 1'b1;
      end
    end
  end

  // TIMEOUT OBSERVER
  // Ready cycles without a beat since the last accepted beat of the open frame.
  logic [3:0] idle_q;
  logic [2:0] quiet_q;

  wire step = dut.ltm_in_lb_valid || dut.u_pair.rd_load || dut.u_pair.queue_pop;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idle_q <= '0;
      quiet_q <= '0;
    end else begin
      if (take || !ltm_in_frame_open || closing) idle_q <= '0;
      else if (s_axis_tready && !s_axis_tvalid && idle_q != 4'hF) idle_q <= idle_q + 1'b1;
      if (s_axis_tready || step) quiet_q <= '0;
      else if (quiet_q != 3'd7) quiet_q <= quiet_q + 1'b1;
    end
  end

  logic closing_q;
  logic due_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      closing_q <= 1'b0;
      due_q     <= 1'b0;
    end else begin
      closing_q <= closing;
      due_q     <= ltm_in_frame_open && !closing && fto != '0
          && {20'd0, idle_q} == fto;
    end
  end

  // INVARIANTS OF THE GEOMETRY PROOF
  // Beats in flight, oldest first: the queue entries, stage 1 and stage 0 (pair or odd beat).
  // Each one follows the one before it, the oldest is the observer's next beat, and the next
  // beat the unit will start follows the newest. Frame index 0 is the observer's frame, index
  // i > 0 is entry i - 1 of the geometry queue.
  function automatic logic [2:0] sb_last_beat(input logic wide);
    return wide ? 3'd7 : 3'd3;
  endfunction

  logic [LTM_SB_W-1:0] item_sb[6];
  logic [5:0] item_v;
  logic [LTM_SB_W-1:0] prev_sb;
  logic prev_v;
  logic [1:0] frame_idx;
  logic [1:0] latest;
  logic idx_wide;
  logic idx_tall;
  logic [11:0] next_line;
  logic [9:0] next_beat;
  logic [11:0] gen_line;
  logic [9:0] gen_beat;
  logic gen_new_frame;
  logic [15:0] inv_bad;

  wire [1:0] rd_ptr = dut.u_pair.u_queue.fifo_rd_ptr_q;
  wire [2:0] q_count = dut.u_pair.u_queue.fifo_count_q;
  wire rd_busy = dut.u_pair.rd_busy_q;
  wire open_state = (dut.u_frame.state_q == LTM_IN_OPEN);

  always_comb begin
    for (int k = 0; k < 4; k++) begin
      item_sb[k] = dut.u_pair.u_queue.fifo_mem[2'(rd_ptr+k)][LTM_BEAT_W*2+:LTM_SB_W];
      item_v[k]  = 3'(k) < q_count;
    end
    item_sb[4] = dut.u_pair.s1_valid_q ? dut.u_pair.s1_sb_q : dut.u_pair.r1_sb_q;
    item_v[4]  = dut.u_pair.s1_valid_q || dut.u_pair.r1_valid_q;
    item_sb[5] = (dut.u_pair.s0_valid_q && dut.u_pair.s0_odd_q) ? dut.u_pair.s0_sb_q : dut.u_pair.r0_sb_q;
    item_v[5]  = (dut.u_pair.s0_valid_q && dut.u_pair.s0_odd_q) || dut.u_pair.r0_valid_q;

    latest = (geo_count_q != 2'd0) ? geo_count_q : 2'd0;

    // Next beat the unit starts
    if (rd_busy) begin
      gen_line = dut.u_pair.rd_line_q;
      gen_beat = dut.u_pair.rd_beat_q;
      gen_new_frame = 1'b0;
    end else if (open_state) begin
      gen_line = {dut.u_frame.line_q[11:1], 1'b0};
      gen_beat = dut.u_frame.line_q[0] ? dut.u_frame.beat_q : 10'd0;
      gen_new_frame = 1'b0;
    end else begin
      gen_line = 12'd0;
      gen_beat = 10'd0;
      gen_new_frame = 1'b1;
    end

    inv_bad = '0;
    prev_v = 1'b0;
    prev_sb = '0;
    frame_idx = in_frame_q ? 2'd0 : 2'd1;
    next_line = {10'd0, line_q};
    next_beat = {7'd0, beat_q};
    for (int k = 0; k < 6; k++) begin
      if (item_v[k]) begin
        idx_wide = (frame_idx == 2'd0) ? wide_q : geo_wide_q[frame_idx[0] ? 0 : 1];
        idx_tall = (frame_idx == 2'd0) ? tall_q : geo_tall_q[frame_idx[0] ? 0 : 1];
        if (frame_idx > latest) inv_bad[0] = 1'b1;
        if (item_sb[k][LTM_SB_LINE_LSB+:LTM_Y_W] != next_line) inv_bad[1] = 1'b1;
        if (item_sb[k][LTM_SB_BEAT_LSB+:LTM_BEAT_IDX_W] != next_beat) inv_bad[2] = 1'b1;
        if (item_sb[k][LTM_SB_KIND] != next_line[0]) inv_bad[3] = 1'b1;
        if (item_sb[k][LTM_SB_SOF] != (next_line == 12'd0 && next_beat == 10'd0)) inv_bad[4] = 1'b1;
        if (item_sb[k][LTM_SB_SOL] != (next_beat == 10'd0)) inv_bad[4] = 1'b1;
        if (item_sb[k][LTM_SB_EOL] != (next_beat == {7'd0, sb_last_beat(idx_wide)})) inv_bad[5] = 1'b1;
        if (item_sb[k][LTM_SB_EOF] != (item_sb[k][LTM_SB_EOL]
            && next_line == (idx_tall ? 12'd3 : 12'd1))) inv_bad[6] = 1'b1;
        if (item_sb[k][LTM_SB_FAULT] && !item_sb[k][LTM_SB_EOF]) inv_bad[7] = 1'b1;
        if (next_line > 12'd3) inv_bad[8] = 1'b1;
        if (item_sb[k][LTM_SB_EOF]) begin
          next_line = 12'd0;
          next_beat = 10'd0;
          frame_idx = frame_idx + 1'b1;
        end else if (item_sb[k][LTM_SB_EOL]) begin
          next_line = next_line + 1'b1;
          next_beat = 10'd0;
        end else begin
          next_beat = next_beat + 1'b1;
        end
      end
    end

    // The next started beat continues the chain
    if (gen_new_frame) begin
      if (!(next_line == 12'd0 && next_beat == 10'd0)) inv_bad[9] = 1'b1;
      if (frame_idx != latest + 2'd1) inv_bad[9] = 1'b1;
    end else begin
      if (gen_line != next_line || gen_beat != next_beat) inv_bad[10] = 1'b1;
      idx_wide = (frame_idx == 2'd0) ? wide_q : geo_wide_q[frame_idx[0] ? 0 : 1];
      idx_tall = (frame_idx == 2'd0) ? tall_q : geo_tall_q[frame_idx[0] ? 0 : 1];
      if (!rd_busy && frame_idx != latest) inv_bad[11] = 1'b1;
      if (rd_busy && !(latest == frame_idx || (open_state && dut.u_pair.rd_eof_q
          && latest == frame_idx + 2'd1))) inv_bad[11] = 1'b1;
      if (rd_busy && !open_state && !dut.u_pair.rd_eof_q) inv_bad[11] = 1'b1;
      if (rd_busy) begin
        if (dut.u_pair.rd_last_q != {7'd0, sb_last_beat(idx_wide)}) inv_bad[12] = 1'b1;
        if (dut.u_pair.rd_eof_q != (dut.u_pair.rd_line_q == (idx_tall ? 12'd3 : 12'd1))) inv_bad[12] = 1'b1;
        if (!dut.u_pair.rd_line_q[0] || dut.u_pair.rd_beat_q > dut.u_pair.rd_last_q) inv_bad[12] = 1'b1;
      end
    end

    // The open frame is the latest one opened
    if (open_state) begin
      idx_wide = (latest == 2'd0) ? wide_q : geo_wide_q[latest[0] ? 0 : 1];
      idx_tall = (latest == 2'd0) ? tall_q : geo_tall_q[latest[0] ? 0 : 1];
      if (latest == 2'd0 && !in_frame_q) inv_bad[13] = 1'b1;
      if (dut.u_frame.last_beat_q != {7'd0, sb_last_beat(idx_wide)}) inv_bad[13] = 1'b1;
      if (dut.u_frame.last_line_q != (idx_tall ? 12'd3 : 12'd1)) inv_bad[13] = 1'b1;
      if (dut.u_frame.beat_q > dut.u_frame.last_beat_q) inv_bad[14] = 1'b1;
      if (dut.u_frame.line_q > dut.u_frame.last_line_q) inv_bad[14] = 1'b1;
      if (rd_busy && dut.u_frame.line_q[0] && dut.u_frame.beat_q != 10'd0) inv_bad[14] = 1'b1;
      if (rd_busy && latest == frame_idx && !(dut.u_frame.line_q == dut.u_pair.rd_line_q + 12'd1
          || (dut.u_frame.line_q == dut.u_pair.rd_line_q + 12'd2 && dut.u_frame.beat_q == 10'd0)))
        inv_bad[14] = 1'b1;
      if (rd_busy && latest != frame_idx && !(dut.u_frame.line_q == 12'd0
          || (dut.u_frame.line_q == 12'd1 && dut.u_frame.beat_q == 10'd0)))
        inv_bad[14] = 1'b1;
    end else begin
      if (dut.u_frame.line_q != 12'd0 || dut.u_frame.beat_q != 10'd0) inv_bad[14] = 1'b1;
      if (dut.u_frame.pad_q || dut.u_frame.close_q || dut.u_frame.drop_q) inv_bad[14] = 1'b1;
    end

    // Repair modes
    if (dut.u_frame.drop_q && !(open_state && !dut.u_frame.pad_q && !dut.u_frame.close_q
        && dut.u_frame.beat_q == 10'd0))
      inv_bad[14] = 1'b1;
    if (dut.u_frame.pad_q && !(open_state && !dut.u_frame.close_q && dut.u_frame.beat_q != 10'd0))
      inv_bad[14] = 1'b1;
    if (dut.u_frame.close_q && !open_state) inv_bad[14] = 1'b1;
    if (dut.u_frame.tout_due_q && !(open_state && !dut.u_frame.pad_q && !dut.u_frame.close_q))
      inv_bad[14] = 1'b1;

    // Buffer halves
    if ((rd_busy || dut.u_pair.r0_valid_q) && dut.u_pair.half_q == dut.u_pair.rd_half_q)
      inv_bad[8] = 1'b1;
    if (dut.u_pair.r0_valid_q && dut.u_pair.r0_half_q != dut.u_pair.rd_half_q) inv_bad[8] = 1'b1;
    if (dut.u_pair.s0_valid_q && dut.u_pair.s0_half_q != dut.u_pair.half_q
        && !(dut.u_pair.s0_odd_q && dut.u_pair.s0_sb_q[LTM_SB_EOL] && rd_busy
        && dut.u_pair.rd_half_q == dut.u_pair.s0_half_q && !dut.u_pair.r0_valid_q))
      inv_bad[8] = 1'b1;
    if (!in_frame_q && (line_q != 2'd0 || beat_q != 3'd0)) inv_bad[9] = 1'b1;

    // Counts
    if (dut.u_pair.occ_q > 3'd4) inv_bad[15] = 1'b1;
    if (dut.u_pair.occ_q != q_count + 3'(item_v[4]) + 3'(item_v[5]) || q_count > 3'd4) inv_bad[15] = 1'b1;
    if (dut.u_pair.u_queue.fifo_wr_ptr_q != 2'(rd_ptr + q_count[1:0])) inv_bad[15] = 1'b1;
    if (dut.u_pair.s1_valid_q && dut.u_pair.r1_valid_q) inv_bad[15] = 1'b1;
    if (dut.u_pair.s0_valid_q && dut.u_pair.s0_odd_q && dut.u_pair.r0_valid_q) inv_bad[15] = 1'b1;
  end

  // PROPERTIES
  // Each group is one assertion over a vector of named checks, so a trace shows which one broke.
  logic [12:0] geom_bad;
  logic [ 3:0] tout_bad;
  logic [ 1:0] ready_bad;

  always_comb begin
    geom_bad = '0;
    geom_bad[0] = ltm_in_valid && !ltm_map_credit;
    geom_bad[1] = frame_start && geo_count_q == 2'd0;
    geom_bad[2] = geo_count_q == 2'd3;
    geom_bad[3] = ltm_in_valid && sof != (beat_q == 3'd0 && line_q == 2'd0);
    geom_bad[4] = ltm_in_valid && sol != (beat_q == 3'd0);
    geom_bad[5] = ltm_in_valid && eol != at_eol;
    geom_bad[6] = ltm_in_valid && eof != at_eof;
    geom_bad[7] = ltm_in_valid && sb_line != {10'd0, line_q};
    geom_bad[8] = ltm_in_valid && sb_beat != {7'd0, beat_q};
    geom_bad[9] = ltm_in_valid && kind != line_q[0];
    geom_bad[10] = ltm_in_valid && ltm_in_sb[LTM_SB_FAULT] && !eof;
    geom_bad[11] = (dut.u_pair.acc_use & dut.u_pair.read_use) != 2'b00;
    geom_bad[12] = dut.u_pair.push && !dut.u_pair.queue_ready;
  end

  always_comb begin
    tout_bad = '0;
    tout_bad[0] = ltm_in_frame_open && !closing && fto != '0
        && {20'd0, idle_q} > fto;
    tout_bad[1] = ltm_in_frame_open && !closing && fto != '0
        && {20'd0, idle_q} == fto && s_axis_tready;
    tout_bad[2] = due_q && !closing;
    tout_bad[3] = !ltm_in_frame_open && dut.u_frame.live_q && !s_axis_tready;
  end

  // Ready low only while live is low, an odd line waits for room, beats are generated, the frame
  // times out or a frame start is held. The excess beats of a long line are no odd line.
  wire start_held = ltm_in_frame_open && s_axis_tvalid && s_axis_tuser[0];
  wire repairing = dut.u_frame.pad_q || closing || dut.u_frame.tout_due_q;
  wire dropping = dut.u_frame.drop_q;
  wire odd_wait = ltm_in_frame_open && dut.u_frame.line_q[0] && !dropping && !dut.ltm_in_room;

  always_comb begin
    ready_bad = '0;
    ready_bad[0] = !s_axis_tready && dut.u_frame.live_q && !odd_wait && !repairing && !start_held;
    ready_bad[1] = ltm_in_frame_open && dropping && dut.u_frame.live_q && !repairing && !start_held
        && !s_axis_tready;
  end

  always_comb begin
    if (rst_n && !init_q) begin
`ifdef LTM_IN_GEOM
      a_geometry : assert (geom_bad == '0);
      a_geometry_invariants : assert (inv_bad == '0);
`endif
`ifdef LTM_IN_TOUT
      a_timeout : assert (tout_bad == '0);
      a_ready : assert (ready_bad == '0);
`endif
`ifdef LTM_IN_PROGRESS
      a_progress : assert (quiet_q <= 3'(QuietBound));
`endif
`ifdef LTM_IN_COVER
      cover (ltm_in_valid && eof && ltm_in_sb[LTM_SB_FAULT]);
      cover (ltm_in_ev[LTM_EV_TIMEOUT]);
      cover (ltm_in_ev[LTM_EV_CUT_FRAME]);
      cover (ltm_in_open && dut.u_pair.rd_busy_q);
      cover (ltm_in_frame_open && !ltm_map_credit && idle_q == 4'd0 && fto == 24'd3
          && !s_axis_tready && quiet_q == 3'd0 && dut.u_pair.occ_q == 3'd4);
`endif
    end
  end

endmodule
