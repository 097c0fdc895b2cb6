// Two-port RAM wrapper, one write port and one read port, one cycle of read latency.
module ant_ram_1r1w #(
    parameter integer DEPTH  = 64,
    parameter integer WIDTH  = 32,
    parameter integer ADDR_W = 6
) (
    input  wire              clk,
    input  wire              ram_we,
    input  wire [ADDR_W-1:0] ram_waddr,
    input  wire [ WIDTH-1:0] ram_wdata,
    input  wire              ram_re,
    input  wire [ADDR_W-1:0] ram_raddr,
    output wire [ WIDTH-1:0] ram_rdata
);

  // PLATFORM MACROS
  // Depth, width and area in square micrometres of each fakeregfile macro of the PDK.
  localparam integer MacroKinds = 3;

  function integer macro_depth;
    input integer kind;
    begin
      case (kind)
        1: macro_depth = 64;
        2: macro_depth = 32;
        default: macro_depth = 128;
      endcase
    end
  endfunction

  function integer macro_width;
    input integer kind;
    begin
      case (kind)
        1: macro_width = 64;
        2: macro_width = 46;
        default: macro_width = 64;
      endcase
    end
  endfunction

  function integer macro_area;
    input integer kind;
    begin
      case (kind)
        1: macro_area = 234;
        2: macro_area = 102;
        default: macro_area = 281;
      endcase
    end
  endfunction

  // The macro that places the fewest bits for the array wins, and the smaller area breaks a tie.
  function integer macro_pick;
    input integer depth;
    input integer width;
    integer kind;
    integer tiles;
    integer bits;
    integer area;
    integer best_bits;
    integer best_area;
    begin
      macro_pick = 0;
      best_bits  = 0;
      best_area  = 0;
      for (kind = 0; kind < MacroKinds; kind = kind + 1) begin
        tiles = ((depth + macro_depth(kind) - 1) / macro_depth(kind)) *
            ((width + macro_width(kind) - 1) / macro_width(kind));
        bits = tiles * macro_depth(kind) * macro_width(kind);
        area = tiles * macro_area(kind);
        if (kind == 0 || bits < best_bits || (bits == best_bits && area < best_area)) begin
          macro_pick = kind;
          best_bits  = bits;
          best_area  = area;
        end
      end
    end
  endfunction

`ifdef ANT_SYNTH_MACROS
  localparam integer UseMacro = (DEPTH * WIDTH > 4096) ? 1 : 0;
`else
  localparam integer UseMacro = 0;
`endif

  generate
    if (UseMacro != 0) begin : g_macro
      // MACRO TILES
      // Arrays over 4,096 bits are tiled into the chosen register file, in width first and then
      // in depth. Tiles keep their read data over cycles without a read, as the behavioural array
      // does, and the row select below relies on it.
      localparam integer MacroKind = macro_pick(DEPTH, WIDTH);
      localparam integer MacroDepth = macro_depth(MacroKind);
      localparam integer MacroWidth = macro_width(MacroKind);
      localparam integer MacroAddrW = $clog2(MacroDepth);
      localparam integer Rows = (DEPTH + MacroDepth - 1) / MacroDepth;
      localparam integer Cols = (WIDTH + MacroWidth - 1) / MacroWidth;

      wire    [ADDR_W+MacroAddrW-1:0] waddr_wide;
      wire    [ADDR_W+MacroAddrW-1:0] raddr_wide;
      reg     [  Cols*MacroWidth-1:0] wdata_wide;
      wire    [  Cols*MacroWidth-1:0] row_rdata  [0:Rows-1];
      reg     [             Rows-1:0] row_read_q;
      reg     [  Cols*MacroWidth-1:0] rdata_wide;
      integer                         row_index;

      assign waddr_wide = {{MacroAddrW{1'b0}}, ram_waddr};
      assign raddr_wide = {{MacroAddrW{1'b0}}, ram_raddr};

      always @(*) begin
        wdata_wide = {(Cols * MacroWidth) {1'b0}};
        wdata_wide[WIDTH-1:0] = ram_wdata;
      end

      genvar row;
      genvar col;
      for (row = 0; row < Rows; row = row + 1) begin : g_row
        wire row_we;
        wire row_re;

        assign row_we = ram_we && ((waddr_wide >> MacroAddrW) == row);
        assign row_re = ram_re && ((raddr_wide >> MacroAddrW) == row);

        // The row of the last read stays selected, so the data holds over idle cycles.
        always @(posedge clk) begin
          if (ram_re) begin
            row_read_q[row] <= row_re;
          end
        end

        for (col = 0; col < Cols; col = col + 1) begin : g_col
          ant_ram_1r1w_tile #(
              .MACRO_DEPTH (MacroDepth),
              .MACRO_WIDTH (MacroWidth),
              .MACRO_ADDR_W(MacroAddrW)
          ) u_tile (
              .clk       (clk),
              .tile_we   (row_we),
              .tile_waddr(waddr_wide[MacroAddrW-1:0]),
              .tile_wdata(wdata_wide[col*MacroWidth+:MacroWidth]),
              .tile_re   (row_re),
              .tile_raddr(raddr_wide[MacroAddrW-1:0]),
              .tile_rdata(row_rdata[row][col*MacroWidth+:MacroWidth])
          );
        end
      end

      // ROW SELECT
      always @(*) begin
        rdata_wide = row_rdata[0];
        if (Rows > 1) begin
          rdata_wide = {(Cols * MacroWidth) {1'b0}};
          for (row_index = 0; row_index < Rows; row_index = row_index + 1) begin
            if (row_read_q[row_index]) begin
              rdata_wide = rdata_wide | row_rdata[row_index];
            end
          end
        end
      end

      assign ram_rdata = rdata_wide[WIDTH-1:0];
    end else begin : g_array
      // BEHAVIOURAL ARRAY
      // A read of the address written in the same cycle returns the old word.
      reg [WIDTH-1:0] ram_array[0:DEPTH-1];
      reg [WIDTH-1:0] rdata_q;

      always @(posedge clk) begin
        if (ram_we) begin
          ram_array[ram_waddr] <= ram_wdata;
        end
        if (ram_re) begin
          rdata_q <= ram_array[ram_raddr];
        end
      end

      assign ram_rdata = rdata_q;
    end
  endgenerate

endmodule
