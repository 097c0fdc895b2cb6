// Grid build: the two grids, each in an even-row and an odd-row bank.
module ant_ltm_grid_mem (
    clk,
    rst_n,
    mem_active,
    mem_slice_en,
    mem_slice_col,
    mem_slice_row,
    mem_prev_en,
    mem_prev_col,
    mem_prev_row,
    mem_wr_en,
    mem_wr_col,
    mem_wr_row,
    mem_wr_data,
    mem_upper,
    mem_lower,
    mem_prev
);

  /* verilator lint_off UNUSEDPARAM */
  // The shared include files define many names this unit does not use.
  `include "ant_ltm_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer WordW = LTM_GRID_WORD_W;
  localparam integer AddrW = LTM_GRID_ADDR_W;

  input wire clk;
  input wire rst_n;
  input wire mem_active;  // grid the slicer and the smoothing read
  // Registered slicer read, rows row and row + 1
  input wire mem_slice_en;
  input wire [LTM_GX_W-1:0] mem_slice_col;
  input wire [LTM_GY_W-1:0] mem_slice_row;
  // Smoothing read of the active grid, never in a cycle with a slicer read
  input wire mem_prev_en;
  input wire [LTM_GX_W-1:0] mem_prev_col;
  input wire [LTM_GY_W-1:0] mem_prev_row;
  // Write of the build grid
  input wire mem_wr_en;
  input wire [LTM_GX_W-1:0] mem_wr_col;
  input wire [LTM_GY_W-1:0] mem_wr_row;
  input wire [WordW-1:0] mem_wr_data;
  // Read data, one cycle after the access
  output wire [WordW-1:0] mem_upper;
  output wire [WordW-1:0] mem_lower;
  output wire [WordW-1:0] mem_prev;

  // ADDRESSES
  // Word (col, row) sits at (row >> 1) * 64 + col of the bank of its row parity.
  // Rows row and row + 1 share the odd bank's index row >> 1, and the even bank's index is one
  // higher when row is odd.
  wire [LTM_GY_W-2:0] slice_half_even;
  wire [LTM_GY_W-2:0] slice_half_odd;
  wire [AddrW-1:0] slice_addr_even;
  wire [AddrW-1:0] slice_addr_odd;
  wire [AddrW-1:0] prev_addr;
  wire [AddrW-1:0] wr_addr;

  assign slice_half_odd = mem_slice_row[LTM_GY_W-1:1];
  assign slice_half_even = slice_half_odd + mem_slice_row[0];
  assign slice_addr_even = {slice_half_even, mem_slice_col};
  assign slice_addr_odd = {slice_half_odd, mem_slice_col};
  assign prev_addr = {mem_prev_row[LTM_GY_W-1:1], mem_prev_col};
  assign wr_addr = {mem_wr_row[LTM_GY_W-1:1], mem_wr_col};

  // BANKS
  // Bank 2g + p holds the rows of parity p of grid g. The active grid only reads and the
  // build grid only writes, so the two sources never meet on one bank.
  wire [WordW-1:0] bank_rdata[0:3];
  reg upper_odd_q;
  reg active_q;
  reg prev_odd_q;

  genvar bank;
  generate
    for (bank = 0; bank < 4; bank = bank + 1) begin : g_bank
      localparam integer Grid = bank / 2;
      localparam integer Parity = bank % 2;
      wire is_active;
      wire slice_hit;
      wire prev_hit;
      wire wr_hit;
      wire ram_en;
      wire [AddrW-1:0] ram_addr;

      assign is_active = (mem_active == Grid[0]);
      assign slice_hit = mem_slice_en && is_active;
      assign prev_hit = mem_prev_en && is_active && (mem_prev_row[0] == Parity[0]);
      assign wr_hit = mem_wr_en && !is_active && (mem_wr_row[0] == Parity[0]);
      assign ram_en = slice_hit || prev_hit || wr_hit;
      assign ram_addr = slice_hit ? ((Parity != 0) ? slice_addr_odd : slice_addr_even) :
          prev_hit ? prev_addr : wr_addr;

      ant_ram_sp #(
          .DEPTH (LTM_GRID_BANK_WORDS),
          .WIDTH (WordW),
          .ADDR_W(AddrW)
      ) u_ram (
          .clk      (clk),
          .ram_en   (ram_en),
          .ram_we   (wr_hit),
          .ram_addr (ram_addr),
          .ram_wdata(mem_wr_data),
          .ram_rdata(bank_rdata[bank])
      );
    end
  endgenerate

  // READ SELECT
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      upper_odd_q <= 1'b0;
      active_q <= 1'b0;
      prev_odd_q <= 1'b0;
    end else begin
      if (mem_slice_en) begin
        upper_odd_q <= mem_slice_row[0];
      end
      if (mem_slice_en || mem_prev_en) begin
        active_q <= mem_active;
      end
      if (mem_prev_en) begin
        prev_odd_q <= mem_prev_row[0];
      end
    end
  end

  assign mem_upper = bank_rdata[{active_q, upper_odd_q}];
  assign mem_lower = bank_rdata[{active_q, !upper_odd_q}];
  assign mem_prev  = bank_rdata[{active_q, prev_odd_q}];

endmodule
