// Sigma table index, the top six bits of the companded pixel code.
module ant_tnr_sigma_index (
    tnr_pix,
    tnr_sidx
);

  /* verilator lint_off UNUSEDPARAM */
  // The shared include files define many names this module does not use.
  `include "ant_params.vh"
  `include "ant_regs.vh"
  `include "ant_tnr_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire [ANT_MPIX_W-1:0] tnr_pix;
  output wire [TNR_SIDX_W-1:0] tnr_sidx;

  // OCTAVE, TOP THREE MANTISSA BITS, ROUNDING CARRY
  // The rounding term of the companding only reaches the index when every bit below
  // the top three mantissa bits is one, so an AND replaces the adder.
  reg [2:0] tnr_octave;
  reg [2:0] tnr_top;
  reg tnr_carry;

  always @(*) begin
    casez (tnr_pix[19:14])
      6'b1?????: begin
        tnr_octave = 3'd7;
        tnr_top = tnr_pix[18:16];
        tnr_carry = &tnr_pix[15:5];
      end
      6'b01????: begin
        tnr_octave = 3'd6;
        tnr_top = tnr_pix[17:15];
        tnr_carry = &tnr_pix[14:4];
      end
      6'b001???: begin
        tnr_octave = 3'd5;
        tnr_top = tnr_pix[16:14];
        tnr_carry = &tnr_pix[13:3];
      end
      6'b0001??: begin
        tnr_octave = 3'd4;
        tnr_top = tnr_pix[15:13];
        tnr_carry = &tnr_pix[12:2];
      end
      6'b00001?: begin
        tnr_octave = 3'd3;
        tnr_top = tnr_pix[14:12];
        tnr_carry = &tnr_pix[11:1];
      end
      6'b000001: begin
        tnr_octave = 3'd2;
        tnr_top = tnr_pix[13:11];
        tnr_carry = &tnr_pix[10:0];
      end
      default: begin
        tnr_octave = {2'b00, tnr_pix[13]};
        tnr_top = tnr_pix[12:10];
        tnr_carry = 1'b0;
      end
    endcase
  end

  // INDEX, SATURATED AT 63
  wire [TNR_SIDX_W:0] tnr_sum;

  assign tnr_sum  = {1'b0, tnr_octave, 3'b000} + {4'b0000, tnr_top} + {6'd0, tnr_carry};
  assign tnr_sidx = tnr_sum[TNR_SIDX_W] ? TNR_SIDX_MAX : tnr_sum[TNR_SIDX_W-1:0];

endmodule
