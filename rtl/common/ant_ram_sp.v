// Single-port synchronous RAM wrapper with one cycle of read latency.
module ant_ram_sp #(
    parameter integer DEPTH  = 256,
    parameter integer WIDTH  = 32,
    parameter integer ADDR_W = 8
) (
    input  wire              clk,
    input  wire              ram_en,
    input  wire              ram_we,
    input  wire [ADDR_W-1:0] ram_addr,
    input  wire [ WIDTH-1:0] ram_wdata,
    output wire [ WIDTH-1:0] ram_rdata
);

  // PLATFORM MACROS
  // Depth, width and area in square micrometres of each fakeram7 macro of the PDK.
  localparam integer MacroKinds = 9;

  function integer macro_depth;
    input integer kind;
    begin
      case (kind)
        1: macro_depth = 256;
        2: macro_depth = 256;
        3: macro_depth = 128;
        4: macro_depth = 64;
        5: macro_depth = 64;
        6: macro_depth = 64;
        7: macro_depth = 64;
        8: macro_depth = 2048;
        default: macro_depth = 256;
      endcase
    end
  endfunction

  function integer macro_width;
    input integer kind;
    begin
      case (kind)
        1: macro_width = 32;
        2: macro_width = 34;
        3: macro_width = 64;
        4: macro_width = 256;
        5: macro_width = 21;
        6: macro_width = 25;
        7: macro_width = 28;
        8: macro_width = 39;
        default: macro_width = 256;
      endcase
    end
  endfunction

  function integer macro_area;
    input integer kind;
    begin
      case (kind)
        1: macro_area = 351;
        2: macro_area = 375;
        3: macro_area = 361;
        4: macro_area = 1556;
        5: macro_area = 62;
        6: macro_area = 79;
        7: macro_area = 88;
        8: macro_area = 3387;
        default: macro_area = 2793;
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
      // Arrays over 4,096 bits are tiled into the chosen macro, in width first and then in depth.
      // Tiles keep their read data over cycles without a read, as the behavioural array does,
      // and the row select below relies on it.
      localparam integer MacroKind = macro_pick(DEPTH, WIDTH);
      localparam integer MacroDepth = macro_depth(MacroKind);
      localparam integer MacroWidth = macro_width(MacroKind);
      localparam integer MacroAddrW = $clog2(MacroDepth);
      localparam integer Rows = (DEPTH + MacroDepth - 1) / MacroDepth;
      localparam integer Cols = (WIDTH + MacroWidth - 1) / MacroWidth;

      wire    [ADDR_W+MacroAddrW-1:0] addr_wide;
      reg     [  Cols*MacroWidth-1:0] wdata_wide;
      wire    [  Cols*MacroWidth-1:0] row_rdata  [0:Rows-1];
      reg     [             Rows-1:0] row_read_q;
      reg     [  Cols*MacroWidth-1:0] rdata_wide;
      integer                         row_index;

      assign addr_wide = {{MacroAddrW{1'b0}}, ram_addr};

      always @(*) begin
        wdata_wide = {(Cols * MacroWidth) {1'b0}};
        wdata_wide[WIDTH-1:0] = ram_wdata;
      end

      genvar row;
      genvar col;
      for (row = 0; row < Rows; row = row + 1) begin : g_row
        wire row_en;

        assign row_en = ram_en && ((addr_wide >> MacroAddrW) == row);

        // The row of the last read stays selected, so the data holds over idle cycles.
        always @(posedge clk) begin
          if (ram_en && !ram_we) begin
            row_read_q[row] <= row_en;
          end
        end

        for (col = 0; col < Cols; col = col + 1) begin : g_col
          ant_ram_sp_tile #(
              .MACRO_DEPTH (MacroDepth),
              .MACRO_WIDTH (MacroWidth),
              .MACRO_ADDR_W(MacroAddrW)
          ) u_tile (
              .clk       (clk),
              .tile_en   (row_en),
              .tile_we   (ram_we),
              .tile_addr (addr_wide[MacroAddrW-1:0]),
              .tile_wdata(wdata_wide[col*MacroWidth+:MacroWidth]),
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
      // A write leaves the read data unchanged.
      reg [WIDTH-1:0] ram_array[0:DEPTH-1];
      reg [WIDTH-1:0] rdata_q;

      always @(posedge clk) begin
        if (ram_en) begin
          if (ram_we) begin
            ram_array[ram_addr] <= ram_wdata;
          end else begin
            rdata_q <= ram_array[ram_addr];
          end
        end
      end

      assign ram_rdata = rdata_q;
    end
  endgenerate

endmodule
