// Flop FIFO with valid/ready on both sides and a separate occupancy count.
module ant_ref_queue #(
    parameter integer WIDTH   = 8,
    parameter integer DEPTH   = 4,
    parameter integer ADDR_W  = 2,
    parameter integer COUNT_W = 3
) (
    input  wire               clk,
    input  wire               rst_n,
    input  wire               queue_in_valid,
    output wire               queue_in_ready,
    input  wire [  WIDTH-1:0] queue_in_data,
    output wire               queue_out_valid,
    input  wire               queue_out_ready,
    output wire [  WIDTH-1:0] queue_out_data,
    output wire [COUNT_W-1:0] queue_count
);

  // STORAGE
  reg  [  WIDTH-1:0] queue_mem                                      [0:DEPTH-1];
  reg  [ ADDR_W-1:0] queue_wr_ptr_q;
  reg  [ ADDR_W-1:0] queue_rd_ptr_q;
  reg  [COUNT_W-1:0] queue_count_q;
  wire               queue_push = queue_in_valid && queue_in_ready;
  wire               queue_pop = queue_out_valid && queue_out_ready;

  assign queue_in_ready  = queue_count_q != DEPTH[COUNT_W-1:0];
  assign queue_out_valid = queue_count_q != {COUNT_W{1'b0}};
  assign queue_out_data  = queue_mem[queue_rd_ptr_q];
  assign queue_count     = queue_count_q;

  always @(posedge clk) begin
    if (queue_push) begin
      queue_mem[queue_wr_ptr_q] <= queue_in_data;
    end
  end

  // POINTERS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_wr_ptr_q <= {ADDR_W{1'b0}};
      queue_rd_ptr_q <= {ADDR_W{1'b0}};
      queue_count_q  <= {COUNT_W{1'b0}};
    end else begin
      if (queue_push) begin
        queue_wr_ptr_q <= (queue_wr_ptr_q == DEPTH[ADDR_W-1:0] - 1'b1) ? {ADDR_W{1'b0}} : queue_wr_ptr_q + 1'b1;
      end
      if (queue_pop) begin
        queue_rd_ptr_q <= (queue_rd_ptr_q == DEPTH[ADDR_W-1:0] - 1'b1) ? {ADDR_W{1'b0}} : queue_rd_ptr_q + 1'b1;
      end
      if (queue_push && !queue_pop) begin
        queue_count_q <= queue_count_q + 1'b1;
      end else if (queue_pop && !queue_push) begin
        queue_count_q <= queue_count_q - 1'b1;
      end
    end
  end

endmodule
