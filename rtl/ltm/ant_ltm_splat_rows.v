// Row accumulators of the splat: one RAM per slot, read-add-write flushes, grid read port.
module ant_ltm_splat_rows (
    clk,
    rst_n,
    rows_clear,
    rows_clear_slot,
    rows_flush,
    rows_flush_keep,
    rows_flush_slot,
    rows_flush_col,
    rows_flush_data,
    rows_flush_tag,
    rows_done,
    rows_done_tag,
    rows_ready,
    ltm_grid_rd_en,
    ltm_grid_rd_col,
    ltm_grid_rd_slots,
    ltm_splat_rd_data
);

  /* verilator lint_off UNUSEDPARAM */
  `include "ant_ltm_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  parameter integer TAG_W = 8;

  localparam integer Slots = LTM_SPLAT_SLOTS;
  localparam integer Cols = LTM_GRID_X_MAX;
  localparam integer ReadRows = LTM_SPLAT_RD_ROWS;
  // A slot word is kept in two parts of 256 bits and one of 96, which the RAM wrapper places in
  // two 64x256 and four 64x25 macros. The whole word would take 29 macros of 64x21.
  localparam integer WideW = 256;
  localparam integer WideParts = LTM_SPLAT_WORD_W / WideW;
  localparam integer RestW = LTM_SPLAT_WORD_W - WideParts * WideW;

  input wire clk;
  input wire rst_n;

  // SLOT CLEAR
  input wire rows_clear;
  input wire [LTM_SLOT_W-1:0] rows_clear_slot;

  // COLUMN FLUSH
  input wire rows_flush;
  input wire rows_flush_keep;
  input wire [LTM_SLOT_W-1:0] rows_flush_slot;
  input wire [LTM_GX_W-1:0] rows_flush_col;
  input wire [LTM_SPLAT_WORD_W-1:0] rows_flush_data;
  input wire [TAG_W-1:0] rows_flush_tag;
  output wire rows_done;
  output wire [TAG_W-1:0] rows_done_tag;

  // GRID READ PORT
  input wire [Slots-1:0] rows_ready;
  input wire ltm_grid_rd_en;
  input wire [LTM_GX_W-1:0] ltm_grid_rd_col;
  input wire [ReadRows*LTM_SLOT_W-1:0] ltm_grid_rd_slots;
  output wire [ReadRows*LTM_SPLAT_WORD_W-1:0] ltm_splat_rd_data;

  // WRITTEN BITS
  // A word whose bit is clear holds nothing of the current row. Its first flush writes instead of
  // adding, and a grid read of it returns zero.
  reg [Cols-1:0] written_q[0:Slots-1];
  wire flush_first;
  integer slot_index;

  assign flush_first = ~written_q[rows_flush_slot][rows_flush_col];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (slot_index = 0; slot_index < Slots; slot_index = slot_index + 1) begin
        written_q[slot_index] <= {Cols{1'b0}};
      end
    end else begin
      for (slot_index = 0; slot_index < Slots; slot_index = slot_index + 1) begin
        if (rows_clear && rows_clear_slot == slot_index[LTM_SLOT_W-1:0]) begin
          written_q[slot_index] <= {Cols{1'b0}};
        end else if (rows_flush && rows_flush_keep &&
                     rows_flush_slot == slot_index[LTM_SLOT_W-1:0]) begin
          written_q[slot_index][rows_flush_col] <= 1'b1;
        end
      end
    end
  end

  // FLUSH PIPELINE
  // The read goes out in the flush cycle, the sum is formed from the read data in the next
  // cycle, and the write goes out in the one after. Column runs last at least four beats, so a
  // flush never meets the write of the one before it.
  reg f2_valid_q;
  reg f2_keep_q;
  reg f2_first_q;
  reg [LTM_SLOT_W-1:0] f2_slot_q;
  reg [LTM_GX_W-1:0] f2_col_q;
  reg [LTM_SPLAT_WORD_W-1:0] f2_data_q;
  reg [TAG_W-1:0] f2_tag_q;
  reg f3_valid_q;
  reg f3_keep_q;
  reg [LTM_SLOT_W-1:0] f3_slot_q;
  reg [LTM_GX_W-1:0] f3_col_q;
  reg [LTM_SPLAT_WORD_W-1:0] f3_data_q;
  reg [TAG_W-1:0] f3_tag_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      f2_valid_q <= 1'b0;
      f3_valid_q <= 1'b0;
    end else begin
      f2_valid_q <= rows_flush;
      f3_valid_q <= f2_valid_q;
    end
  end

  always @(posedge clk) begin
    f2_keep_q  <= rows_flush_keep;
    f2_first_q <= flush_first;
    f2_slot_q  <= rows_flush_slot;
    f2_col_q   <= rows_flush_col;
    f2_data_q  <= rows_flush_data;
    f2_tag_q   <= rows_flush_tag;
    f3_keep_q  <= f2_keep_q;
    f3_slot_q  <= f2_slot_q;
    f3_col_q   <= f2_col_q;
    f3_tag_q   <= f2_tag_q;
  end

  // SLOT RAMS
  // A grid read of a slot that holds no reported row is not sent to the RAM and returns zero,
  // which covers the rows outside the grid and keeps the flush ports free.
  wire [LTM_SPLAT_WORD_W-1:0] ram_rdata[0:Slots-1];
  wire [Slots-1:0] grid_read;
  reg [ReadRows-1:0] lane_valid_q;
  reg [LTM_SLOT_W-1:0] lane_slot_q[0:ReadRows-1];
  wire [LTM_SPLAT_WORD_W-1:0] f2_old;
  genvar slot;
  genvar part;
  genvar lane;

  generate
    for (slot = 0; slot < Slots; slot = slot + 1) begin : g_slot
      wire flush_read;
      wire flush_write;
      wire ram_en;
      wire [LTM_GX_W-1:0] ram_addr;
      reg grid_hit;
      integer lane_index;

      always @(*) begin
        grid_hit = 1'b0;
        for (lane_index = 0; lane_index < ReadRows; lane_index = lane_index + 1) begin
          if (ltm_grid_rd_slots[lane_index*LTM_SLOT_W+:LTM_SLOT_W] == slot) begin
            grid_hit = 1'b1;
          end
        end
      end

      assign grid_read[slot] = ltm_grid_rd_en && rows_ready[slot] && grid_hit;
      assign flush_read = rows_flush && rows_flush_keep && !flush_first &&
          (rows_flush_slot == slot);
      assign flush_write = f3_valid_q && f3_keep_q && (f3_slot_q == slot);
      assign ram_en = flush_read || flush_write || grid_read[slot];
      assign ram_addr = flush_write ? f3_col_q : (flush_read ? rows_flush_col : ltm_grid_rd_col);

      for (part = 0; part < WideParts; part = part + 1) begin : g_wide
        ant_ram_sp #(
            .DEPTH (Cols),
            .WIDTH (WideW),
            .ADDR_W(LTM_GX_W)
        ) u_ram (
            .clk      (clk),
            .ram_en   (ram_en),
            .ram_we   (flush_write),
            .ram_addr (ram_addr),
            .ram_wdata(f3_data_q[part*WideW+:WideW]),
            .ram_rdata(ram_rdata[slot][part*WideW+:WideW])
        );
      end

      ant_ram_sp #(
          .DEPTH (Cols),
          .WIDTH (RestW),
          .ADDR_W(LTM_GX_W)
      ) u_ram_rest (
          .clk      (clk),
          .ram_en   (ram_en),
          .ram_we   (flush_write),
          .ram_addr (ram_addr),
          .ram_wdata(f3_data_q[WideParts*WideW+:RestW]),
          .ram_rdata(ram_rdata[slot][WideParts*WideW+:RestW])
      );
    end

    for (lane = 0; lane < ReadRows; lane = lane + 1) begin : g_lane
      wire [LTM_SLOT_W-1:0] lane_slot;

      assign lane_slot = ltm_grid_rd_slots[lane*LTM_SLOT_W+:LTM_SLOT_W];

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          lane_valid_q[lane] <= 1'b0;
        end else begin
          lane_valid_q[lane] <= ltm_grid_rd_en && rows_ready[lane_slot] &&
              written_q[lane_slot][ltm_grid_rd_col];
        end
      end

      always @(posedge clk) begin
        lane_slot_q[lane] <= lane_slot;
      end

      assign ltm_splat_rd_data[lane*LTM_SPLAT_WORD_W+:LTM_SPLAT_WORD_W] =
          lane_valid_q[lane] ? ram_rdata[lane_slot_q[lane]] : {LTM_SPLAT_WORD_W{1'b0}};
    end
  endgenerate

  // SUM
  assign f2_old = f2_first_q ? {LTM_SPLAT_WORD_W{1'b0}} : ram_rdata[f2_slot_q];

  genvar bin;
  generate
    for (bin = 0; bin < LTM_BINS; bin = bin + 1) begin : g_bin
      always @(posedge clk) begin
        f3_data_q[bin*LTM_ACC_W+:LTM_SUM_W] <= f2_old[bin*LTM_ACC_W+:LTM_SUM_W] +
            f2_data_q[bin*LTM_ACC_W+:LTM_SUM_W];
        f3_data_q[bin*LTM_ACC_W+LTM_SUM_W+:LTM_CNT_W] <=
            f2_old[bin*LTM_ACC_W+LTM_SUM_W+:LTM_CNT_W] +
            f2_data_q[bin*LTM_ACC_W+LTM_SUM_W+:LTM_CNT_W];
      end
    end
  endgenerate

  assign rows_done = f3_valid_q;
  assign rows_done_tag = f3_tag_q;

endmodule
