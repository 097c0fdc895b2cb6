// Decompanding of one 16-bit code to a 20-bit pixel.
module ant_ref_decompand (
    dcp_code,
    dcp_pix
);

  /* verilator lint_off UNUSEDPARAM */
  // The shared include files define many names this module does not use.
  `include "ant_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire [ANT_CPIX_W-1:0] dcp_code;
  output reg [ANT_MPIX_W-1:0] dcp_pix;

  wire [12:0] dcp_mant = dcp_code[12:0];

  // The octave base and the shifted mantissa never overlap, so an OR places both.
  always @(*) begin
    case (dcp_code[15:13])
      3'd2: dcp_pix = {6'b000001, dcp_mant, 1'b0};
      3'd3: dcp_pix = {5'b00001, dcp_mant, 2'b0};
      3'd4: dcp_pix = {4'b0001, dcp_mant, 3'b0};
      3'd5: dcp_pix = {3'b001, dcp_mant, 4'b0};
      3'd6: dcp_pix = {2'b01, dcp_mant, 5'b0};
      3'd7: dcp_pix = {1'b1, dcp_mant, 6'b0};
      default: dcp_pix = {6'd0, dcp_code[13:0]};
    endcase
  end

endmodule
