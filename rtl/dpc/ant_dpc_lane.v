// Six-line window, line concealment and detection rows of one exposure lane.
module ant_dpc_lane (
    clk,
    dpc_wr_fire,
    dpc_wr_bank,
    dpc_wr_addr,
    dpc_wr_word,
    dpc_rd_fire,
    dpc_rd_mode,
    dpc_rd_top_sel,
    dpc_rd_bottom_sel,
    dpc_rd_bank_cur,
    dpc_rd_bank_above,
    dpc_rd_bank_below,
    dpc_rd_addr,
    dpc_s1_valid,
    dpc_s2_valid,
    dpc_word_s2,
    dpc_top_s2,
    dpc_bottom_s2
);

  /* verilator lint_off UNUSEDPARAM */
  // The shared include files define many names this unit does not use.
  `include "ant_params.vh"
  `include "ant_sideband.vh"
  `include "ant_regs.vh"
  `include "ant_dpc_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;

  // INPUT WORD TURN
  input wire dpc_wr_fire;
  input wire [ANT_DPC_BANK_W-1:0] dpc_wr_bank;
  input wire [ANT_DPC_ADDR_W-1:0] dpc_wr_addr;
  input wire [ANT_DPC_LANE_WORD_W-1:0] dpc_wr_word;

  // READ TURN
  input wire dpc_rd_fire;
  input wire [ANT_DPC_MODE_W-1:0] dpc_rd_mode;
  input wire [ANT_DPC_ROW_W-1:0] dpc_rd_top_sel;
  input wire [ANT_DPC_ROW_W-1:0] dpc_rd_bottom_sel;
  input wire [ANT_DPC_BANK_W-1:0] dpc_rd_bank_cur;
  input wire [ANT_DPC_BANK_W-1:0] dpc_rd_bank_above;
  input wire [ANT_DPC_BANK_W-1:0] dpc_rd_bank_below;
  input wire [ANT_DPC_ADDR_W-1:0] dpc_rd_addr;

  // PIPELINE
  input wire dpc_s1_valid;
  input wire dpc_s2_valid;
  output wire [ANT_DPC_LANE_WORD_W-1:0] dpc_word_s2;
  output wire [ANT_DPC_LANE_WORD_W-1:0] dpc_top_s2;
  output wire [ANT_DPC_LANE_WORD_W-1:0] dpc_bottom_s2;

  // WRITE-BACK TURN
  // A concealed word goes back into its own line's bank, where the line two
  // below reads it as its upper neighbour.
  reg [ANT_DPC_MODE_W-1:0] mode_s1;
  reg [ANT_DPC_ROW_W-1:0] top_sel_s1;
  reg [ANT_DPC_ROW_W-1:0] bottom_sel_s1;
  reg [ANT_DPC_BANK_W-1:0] bank_cur_s1;
  reg [ANT_DPC_BANK_W-1:0] bank_above_s1;
  reg [ANT_DPC_BANK_W-1:0] bank_below_s1;
  reg [ANT_DPC_ADDR_W-1:0] addr_s1;
  reg [ANT_DPC_MODE_W-1:0] mode_s2;
  reg [ANT_DPC_BANK_W-1:0] bank_cur_s2;
  reg [ANT_DPC_ADDR_W-1:0] addr_s2;
  reg [ANT_DPC_LANE_WORD_W-1:0] word_s2;
  reg [ANT_DPC_LANE_WORD_W-1:0] top_s2;
  reg [ANT_DPC_LANE_WORD_W-1:0] bottom_s2;
  wire wb_fire;

  assign wb_fire = dpc_s2_valid && (mode_s2 != ANT_DPC_MODE_RAW);

  // BANKS
  wire [ANT_DPC_LANE_WORD_W-1:0] bank_rdata[0:ANT_DPC_LINES-1];

  genvar bank_index;
  generate
    for (bank_index = 0; bank_index < ANT_DPC_LINES; bank_index = bank_index + 1) begin : g_bank
      wire bank_wr;
      wire bank_wb;
      wire bank_rd;
      wire bank_en;
      wire [ANT_DPC_ADDR_W-1:0] bank_addr;
      wire [ANT_DPC_LANE_WORD_W-1:0] bank_wdata;

      assign bank_wr = dpc_wr_fire && (dpc_wr_bank == bank_index);
      assign bank_wb = wb_fire && (bank_cur_s2 == bank_index);
      assign bank_rd = dpc_rd_fire && ((dpc_rd_bank_cur == bank_index)
          || (dpc_rd_bank_above == bank_index) || (dpc_rd_bank_below == bank_index));
      assign bank_en = bank_wr || bank_wb || bank_rd;
      assign bank_addr = bank_wr ? dpc_wr_addr : (bank_wb ? addr_s2 : dpc_rd_addr);
      assign bank_wdata = bank_wr ? dpc_wr_word : word_s2;

      ant_ram_sp #(
          .DEPTH (ANT_DPC_DEPTH),
          .WIDTH (ANT_DPC_LANE_WORD_W),
          .ADDR_W(ANT_DPC_ADDR_W)
      ) u_ram (
          .clk      (clk),
          .ram_en   (bank_en),
          .ram_we   (bank_wr || bank_wb),
          .ram_addr (bank_addr),
          .ram_wdata(bank_wdata),
          .ram_rdata(bank_rdata[bank_index])
      );
    end
  endgenerate

  // STAGE 1, READ DATA
  always @(posedge clk) begin
    if (dpc_rd_fire) begin
      mode_s1       <= dpc_rd_mode;
      top_sel_s1    <= dpc_rd_top_sel;
      bottom_sel_s1 <= dpc_rd_bottom_sel;
      bank_cur_s1   <= dpc_rd_bank_cur;
      bank_above_s1 <= dpc_rd_bank_above;
      bank_below_s1 <= dpc_rd_bank_below;
      addr_s1       <= dpc_rd_addr;
    end
  end

  wire [ANT_DPC_LANE_WORD_W-1:0] cur_s1;
  wire [ANT_DPC_LANE_WORD_W-1:0] above_s1;
  wire [ANT_DPC_LANE_WORD_W-1:0] below_s1;
  wire [ANT_DPC_LANE_WORD_W-1:0] mean_s1;
  reg  [ANT_DPC_LANE_WORD_W-1:0] conceal_s1;
  reg  [ANT_DPC_LANE_WORD_W-1:0] top_s1;
  reg  [ANT_DPC_LANE_WORD_W-1:0] bottom_s1;

  assign cur_s1   = bank_rdata[bank_cur_s1];
  assign above_s1 = bank_rdata[bank_above_s1];
  assign below_s1 = bank_rdata[bank_below_s1];

  // ROUNDED MEAN PER PIXEL
  genvar pix;
  generate
    for (pix = 0; pix < ANT_DPC_WORD_PIX; pix = pix + 1) begin : g_mean
      /* verilator lint_off UNUSEDSIGNAL */
      // Bit 0 is dropped by the rounding shift.
      wire [ANT_PIX_W:0] pix_sum;
      /* verilator lint_on UNUSEDSIGNAL */

      assign pix_sum = {1'b0, above_s1[pix*ANT_PIX_W+:ANT_PIX_W]}
          + {1'b0, below_s1[pix*ANT_PIX_W+:ANT_PIX_W]} + 1'b1;
      assign mean_s1[pix*ANT_PIX_W+:ANT_PIX_W] = pix_sum[ANT_PIX_W:1];
    end
  endgenerate

  always @(*) begin
    case (mode_s1)
      ANT_DPC_MODE_RAW:   conceal_s1 = cur_s1;
      ANT_DPC_MODE_MEAN:  conceal_s1 = mean_s1;
      ANT_DPC_MODE_ABOVE: conceal_s1 = above_s1;
      ANT_DPC_MODE_BELOW: conceal_s1 = below_s1;
      default:            conceal_s1 = {ANT_DPC_LANE_WORD_W{1'b0}};
    endcase
  end

  // DETECTION ROWS
  always @(*) begin
    case (top_sel_s1)
      ANT_DPC_ROW_ABOVE: top_s1 = above_s1;
      ANT_DPC_ROW_BELOW: top_s1 = below_s1;
      default:           top_s1 = conceal_s1;
    endcase
    case (bottom_sel_s1)
      ANT_DPC_ROW_ABOVE: bottom_s1 = above_s1;
      ANT_DPC_ROW_BELOW: bottom_s1 = below_s1;
      default:           bottom_s1 = conceal_s1;
    endcase
  end

  // STAGE 2, CONCEALED WORD AND ROWS
  always @(posedge clk) begin
    if (dpc_s1_valid) begin
      mode_s2     <= mode_s1;
      bank_cur_s2 <= bank_cur_s1;
      addr_s2     <= addr_s1;
      word_s2     <= conceal_s1;
      top_s2      <= top_s1;
      bottom_s2   <= bottom_s1;
    end
  end

  assign dpc_word_s2   = word_s2;
  assign dpc_top_s2    = top_s2;
  assign dpc_bottom_s2 = bottom_s2;

endmodule
