// Grid build: the two grids, each in an even-row and an odd-row bank.
module ant_ltm_grid_mem (
    clk,
    rst_n,
    mem_active_next,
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
  // A bank is kept in seven parts of 30 bits, which the RAM wrapper places in 256x32 macros.
  // The whole word would take 200 macros of 64x21 per bank.
  localparam integer Parts = (WordW + 31) / 32;
  localparam integer PartW = (WordW + Parts - 1) / Parts;
  localparam integer PadW = Parts * PartW - WordW;

  input wire clk;
  input wire rst_n;
  input wire mem_active_next;  // grid the slicer and the smoothing read in the next cycle
  // Requests, registered here and sent to the RAMs in the next cycle
  // Slicer read, rows row and row + 1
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
  // Read data, two cycles after the request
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

  // ACCESS STAGE
  reg slice_en_q;
  reg prev_en_q;
  reg active_q;
  reg slice_odd_q;
  reg prev_odd_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slice_en_q <= 1'b0;
      prev_en_q  <= 1'b0;
      active_q   <= 1'b0;
    end else begin
      slice_en_q <= mem_slice_en;
      prev_en_q  <= mem_prev_en;
      active_q   <= mem_active_next;
    end
  end

  always @(posedge clk) begin
    slice_odd_q <= mem_slice_row[0];
    prev_odd_q  <= mem_prev_row[0];
  end

  // BANKS
  // Bank 2g + p holds the rows of parity p of grid g. The active grid only reads and the
  // build grid only writes, so the two sources never meet on one bank.
  wire [WordW-1:0] bank_rdata[0:3];

  genvar bank;
  genvar part;
  generate
    for (bank = 0; bank < 4; bank = bank + 1) begin : g_bank
      localparam integer Grid = bank / 2;
      localparam integer Parity = bank % 2;
      wire is_active;
      wire slice_hit;
      wire prev_hit;
      wire wr_hit;
      wire wr_parity;
      wire [AddrW-1:0] addr;
      reg en_q;
      reg we_q;
      reg [AddrW-1:0] addr_q;
      reg [Parts*PartW-1:0] wdata_q;
      /* verilator lint_off UNUSEDSIGNAL */
      wire [Parts*PartW-1:0] rdata;  // pad bits unused
      /* verilator lint_on UNUSEDSIGNAL */

      assign is_active = (mem_active_next == Grid[0]);
      assign slice_hit = mem_slice_en && is_active;
      assign prev_hit = mem_prev_en && is_active && (mem_prev_row[0] == Parity[0]);
      assign wr_parity = mem_wr_en && (mem_wr_row[0] == Parity[0]);
      assign wr_hit = wr_parity && !is_active;
      assign addr = slice_hit ? ((Parity != 0) ? slice_addr_odd : slice_addr_even) :
          prev_hit ? prev_addr : wr_addr;

      // Every bank registers its own access, so the macro pins hang on bank registers and no
      // request net fans out to all four banks. The write strobe is not reset, because en_q
      // qualifies it.
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          en_q <= 1'b0;
        end else begin
          en_q <= slice_hit || prev_hit || wr_hit;
        end
      end

      always @(posedge clk) begin
        we_q   <= wr_hit;
        addr_q <= addr;
        if (wr_parity) begin
          wdata_q <= {{PadW{1'b0}}, mem_wr_data};
        end
      end

      for (part = 0; part < Parts; part = part + 1) begin : g_part
        ant_ram_sp #(
            .DEPTH (LTM_GRID_BANK_WORDS),
            .WIDTH (PartW),
            .ADDR_W(AddrW)
        ) u_ram (
            .clk      (clk),
            .ram_en   (en_q),
            .ram_we   (we_q),
            .ram_addr (addr_q),
            .ram_wdata(wdata_q[part*PartW+:PartW]),
            .ram_rdata(rdata[part*PartW+:PartW])
        );
      end

      assign bank_rdata[bank] = rdata[WordW-1:0];
    end
  endgenerate

  // READ SELECT
  reg sel_upper_odd_q;
  reg sel_active_q;
  reg sel_prev_odd_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sel_upper_odd_q <= 1'b0;
      sel_active_q <= 1'b0;
      sel_prev_odd_q <= 1'b0;
    end else begin
      if (slice_en_q) begin
        sel_upper_odd_q <= slice_odd_q;
      end
      if (slice_en_q || prev_en_q) begin
        sel_active_q <= active_q;
      end
      if (prev_en_q) begin
        sel_prev_odd_q <= prev_odd_q;
      end
    end
  end

  assign mem_upper = bank_rdata[{sel_active_q, sel_upper_odd_q}];
  assign mem_lower = bank_rdata[{sel_active_q, !sel_upper_odd_q}];
  assign mem_prev  = bank_rdata[{sel_active_q, sel_prev_odd_q}];

endmodule
