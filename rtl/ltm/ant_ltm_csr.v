// Tone mapper register block: APB, commit, shadow banks, curve table, events and interrupt.
module ant_ltm_csr (
    clk,
    rst_n,
    psel,
    penable,
    pwrite,
    paddr,
    pwdata,
    prdata,
    pready,
    pslverr,
    ltm_in_open,
    ltm_in_open_par,
    ltm_in_frame_open,
    ltm_in_ev,
    ltm_map_frame_done,
    ltm_grid_valid,
    ltm_grid_drop,
    ltm_csr_cfg_next,
    ltm_csr_en_next,
    ltm_csr_cfg_bank0,
    ltm_csr_cfg_bank1,
    ltm_csr_curve,
    irq
);

  /* verilator lint_off UNUSEDPARAM */
  // The shared include files define many names this unit does not use.
  `include "ant_ltm_defs.vh"
  `include "ant_ltm_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Reset value of the configuration bundle, field by field from the register reset values.
  localparam [LTM_CFG_W-1:0] RstCfg = {
    LTM_RST_RATE[LTM_RATE_W-1:0],
    LTM_RST_DETAIL[LTM_K_W-1:0],
    LTM_RST_LFLOOR[LTM_LOG_W-1:0],
    LTM_RST_LUMA_RB[LTM_LUMA_CB_LSB+:LTM_COEF_W],
    LTM_RST_LUMA_G[LTM_LUMA_CG_LSB+:LTM_COEF_W],
    LTM_RST_LUMA_RB[LTM_LUMA_CR_LSB+:LTM_COEF_W],
    LTM_RST_FRAME_TIMEOUT[LTM_FTO_W-1:0],
    LTM_RST_FRAME_SIZE[LTM_FRAME_SIZE_H_LSB+:LTM_Y_W],
    LTM_RST_FRAME_SIZE[LTM_FRAME_SIZE_W_LSB+:LTM_X_W],
    LTM_RST_CTRL[LTM_CTRL_W-1:1]
  };
  localparam integer CtrlCfgW = LTM_CTRL_W - 1;  // CTRL bits 8:1 sit at bundle bits 7:0
  localparam [LTM_X_W-1:0] MinWidth = LTM_MIN_WIDTH[LTM_X_W-1:0];
  localparam [LTM_X_W-1:0] MaxWidth = LTM_MAX_WIDTH[LTM_X_W-1:0];
  localparam [LTM_Y_W-1:0] MinHeight = LTM_MIN_HEIGHT[LTM_Y_W-1:0];
  localparam [LTM_Y_W-1:0] MaxHeight = LTM_MAX_HEIGHT[LTM_Y_W-1:0];
  localparam [LTM_X_W-1:0] MaxColStep = LTM_GRID_X_MAX[LTM_X_W-1:0] - {{(LTM_X_W - 2) {1'b0}}, 2'd2};
  localparam [LTM_Y_W-1:0] MaxRowStep = LTM_GRID_Y_MAX[LTM_Y_W-1:0] - {{(LTM_Y_W - 2) {1'b0}}, 2'd2};
  localparam [LTM_CURVE_IDX_W-1:0] CurveN = LTM_CURVE_N[LTM_CURVE_IDX_W-1:0];
  localparam [9:0] CntFirst = LTM_REG_CNT_BASE[11:2] + 10'd1;
  localparam [9:0] CntLast = LTM_REG_CNT_BASE[11:2] + LTM_EV_N[9:0] - 10'd1;

  input wire clk;
  input wire rst_n;

  // APB
  input wire psel;
  input wire penable;
  input wire pwrite;
  /* verilator lint_off UNUSEDSIGNAL */
  // Every access moves a whole word, so the byte lanes are not decoded.
  input wire [11:0] paddr;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [31:0] pwdata;
  output wire [31:0] prdata;
  output wire pready;
  output wire pslverr;

  // FRAME AND EVENT INPUTS
  input wire ltm_in_open;
  input wire ltm_in_open_par;
  input wire ltm_in_frame_open;
  input wire [LTM_EV_N-1:0] ltm_in_ev;
  input wire ltm_map_frame_done;
  input wire ltm_grid_valid;
  input wire ltm_grid_drop;

  // CONFIGURATION OUTPUTS
  output wire [LTM_CFG_W-1:0] ltm_csr_cfg_next;
  output wire ltm_csr_en_next;
  output wire [LTM_CFG_W-1:0] ltm_csr_cfg_bank0;
  output wire [LTM_CFG_W-1:0] ltm_csr_cfg_bank1;
  output wire [LTM_CURVE_BUS_W-1:0] ltm_csr_curve;

  output wire irq;

  // ADDRESS DECODE
  wire [11:0] word_addr;
  wire [9:0] word_index;
  wire sel_id;
  wire sel_ctrl;
  wire sel_command;
  wire sel_frame_size;
  wire sel_frame_timeout;
  wire sel_luma_rb;
  wire sel_luma_g;
  wire sel_lfloor;
  wire sel_detail;
  wire sel_rate;
  wire sel_status;
  wire sel_irq_status;
  wire sel_irq_enable;
  wire sel_cnt;
  wire sel_curve;
  wire curve_bank;
  wire [LTM_CURVE_IDX_W-1:0] curve_index;

  assign word_addr = {paddr[11:2], 2'b00};
  assign word_index = paddr[11:2];
  assign sel_id = (word_addr == LTM_REG_ID);
  assign sel_ctrl = (word_addr == LTM_REG_CTRL);
  assign sel_command = (word_addr == LTM_REG_COMMAND);
  assign sel_frame_size = (word_addr == LTM_REG_FRAME_SIZE);
  assign sel_frame_timeout = (word_addr == LTM_REG_FRAME_TIMEOUT);
  assign sel_luma_rb = (word_addr == LTM_REG_LUMA_RB);
  assign sel_luma_g = (word_addr == LTM_REG_LUMA_G);
  assign sel_lfloor = (word_addr == LTM_REG_LFLOOR);
  assign sel_detail = (word_addr == LTM_REG_DETAIL);
  assign sel_rate = (word_addr == LTM_REG_RATE);
  assign sel_status = (word_addr == LTM_REG_STATUS);
  assign sel_irq_status = (word_addr == LTM_REG_IRQ_STATUS);
  assign sel_irq_enable = (word_addr == LTM_REG_IRQ_ENABLE);
  assign sel_cnt = (word_index >= CntFirst) && (word_index <= CntLast);
  assign curve_bank = paddr[9];
  assign curve_index = paddr[8:2];
  assign sel_curve = (paddr[11:10] == 2'b01) && (curve_index < CurveN);

  // WORKING SET LEGALITY
  reg [LTM_CFG_W-1:0] work_cfg_q;
  reg work_en_q;
  wire [LTM_X_W-1:0] work_width;
  wire [LTM_Y_W-1:0] work_height;
  wire [LTM_S_SEL_W-1:0] work_s_sel;
  wire [2:0] work_shift;
  wire [LTM_X_W-1:0] col_steps;
  wire [LTM_Y_W-1:0] row_steps;
  wire work_legal;

  assign work_width = work_cfg_q[LTM_CFG_W_LSB+:LTM_X_W];
  assign work_height = work_cfg_q[LTM_CFG_H_LSB+:LTM_Y_W];
  assign work_s_sel = work_cfg_q[LTM_CFG_S_LSB+:LTM_S_SEL_W];
  assign work_shift = {1'b0, work_s_sel} + 3'd5;
  assign col_steps = (work_width - 1'b1) >> work_shift;
  assign row_steps = (work_height - 1'b1) >> work_shift;
  assign work_legal = (work_width[3:0] == 4'd0) && (work_width >= MinWidth) &&
      (work_width <= MaxWidth) && !work_height[0] && (work_height >= MinHeight) &&
      (work_height <= MaxHeight) && (work_s_sel != 2'd3) && (col_steps <= MaxColStep) &&
      (row_steps <= MaxRowStep);

  // ACCESS AND ERRORS
  // pready comes from its own flop, so it is low through reset and in the first cycle after it.
  reg  ready_q;
  wire access;
  wire mapped;
  wire read_only;
  wire commit_refused;
  wire access_error;
  wire write_ok;
  wire read_ok;
  wire commit;
  wire clear_counters;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= 1'b1;
    end
  end

  assign access = psel && penable && ready_q;
  assign mapped = sel_id || sel_ctrl || sel_command || sel_frame_size || sel_frame_timeout ||
      sel_luma_rb || sel_luma_g || sel_lfloor || sel_detail || sel_rate || sel_status ||
      sel_irq_status || sel_irq_enable || sel_cnt || sel_curve;
  assign read_only = sel_id || sel_status || sel_cnt;
  assign commit_refused = sel_command && pwdata[LTM_CMD_COMMIT] && !work_legal;
  assign access_error = !mapped || (pwrite && (read_only || commit_refused));
  assign write_ok = access && pwrite && !access_error;
  assign read_ok = access && !pwrite && !access_error;
  assign commit = write_ok && sel_command && pwdata[LTM_CMD_COMMIT];
  assign clear_counters = write_ok && sel_command && pwdata[LTM_CMD_CLEAR_COUNTERS];

  assign pready = ready_q;
  assign pslverr = access && access_error;

  // WORKING SET
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      work_cfg_q <= RstCfg;
      work_en_q  <= LTM_RST_CTRL[LTM_CTRL_EN];
    end else if (write_ok) begin
      if (sel_ctrl) begin
        work_cfg_q[0+:CtrlCfgW] <= pwdata[LTM_CTRL_W-1:1];
        work_en_q <= pwdata[LTM_CTRL_EN];
      end
      if (sel_frame_size) begin
        work_cfg_q[LTM_CFG_W_LSB+:LTM_X_W] <= pwdata[LTM_FRAME_SIZE_W_LSB+:LTM_X_W];
        work_cfg_q[LTM_CFG_H_LSB+:LTM_Y_W] <= pwdata[LTM_FRAME_SIZE_H_LSB+:LTM_Y_W];
      end
      if (sel_frame_timeout) begin
        work_cfg_q[LTM_CFG_FTO_LSB+:LTM_FTO_W] <= pwdata[LTM_FTO_W-1:0];
      end
      if (sel_luma_rb) begin
        work_cfg_q[LTM_CFG_CR_LSB+:LTM_COEF_W] <= pwdata[LTM_LUMA_CR_LSB+:LTM_COEF_W];
        work_cfg_q[LTM_CFG_CB_LSB+:LTM_COEF_W] <= pwdata[LTM_LUMA_CB_LSB+:LTM_COEF_W];
      end
      if (sel_luma_g) begin
        work_cfg_q[LTM_CFG_CG_LSB+:LTM_COEF_W] <= pwdata[LTM_LUMA_CG_LSB+:LTM_COEF_W];
      end
      if (sel_lfloor) begin
        work_cfg_q[LTM_CFG_LFLOOR_LSB+:LTM_LOG_W] <= pwdata[LTM_LOG_W-1:0];
      end
      if (sel_detail) begin
        work_cfg_q[LTM_CFG_K_LSB+:LTM_K_W] <= pwdata[LTM_K_W-1:0];
      end
      if (sel_rate) begin
        work_cfg_q[LTM_CFG_RATE_LSB+:LTM_RATE_W] <= pwdata[LTM_RATE_W-1:0];
      end
    end
  end

  // COMMITTED SET AND SHADOW BANKS
  // A frame open takes the committed set as it stands before a commit in the same cycle, and the
  // commit stays pending for the next frame.
  reg [LTM_CFG_W-1:0] next_cfg_q;
  reg next_en_q;
  reg commit_pending_q;
  reg [LTM_CFG_W-1:0] bank0_q;
  reg [LTM_CFG_W-1:0] bank1_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_cfg_q <= RstCfg;
      next_en_q <= LTM_RST_CTRL[LTM_CTRL_EN];
      commit_pending_q <= 1'b0;
      bank0_q <= RstCfg;
      bank1_q <= RstCfg;
    end else begin
      if (commit) begin
        next_cfg_q <= work_cfg_q;
        next_en_q  <= work_en_q;
      end
      if (commit) begin
        commit_pending_q <= 1'b1;
      end else if (ltm_in_open) begin
        commit_pending_q <= 1'b0;
      end
      if (ltm_in_open && !ltm_in_open_par) begin
        bank0_q <= next_cfg_q;
      end
      if (ltm_in_open && ltm_in_open_par) begin
        bank1_q <= next_cfg_q;
      end
    end
  end

  assign ltm_csr_cfg_next  = next_cfg_q;
  assign ltm_csr_en_next   = next_en_q;
  assign ltm_csr_cfg_bank0 = bank0_q;
  assign ltm_csr_cfg_bank1 = bank1_q;

  // CURVE TABLE
  wire [LTM_CURVE_W-1:0] curve_rdata;

  ant_ltm_csr_curve u_curve (
      .clk          (clk),
      .rst_n        (rst_n),
      .curve_we     (write_ok && sel_curve),
      .curve_bank   (curve_bank),
      .curve_index  (curve_index),
      .curve_wdata  (pwdata[LTM_CURVE_W-1:0]),
      .curve_rdata  (curve_rdata),
      .ltm_csr_curve(ltm_csr_curve)
  );

  // EVENTS AND INTERRUPT
  reg [LTM_EV_N-1:0] irq_enable_q;
  wire [LTM_EV_N-1:0] ev_pulse;
  wire [LTM_EV_N-1:0] ev_irq_clear;
  wire [LTM_EV_N*LTM_CNT_REG_W-1:0] ev_count;
  wire [LTM_EV_N-1:0] ev_irq_status;

  assign ev_pulse = ltm_in_ev | ({{(LTM_EV_N - 1) {1'b0}}, ltm_map_frame_done} <<
      LTM_EV_FRAME_DONE) | ({{(LTM_EV_N - 1) {1'b0}}, ltm_grid_drop} << LTM_EV_GRID_DROP);
  assign ev_irq_clear = (write_ok && sel_irq_status) ? pwdata[LTM_EV_N-1:0] : {LTM_EV_N{1'b0}};

  ant_ltm_csr_events u_events (
      .clk          (clk),
      .rst_n        (rst_n),
      .ev_pulse     (ev_pulse),
      .ev_cnt_clear (clear_counters),
      .ev_irq_clear (ev_irq_clear),
      .ev_count     (ev_count),
      .ev_irq_status(ev_irq_status)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_enable_q <= LTM_RST_IRQ_ENABLE[LTM_EV_N-1:0];
    end else if (write_ok && sel_irq_enable) begin
      irq_enable_q <= pwdata[LTM_EV_N-1:0];
    end
  end

  assign irq = |(ev_irq_status & irq_enable_q);

  // READ DATA
  reg  [31:0] read_word;
  wire [ 2:0] cnt_index;

  assign cnt_index = word_index[2:0] - LTM_REG_CNT_BASE[4:2];

  always @(*) begin
    read_word = 32'd0;
    if (sel_id) begin
      read_word = LTM_ID_VALUE;
    end
    if (sel_ctrl) begin
      read_word[LTM_CTRL_W-1:0] = {work_cfg_q[0+:CtrlCfgW], work_en_q};
    end
    if (sel_frame_size) begin
      read_word[LTM_FRAME_SIZE_W_LSB+:LTM_X_W] = work_cfg_q[LTM_CFG_W_LSB+:LTM_X_W];
      read_word[LTM_FRAME_SIZE_H_LSB+:LTM_Y_W] = work_cfg_q[LTM_CFG_H_LSB+:LTM_Y_W];
    end
    if (sel_frame_timeout) begin
      read_word[LTM_FTO_W-1:0] = work_cfg_q[LTM_CFG_FTO_LSB+:LTM_FTO_W];
    end
    if (sel_luma_rb) begin
      read_word[LTM_LUMA_CR_LSB+:LTM_COEF_W] = work_cfg_q[LTM_CFG_CR_LSB+:LTM_COEF_W];
      read_word[LTM_LUMA_CB_LSB+:LTM_COEF_W] = work_cfg_q[LTM_CFG_CB_LSB+:LTM_COEF_W];
    end
    if (sel_luma_g) begin
      read_word[LTM_LUMA_CG_LSB+:LTM_COEF_W] = work_cfg_q[LTM_CFG_CG_LSB+:LTM_COEF_W];
    end
    if (sel_lfloor) begin
      read_word[LTM_LOG_W-1:0] = work_cfg_q[LTM_CFG_LFLOOR_LSB+:LTM_LOG_W];
    end
    if (sel_detail) begin
      read_word[LTM_K_W-1:0] = work_cfg_q[LTM_CFG_K_LSB+:LTM_K_W];
    end
    if (sel_rate) begin
      read_word[LTM_RATE_W-1:0] = work_cfg_q[LTM_CFG_RATE_LSB+:LTM_RATE_W];
    end
    if (sel_status) begin
      read_word[LTM_STATUS_GRID_VALID] = ltm_grid_valid;
      read_word[LTM_STATUS_COMMIT_PENDING] = commit_pending_q;
      read_word[LTM_STATUS_FRAME_OPEN] = ltm_in_frame_open;
    end
    if (sel_irq_status) begin
      read_word[LTM_EV_N-1:0] = ev_irq_status;
    end
    if (sel_irq_enable) begin
      read_word[LTM_EV_N-1:0] = irq_enable_q;
    end
    if (sel_cnt) begin
      read_word[LTM_CNT_REG_W-1:0] = ev_count[cnt_index*LTM_CNT_REG_W+:LTM_CNT_REG_W];
    end
    if (sel_curve) begin
      read_word[LTM_CURVE_W-1:0] = curve_rdata;
    end
  end

  assign prdata = read_ok ? read_word : 32'd0;

endmodule
