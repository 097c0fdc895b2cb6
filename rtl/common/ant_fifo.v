// Synchronous flop FIFO with valid/ready on both sides.
module ant_fifo #(
    parameter integer WIDTH   = 8,
    parameter integer DEPTH   = 4,
    parameter integer COUNT_W = 3
) (
    input  wire               clk,
    input  wire               rst_n,
    input  wire               fifo_in_valid,
    output wire               fifo_in_ready,
    input  wire [  WIDTH-1:0] fifo_in_data,
    output wire               fifo_out_valid,
    input  wire               fifo_out_ready,
    output wire [  WIDTH-1:0] fifo_out_data,
    output wire [COUNT_W-1:0] fifo_count
);

  localparam integer PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam integer DEPTH_LAST = DEPTH - 1;
  localparam [PTR_W-1:0] PTR_LAST = DEPTH_LAST[PTR_W-1:0];
  localparam [COUNT_W-1:0] COUNT_FULL = DEPTH[COUNT_W-1:0];

  // STORAGE
  reg     [  WIDTH-1:0] fifo_mem     [0:DEPTH-1];
  reg     [  PTR_W-1:0] fifo_wr_ptr_q;
  reg     [  PTR_W-1:0] fifo_rd_ptr_q;
  reg     [COUNT_W-1:0] fifo_count_q;

  wire                  fifo_push;
  wire                  fifo_pop;

  assign fifo_in_ready  = (fifo_count_q != COUNT_FULL);
  assign fifo_out_valid = (fifo_count_q != {COUNT_W{1'b0}});
  assign fifo_out_data  = fifo_mem[fifo_rd_ptr_q];
  assign fifo_count     = fifo_count_q;
  assign fifo_push      = fifo_in_valid && fifo_in_ready;
  assign fifo_pop       = fifo_out_valid && fifo_out_ready;

  always @(posedge clk) begin
    if (fifo_push) begin
      fifo_mem[fifo_wr_ptr_q] <= fifo_in_data;
    end
  end

  // POINTERS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fifo_wr_ptr_q <= {PTR_W{1'b0}};
      fifo_rd_ptr_q <= {PTR_W{1'b0}};
      fifo_count_q  <= {COUNT_W{1'b0}};
    end else begin
      if (fifo_push) begin
        fifo_wr_ptr_q <= (fifo_wr_ptr_q == PTR_LAST) ? {PTR_W{1'b0}} : fifo_wr_ptr_q + 1'b1;
      end
      if (fifo_pop) begin
        fifo_rd_ptr_q <= (fifo_rd_ptr_q == PTR_LAST) ? {PTR_W{1'b0}} : fifo_rd_ptr_q + 1'b1;
      end
      if (fifo_push && !fifo_pop) begin
        fifo_count_q <= fifo_count_q + 1'b1;
      end else if (fifo_pop && !fifo_push) begin
        fifo_count_q <= fifo_count_q - 1'b1;
      end
    end
  end

endmodule
