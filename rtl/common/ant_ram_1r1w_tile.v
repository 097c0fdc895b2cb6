// One two-port platform register file, picked by its depth and width.
module ant_ram_1r1w_tile #(
    parameter integer MACRO_DEPTH  = 128,
    parameter integer MACRO_WIDTH  = 64,
    parameter integer MACRO_ADDR_W = 7
) (
    input  wire                    clk,
    input  wire                    tile_we,
    input  wire [MACRO_ADDR_W-1:0] tile_waddr,
    input  wire [ MACRO_WIDTH-1:0] tile_wdata,
    input  wire                    tile_re,
    input  wire [MACRO_ADDR_W-1:0] tile_raddr,
    output wire [ MACRO_WIDTH-1:0] tile_rdata
);

  // The register files have a bit write mask, which is held open.
  wire [MACRO_WIDTH-1:0] tile_wmask;

  assign tile_wmask = {MACRO_WIDTH{1'b1}};

  generate
    if (MACRO_DEPTH == 64 && MACRO_WIDTH == 64) begin : g_64x64
      fakeregfile_64x64 u_macro (
          .wclk     (clk),
          .wen_in   (tile_we),
          .waddr_in (tile_waddr),
          .wdata_in (tile_wdata),
          .wmask_in (tile_wmask),
          .rclk     (clk),
          .ren_in   (tile_re),
          .raddr_in (tile_raddr),
          .rdata_out(tile_rdata)
      );
    end else if (MACRO_DEPTH == 32 && MACRO_WIDTH == 46) begin : g_32x46
      fakeregfile_32x46 u_macro (
          .wclk     (clk),
          .wen_in   (tile_we),
          .waddr_in (tile_waddr),
          .wdata_in (tile_wdata),
          .wmask_in (tile_wmask),
          .rclk     (clk),
          .ren_in   (tile_re),
          .raddr_in (tile_raddr),
          .rdata_out(tile_rdata)
      );
    end else begin : g_128x64
      fakeregfile_128x64 u_macro (
          .wclk     (clk),
          .wen_in   (tile_we),
          .waddr_in (tile_waddr),
          .wdata_in (tile_wdata),
          .wmask_in (tile_wmask),
          .rclk     (clk),
          .ren_in   (tile_re),
          .raddr_in (tile_raddr),
          .rdata_out(tile_rdata)
      );
    end
  endgenerate

endmodule
