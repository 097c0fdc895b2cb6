// Curve table of the register block: two banks of 81 entries in flops.
module ant_ltm_csr_curve (
    clk,
    rst_n,
    curve_we,
    curve_bank,
    curve_index,
    curve_wdata,
    curve_rdata,
    ltm_csr_curve
);

  /* verilator lint_off UNUSEDPARAM */
  `include "ant_ltm_defs.vh"
  `include "ant_ltm_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer Entries = 2 * LTM_CURVE_N;
  localparam [7:0] EntryCount = Entries[7:0];

  input wire clk;
  input wire rst_n;
  input wire curve_we;
  input wire curve_bank;
  input wire [LTM_CURVE_IDX_W-1:0] curve_index;
  input wire [LTM_CURVE_W-1:0] curve_wdata;
  output wire [LTM_CURVE_W-1:0] curve_rdata;
  output wire [LTM_CURVE_BUS_W-1:0] ltm_csr_curve;

  // Entry i resets to 0.6 i / 4 stops in Q4.8, rounded to nearest. The largest is 3072.
  /* verilator lint_off UNUSEDSIGNAL */
  function [LTM_CURVE_W-1:0] curve_reset;
    input integer index;
    reg [31:0] value;
    begin
      value = (3072 * index + 40) / 80;
      curve_reset = value[LTM_CURVE_W-1:0];
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  reg [LTM_CURVE_W-1:0] entry_q[0:Entries-1];
  wire [7:0] flat_index;

  assign flat_index = (curve_bank ? LTM_CURVE_N[7:0] : 8'd0) + {1'b0, curve_index};

  genvar entry;
  generate
    for (entry = 0; entry < Entries; entry = entry + 1) begin : g_entry
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          entry_q[entry] <= curve_reset(entry % LTM_CURVE_N);
        end else if (curve_we && flat_index == entry) begin
          entry_q[entry] <= curve_wdata;
        end
      end

      assign ltm_csr_curve[entry*LTM_CURVE_W+:LTM_CURVE_W] = entry_q[entry];
    end
  endgenerate

  assign curve_rdata = (flat_index < EntryCount) ? entry_q[flat_index] : {LTM_CURVE_W{1'b0}};

endmodule
