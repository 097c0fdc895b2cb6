// Vertex column accumulator of the splat: bin increments, running sums, flush snapshot.
module ant_ltm_splat_column (
    clk,
    rst_n,
    col_use,
    col_last,
    col_bin0,
    col_bin1,
    col_l0,
    col_l1,
    col_flush,
    col_flush_data
);

  /* verilator lint_off UNUSEDPARAM */
  `include "ant_ltm_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer IncW = LTM_LOG_W + 1;  // L of two quads
  localparam integer IncCntW = 2;

  input wire clk;
  input wire rst_n;
  input wire col_use;
  input wire col_last;
  input wire [LTM_BIN_W-1:0] col_bin0;
  input wire [LTM_BIN_W-1:0] col_bin1;
  input wire [LTM_LOG_W-1:0] col_l0;
  input wire [LTM_LOG_W-1:0] col_l1;
  output wire col_flush;
  output wire [LTM_SPLAT_WORD_W-1:0] col_flush_data;

  // BIN INCREMENTS
  reg use_s2;
  reg last_s2;
  reg [IncW-1:0] inc_sum_s2[0:LTM_BINS-1];
  reg [IncCntW-1:0] inc_cnt_s2[0:LTM_BINS-1];
  integer bin;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      use_s2  <= 1'b0;
      last_s2 <= 1'b0;
    end else begin
      use_s2  <= col_use;
      last_s2 <= col_use & col_last;
    end
  end

  always @(posedge clk) begin
    for (bin = 0; bin < LTM_BINS; bin = bin + 1) begin
      inc_sum_s2[bin] <= ((col_bin0 == bin[LTM_BIN_W-1:0]) ? {1'b0, col_l0} : {IncW{1'b0}}) +
          ((col_bin1 == bin[LTM_BIN_W-1:0]) ? {1'b0, col_l1} : {IncW{1'b0}});
      inc_cnt_s2[bin] <= {1'b0, col_bin0 == bin[LTM_BIN_W-1:0]} +
          {1'b0, col_bin1 == bin[LTM_BIN_W-1:0]};
    end
  end

  // RUNNING SUMS
  // A column starts from the first beat's increments, so the sums need no clear and no reset.
  reg fresh_q;
  reg [LTM_SUM_W-1:0] sum_q[0:LTM_BINS-1];
  reg [LTM_CNT_W-1:0] cnt_q[0:LTM_BINS-1];
  reg flush_q;
  reg [LTM_SPLAT_WORD_W-1:0] flush_data_q;
  reg [LTM_SUM_W-1:0] sum_next[0:LTM_BINS-1];
  reg [LTM_CNT_W-1:0] cnt_next[0:LTM_BINS-1];

  always @(*) begin
    for (bin = 0; bin < LTM_BINS; bin = bin + 1) begin
      sum_next[bin] = (fresh_q ? {LTM_SUM_W{1'b0}} : sum_q[bin]) +
          {{(LTM_SUM_W - IncW) {1'b0}}, inc_sum_s2[bin]};
      cnt_next[bin] = (fresh_q ? {LTM_CNT_W{1'b0}} : cnt_q[bin]) +
          {{(LTM_CNT_W - IncCntW) {1'b0}}, inc_cnt_s2[bin]};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fresh_q <= 1'b1;
      flush_q <= 1'b0;
    end else begin
      flush_q <= last_s2;
      if (use_s2) begin
        fresh_q <= last_s2;
      end
    end
  end

  always @(posedge clk) begin
    for (bin = 0; bin < LTM_BINS; bin = bin + 1) begin
      if (use_s2) begin
        sum_q[bin] <= sum_next[bin];
        cnt_q[bin] <= cnt_next[bin];
      end
      if (last_s2) begin
        flush_data_q[bin*LTM_ACC_W+:LTM_SUM_W] <= sum_next[bin];
        flush_data_q[bin*LTM_ACC_W+LTM_SUM_W+:LTM_CNT_W] <= cnt_next[bin];
      end
    end
  end

  assign col_flush = flush_q;
  assign col_flush_data = flush_data_q;

endmodule
