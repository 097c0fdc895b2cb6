// Reciprocal of a normalized 16-bit mantissa: seed table and one Newton step, five stages.
module ant_mrg_recip (
    input  wire        clk,
    input  wire        recip_en,
    input  wire [15:0] recip_m,
    output wire [15:0] recip_r
);

  `include "ant_mrg_recip_table.vh"

  // SEED
  reg [15:0] recip_m_s1;
  reg [15:0] recip_t_s1;

  always @(posedge clk) begin
    if (recip_en) begin
      recip_m_s1 <= recip_m;
      recip_t_s1 <= ANT_MRG_RECIP_SEED[16*recip_m[14:9]+:16];
    end
  end

  // ERROR PRODUCT
  reg [31:0] recip_p_s2;
  reg [15:0] recip_t_s2;

  always @(posedge clk) begin
    if (recip_en) begin
      recip_p_s2 <= recip_m_s1 * recip_t_s1;
      recip_t_s2 <= recip_t_s1;
    end
  end

  // DEVIATION FROM ONE
  // The deviation stays inside +/-2^24 for every mantissa, so 33 bits hold it and the
  // shifted value fits a 15-bit magnitude. Bits below 9 are dropped by the shift.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [32:0] recip_dev = {2'b01, 31'd0} - {1'b0, recip_p_s2};
  wire [23:0] recip_dev_neg = ~recip_dev[32:9];
  /* verilator lint_on UNUSEDSIGNAL */
  reg         recip_neg_s3;
  reg  [14:0] recip_mag_s3;
  reg  [15:0] recip_t_s3;

  always @(posedge clk) begin
    if (recip_en) begin
      recip_neg_s3 <= recip_dev[32];
      recip_mag_s3 <= recip_dev[32] ? recip_dev_neg[14:0] + 15'd1 : recip_dev[23:9];
      recip_t_s3   <= recip_t_s2;
    end
  end

  // CORRECTION PRODUCT
  // Only the correction above bit 22 is added.
  /* verilator lint_off UNUSEDSIGNAL */
  reg [30:0] recip_g_s4;
  /* verilator lint_on UNUSEDSIGNAL */
  reg        recip_neg_s4;
  reg [15:0] recip_t_s4;

  always @(posedge clk) begin
    if (recip_en) begin
      recip_g_s4   <= recip_t_s3 * recip_mag_s3;
      recip_neg_s4 <= recip_neg_s3;
      recip_t_s4   <= recip_t_s3;
    end
  end

  // NEWTON RESULT
  reg [15:0] recip_r_s5;

  always @(posedge clk) begin
    if (recip_en) begin
      recip_r_s5 <= recip_neg_s4 ? recip_t_s4 - {7'd0, recip_g_s4[30:22]} :
          recip_t_s4 + {7'd0, recip_g_s4[30:22]};
    end
  end

  assign recip_r = recip_r_s5;

endmodule
