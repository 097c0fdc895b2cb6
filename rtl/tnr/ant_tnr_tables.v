// Sigma and alpha tables of the denoiser, both banks, in flops.
module ant_tnr_tables (
    clk,
    rst_n,
    csr_tbl_we,
    csr_tbl_sel,
    csr_tbl_bank,
    csr_tbl_idx,
    csr_tbl_data,
    tnr_sigma_bank0,
    tnr_sigma_bank1,
    tnr_alpha_bank0,
    tnr_alpha_bank1
);

  /* verilator lint_off UNUSEDPARAM */
  // The shared include files define many names this module does not use.
  `include "ant_params.vh"
  `include "ant_regs.vh"
  `include "ant_tnr_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer SigmaW = ANT_SIGMA_ENTRIES * TNR_ISG_W;
  localparam integer AlphaW = ANT_ALPHA_ENTRIES * TNR_ALPHA_W;

  input wire clk;
  input wire rst_n;
  input wire csr_tbl_we;
  input wire [1:0] csr_tbl_sel;
  input wire csr_tbl_bank;
  input wire [ANT_TBL_IDX_W-1:0] csr_tbl_idx;
  // The upper half of the data word only carries noise-table entries.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [31:0] csr_tbl_data;
  /* verilator lint_on UNUSEDSIGNAL */
  output wire [SigmaW-1:0] tnr_sigma_bank0;
  output wire [SigmaW-1:0] tnr_sigma_bank1;
  output wire [AlphaW-1:0] tnr_alpha_bank0;
  output wire [AlphaW-1:0] tnr_alpha_bank1;

  // ENTRY WRITES
  reg [SigmaW-1:0] tnr_sigma0_q;
  reg [SigmaW-1:0] tnr_sigma1_q;
  reg [AlphaW-1:0] tnr_alpha0_q;
  reg [AlphaW-1:0] tnr_alpha1_q;

  wire tnr_sigma_we;
  wire tnr_alpha_we;

  assign tnr_sigma_we = csr_tbl_we && (csr_tbl_sel == ANT_TBL_SIGMA);
  assign tnr_alpha_we = csr_tbl_we && (csr_tbl_sel == ANT_TBL_ALPHA);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tnr_sigma0_q <= {SigmaW{1'b0}};
      tnr_sigma1_q <= {SigmaW{1'b0}};
      tnr_alpha0_q <= {AlphaW{1'b0}};
      tnr_alpha1_q <= {AlphaW{1'b0}};
    end else begin
      if (tnr_sigma_we && !csr_tbl_bank) begin
        tnr_sigma0_q[csr_tbl_idx*TNR_ISG_W+:TNR_ISG_W] <= csr_tbl_data[TNR_ISG_W-1:0];
      end
      if (tnr_sigma_we && csr_tbl_bank) begin
        tnr_sigma1_q[csr_tbl_idx*TNR_ISG_W+:TNR_ISG_W] <= csr_tbl_data[TNR_ISG_W-1:0];
      end
      if (tnr_alpha_we && !csr_tbl_bank) begin
        tnr_alpha0_q[csr_tbl_idx*TNR_ALPHA_W+:TNR_ALPHA_W] <= csr_tbl_data[TNR_ALPHA_W-1:0];
      end
      if (tnr_alpha_we && csr_tbl_bank) begin
        tnr_alpha1_q[csr_tbl_idx*TNR_ALPHA_W+:TNR_ALPHA_W] <= csr_tbl_data[TNR_ALPHA_W-1:0];
      end
    end
  end

  assign tnr_sigma_bank0 = tnr_sigma0_q;
  assign tnr_sigma_bank1 = tnr_sigma1_q;
  assign tnr_alpha_bank0 = tnr_alpha0_q;
  assign tnr_alpha_bank1 = tnr_alpha1_q;

endmodule
