// Line slot table and one RAM bank per slot for the ingress pool.
module ant_ing_pool #(
    parameter integer SLOTS  = 60,
    parameter integer SLOT_W = 6,
    parameter integer DEPTH  = 240,
    parameter integer ADDR_W = 8
) (
    input wire clk,
    input wire rst_n,

    // ALLOCATE AT LINE START
    input wire              ing_al_valid,
    input wire [SLOT_W-1:0] ing_al_slot,
    input wire [       1:0] ing_al_exp,
    input wire [      11:0] ing_al_line,
    input wire              ing_al_hold,

    // LINE ENDS, WITH TLAST (A) AND WITHOUT (B)
    input wire              ing_ea_valid,
    input wire [SLOT_W-1:0] ing_ea_slot,
    input wire [       9:0] ing_ea_count,
    input wire [       1:0] ing_ea_tags,
    input wire              ing_eb_valid,
    input wire [SLOT_W-1:0] ing_eb_slot,
    input wire [       9:0] ing_eb_count,
    input wire [       1:0] ing_eb_tags,

    // HOLD RELEASE AND RENUMBER, EXPOSURES 1 AND 2
    input wire [         1:0] ing_hl_valid,
    input wire [         1:0] ing_hl_set,
    input wire [2*SLOT_W-1:0] ing_hl_slot,
    input wire [        23:0] ing_hl_line,

    // FREE AT EOL
    input wire [         2:0] al_fr_valid,
    input wire [3*SLOT_W-1:0] al_fr_slot,

    // WRITE PORTS
    input wire              ing_wa_valid,
    input wire [SLOT_W-1:0] ing_wa_slot,
    input wire [ADDR_W-1:0] ing_wa_addr,
    input wire [     191:0] ing_wa_data,
    input wire              ing_wb_valid,
    input wire [SLOT_W-1:0] ing_wb_slot,
    input wire [ADDR_W-1:0] ing_wb_addr,
    input wire [     191:0] ing_wb_data,

    // READ PORT
    input  wire [    SLOTS-1:0] al_rd_en,
    input  wire [   ADDR_W-1:0] al_rd_addr,
    output wire [192*SLOTS-1:0] pool_rd_data,

    // TABLE
    output wire [   SLOTS-1:0] pool_valid,
    output wire [ 2*SLOTS-1:0] pool_exp,
    output wire [12*SLOTS-1:0] pool_line,
    output wire [   SLOTS-1:0] pool_done,
    output wire [   SLOTS-1:0] pool_hold,
    output wire [10*SLOTS-1:0] pool_count,
    output wire [ 2*SLOTS-1:0] pool_tags,
    output reg                 pool_free_any,
    output reg  [  SLOT_W-1:0] pool_free_slot
);

  // SLOT TABLE
  reg [SLOTS-1:0] pool_valid_q;
  reg [SLOTS-1:0] pool_done_q;
  reg [SLOTS-1:0] pool_hold_q;
  reg [1:0] pool_exp_q[0:SLOTS-1];
  reg [11:0] pool_line_q[0:SLOTS-1];
  reg [9:0] pool_count_q[0:SLOTS-1];
  reg [1:0] pool_tags_q[0:SLOTS-1];


  always @(posedge clk or negedge rst_n) begin : slot_table
    integer s, e;
    if (!rst_n) begin
      pool_valid_q <= {SLOTS{1'b0}};
      pool_done_q  <= {SLOTS{1'b0}};
      pool_hold_q  <= {SLOTS{1'b0}};
      for (s = 0; s < SLOTS; s = s + 1) begin
        pool_exp_q[s]   <= 2'd0;
        pool_line_q[s]  <= 12'd0;
        pool_count_q[s] <= 10'd0;
        pool_tags_q[s]  <= 2'd0;
      end
    end else begin
      for (s = 0; s < SLOTS; s = s + 1) begin
        if (ing_al_valid && ing_al_slot == s[SLOT_W-1:0]) begin
          pool_valid_q[s] <= 1'b1;
          pool_done_q[s]  <= 1'b0;
          pool_hold_q[s]  <= ing_al_hold;
          pool_exp_q[s]   <= ing_al_exp;
          pool_line_q[s]  <= ing_al_line;
        end
        if (ing_ea_valid && ing_ea_slot == s[SLOT_W-1:0]) begin
          pool_done_q[s]  <= 1'b1;
          pool_count_q[s] <= ing_ea_count;
          pool_tags_q[s]  <= ing_ea_tags;
        end
        if (ing_eb_valid && ing_eb_slot == s[SLOT_W-1:0]) begin
          pool_done_q[s]  <= 1'b1;
          pool_count_q[s] <= ing_eb_count;
          pool_tags_q[s]  <= ing_eb_tags;
        end
        for (e = 0; e < 2; e = e + 1) begin
          if (ing_hl_valid[e] && ing_hl_slot[e*SLOT_W+:SLOT_W] == s[SLOT_W-1:0]) begin
            pool_hold_q[s] <= 1'b0;
            if (ing_hl_set[e]) begin
              pool_line_q[s] <= ing_hl_line[e*12+:12];
            end
          end
        end
        for (e = 0; e < 3; e = e + 1) begin
          if (al_fr_valid[e] && al_fr_slot[e*SLOT_W+:SLOT_W] == s[SLOT_W-1:0]) begin
            pool_valid_q[s] <= 1'b0;
          end
        end
      end
    end
  end

  // FREE SLOT CHOICE
  always @(*) begin : free_choice
    integer s;
    pool_free_any  = 1'b0;
    pool_free_slot = {SLOT_W{1'b0}};
    for (s = SLOTS - 1; s >= 0; s = s - 1) begin
      if (!pool_valid_q[s]) begin
        pool_free_any  = 1'b1;
        pool_free_slot = s[SLOT_W-1:0];
      end
    end
  end

  // TABLE OUTPUTS
  genvar g;
  generate
    for (g = 0; g < SLOTS; g = g + 1) begin : gen_slot
      wire              bank_wa;
      wire              bank_wb;
      wire              bank_we;
      wire [ADDR_W-1:0] bank_addr;
      wire [     191:0] bank_wdata;

      assign pool_exp[2*g+:2]     = pool_exp_q[g];
      assign pool_line[12*g+:12]  = pool_line_q[g];
      assign pool_count[10*g+:10] = pool_count_q[g];
      assign pool_tags[2*g+:2]    = pool_tags_q[g];

      // BANK
      assign bank_wa              = ing_wa_valid && ing_wa_slot == g[SLOT_W-1:0];
      assign bank_wb              = ing_wb_valid && ing_wb_slot == g[SLOT_W-1:0];
      assign bank_we              = bank_wa || bank_wb;
      assign bank_addr            = bank_wa ? ing_wa_addr : bank_wb ? ing_wb_addr : al_rd_addr;
      assign bank_wdata           = bank_wa ? ing_wa_data : ing_wb_data;

      ant_ram_sp #(
          .DEPTH (DEPTH),
          .WIDTH (192),
          .ADDR_W(ADDR_W)
      ) u_bank (
          .clk      (clk),
          .ram_en   (bank_we || al_rd_en[g]),
          .ram_we   (bank_we),
          .ram_addr (bank_addr),
          .ram_wdata(bank_wdata),
          .ram_rdata(pool_rd_data[192*g+:192])
      );
    end
  endgenerate

  assign pool_valid = pool_valid_q;
  assign pool_done  = pool_done_q;
  assign pool_hold  = pool_hold_q;

endmodule
