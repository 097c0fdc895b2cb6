// Noise-model table of the merge, both banks in flops.
module ant_mrg_noise (
    input  wire          clk,
    input  wire          rst_n,
    input  wire          csr_tbl_we,
    input  wire [   1:0] csr_tbl_sel,
    input  wire          csr_tbl_bank,
    input  wire [   5:0] csr_tbl_idx,
    input  wire [  31:0] csr_tbl_data,
    output wire [1535:0] mrg_noise_tbl
);

  // The shared include files define more names than this module uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "ant_params.vh"
  `include "ant_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // ENTRIES
  reg [31:0] mrg_noise_q[0:2*ANT_NOISE_ENTRIES-1];
  integer i;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 0; i < 2 * ANT_NOISE_ENTRIES; i = i + 1) begin
        mrg_noise_q[i] <= 32'd0;
      end
    end else if (csr_tbl_we && (csr_tbl_sel == ANT_TBL_NOISE) &&
                 (csr_tbl_idx < ANT_NOISE_ENTRIES[5:0])) begin
      mrg_noise_q[csr_tbl_bank?csr_tbl_idx+6'd24 : csr_tbl_idx] <= csr_tbl_data;
    end
  end

  // FLAT VIEW
  genvar j;
  generate
    for (j = 0; j < 2 * ANT_NOISE_ENTRIES; j = j + 1) begin : g_flat
      assign mrg_noise_tbl[32*j+:32] = mrg_noise_q[j];
    end
  endgenerate

endmodule
