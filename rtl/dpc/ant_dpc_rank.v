// Rank test and median of one pixel against its same-color neighbours.
module ant_dpc_rank (
    clk,
    dpc_nb,
    dpc_nb_used,
    dpc_pix,
    dpc_thr_s3,
    dpc_pix_s5,
    dpc_median_s5,
    dpc_defect_s5
);

  /* verilator lint_off UNUSEDPARAM */
  // The shared include files define many names this unit does not use.
  `include "ant_params.vh"
  `include "ant_sideband.vh"
  `include "ant_regs.vh"
  `include "ant_dpc_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire [ANT_DPC_NB*ANT_PIX_W-1:0] dpc_nb;
  input wire [ANT_DPC_NB-1:0] dpc_nb_used;
  input wire [ANT_PIX_W-1:0] dpc_pix;
  input wire [ANT_CFG_DPC_THR_W-1:0] dpc_thr_s3;
  output reg [ANT_PIX_W-1:0] dpc_pix_s5;
  output reg [ANT_PIX_W-1:0] dpc_median_s5;
  output reg dpc_defect_s5;

  // SORTING NETWORK
  // Batcher odd-even merge sort of eight keys, two of its six layers per
  // stage. An unused tap gets the top key bit, so the k neighbours in use
  // end up in places 0 to k-1.
  localparam integer KEY_W = ANT_PIX_W + 1;
  reg [KEY_W-1:0] layer0[0:ANT_DPC_NB-1];
  reg [KEY_W-1:0] layer1[0:ANT_DPC_NB-1];
  reg [KEY_W-1:0] layer2[0:ANT_DPC_NB-1];
  reg [KEY_W-1:0] layer3[0:ANT_DPC_NB-1];
  reg [KEY_W-1:0] layer4[0:ANT_DPC_NB-1];
  reg [KEY_W-1:0] layer5[0:ANT_DPC_NB-1];
  reg [KEY_W-1:0] sort_s1[0:ANT_DPC_NB-1];
  reg [KEY_W-1:0] sort_s2[0:ANT_DPC_NB-1];
  reg [KEY_W-1:0] sort_s3[0:ANT_DPC_NB-1];
  reg [ANT_PIX_W-1:0] pix_s1;
  reg [ANT_PIX_W-1:0] pix_s2;
  reg [ANT_PIX_W-1:0] pix_s3;
  reg [ANT_DPC_PICK_W-1:0] pick_s1;
  reg [ANT_DPC_PICK_W-1:0] pick_s2;
  reg [ANT_DPC_PICK_W-1:0] pick_s3;
  integer i;

  function automatic [KEY_W-1:0] lower;
    input [KEY_W-1:0] first;
    input [KEY_W-1:0] second;
    begin
      lower = (first > second) ? second : first;
    end
  endfunction

  function automatic [KEY_W-1:0] upper;
    input [KEY_W-1:0] first;
    input [KEY_W-1:0] second;
    begin
      upper = (first > second) ? first : second;
    end
  endfunction

  // NEIGHBOUR COUNT
  // The taps in use are 8, 5, 3, 2 or 1, by rows and columns left after
  // reflection.
  reg [ANT_DPC_COUNT_W-1:0] used_count;
  reg [ ANT_DPC_PICK_W-1:0] pick_in;

  always @(*) begin
    used_count = {ANT_DPC_COUNT_W{1'b0}};
    for (i = 0; i < ANT_DPC_NB; i = i + 1) begin
      used_count = used_count + {{(ANT_DPC_COUNT_W - 1) {1'b0}}, dpc_nb_used[i]};
    end
    case (used_count)
      4'd8: pick_in = ANT_DPC_PICK_8;
      4'd5: pick_in = ANT_DPC_PICK_5;
      4'd3: pick_in = ANT_DPC_PICK_3;
      4'd2: pick_in = ANT_DPC_PICK_2;
      default: pick_in = ANT_DPC_PICK_1;
    endcase
  end

  // LAYERS 1 AND 2
  always @(*) begin
    for (i = 0; i < ANT_DPC_NB; i = i + 1) begin
      layer0[i] = {!dpc_nb_used[i], dpc_nb[i*ANT_PIX_W+:ANT_PIX_W]};
    end
    {layer0[0], layer0[1]} = {lower(layer0[0], layer0[1]), upper(layer0[0], layer0[1])};
    {layer0[2], layer0[3]} = {lower(layer0[2], layer0[3]), upper(layer0[2], layer0[3])};
    {layer0[4], layer0[5]} = {lower(layer0[4], layer0[5]), upper(layer0[4], layer0[5])};
    {layer0[6], layer0[7]} = {lower(layer0[6], layer0[7]), upper(layer0[6], layer0[7])};
    for (i = 0; i < ANT_DPC_NB; i = i + 1) begin
      layer1[i] = layer0[i];
    end
    {layer1[0], layer1[2]} = {lower(layer1[0], layer1[2]), upper(layer1[0], layer1[2])};
    {layer1[1], layer1[3]} = {lower(layer1[1], layer1[3]), upper(layer1[1], layer1[3])};
    {layer1[4], layer1[6]} = {lower(layer1[4], layer1[6]), upper(layer1[4], layer1[6])};
    {layer1[5], layer1[7]} = {lower(layer1[5], layer1[7]), upper(layer1[5], layer1[7])};
  end

  always @(posedge clk) begin
    for (i = 0; i < ANT_DPC_NB; i = i + 1) begin
      sort_s1[i] <= layer1[i];
    end
    pix_s1  <= dpc_pix;
    pick_s1 <= pick_in;
  end

  // LAYERS 3 AND 4
  always @(*) begin
    for (i = 0; i < ANT_DPC_NB; i = i + 1) begin
      layer2[i] = sort_s1[i];
    end
    {layer2[1], layer2[2]} = {lower(layer2[1], layer2[2]), upper(layer2[1], layer2[2])};
    {layer2[5], layer2[6]} = {lower(layer2[5], layer2[6]), upper(layer2[5], layer2[6])};
    for (i = 0; i < ANT_DPC_NB; i = i + 1) begin
      layer3[i] = layer2[i];
    end
    {layer3[0], layer3[4]} = {lower(layer3[0], layer3[4]), upper(layer3[0], layer3[4])};
    {layer3[1], layer3[5]} = {lower(layer3[1], layer3[5]), upper(layer3[1], layer3[5])};
    {layer3[2], layer3[6]} = {lower(layer3[2], layer3[6]), upper(layer3[2], layer3[6])};
    {layer3[3], layer3[7]} = {lower(layer3[3], layer3[7]), upper(layer3[3], layer3[7])};
  end

  always @(posedge clk) begin
    for (i = 0; i < ANT_DPC_NB; i = i + 1) begin
      sort_s2[i] <= layer3[i];
    end
    pix_s2  <= pix_s1;
    pick_s2 <= pick_s1;
  end

  // LAYERS 5 AND 6
  always @(*) begin
    for (i = 0; i < ANT_DPC_NB; i = i + 1) begin
      layer4[i] = sort_s2[i];
    end
    {layer4[2], layer4[4]} = {lower(layer4[2], layer4[4]), upper(layer4[2], layer4[4])};
    {layer4[3], layer4[5]} = {lower(layer4[3], layer4[5]), upper(layer4[3], layer4[5])};
    for (i = 0; i < ANT_DPC_NB; i = i + 1) begin
      layer5[i] = layer4[i];
    end
    {layer5[1], layer5[2]} = {lower(layer5[1], layer5[2]), upper(layer5[1], layer5[2])};
    {layer5[3], layer5[4]} = {lower(layer5[3], layer5[4]), upper(layer5[3], layer5[4])};
    {layer5[5], layer5[6]} = {lower(layer5[5], layer5[6]), upper(layer5[5], layer5[6])};
  end

  always @(posedge clk) begin
    for (i = 0; i < ANT_DPC_NB; i = i + 1) begin
      sort_s3[i] <= layer5[i];
    end
    pix_s3  <= pix_s2;
    pick_s3 <= pick_s2;
  end

  // STAGE 4, BOUNDS AND MIDDLE SUM
  // Place k-2 bounds a hot pixel, place 1 a cold one, and places
  // (k-1) >> 1 and k >> 1 give the median. A lone neighbour has no second
  // place on either side, so that pixel is never detected.
  reg [ANT_PIX_W-1:0] high_s3;
  reg [ANT_PIX_W-1:0] middle_low_s3;
  reg [ANT_PIX_W-1:0] middle_high_s3;
  reg [ANT_DPC_SUM_W-1:0] high_bound_s4;
  reg [ANT_DPC_SUM_W-1:0] pix_plus_s4;
  /* verilator lint_off UNUSEDSIGNAL */
  // Bit 0 is dropped by the halving.
  reg [ANT_DPC_SUM_W-1:0] middle_sum_s4;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [ANT_PIX_W-1:0] second_low_s4;
  reg [ANT_PIX_W-1:0] pix_s4;
  reg detect_s4;

  always @(*) begin
    case (pick_s3)
      ANT_DPC_PICK_8: begin
        high_s3        = sort_s3[6][ANT_PIX_W-1:0];
        middle_low_s3  = sort_s3[3][ANT_PIX_W-1:0];
        middle_high_s3 = sort_s3[4][ANT_PIX_W-1:0];
      end
      ANT_DPC_PICK_5: begin
        high_s3        = sort_s3[3][ANT_PIX_W-1:0];
        middle_low_s3  = sort_s3[2][ANT_PIX_W-1:0];
        middle_high_s3 = sort_s3[2][ANT_PIX_W-1:0];
      end
      ANT_DPC_PICK_3: begin
        high_s3        = sort_s3[1][ANT_PIX_W-1:0];
        middle_low_s3  = sort_s3[1][ANT_PIX_W-1:0];
        middle_high_s3 = sort_s3[1][ANT_PIX_W-1:0];
      end
      ANT_DPC_PICK_2: begin
        high_s3        = sort_s3[0][ANT_PIX_W-1:0];
        middle_low_s3  = sort_s3[0][ANT_PIX_W-1:0];
        middle_high_s3 = sort_s3[1][ANT_PIX_W-1:0];
      end
      default: begin
        high_s3        = sort_s3[0][ANT_PIX_W-1:0];
        middle_low_s3  = sort_s3[0][ANT_PIX_W-1:0];
        middle_high_s3 = sort_s3[0][ANT_PIX_W-1:0];
      end
    endcase
  end

  always @(posedge clk) begin
    high_bound_s4 <= {1'b0, high_s3} + {1'b0, dpc_thr_s3};
    pix_plus_s4   <= {1'b0, pix_s3} + {1'b0, dpc_thr_s3};
    middle_sum_s4 <= {1'b0, middle_low_s3} + {1'b0, middle_high_s3} + 1'b1;
    second_low_s4 <= sort_s3[1][ANT_PIX_W-1:0];
    pix_s4        <= pix_s3;
    detect_s4     <= (pick_s3 != ANT_DPC_PICK_1);
  end

  // STAGE 5, HOT OR COLD
  always @(posedge clk) begin
    dpc_pix_s5 <= pix_s4;
    dpc_median_s5 <= middle_sum_s4[ANT_DPC_SUM_W-1:1];
    dpc_defect_s5 <= detect_s4
        && (({1'b0, pix_s4} > high_bound_s4) || (pix_plus_s4 < {1'b0, second_low_s4}));
  end

  // UNUSED BITS
  /* verilator lint_off UNUSEDSIGNAL */
  // The places read are all in use, so their key bit is clear.
  wire unused_bits = sort_s3[0][ANT_PIX_W] || sort_s3[1][ANT_PIX_W] || sort_s3[2][ANT_PIX_W]
      || sort_s3[3][ANT_PIX_W] || sort_s3[4][ANT_PIX_W] || sort_s3[6][ANT_PIX_W]
      || |sort_s3[5] || |sort_s3[7];
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
