// Green binning of 16-pixel words into four 4x4 block values.
module ant_me_bin (
    clk,
    rst_n,
    bin_in_valid,
    bin_in_line,
    bin_in_word,
    bin_in_last,
    bin_in_green,
    bin_out_valid,
    bin_out_row,
    bin_out_word,
    bin_out_last,
    bin_out_data
);

  /* verilator lint_off UNUSEDPARAM */
  // The shared include files define many names this module does not use.
  `include "ant_params.vh"
  `include "ant_me_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire bin_in_valid;
  input wire [ANT_Y_W-1:0] bin_in_line;
  input wire [ANT_ME_TILE_W-1:0] bin_in_word;
  input wire bin_in_last;
  input wire [ANT_ME_GREENS*ANT_CPIX_W-1:0] bin_in_green;
  output reg bin_out_valid;
  output reg [ANT_ME_BCOL_W-1:0] bin_out_row;
  output reg [ANT_ME_TILE_W-1:0] bin_out_word;
  output reg bin_out_last;
  output reg [ANT_ME_BWORD_W-1:0] bin_out_data;

  // STAGE 1, PAIR SUMS
  reg s1_valid_q;
  reg [ANT_Y_W-1:0] line_s1;
  reg [ANT_ME_TILE_W-1:0] word_s1;
  reg last_s1;
  reg [ANT_ME_PART_W-1:0] pair_s1;

  integer block;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= bin_in_valid;
    end
  end

  always @(posedge clk) begin
    if (bin_in_valid) begin
      line_s1 <= bin_in_line;
      word_s1 <= bin_in_word;
      last_s1 <= bin_in_last;
      for (block = 0; block < 4; block = block + 1) begin
        pair_s1[block*ANT_ME_PAIR_W+:ANT_ME_PAIR_W] <=
            {1'b0, bin_in_green[2*block*ANT_CPIX_W+:ANT_CPIX_W]}
            + {1'b0, bin_in_green[(2*block+1)*ANT_CPIX_W+:ANT_CPIX_W]};
      end
    end
  end

  // LINE PARTIALS
  // Lines 0 to 2 of a block row each write their own bank, and line 3 reads
  // all three, so no bank is read and written in one cycle.
  wire [ANT_ME_PART_W-1:0] part_rdata[0:2];
  wire s1_final;

  assign s1_final = (line_s1[1:0] == 2'd3);

  genvar part_index;
  generate
    for (part_index = 0; part_index < 3; part_index = part_index + 1) begin : g_part
      wire part_wr;

      assign part_wr = s1_valid_q && (line_s1[1:0] == part_index);

      ant_ram_sp #(
          .DEPTH (ANT_BAND_DEPTH),
          .WIDTH (ANT_ME_PART_W),
          .ADDR_W(ANT_ME_TILE_W)
      ) u_ram (
          .clk      (clk),
          .ram_en   (part_wr || (s1_valid_q && s1_final)),
          .ram_we   (part_wr),
          .ram_addr (word_s1),
          .ram_wdata(pair_s1),
          .ram_rdata(part_rdata[part_index])
      );
    end
  endgenerate

  // STAGE 2, LAST LINE WAITS FOR THE READ
  reg s2_valid_q;
  reg [ANT_ME_BCOL_W-1:0] row_s2;
  reg [ANT_ME_TILE_W-1:0] word_s2;
  reg last_s2;
  reg [ANT_ME_PART_W-1:0] pair_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid_q <= 1'b0;
    end else begin
      s2_valid_q <= s1_valid_q && s1_final;
    end
  end

  always @(posedge clk) begin
    row_s2  <= line_s1[ANT_Y_W-1:2];
    word_s2 <= word_s1;
    last_s2 <= last_s1;
    pair_s2 <= pair_s1;
  end

  // STAGE 3, TWO HALF SUMS
  reg s3_valid_q;
  reg [ANT_ME_BCOL_W-1:0] row_s3;
  reg [ANT_ME_TILE_W-1:0] word_s3;
  reg last_s3;
  reg [4*(ANT_ME_PAIR_W+1)-1:0] upper_s3;
  reg [4*(ANT_ME_PAIR_W+1)-1:0] lower_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s3_valid_q <= 1'b0;
    end else begin
      s3_valid_q <= s2_valid_q;
    end
  end

  always @(posedge clk) begin
    row_s3  <= row_s2;
    word_s3 <= word_s2;
    last_s3 <= last_s2;
    for (block = 0; block < 4; block = block + 1) begin
      upper_s3[block*(ANT_ME_PAIR_W+1)+:ANT_ME_PAIR_W+1] <=
          {1'b0, part_rdata[0][block*ANT_ME_PAIR_W+:ANT_ME_PAIR_W]}
          + {1'b0, part_rdata[1][block*ANT_ME_PAIR_W+:ANT_ME_PAIR_W]};
      lower_s3[block*(ANT_ME_PAIR_W+1)+:ANT_ME_PAIR_W+1] <=
          {1'b0, part_rdata[2][block*ANT_ME_PAIR_W+:ANT_ME_PAIR_W]}
          + {1'b0, pair_s2[block*ANT_ME_PAIR_W+:ANT_ME_PAIR_W]};
    end
  end

  // STAGE 4, BLOCK SUMS
  reg [ANT_ME_PAIR_W+1:0] block_sum[0:3];

  always @(*) begin
    for (block = 0; block < 4; block = block + 1) begin
      block_sum[block] = {1'b0, upper_s3[block*(ANT_ME_PAIR_W+1)+:ANT_ME_PAIR_W+1]}
          + {1'b0, lower_s3[block*(ANT_ME_PAIR_W+1)+:ANT_ME_PAIR_W+1]};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bin_out_valid <= 1'b0;
    end else begin
      bin_out_valid <= s3_valid_q;
    end
  end

  always @(posedge clk) begin
    bin_out_row  <= row_s3;
    bin_out_word <= word_s3;
    bin_out_last <= last_s3;
    for (block = 0; block < 4; block = block + 1) begin
      bin_out_data[block*ANT_ME_BVAL_W+:ANT_ME_BVAL_W] <= block_sum[block][ANT_ME_PAIR_W+1:3];
    end
  end

endmodule
