// One single-port platform macro, picked by its depth and width.
module ant_ram_sp_tile #(
    parameter integer MACRO_DEPTH  = 256,
    parameter integer MACRO_WIDTH  = 256,
    parameter integer MACRO_ADDR_W = 8
) (
    input  wire                    clk,
    input  wire                    tile_en,
    input  wire                    tile_we,
    input  wire [MACRO_ADDR_W-1:0] tile_addr,
    input  wire [ MACRO_WIDTH-1:0] tile_wdata,
    output wire [ MACRO_WIDTH-1:0] tile_rdata
);

  generate
    if (MACRO_DEPTH == 256 && MACRO_WIDTH == 32) begin : g_256x32
      fakeram7_256x32 u_macro (
          .clk    (clk),
          .ce_in  (tile_en),
          .we_in  (tile_we),
          .addr_in(tile_addr),
          .wd_in  (tile_wdata),
          .rd_out (tile_rdata)
      );
    end else if (MACRO_DEPTH == 256 && MACRO_WIDTH == 34) begin : g_256x34
      fakeram7_256x34 u_macro (
          .clk    (clk),
          .ce_in  (tile_en),
          .we_in  (tile_we),
          .addr_in(tile_addr),
          .wd_in  (tile_wdata),
          .rd_out (tile_rdata)
      );
    end else if (MACRO_DEPTH == 128 && MACRO_WIDTH == 64) begin : g_128x64
      fakeram7_128x64 u_macro (
          .clk    (clk),
          .ce_in  (tile_en),
          .we_in  (tile_we),
          .addr_in(tile_addr),
          .wd_in  (tile_wdata),
          .rd_out (tile_rdata)
      );
    end else if (MACRO_DEPTH == 64 && MACRO_WIDTH == 256) begin : g_64x256
      fakeram7_64x256 u_macro (
          .clk    (clk),
          .ce_in  (tile_en),
          .we_in  (tile_we),
          .addr_in(tile_addr),
          .wd_in  (tile_wdata),
          .rd_out (tile_rdata)
      );
    end else if (MACRO_DEPTH == 64 && MACRO_WIDTH == 21) begin : g_64x21
      fakeram7_64x21 u_macro (
          .clk    (clk),
          .ce_in  (tile_en),
          .we_in  (tile_we),
          .addr_in(tile_addr),
          .wd_in  (tile_wdata),
          .rd_out (tile_rdata)
      );
    end else if (MACRO_DEPTH == 64 && MACRO_WIDTH == 25) begin : g_64x25
      fakeram7_64x25 u_macro (
          .clk    (clk),
          .ce_in  (tile_en),
          .we_in  (tile_we),
          .addr_in(tile_addr),
          .wd_in  (tile_wdata),
          .rd_out (tile_rdata)
      );
    end else if (MACRO_DEPTH == 64 && MACRO_WIDTH == 28) begin : g_64x28
      fakeram7_64x28 u_macro (
          .clk    (clk),
          .ce_in  (tile_en),
          .we_in  (tile_we),
          .addr_in(tile_addr),
          .wd_in  (tile_wdata),
          .rd_out (tile_rdata)
      );
    end else if (MACRO_DEPTH == 2048 && MACRO_WIDTH == 39) begin : g_2048x39
      fakeram7_2048x39 u_macro (
          .clk    (clk),
          .ce_in  (tile_en),
          .we_in  (tile_we),
          .addr_in(tile_addr),
          .wd_in  (tile_wdata),
          .rd_out (tile_rdata)
      );
    end else begin : g_256x256
      fakeram7_256x256 u_macro (
          .clk    (clk),
          .ce_in  (tile_en),
          .we_in  (tile_we),
          .addr_in(tile_addr),
          .wd_in  (tile_wdata),
          .rd_out (tile_rdata)
      );
    end
  endgenerate

endmodule
