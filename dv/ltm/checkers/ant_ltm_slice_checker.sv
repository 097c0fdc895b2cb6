// Bound assertions for ant_ltm_slice: fixed latency, frame markers, grid reads and B = L.
module ant_ltm_slice_checker #(
    parameter int LATENCY = 18
) (
    clk,
    rst_n,
    ltm_csr_bank0,
    ltm_csr_bank1,
    ltm_guide_valid,
    ltm_guide_sb,
    ltm_slice_sof,
    ltm_slice_par,
    ltm_slice_eof,
    ltm_slice_rd_en,
    ltm_slice_rd_col,
    ltm_slice_rd_row,
    ltm_slice_valid,
    ltm_slice_sb,
    ltm_slice_l,
    ltm_slice_b,
    slice_grid_ok_q
);

  // The shared include files define more names than the checker uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "ant_ltm_defs.vh"
  `include "ant_ltm_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input logic clk;
  input logic rst_n;
  input logic [LTM_CFG_W-1:0] ltm_csr_bank0;
  input logic [LTM_CFG_W-1:0] ltm_csr_bank1;
  input logic ltm_guide_valid;
  input logic [LTM_SB_W-1:0] ltm_guide_sb;
  input logic ltm_slice_sof;
  input logic ltm_slice_par;
  input logic ltm_slice_eof;
  input logic ltm_slice_rd_en;
  input logic [LTM_GX_W-1:0] ltm_slice_rd_col;
  input logic [LTM_GY_W-1:0] ltm_slice_rd_row;
  input logic ltm_slice_valid;
  input logic [LTM_SB_W-1:0] ltm_slice_sb;
  input logic [LTM_QUADS*LTM_LOGF_W-1:0] ltm_slice_l;
  input logic [LTM_QUADS*LTM_LOGF_W-1:0] ltm_slice_b;
  // internals
  input logic slice_grid_ok_q;

  // FIXED LATENCY
  logic [LATENCY-1:0] valid_line_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_line_q <= '0;
    end else begin
      valid_line_q <= {valid_line_q[LATENCY-2:0], ltm_guide_valid};
    end
  end

  property p_latency;
    @(posedge clk) disable iff (!rst_n) ltm_slice_valid == valid_line_q[LATENCY-1];
  endproperty
  a_latency :
  assert property (p_latency)
  else $error("ant_ltm_slice: output beat not at the fixed latency");

  // FRAME MARKERS
  logic frame_open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_open_q <= 1'b0;
    end else if (ltm_slice_sof) begin
      frame_open_q <= 1'b1;
    end else if (ltm_slice_eof) begin
      frame_open_q <= 1'b0;
    end
  end

  property p_marker_order;
    @(posedge clk) disable iff (!rst_n)
      !(ltm_slice_sof && ltm_slice_eof) && !(ltm_slice_sof && frame_open_q) &&
          !(ltm_slice_eof && !frame_open_q);
  endproperty
  a_marker_order :
  assert property (p_marker_order)
  else $error("ant_ltm_slice: frame markers out of order");

  // LINE ORDER
  // The column slots are reloaded at each pair line start, which relies on an odd line
  // between two pair lines.
  logic last_pair_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_pair_q <= 1'b0;
    end else if (ltm_guide_valid) begin
      last_pair_q <= ltm_guide_sb[LTM_SB_KIND] == 1'(LTM_KIND_PAIR);
    end
  end

  property p_pair_lines_apart;
    @(posedge clk) disable iff (!rst_n)
      ltm_guide_valid && ltm_guide_sb[LTM_SB_KIND] == 1'(LTM_KIND_PAIR) &&
          ltm_guide_sb[LTM_SB_SOL] |-> !last_pair_q;
  endproperty
  a_pair_lines_apart :
  assert property (p_pair_lines_apart)
  else $error("ant_ltm_slice: pair line follows a pair line");

  // GRID READS
  // Every read stays inside the grid of the frame at the slicer.
  logic [LTM_S_SEL_W-1:0] marker_s;
  logic [LTM_X_W-1:0] marker_w;
  logic [LTM_Y_W-1:0] marker_h;
  int spacing;
  int columns;
  int rows;

  assign marker_s = ltm_slice_par ? ltm_csr_bank1[LTM_CFG_S_LSB+:LTM_S_SEL_W] :
      ltm_csr_bank0[LTM_CFG_S_LSB+:LTM_S_SEL_W];
  assign marker_w = ltm_slice_par ? ltm_csr_bank1[LTM_CFG_W_LSB+:LTM_X_W] :
      ltm_csr_bank0[LTM_CFG_W_LSB+:LTM_X_W];
  assign marker_h = ltm_slice_par ? ltm_csr_bank1[LTM_CFG_H_LSB+:LTM_Y_W] :
      ltm_csr_bank0[LTM_CFG_H_LSB+:LTM_Y_W];
  assign spacing = 32 << marker_s;
  assign columns = (int'(marker_w) - 1) / spacing + 2;
  assign rows = (int'(marker_h) - 1) / spacing + 2;

  property p_read_inside;
    @(posedge clk) disable iff (!rst_n)
      ltm_slice_rd_en |-> frame_open_q && int'(ltm_slice_rd_col) < columns &&
          int'(ltm_slice_rd_row) + 1 < rows;
  endproperty
  a_read_inside :
  assert property (p_read_inside)
  else $error("ant_ltm_slice: grid read outside the frame's grid");

  // GLOBAL MODE
  logic out_local;

  assign out_local = ltm_slice_sb[LTM_SB_PAR] ? ltm_csr_bank1[LTM_CFG_LOCAL] :
      ltm_csr_bank0[LTM_CFG_LOCAL];

  property p_global_b;
    @(posedge clk) disable iff (!rst_n)
      ltm_slice_valid && ltm_slice_sb[LTM_SB_KIND] == 1'(LTM_KIND_PAIR) &&
          !(out_local && slice_grid_ok_q) |-> ltm_slice_b == ltm_slice_l;
  endproperty
  a_global_b :
  assert property (p_global_b)
  else $error("ant_ltm_slice: B differs from L in global mode or without a grid");

endmodule

bind ant_ltm_slice ant_ltm_slice_checker #(
    .LATENCY(SliceLatency)
) u_slice_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .ltm_csr_bank0   (ltm_csr_bank0),
    .ltm_csr_bank1   (ltm_csr_bank1),
    .ltm_guide_valid (ltm_guide_valid),
    .ltm_guide_sb    (ltm_guide_sb),
    .ltm_slice_sof   (ltm_slice_sof),
    .ltm_slice_par   (ltm_slice_par),
    .ltm_slice_eof   (ltm_slice_eof),
    .ltm_slice_rd_en (ltm_slice_rd_en),
    .ltm_slice_rd_col(ltm_slice_rd_col),
    .ltm_slice_rd_row(ltm_slice_rd_row),
    .ltm_slice_valid (ltm_slice_valid),
    .ltm_slice_sb    (ltm_slice_sb),
    .ltm_slice_l     (ltm_slice_l),
    .ltm_slice_b     (ltm_slice_b),
    .slice_grid_ok_q (slice_grid_ok_q)
);
