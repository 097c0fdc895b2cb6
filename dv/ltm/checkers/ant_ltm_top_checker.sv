// Bound assertions for ant_ltm_top: output stream handshake and ports held in reset.
module ant_ltm_top_checker (
    clk,
    ltm_rst_n,
    s_axis_tready,
    m_axis_tvalid,
    m_axis_tready,
    m_axis_tdata,
    m_axis_tuser,
    m_axis_tlast,
    pready
);

  `include "ant_ltm_defs.vh"

  input logic clk;
  input logic ltm_rst_n;
  input logic s_axis_tready;
  input logic m_axis_tvalid;
  input logic m_axis_tready;
  input logic [LTM_OUT_BEAT_W-1:0] m_axis_tdata;
  input logic [LTM_TUSER_OUT_W-1:0] m_axis_tuser;
  input logic m_axis_tlast;
  input logic pready;

  logic past_valid = 1'b0;
  logic ltm_rst_n_q;

  always_ff @(posedge clk) begin
    past_valid  <= 1'b1;
    ltm_rst_n_q <= ltm_rst_n;
  end

  // ARMING
  // Nothing is checked before the first reset, so the random power-on state raises no failure.
  logic armed_q = 1'b0;

  always_ff @(posedge clk) begin
    if (!ltm_rst_n) armed_q <= 1'b1;
  end

  // The formatter splits the arguments of sampled-value functions one per line, so the
  // properties below keep a hand layout.
  // verilog_format: off

  // OUTPUT STREAM
  a_valid_held :
  assert property (@(posedge clk) disable iff (!ltm_rst_n || !armed_q)
      m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid);

  a_payload_stable :
  assert property (@(posedge clk) disable iff (!ltm_rst_n || !armed_q)
      m_axis_tvalid && !m_axis_tready |=>
      $stable(m_axis_tdata) && $stable(m_axis_tuser) && $stable(m_axis_tlast));

  // RESET
  // The block's reset is the synchronized one, so the ports are checked from its second edge in
  // reset and in the first cycle after its release.
  a_quiet_in_reset :
  assert property (@(posedge clk)
      past_valid && !ltm_rst_n && !ltm_rst_n_q |-> !s_axis_tready && !m_axis_tvalid && !pready);

  a_quiet_after_reset :
  assert property (@(posedge clk)
      past_valid && ltm_rst_n && !ltm_rst_n_q |-> !s_axis_tready && !m_axis_tvalid && !pready);

  // verilog_format: on

endmodule

bind ant_ltm_top ant_ltm_top_checker u_top_checker (
    .clk          (clk),
    .ltm_rst_n    (ltm_rst_n),
    .s_axis_tready(s_axis_tready),
    .m_axis_tvalid(m_axis_tvalid),
    .m_axis_tready(m_axis_tready),
    .m_axis_tdata (m_axis_tdata),
    .m_axis_tuser (m_axis_tuser),
    .m_axis_tlast (m_axis_tlast),
    .pready       (pready)
);
