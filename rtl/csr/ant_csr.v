// APB register block: address decode, errors, interrupts and read data.
module ant_csr (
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
    ing_fs_valid,
    ing_fs_parity,
    ing_busy,
    ref_buf_valid,
    top_ev,
    csr_cfg_next,
    csr_cfg_bank0,
    csr_cfg_bank1,
    csr_tbl_we,
    csr_tbl_sel,
    csr_tbl_bank,
    csr_tbl_idx,
    csr_tbl_data,
    csr_map_we,
    csr_map_idx,
    csr_map_data,
    csr_map_count,
    irq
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

  // APB
  input wire psel;
  input wire penable;
  input wire pwrite;
  /* verilator lint_off UNUSEDSIGNAL */
  // Byte lanes are not decoded: every access moves a whole word.
  input wire [11:0] paddr;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [31:0] pwdata;
  output wire [31:0] prdata;
  output wire pready;
  output wire pslverr;

  // UNIT STATUS AND EVENTS
  input wire ing_fs_valid;
  input wire ing_fs_parity;
  input wire ing_busy;
  input wire [1:0] ref_buf_valid;
  input wire [ANT_EV_N-1:0] top_ev;

  // CONFIGURATION BUNDLES
  output wire [ANT_CFG_W-1:0] csr_cfg_next;
  output wire [ANT_CFG_W-1:0] csr_cfg_bank0;
  output wire [ANT_CFG_W-1:0] csr_cfg_bank1;

  // TABLE AND MAP PORTS
  output wire csr_tbl_we;
  output wire [1:0] csr_tbl_sel;
  output wire csr_tbl_bank;
  output wire [ANT_TBL_IDX_W-1:0] csr_tbl_idx;
  output wire [31:0] csr_tbl_data;
  output wire csr_map_we;
  output wire [ANT_DPC_MAP_IDX_W-1:0] csr_map_idx;
  output wire [2*ANT_Y_W-1:0] csr_map_data;
  output wire [ANT_DPC_MAP_IDX_W:0] csr_map_count;

  output wire irq;

  localparam [1:0] TBL_SEL_NONE = 2'd3;
  localparam [9:0] CNT_WORDS = ANT_EV_N[9:0];

  // ADDRESS DECODE
  // The decode is taken in the setup cycle and used in the access cycle. These flops have no
  // reset, so an access whose setup cycle fell in reset still decodes.
  reg [ANT_CSR_SEL_N-1:0] apb_sel_d;
  reg [ANT_CSR_CNT_IDX_W-1:0] apb_cnt_idx_d;
  reg [ANT_CSR_SEL_N-1:0] apb_sel_q;
  reg [ANT_CSR_CNT_IDX_W-1:0] apb_cnt_idx_q;
  wire [9:0] apb_cnt_offset;

  assign apb_cnt_offset = paddr[11:2] - ANT_REG_CNT_BASE[11:2];

  always @(*) begin
    apb_sel_d = {ANT_CSR_SEL_N{1'b0}};
    apb_cnt_idx_d = {ANT_CSR_CNT_IDX_W{1'b0}};
    case ({
      paddr[11:2], 2'b00
    })
      ANT_REG_ID: apb_sel_d[ANT_CSR_SEL_ID] = 1'b1;
      ANT_REG_CTRL: apb_sel_d[ANT_CSR_SEL_CTRL] = 1'b1;
      ANT_REG_COMMAND: apb_sel_d[ANT_CSR_SEL_COMMAND] = 1'b1;
      ANT_REG_FRAME_SIZE: apb_sel_d[ANT_CSR_SEL_FRAME_SIZE] = 1'b1;
      ANT_REG_FRAME_TIMEOUT: apb_sel_d[ANT_CSR_SEL_FRAME_TIMEOUT] = 1'b1;
      ANT_REG_LINE_TIMEOUT: apb_sel_d[ANT_CSR_SEL_LINE_TIMEOUT] = 1'b1;
      ANT_REG_BLACK0: apb_sel_d[ANT_CSR_SEL_BLACK0] = 1'b1;
      ANT_REG_BLACK1: apb_sel_d[ANT_CSR_SEL_BLACK1] = 1'b1;
      ANT_REG_BLACK2: apb_sel_d[ANT_CSR_SEL_BLACK2] = 1'b1;
      ANT_REG_RATIO1: apb_sel_d[ANT_CSR_SEL_RATIO1] = 1'b1;
      ANT_REG_RATIO2: apb_sel_d[ANT_CSR_SEL_RATIO2] = 1'b1;
      ANT_REG_GAIN: apb_sel_d[ANT_CSR_SEL_GAIN] = 1'b1;
      ANT_REG_KNEE0: apb_sel_d[ANT_CSR_SEL_KNEE0] = 1'b1;
      ANT_REG_KNEE1: apb_sel_d[ANT_CSR_SEL_KNEE1] = 1'b1;
      ANT_REG_KNEE2: apb_sel_d[ANT_CSR_SEL_KNEE2] = 1'b1;
      ANT_REG_FLOOR: apb_sel_d[ANT_CSR_SEL_FLOOR] = 1'b1;
      ANT_REG_GHOST: apb_sel_d[ANT_CSR_SEL_GHOST] = 1'b1;
      ANT_REG_ME_ZERO: apb_sel_d[ANT_CSR_SEL_ME_ZERO] = 1'b1;
      ANT_REG_TNR_CAP: apb_sel_d[ANT_CSR_SEL_TNR_CAP] = 1'b1;
      ANT_REG_TNR_OCC: apb_sel_d[ANT_CSR_SEL_TNR_OCC] = 1'b1;
      ANT_REG_TNR_SPATIAL: apb_sel_d[ANT_CSR_SEL_TNR_SPATIAL] = 1'b1;
      ANT_REG_TNR_EDGE: apb_sel_d[ANT_CSR_SEL_TNR_EDGE] = 1'b1;
      ANT_REG_REF_BASE_A: apb_sel_d[ANT_CSR_SEL_REF_BASE_A] = 1'b1;
      ANT_REG_REF_BASE_B: apb_sel_d[ANT_CSR_SEL_REF_BASE_B] = 1'b1;
      ANT_REG_REF_PITCH: apb_sel_d[ANT_CSR_SEL_REF_PITCH] = 1'b1;
      ANT_REG_REF_RD_WDOG: apb_sel_d[ANT_CSR_SEL_REF_RD_WDOG] = 1'b1;
      ANT_REG_REF_WR_WDOG: apb_sel_d[ANT_CSR_SEL_REF_WR_WDOG] = 1'b1;
      ANT_REG_REF_B_DEADLINE: apb_sel_d[ANT_CSR_SEL_REF_B_DEADLINE] = 1'b1;
      ANT_REG_DPC_CTRL: apb_sel_d[ANT_CSR_SEL_DPC_CTRL] = 1'b1;
      ANT_REG_STATUS: apb_sel_d[ANT_CSR_SEL_STATUS] = 1'b1;
      ANT_REG_IRQ_STATUS: apb_sel_d[ANT_CSR_SEL_IRQ_STATUS] = 1'b1;
      ANT_REG_IRQ_ENABLE: apb_sel_d[ANT_CSR_SEL_IRQ_ENABLE] = 1'b1;
      ANT_REG_CNT_CLEAR: apb_sel_d[ANT_CSR_SEL_CNT_CLEAR] = 1'b1;
      ANT_REG_TBL_CTRL: apb_sel_d[ANT_CSR_SEL_TBL_CTRL] = 1'b1;
      ANT_REG_TBL_DATA: apb_sel_d[ANT_CSR_SEL_TBL_DATA] = 1'b1;
      ANT_REG_DPC_MAP_CTRL: apb_sel_d[ANT_CSR_SEL_DPC_MAP_CTRL] = 1'b1;
      ANT_REG_DPC_MAP_DATA: apb_sel_d[ANT_CSR_SEL_DPC_MAP_DATA] = 1'b1;
      ANT_REG_DPC_MAP_COUNT: apb_sel_d[ANT_CSR_SEL_DPC_MAP_COUNT] = 1'b1;
      default: begin
        if (apb_cnt_offset < CNT_WORDS) begin
          apb_sel_d[ANT_CSR_SEL_CNT] = 1'b1;
          apb_cnt_idx_d = apb_cnt_offset[ANT_CSR_CNT_IDX_W-1:0];
        end
      end
    endcase
  end

  always @(posedge clk) begin
    apb_sel_q <= apb_sel_d;
    apb_cnt_idx_q <= apb_cnt_idx_d;
  end

  // ACCESS AND ERRORS
  wire apb_access;
  wire apb_unmapped;
  wire apb_read_only;
  wire apb_map_reject;
  wire apb_tbl_reject;
  wire apb_error;
  wire apb_write;
  wire apb_read;
  wire map_locked;
  wire map_full;
  wire [ANT_TBL_IDX_W-1:0] tbl_index;
  wire tbl_bank;
  wire [1:0] tbl_sel_q;

  assign map_full = csr_map_count[ANT_DPC_MAP_IDX_W];

  assign apb_access = psel & penable;
  assign apb_unmapped = ~|apb_sel_q;
  assign apb_read_only = apb_sel_q[ANT_CSR_SEL_ID] | apb_sel_q[ANT_CSR_SEL_STATUS] |
      apb_sel_q[ANT_CSR_SEL_CNT] | apb_sel_q[ANT_CSR_SEL_DPC_MAP_COUNT];
  assign apb_map_reject = (apb_sel_q[ANT_CSR_SEL_DPC_MAP_CTRL] & map_locked) |
      (apb_sel_q[ANT_CSR_SEL_DPC_MAP_DATA] & (map_locked | map_full));
  assign apb_tbl_reject = apb_sel_q[ANT_CSR_SEL_TBL_DATA] & (tbl_sel_q == TBL_SEL_NONE);
  assign apb_error = apb_unmapped | (pwrite & (apb_read_only | apb_map_reject | apb_tbl_reject));

  // pready comes from its own flop one edge after reset, so no APB output hangs on the reset net.
  reg csr_ready_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_ready_q <= 1'b0;
    end else begin
      csr_ready_q <= 1'b1;
    end
  end

  assign apb_write = apb_access & pwrite & ~apb_error & csr_ready_q;
  assign apb_read = apb_access & ~pwrite & ~apb_error & csr_ready_q;

  assign pready = csr_ready_q;
  assign pslverr = apb_access & apb_error & csr_ready_q;

  // FRAME-LEVEL CONFIGURATION
  wire [31:0] cfg_rdata;
  wire commit_pending;
  wire restart_pending;
  wire last_parity;

  ant_csr_config u_config (
      .clk                (clk),
      .rst_n              (rst_n),
      .cfg_write_en       (apb_write),
      .cfg_sel            (apb_sel_q),
      .cfg_wdata          (pwdata),
      .cfg_rdata          (cfg_rdata),
      .ing_fs_valid       (ing_fs_valid),
      .ing_fs_parity      (ing_fs_parity),
      .cfg_commit_pending (commit_pending),
      .cfg_restart_pending(restart_pending),
      .cfg_last_parity    (last_parity),
      .cfg_map_locked     (map_locked),
      .csr_cfg_next       (csr_cfg_next),
      .csr_cfg_bank0      (csr_cfg_bank0),
      .csr_cfg_bank1      (csr_cfg_bank1)
  );

  // TABLE AND MAP PORTS
  ant_csr_ports u_ports (
      .clk           (clk),
      .rst_n         (rst_n),
      .port_write_en (apb_write),
      .port_sel      (apb_sel_q),
      .port_wdata    (pwdata),
      .port_tbl_index(tbl_index),
      .port_tbl_bank (tbl_bank),
      .port_tbl_sel  (tbl_sel_q),
      .csr_tbl_we    (csr_tbl_we),
      .csr_tbl_sel   (csr_tbl_sel),
      .csr_tbl_bank  (csr_tbl_bank),
      .csr_tbl_idx   (csr_tbl_idx),
      .csr_tbl_data  (csr_tbl_data),
      .csr_map_we    (csr_map_we),
      .csr_map_idx   (csr_map_idx),
      .csr_map_data  (csr_map_data),
      .csr_map_count (csr_map_count)
  );
  // COUNTERS AND INTERRUPTS
  reg [ANT_EV_N-1:0] irq_enable_q;
  wire [ANT_EV_N-1:0] ev_cnt_clear;
  wire [ANT_EV_N-1:0] ev_irq_clear;
  wire [ANT_EV_N*ANT_CSR_CNT_COUNT_W-1:0] ev_count;
  wire [ANT_EV_N-1:0] ev_irq_status;

  assign ev_cnt_clear = (apb_write & apb_sel_q[ANT_CSR_SEL_CNT_CLEAR]) ? pwdata[ANT_EV_N-1:0] :
      {ANT_EV_N{1'b0}};
  assign ev_irq_clear = (apb_write & apb_sel_q[ANT_CSR_SEL_IRQ_STATUS]) ? pwdata[ANT_EV_N-1:0] :
      {ANT_EV_N{1'b0}};

  ant_csr_events #(
      .EV_N (ANT_EV_N),
      .CNT_W(ANT_CSR_CNT_COUNT_W)
  ) u_events (
      .clk          (clk),
      .rst_n        (rst_n),
      .ev_pulse     (top_ev),
      .ev_cnt_clear (ev_cnt_clear),
      .ev_irq_clear (ev_irq_clear),
      .ev_count     (ev_count),
      .ev_irq_status(ev_irq_status)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_enable_q <= ANT_CSR_RST_IRQ_ENABLE[ANT_EV_N-1:0];
    end else if (apb_write & apb_sel_q[ANT_CSR_SEL_IRQ_ENABLE]) begin
      irq_enable_q <= pwdata[ANT_EV_N-1:0];
    end
  end

  assign irq = |(ev_irq_status & irq_enable_q);

  // READ DATA
  reg [31:0] read_word;
  reg [ANT_CSR_CNT_COUNT_W-1:0] read_count;
  integer event_index;

  always @(*) begin
    read_count = {ANT_CSR_CNT_COUNT_W{1'b0}};
    for (event_index = 0; event_index < ANT_EV_N; event_index = event_index + 1) begin
      if (apb_cnt_idx_q == event_index[ANT_CSR_CNT_IDX_W-1:0]) begin
        read_count = ev_count[event_index*ANT_CSR_CNT_COUNT_W+:ANT_CSR_CNT_COUNT_W];
      end
    end
  end

  always @(*) begin
    read_word = cfg_rdata;
    if (apb_sel_q[ANT_CSR_SEL_ID]) begin
      read_word = read_word | ANT_ID_VALUE;
    end
    if (apb_sel_q[ANT_CSR_SEL_STATUS]) begin
      read_word[ANT_CSR_STATUS_BUSY_LSB] = ing_busy;
      read_word[ANT_CSR_STATUS_PARITY_LSB] = last_parity;
      read_word[ANT_CSR_STATUS_REF_VALID_LSB+:ANT_CSR_STATUS_REF_VALID_W] = ref_buf_valid;
      read_word[ANT_CSR_STATUS_COMMIT_PENDING_LSB] = commit_pending;
      read_word[ANT_CSR_STATUS_RESTART_PENDING_LSB] = restart_pending;
    end
    if (apb_sel_q[ANT_CSR_SEL_IRQ_STATUS]) begin
      read_word[ANT_CSR_IRQ_EVENTS_LSB+:ANT_CSR_IRQ_EVENTS_W] = ev_irq_status;
    end
    if (apb_sel_q[ANT_CSR_SEL_IRQ_ENABLE]) begin
      read_word[ANT_CSR_IRQ_EVENTS_LSB+:ANT_CSR_IRQ_EVENTS_W] = irq_enable_q;
    end
    if (apb_sel_q[ANT_CSR_SEL_CNT]) begin
      read_word[ANT_CSR_CNT_COUNT_LSB+:ANT_CSR_CNT_COUNT_W] = read_count;
    end
    if (apb_sel_q[ANT_CSR_SEL_TBL_CTRL]) begin
      read_word[ANT_CSR_TBL_CTRL_INDEX_LSB+:ANT_CSR_TBL_CTRL_INDEX_W] = tbl_index;
      read_word[ANT_CSR_TBL_CTRL_BANK_LSB] = tbl_bank;
      read_word[ANT_CSR_TBL_CTRL_SEL_LSB+:ANT_CSR_TBL_CTRL_SEL_W] = tbl_sel_q;
    end
    if (apb_sel_q[ANT_CSR_SEL_DPC_MAP_COUNT]) begin
      read_word[ANT_CSR_DPC_MAP_COUNT_COUNT_LSB+:ANT_CSR_DPC_MAP_COUNT_COUNT_W] = csr_map_count;
    end
  end

  assign prdata = apb_read ? read_word : 32'd0;

endmodule
