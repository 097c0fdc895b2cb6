// Table write port and static defect map port of the register block.
module ant_csr_ports (
    clk,
    rst_n,
    port_write_en,
    port_sel,
    port_wdata,
    port_tbl_index,
    port_tbl_bank,
    port_tbl_sel,
    csr_tbl_we,
    csr_tbl_sel,
    csr_tbl_bank,
    csr_tbl_idx,
    csr_tbl_data,
    csr_map_we,
    csr_map_idx,
    csr_map_data,
    csr_map_count
);

  /* verilator lint_off UNUSEDPARAM */
  // The shared include files define many names this unit does not use.
  `include "ant_params.vh"
  `include "ant_regs.vh"
  `include "ant_events.vh"
  `include "ant_csr_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;

  // REGISTER ACCESS
  input wire port_write_en;
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the table and map slots of the decode are used here.
  input wire [ANT_CSR_SEL_N-1:0] port_sel;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [31:0] port_wdata;
  output wire [ANT_TBL_IDX_W-1:0] port_tbl_index;
  output wire port_tbl_bank;
  output wire [1:0] port_tbl_sel;

  // TABLE PORT
  output wire csr_tbl_we;
  output wire [1:0] csr_tbl_sel;
  output wire csr_tbl_bank;
  output wire [ANT_TBL_IDX_W-1:0] csr_tbl_idx;
  output wire [31:0] csr_tbl_data;

  // DEFECT MAP PORT
  output wire csr_map_we;
  output wire [ANT_DPC_MAP_IDX_W-1:0] csr_map_idx;
  output wire [2*ANT_Y_W-1:0] csr_map_data;
  output wire [ANT_DPC_MAP_IDX_W:0] csr_map_count;

  // TABLE CONTROL
  wire tbl_ctrl_write;
  wire tbl_data_write;
  reg [ANT_TBL_IDX_W-1:0] tbl_index_q;
  reg tbl_bank_q;
  reg [1:0] tbl_sel_q;

  assign tbl_ctrl_write = port_write_en & port_sel[ANT_CSR_SEL_TBL_CTRL];
  assign tbl_data_write = port_write_en & port_sel[ANT_CSR_SEL_TBL_DATA];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tbl_index_q <= ANT_CSR_RST_TBL_CTRL[ANT_CSR_TBL_CTRL_INDEX_LSB+:ANT_CSR_TBL_CTRL_INDEX_W];
      tbl_bank_q  <= ANT_CSR_RST_TBL_CTRL[ANT_CSR_TBL_CTRL_BANK_LSB];
      tbl_sel_q   <= ANT_CSR_RST_TBL_CTRL[ANT_CSR_TBL_CTRL_SEL_LSB+:ANT_CSR_TBL_CTRL_SEL_W];
    end else if (tbl_ctrl_write) begin
      tbl_index_q <= port_wdata[ANT_CSR_TBL_CTRL_INDEX_LSB+:ANT_CSR_TBL_CTRL_INDEX_W];
      tbl_bank_q  <= port_wdata[ANT_CSR_TBL_CTRL_BANK_LSB];
      tbl_sel_q   <= port_wdata[ANT_CSR_TBL_CTRL_SEL_LSB+:ANT_CSR_TBL_CTRL_SEL_W];
    end else if (tbl_data_write) begin
      tbl_index_q <= tbl_index_q + 1'b1;
    end
  end

  assign port_tbl_index = tbl_index_q;
  assign port_tbl_bank  = tbl_bank_q;
  assign port_tbl_sel   = tbl_sel_q;

  // TABLE ENTRY
  reg csr_tbl_we_q;
  reg [1:0] csr_tbl_sel_q;
  reg csr_tbl_bank_q;
  reg [ANT_TBL_IDX_W-1:0] csr_tbl_idx_q;
  reg [31:0] csr_tbl_data_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_tbl_we_q   <= 1'b0;
      csr_tbl_sel_q  <= 2'd0;
      csr_tbl_bank_q <= 1'b0;
      csr_tbl_idx_q  <= {ANT_TBL_IDX_W{1'b0}};
      csr_tbl_data_q <= 32'd0;
    end else begin
      csr_tbl_we_q <= tbl_data_write;
      if (tbl_data_write) begin
        csr_tbl_sel_q  <= tbl_sel_q;
        csr_tbl_bank_q <= tbl_bank_q;
        csr_tbl_idx_q  <= tbl_index_q;
        csr_tbl_data_q <= port_wdata;
      end
    end
  end

  assign csr_tbl_we   = csr_tbl_we_q;
  assign csr_tbl_sel  = csr_tbl_sel_q;
  assign csr_tbl_bank = csr_tbl_bank_q;
  assign csr_tbl_idx  = csr_tbl_idx_q;
  assign csr_tbl_data = csr_tbl_data_q;

  // DEFECT MAP ENTRY
  wire map_clear;
  wire map_load;
  reg [ANT_DPC_MAP_IDX_W:0] map_count_q;
  reg csr_map_we_q;
  reg [ANT_DPC_MAP_IDX_W-1:0] csr_map_idx_q;
  reg [2*ANT_Y_W-1:0] csr_map_data_q;

  assign map_clear = port_write_en & port_sel[ANT_CSR_SEL_DPC_MAP_CTRL] &
      port_wdata[ANT_CSR_DPC_MAP_CTRL_CLEAR_LSB];
  assign map_load = port_write_en & port_sel[ANT_CSR_SEL_DPC_MAP_DATA];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      map_count_q <= {(ANT_DPC_MAP_IDX_W + 1) {1'b0}};
      csr_map_we_q <= 1'b0;
      csr_map_idx_q <= {ANT_DPC_MAP_IDX_W{1'b0}};
      csr_map_data_q <= {(2 * ANT_Y_W) {1'b0}};
    end else begin
      csr_map_we_q <= map_load;
      if (map_clear) begin
        map_count_q <= {(ANT_DPC_MAP_IDX_W + 1) {1'b0}};
      end else if (map_load) begin
        map_count_q <= map_count_q + 1'b1;
        csr_map_idx_q <= map_count_q[ANT_DPC_MAP_IDX_W-1:0];
        csr_map_data_q <= {
          port_wdata[ANT_CSR_DPC_MAP_DATA_Y_LSB+:ANT_CSR_DPC_MAP_DATA_Y_W],
          port_wdata[ANT_CSR_DPC_MAP_DATA_X_LSB+:ANT_CSR_DPC_MAP_DATA_X_W]
        };
      end
    end
  end

  assign csr_map_we = csr_map_we_q;
  assign csr_map_idx = csr_map_idx_q;
  assign csr_map_data = csr_map_data_q;
  assign csr_map_count = map_count_q;

endmodule
