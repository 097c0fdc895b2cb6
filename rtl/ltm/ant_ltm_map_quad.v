// Curve, detail gain and log gain d = out_log - Lf of one quad, seven stages.
module ant_ltm_map_quad (
    clk,
    ltm_csr_curve,
    quad_bank,
    quad_k,
    quad_l,
    quad_b,
    quad_d
);

  /* verilator lint_off UNUSEDPARAM */
  // The shared include files define many names this unit does not use.
  `include "ant_ltm_defs.vh"
  `include "ant_ltm_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire [LTM_CURVE_BUS_W-1:0] ltm_csr_curve;
  input wire quad_bank;  // curve bank of the quad's frame
  input wire [LTM_K_W-1:0] quad_k;  // detail gain, at most 256
  input wire [LTM_LOGF_W-1:0] quad_l;
  input wire [LTM_LOGF_W-1:0] quad_b;
  output wire [LTM_ODD_W-1:0] quad_d;

  localparam integer Groups = 11;  // eight entries per group, the last holds entry 80 alone
  localparam integer GroupSpan = 9;  // a group and the first entry of the next
  localparam integer LastEntry = LTM_CURVE_N - 1;
  localparam integer ClampInt = LastEntry * 256;  // B of 20 stops
  localparam [LTM_LOGF_W-1:0] ClampB = ClampInt[LTM_LOGF_W-1:0];
  localparam integer SumW = 26;  // out_log in 1/65536 stop

  // INDEX
  reg [           3:0] quad_group_q1;
  reg [           2:0] quad_pos_q1;
  reg [           7:0] quad_f_q1;
  reg                  quad_bank_q1;
  reg [   LTM_K_W-1:0] quad_k_q1;
  reg [LTM_LOGF_W-1:0] quad_l_q1;
  reg [  LTM_LOGF_W:0] quad_lb_q1;

  always @(posedge clk) begin
    if (quad_b >= ClampB) begin
      quad_group_q1 <= 4'd10;
      quad_pos_q1   <= 3'd0;
      quad_f_q1     <= 8'd0;
    end else begin
      quad_group_q1 <= quad_b[14:11];
      quad_pos_q1   <= quad_b[10:8];
      quad_f_q1     <= quad_b[7:0];
    end
    quad_bank_q1 <= quad_bank;
    quad_k_q1    <= quad_k;
    quad_l_q1    <= quad_l;
    quad_lb_q1   <= {1'b0, quad_l} - {1'b0, quad_b};
  end

  // GROUP SELECT
  // The table is read in two steps, group by bank and index bits 6:3 first, to keep each
  // stage to a 22-way and a 9-way select.
  reg [LTM_CURVE_W-1:0] quad_group_sel[0:GroupSpan-1];
  reg [LTM_CURVE_W-1:0] quad_group_q2 [0:GroupSpan-1];
  reg [            2:0] quad_pos_q2;
  reg [            7:0] quad_f_q2;
  reg [    LTM_K_W-1:0] quad_k_q2;
  reg [ LTM_LOGF_W-1:0] quad_l_q2;
  reg [   LTM_LOGF_W:0] quad_lb_q2;

  always @(*) begin : group_select
    integer index;
    integer bank;
    integer group;
    integer entry;

    for (entry = 0; entry < GroupSpan; entry = entry + 1) begin
      quad_group_sel[entry] = {LTM_CURVE_W{1'b0}};
      for (bank = 0; bank < 2; bank = bank + 1) begin
        for (group = 0; group < Groups; group = group + 1) begin
          index = group * 8 + entry;
          if (index > LastEntry) begin
            index = LastEntry;
          end
          if (quad_bank_q1 == bank[0] && quad_group_q1 == group[3:0]) begin
            quad_group_sel[entry] = ltm_csr_curve[(bank*LTM_CURVE_N+index)*LTM_CURVE_W+:LTM_CURVE_W];
          end
        end
      end
    end
  end

  always @(posedge clk) begin : group_register
    integer entry;

    for (entry = 0; entry < GroupSpan; entry = entry + 1) begin
      quad_group_q2[entry] <= quad_group_sel[entry];
    end
    quad_pos_q2 <= quad_pos_q1;
    quad_f_q2   <= quad_f_q1;
    quad_k_q2   <= quad_k_q1;
    quad_l_q2   <= quad_l_q1;
    quad_lb_q2  <= quad_lb_q1;
  end

  // ENTRY SELECT AND DETAIL PRODUCT
  reg [LTM_CURVE_W-1:0] quad_lo_q3;
  reg [LTM_CURVE_W-1:0] quad_hi_q3;
  reg [            7:0] quad_f_q3;
  reg [       SumW-1:0] quad_kp_q3;
  reg [ LTM_LOGF_W-1:0] quad_l_q3;

  always @(posedge clk) begin
    quad_lo_q3 <= quad_group_q2[{1'b0, quad_pos_q2}];
    quad_hi_q3 <= quad_group_q2[{1'b0, quad_pos_q2}+4'd1];
    quad_f_q3  <= quad_f_q2;
    quad_kp_q3 <= $signed({1'b0, quad_k_q2}) * $signed(quad_lb_q2);
    quad_l_q3  <= quad_l_q2;
  end

  // CURVE STEP AND BASE
  // The rounding constant fills the zero bits below the entry, so one adder forms the base.
  reg [ LTM_CURVE_W:0] quad_dc_q4;
  reg [      SumW-1:0] quad_base_q4;
  reg [           7:0] quad_f_q4;
  reg [LTM_LOGF_W-1:0] quad_l_q4;

  always @(posedge clk) begin
    quad_dc_q4   <= {1'b0, quad_hi_q3} - {1'b0, quad_lo_q3};
    quad_base_q4 <= {6'd0, quad_lo_q3, 8'd32} + quad_kp_q3;
    quad_f_q4    <= quad_f_q3;
    quad_l_q4    <= quad_l_q3;
  end

  // CURVE PRODUCT
  reg [      SumW-1:0] quad_fp_q5;
  reg [      SumW-1:0] quad_base_q5;
  reg [LTM_LOGF_W-1:0] quad_l_q5;

  always @(posedge clk) begin
    quad_fp_q5   <= $signed({1'b0, quad_f_q4}) * $signed(quad_dc_q4);
    quad_base_q5 <= quad_base_q4;
    quad_l_q5    <= quad_l_q4;
  end

  // OUTPUT LOG
  // out_log stays within +/-2^19 in 1/1024 stop, so bits 25:6 of the sum hold it.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SumW-1:0] quad_sum;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [19:0] quad_out_log_q6;
  reg [LTM_LOGF_W-1:0] quad_l_q6;

  assign quad_sum = quad_base_q5 + quad_fp_q5;

  always @(posedge clk) begin
    quad_out_log_q6 <= quad_sum[SumW-1:6];
    quad_l_q6       <= quad_l_q5;
  end

  // LOG GAIN
  wire [20:0] quad_gain;
  reg [LTM_ODD_W-1:0] quad_d_q7;

  assign quad_gain = {quad_out_log_q6[19], quad_out_log_q6} - {6'd0, quad_l_q6};

  always @(posedge clk) begin
    if (quad_gain[20] && !(&quad_gain[19:15])) begin
      quad_d_q7 <= {1'b1, {(LTM_ODD_W - 1) {1'b0}}};
    end else if (!quad_gain[20] && (|quad_gain[19:15])) begin
      quad_d_q7 <= {1'b0, {(LTM_ODD_W - 1) {1'b1}}};
    end else begin
      quad_d_q7 <= quad_gain[LTM_ODD_W-1:0];
    end
  end

  assign quad_d = quad_d_q7;

endmodule
