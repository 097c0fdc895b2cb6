// Bound assertions for ant_ltm_map: output handshake, FIFO credit bound and output geometry.
module ant_ltm_map_checker #(
    parameter int FIFO_DEPTH = 64,
    parameter int COUNT_W = 7,
    parameter int OCC_W = 8
) (
    clk,
    rst_n,
    ltm_csr_bank0,
    ltm_csr_bank1,
    ltm_in_valid,
    ltm_map_credit,
    ltm_map_frame_done,
    m_axis_tvalid,
    m_axis_tready,
    m_axis_tdata,
    m_axis_tuser,
    m_axis_tlast,
    map_push,
    map_push_sb,
    map_fifo_count,
    map_occ_q
);

  // The shared include files define more names than the checker uses, and only W and H of
  // each bank are read.
  /* verilator lint_off UNUSEDSIGNAL */
  /* verilator lint_off UNUSEDPARAM */
  `include "ant_ltm_defs.vh"
  `include "ant_ltm_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input logic clk;
  input logic rst_n;
  input logic [LTM_CFG_W-1:0] ltm_csr_bank0;
  input logic [LTM_CFG_W-1:0] ltm_csr_bank1;
  /* verilator lint_on UNUSEDSIGNAL */
  input logic ltm_in_valid;
  input logic ltm_map_credit;
  input logic ltm_map_frame_done;
  input logic m_axis_tvalid;
  input logic m_axis_tready;
  input logic [47:0] m_axis_tdata;
  input logic [8:0] m_axis_tuser;
  input logic m_axis_tlast;
  // internals
  input logic map_push;
  input logic [LTM_SB_W-1:0] map_push_sb;
  input logic [COUNT_W-1:0] map_fifo_count;
  input logic [OCC_W-1:0] map_occ_q;

  logic pop;

  assign pop = m_axis_tvalid && m_axis_tready;

  // OUTPUT HANDSHAKE
  property p_out_hold;
    @(posedge clk) disable iff (!rst_n)
      m_axis_tvalid && !m_axis_tready |=>
        m_axis_tvalid && $stable(
        m_axis_tdata
    ) && $stable(
        m_axis_tuser
    ) && $stable(
        m_axis_tlast
    );
  endproperty
  a_out_hold :
  assert property (p_out_hold)
  else $error("ant_ltm_map: output beat changed while stalled");

  property p_out_known;
    @(posedge clk) disable iff (!rst_n) m_axis_tvalid |-> !$isunknown(
        {m_axis_tdata, m_axis_tuser, m_axis_tlast}
    );
  endproperty
  a_out_known :
  assert property (p_out_known)
  else $error("ant_ltm_map: unknown output beat");

  // CREDIT
  // Beats in flight are counted here from ltm_in_valid to the FIFO push, apart from the
  // occupancy counter of the design.
  logic [OCC_W-1:0] flight_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flight_q <= '0;
    end else begin
      flight_q <= flight_q + OCC_W'(ltm_in_valid) - OCC_W'(map_push);
    end
  end

  property p_start_needs_credit;
    @(posedge clk) disable iff (!rst_n) ltm_in_valid |-> ltm_map_credit;
  endproperty
  a_start_needs_credit :
  assert property (p_start_needs_credit)
  else $error("ant_ltm_map: beat started without credit");

  property p_credit_bound;
    @(posedge clk) disable iff (!rst_n)
      (OCC_W + 1)'(map_fifo_count) + (OCC_W + 1)'(flight_q) <= (OCC_W + 1)'(FIFO_DEPTH);
  endproperty
  a_credit_bound :
  assert property (p_credit_bound)
  else $error("ant_ltm_map: FIFO count plus beats in flight above the depth");

  property p_occupancy;
    @(posedge clk) disable iff (!rst_n) map_occ_q == OCC_W'(map_fifo_count) + flight_q;
  endproperty
  a_occupancy :
  assert property (p_occupancy)
  else $error("ant_ltm_map: occupancy differs from FIFO count plus beats in flight");

  property p_no_overflow;
    @(posedge clk) disable iff (!rst_n) map_push |-> map_fifo_count < COUNT_W'(FIFO_DEPTH) || pop;
  endproperty
  a_no_overflow :
  assert property (p_no_overflow)
  else $error("ant_ltm_map: push into a full FIFO");

  property p_done_at_push;
    @(posedge clk) disable iff (!rst_n) ltm_map_frame_done == (map_push && map_push_sb[LTM_SB_EOF]);
  endproperty
  a_done_at_push :
  assert property (p_done_at_push)
  else $error("ant_ltm_map: frame done not at the last beat's push");

  // OUTPUT GEOMETRY
  // Each frame's W and H are noted from its bank when its first beat enters the FIFO, and
  // the frame leaving must have one start, H lines and W/4 beats per line.
  localparam int Frames = 4;
  logic [LTM_X_W-1:0] geo_w_q[Frames];
  logic [LTM_Y_W-1:0] geo_h_q[Frames];
  logic [1:0] geo_wr_q;
  logic [1:0] geo_rd_q;
  logic [2:0] geo_count_q;
  logic out_open_q;
  logic [LTM_Y_W-1:0] out_line_q;
  logic [LTM_BEAT_IDX_W-1:0] out_beat_q;
  logic [LTM_X_W-1:0] push_w;
  logic [LTM_Y_W-1:0] push_h;
  // W is a multiple of 16, so its two low bits are never read.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [LTM_X_W-1:0] cur_w;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [LTM_Y_W-1:0] cur_h;
  logic out_sof;
  logic [LTM_Y_W-1:0] out_line;
  logic [LTM_BEAT_IDX_W-1:0] out_beat;
  logic out_eol_due;
  logic out_eof_due;

  assign push_w = map_push_sb[LTM_SB_PAR] ? ltm_csr_bank1[LTM_CFG_W_LSB+:LTM_X_W] :
      ltm_csr_bank0[LTM_CFG_W_LSB+:LTM_X_W];
  assign push_h = map_push_sb[LTM_SB_PAR] ? ltm_csr_bank1[LTM_CFG_H_LSB+:LTM_Y_W] :
      ltm_csr_bank0[LTM_CFG_H_LSB+:LTM_Y_W];
  assign out_sof = m_axis_tuser[0];
  assign cur_w = geo_w_q[geo_rd_q];
  assign cur_h = geo_h_q[geo_rd_q];
  assign out_line = out_open_q ? out_line_q : '0;
  assign out_beat = out_open_q ? out_beat_q : '0;
  assign out_eol_due = out_beat == cur_w[LTM_X_W-1:2] - 1'b1;
  assign out_eof_due = out_eol_due && out_line == cur_h - 1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      geo_wr_q    <= '0;
      geo_rd_q    <= '0;
      geo_count_q <= '0;
      out_open_q  <= 1'b0;
      out_line_q  <= '0;
      out_beat_q  <= '0;
    end else begin
      if (map_push && map_push_sb[LTM_SB_SOF]) begin
        geo_w_q[geo_wr_q] <= push_w;
        geo_h_q[geo_wr_q] <= push_h;
        geo_wr_q <= geo_wr_q + 2'd1;
      end
      geo_count_q <= geo_count_q + 3'(map_push && map_push_sb[LTM_SB_SOF]) - 3'(pop && out_eof_due);
      if (pop) begin
        if (out_eof_due) begin
          out_open_q <= 1'b0;
          geo_rd_q   <= geo_rd_q + 2'd1;
          out_line_q <= '0;
          out_beat_q <= '0;
        end else begin
          out_open_q <= 1'b1;
          out_beat_q <= out_eol_due ? '0 : out_beat + 1'b1;
          out_line_q <= out_line + LTM_Y_W'(out_eol_due);
        end
      end
    end
  end

  property p_one_start;
    @(posedge clk) disable iff (!rst_n) pop |-> out_sof == !out_open_q;
  endproperty
  a_one_start :
  assert property (p_one_start)
  else $error("ant_ltm_map: frame start missing or inside a frame");

  property p_frame_known;
    @(posedge clk) disable iff (!rst_n) pop |-> geo_count_q != '0;
  endproperty
  a_frame_known :
  assert property (p_frame_known)
  else $error("ant_ltm_map: beat left before its frame entered the FIFO");

  property p_line_end;
    @(posedge clk) disable iff (!rst_n) pop |-> m_axis_tlast == out_eol_due;
  endproperty
  a_line_end :
  assert property (p_line_end)
  else $error("ant_ltm_map: line end not after W/4 beats");

endmodule

bind ant_ltm_map ant_ltm_map_checker #(
    .FIFO_DEPTH(FIFO_DEPTH),
    .COUNT_W   (CountW),
    .OCC_W     (OccW)
) u_map_checker (
    .clk               (clk),
    .rst_n             (rst_n),
    .ltm_csr_bank0     (ltm_csr_bank0),
    .ltm_csr_bank1     (ltm_csr_bank1),
    .ltm_in_valid      (ltm_in_valid),
    .ltm_map_credit    (ltm_map_credit),
    .ltm_map_frame_done(ltm_map_frame_done),
    .m_axis_tvalid     (m_axis_tvalid),
    .m_axis_tready     (m_axis_tready),
    .m_axis_tdata      (m_axis_tdata),
    .m_axis_tuser      (m_axis_tuser),
    .m_axis_tlast      (m_axis_tlast),
    .map_push          (map_push),
    .map_push_sb       (map_push_sb),
    .map_fifo_count    (map_fifo_count),
    .map_occ_q         (map_occ_q)
);
