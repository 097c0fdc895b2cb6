// Gathers four sensor beats into one pool word and writes it, or the partial word of a cut line.
module ant_ing_gather #(
    parameter integer SLOT_W = 6,
    parameter integer ADDR_W = 8
) (
    input wire clk,
    input wire rst_n,

    // BEAT
    input wire              gat_store,  // stored beat inside the line width
    input wire              gat_last,
    input wire [      47:0] gat_data,
    input wire [       9:0] gat_beat,
    input wire [SLOT_W-1:0] gat_slot,

    // LINE CUT WITHOUT TLAST
    input wire              gat_cut,
    input wire [       9:0] gat_cut_beats,
    input wire [SLOT_W-1:0] gat_cut_slot,

    output reg               ing_wa_valid,
    output reg  [SLOT_W-1:0] ing_wa_slot,
    output reg  [ADDR_W-1:0] ing_wa_addr,
    output reg  [     191:0] ing_wa_data,
    output wire              ing_wb_valid,
    output wire [SLOT_W-1:0] ing_wb_slot,
    output wire [ADDR_W-1:0] ing_wb_addr,
    output wire [     191:0] ing_wb_data
);

  reg [143:0] gather_q;
  reg [191:0] word_next;

  always @(*) begin
    word_next = {gat_data, gather_q};
    case (gat_beat[1:0])
      2'd0: word_next[47:0] = gat_data;
      2'd1: word_next[95:48] = gat_data;
      2'd2: word_next[143:96] = gat_data;
      default: word_next[191:144] = gat_data;
    endcase
  end

  always @(posedge clk) begin
    if (gat_store) begin
      gather_q <= word_next[143:0];
    end
    ing_wa_slot <= gat_slot;
    ing_wa_addr <= gat_beat[ADDR_W+1:2];
    ing_wa_data <= word_next;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_wa_valid <= 1'b0;
    end else begin
      ing_wa_valid <= gat_store && (gat_beat[1:0] == 2'd3 || gat_last);
    end
  end

  // Flush the partial last word of a line that ends without tlast straight from the gather
  // register, before the next line's first beat overwrites lane 0.
  assign ing_wb_valid = gat_cut && gat_cut_beats[1:0] != 2'd0;
  assign ing_wb_slot  = gat_cut_slot;
  assign ing_wb_addr  = gat_cut_beats[ADDR_W+1:2];
  assign ing_wb_data  = {48'd0, gather_q};

endmodule
