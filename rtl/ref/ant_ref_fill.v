// Reference fill: line bursts into the band, read ledger, read errors and the read watchdog.
module ant_ref_fill (
    clk,
    rst_n,
    ref_active,
    fill_start,
    fill_use,
    ctx_width,
    ctx_height,
    ctx_base_rd,
    ctx_pitch,
    ctx_rd_wdog,
    wr_eol_take,
    fill_we,
    fill_we_next,
    fill_slot_next,
    fill_sub_next,
    fill_addr_next,
    fill_line,
    fill_word,
    fill_data,
    fill_stop,
    fill_use_q,
    fill_failed_q,
    fill_fail_row_q,
    fill_all_q,
    fill_lim_ok_q,
    fill_lim_row_q,
    fill_giveup_q,
    fill_abort,
    fill_ev_err,
    fill_ev_wdog,
    fill_rd_count,
    m_axi_arid,
    m_axi_araddr,
    m_axi_arlen,
    m_axi_arsize,
    m_axi_arburst,
    m_axi_arcache,
    m_axi_arprot,
    m_axi_arvalid,
    m_axi_arready,
    m_axi_rid,
    m_axi_rdata,
    m_axi_rresp,
    m_axi_rlast,
    m_axi_rvalid,
    m_axi_rready
);

  /* verilator lint_off UNUSEDPARAM */
  // The shared include files define many names this module does not use.
  `include "ant_params.vh"
  `include "ant_regs.vh"
  `include "ant_ref_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire ref_active;
  input wire fill_start;
  input wire fill_use;
  input wire [ANT_X_W-1:0] ctx_width;
  input wire [ANT_Y_W-1:0] ctx_height;
  input wire [ANT_AXI_ADDR_W-1:0] ctx_base_rd;
  input wire [15:0] ctx_pitch;
  input wire [ANT_CFG_WDOG_W-1:0] ctx_rd_wdog;
  input wire wr_eol_take;
  output reg fill_we;
  output wire fill_we_next;
  output wire [ANT_BAND_SLOT_W-1:0] fill_slot_next;
  output wire [1:0] fill_sub_next;
  output wire [REF_SUB_ADDR_W-1:0] fill_addr_next;
  output reg [ANT_Y_W-1:0] fill_line;
  output reg [ANT_BAND_ADDR_W-1:0] fill_word;
  output reg [ANT_AXI_DATA_W-1:0] fill_data;
  output reg fill_stop;
  output reg fill_use_q;
  output reg fill_failed_q;
  output reg [REF_TROW_W-1:0] fill_fail_row_q;
  output reg fill_all_q;
  output reg fill_lim_ok_q;
  output reg [REF_TROW_W-1:0] fill_lim_row_q;
  output reg fill_giveup_q;
  output wire fill_abort;
  output reg fill_ev_err;
  output reg fill_ev_wdog;
  output wire [REF_LEDGER_CNT_W-1:0] fill_rd_count;
  output wire [ANT_AXI_ID_W-1:0] m_axi_arid;
  output wire [ANT_AXI_ADDR_W-1:0] m_axi_araddr;
  output wire [ANT_AXI_LEN_W-1:0] m_axi_arlen;
  output wire [2:0] m_axi_arsize;
  output wire [1:0] m_axi_arburst;
  output wire [3:0] m_axi_arcache;
  output wire [2:0] m_axi_arprot;
  output wire m_axi_arvalid;
  input wire m_axi_arready;
  input wire [ANT_AXI_ID_W-1:0] m_axi_rid;
  input wire [ANT_AXI_DATA_W-1:0] m_axi_rdata;
  input wire [1:0] m_axi_rresp;
  input wire m_axi_rlast;
  input wire m_axi_rvalid;
  output wire m_axi_rready;

  // Ledger entry: {last of line, line, slot, first sub-bank, first sub-bank address, first word}.
  localparam integer EntryW = 1 + ANT_Y_W + ANT_BAND_SLOT_W + 2 + REF_SUB_ADDR_W + ANT_BAND_ADDR_W;

  // FILL WALK
  reg fl_run_q;
  reg [ANT_Y_W-1:0] fl_line_q;
  reg [ANT_BAND_ADDR_W-1:0] fl_word_q;
  reg [ANT_BAND_SLOT_W-1:0] fl_slot_q;
  reg [1:0] fl_sub_q;
  reg [REF_SUB_ADDR_W-1:0] fl_subaddr_q;
  reg [ANT_AXI_ADDR_W-1:0] fl_line_addr_q;
  reg [ANT_Y_W-1:0] fl_done_q;  // lines written back in this frame
  reg [ANT_Y_W:0] fl_filled_q;
  reg fl_arvalid_q;
  reg fl_ar_stale_q;
  reg [ANT_AXI_ADDR_W-1:0] fl_araddr_q;
  reg [3:0] fl_arlen_q;
  reg [EntryW-1:0] fl_ar_entry_q;
  wire [REF_LEDGER_CNT_W-1:0] fl_count;
  wire fl_led_in_ready;
  wire [ANT_BAND_ADDR_W-1:0] fl_line_words = ctx_width[ANT_X_W-1:4];
  wire [ANT_BAND_ADDR_W-1:0] fl_words_left = fl_line_words - fl_word_q;
  wire [   REF_BURST_W-1:0] fl_burst_words = (fl_words_left > 8'd16) ? 5'd16 : fl_words_left[REF_BURST_W-1:0];
  wire fl_line_end = fl_words_left == {3'd0, fl_burst_words};
  wire                       fl_slot_free = (fl_line_q < ANT_BAND_SLOTS[ANT_Y_W-1:0])
      || ({1'b0, fl_line_q} <= {1'b0, fl_done_q} + REF_SLOT_LAG[ANT_Y_W:0]);
  wire fl_abandon;
  // A burst is not decided in an abandon cycle: it would leave after the error or during the
  // give-up, and it would not be on the ledger yet to be marked stale.
  wire                       fl_ar_go = fl_run_q && !fl_abandon && !fl_arvalid_q && !fill_giveup_q && fl_slot_free
      && (fl_count < REF_LEDGER_DEPTH[REF_LEDGER_CNT_W-1:0]) && (fl_burst_words != 5'd0);
  wire fl_ar_hs = fl_arvalid_q && m_axi_arready;
  wire [1:0] fl_sub_next = (fl_sub_q == 2'd2) ? 2'd0 : fl_sub_q + 2'd1;

  // Sixteen words on from sub-bank s is sub-bank s+1, five or six addresses on.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fl_line_q      <= {ANT_Y_W{1'b0}};
      fl_word_q      <= {ANT_BAND_ADDR_W{1'b0}};
      fl_slot_q      <= {ANT_BAND_SLOT_W{1'b0}};
      fl_sub_q       <= 2'd0;
      fl_subaddr_q   <= {REF_SUB_ADDR_W{1'b0}};
      fl_line_addr_q <= {ANT_AXI_ADDR_W{1'b0}};
      fl_arvalid_q   <= 1'b0;
      fl_araddr_q    <= {ANT_AXI_ADDR_W{1'b0}};
      fl_arlen_q     <= 4'd0;
      fl_ar_entry_q  <= {EntryW{1'b0}};
    end else begin
      if (fill_start) begin
        fl_line_q      <= {ANT_Y_W{1'b0}};
        fl_word_q      <= {ANT_BAND_ADDR_W{1'b0}};
        fl_slot_q      <= {ANT_BAND_SLOT_W{1'b0}};
        fl_sub_q       <= 2'd0;
        fl_subaddr_q   <= {REF_SUB_ADDR_W{1'b0}};
        fl_line_addr_q <= ctx_base_rd;
      end else if (fl_ar_go) begin
        if (fl_line_end) begin
          fl_line_q <= fl_line_q + 1'b1;
          fl_word_q <= {ANT_BAND_ADDR_W{1'b0}};
          fl_slot_q      <= (fl_slot_q == ANT_BAND_SLOTS[ANT_BAND_SLOT_W-1:0] - 6'd1) ? {ANT_BAND_SLOT_W{1'b0}} : fl_slot_q + 1'b1;
          fl_sub_q <= 2'd0;
          fl_subaddr_q <= {REF_SUB_ADDR_W{1'b0}};
          fl_line_addr_q <= fl_line_addr_q + {16'd0, ctx_pitch};
        end else begin
          fl_word_q    <= fl_word_q + 8'd16;
          fl_sub_q     <= fl_sub_next;
          fl_subaddr_q <= fl_subaddr_q + ((fl_sub_q == 2'd2) ? 7'd6 : 7'd5);
        end
      end
      if (fl_ar_go) begin
        fl_arvalid_q  <= 1'b1;
        fl_araddr_q   <= fl_line_addr_q + {19'd0, fl_word_q, 5'd0};
        fl_arlen_q    <= fl_burst_words[3:0] - 4'd1;
        fl_ar_entry_q <= {fl_line_end, fl_line_q, fl_slot_q, fl_sub_q, fl_subaddr_q, fl_word_q};
      end else if (fl_ar_hs) begin
        fl_arvalid_q <= 1'b0;
      end
    end
  end

  assign m_axi_arid    = ANT_AXI_RD_ID[ANT_AXI_ID_W-1:0];
  assign m_axi_araddr  = fl_araddr_q;
  assign m_axi_arlen   = {4'd0, fl_arlen_q};
  assign m_axi_arsize  = ANT_AXI_SIZE[2:0];
  assign m_axi_arburst = ANT_AXI_BURST_INCR;
  assign m_axi_arcache = 4'b0011;
  assign m_axi_arprot  = 3'b000;
  assign m_axi_arvalid = fl_arvalid_q;

  // READ LEDGER
  reg               rd_rready_q;
  wire              rd_hs = m_axi_rvalid && rd_rready_q;
  wire              rd_led_valid;
  wire [EntryW-1:0] rd_head;
  wire              rd_pop = rd_hs && m_axi_rlast && rd_led_valid;

  ant_ref_queue #(
      .WIDTH  (EntryW),
      .DEPTH  (REF_LEDGER_DEPTH),
      .ADDR_W (REF_LEDGER_CNT_W - 1),
      .COUNT_W(REF_LEDGER_CNT_W)
  ) u_ledger (
      .clk            (clk),
      .rst_n          (rst_n),
      .queue_in_valid (fl_ar_hs),
      .queue_in_ready (fl_led_in_ready),
      .queue_in_data  (fl_ar_entry_q),
      .queue_out_valid(rd_led_valid),
      .queue_out_ready(rd_pop),
      .queue_out_data (rd_head),
      .queue_count    (fl_count)
  );

  assign m_axi_rready  = rd_rready_q;
  assign fill_rd_count = fl_count;

  // R BEATS
  // Stale entries are the oldest ones: bursts of an abandoned fill, discarded on arrival.
  reg  [REF_LEDGER_CNT_W-1:0] rd_stale_q;
  reg                         rd_first_q;
  reg  [                 1:0] rd_sub_q;
  reg  [  REF_SUB_ADDR_W-1:0] rd_subaddr_q;
  reg  [ ANT_BAND_ADDR_W-1:0] rd_word_q;
  wire                        rd_head_last = rd_head[EntryW-1];
  wire [         ANT_Y_W-1:0] rd_head_line = rd_head[EntryW-2-:ANT_Y_W];
  wire [ ANT_BAND_SLOT_W-1:0] rd_head_slot = rd_head[EntryW-2-ANT_Y_W-:ANT_BAND_SLOT_W];
  wire [                 1:0] rd_head_sub = rd_head[REF_SUB_ADDR_W+ANT_BAND_ADDR_W+:2];
  wire [  REF_SUB_ADDR_W-1:0] rd_head_subaddr = rd_head[ANT_BAND_ADDR_W+:REF_SUB_ADDR_W];
  wire [ ANT_BAND_ADDR_W-1:0] rd_head_word = rd_head[ANT_BAND_ADDR_W-1:0];
  wire [                 1:0] rd_cur_sub = rd_first_q ? rd_head_sub : rd_sub_q;
  wire [  REF_SUB_ADDR_W-1:0] rd_cur_subaddr = rd_first_q ? rd_head_subaddr : rd_subaddr_q;
  wire [ ANT_BAND_ADDR_W-1:0] rd_cur_word = rd_first_q ? rd_head_word : rd_word_q;
  wire                        rd_is_stale = rd_stale_q != {REF_LEDGER_CNT_W{1'b0}};
  wire                        rd_live = rd_hs && rd_led_valid && !rd_is_stale;
  wire                        rd_err = rd_live && m_axi_rresp[1];
  wire                        rd_good = rd_live && !m_axi_rresp[1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_rready_q  <= 1'b0;
      rd_first_q   <= 1'b1;
      rd_sub_q     <= 2'd0;
      rd_subaddr_q <= {REF_SUB_ADDR_W{1'b0}};
      rd_word_q    <= {ANT_BAND_ADDR_W{1'b0}};
    end else begin
      rd_rready_q <= 1'b1;
      if (rd_hs && rd_led_valid) begin
        rd_first_q   <= m_axi_rlast;
        rd_sub_q     <= (rd_cur_sub == 2'd2) ? 2'd0 : rd_cur_sub + 2'd1;
        rd_subaddr_q <= rd_cur_subaddr + ((rd_cur_sub == 2'd2) ? 7'd1 : 7'd0);
        rd_word_q    <= rd_cur_word + 8'd1;
      end
    end
  end

  // A failing cycle has no good beat, so the stop beat never meets a band write.
  wire fl_stop_now;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_we   <= 1'b0;
      fill_stop <= 1'b0;
    end else begin
      fill_we   <= rd_good;
      fill_stop <= fl_stop_now;
    end
  end

  // The band registers its own write request.
  assign fill_we_next   = rd_good;
  assign fill_slot_next = rd_head_slot;
  assign fill_sub_next  = rd_cur_sub;
  assign fill_addr_next = rd_cur_subaddr;

  always @(posedge clk) begin
    if (rd_good) begin
      fill_line <= rd_head_line;
      fill_word <= rd_cur_word;
    end else if (fl_stop_now) begin
      fill_line <= fill_start ? {ANT_Y_W{1'b0}} : fl_filled_q[ANT_Y_W-1:0];
      fill_word <= REF_FILL_STOP;
    end
  end

  // The stop beat carries the data of the last good beat. Clearing it would put a mux level on
  // the wide register's high-fanout enable, and no reader looks at the data of a stop beat.
  always @(posedge clk) begin
    if (rd_good) begin
      fill_data <= m_axi_rdata;
    end
  end

  // WATCHDOG
  // An AR that waits for ARREADY with nothing outstanding counts as well. AR handshakes do not
  // restart the count while reads are outstanding, or a dead R channel would last 16 of them.
  reg [ANT_CFG_WDOG_W-1:0] rd_wdog_cnt_q;
  wire rd_waiting = !rd_hs && ((fl_count != {REF_LEDGER_CNT_W{1'b0}}) || (fl_arvalid_q && !fl_ar_hs));
  wire [ANT_CFG_WDOG_W-1:0] rd_wdog_limit = (ctx_rd_wdog == {ANT_CFG_WDOG_W{1'b0}}) ? 16'd1 : ctx_rd_wdog;
  wire [ANT_CFG_WDOG_W:0] rd_wdog_next = {1'b0, rd_wdog_cnt_q} + 17'd1;
  wire rd_wdog_fire = rd_waiting && !fill_giveup_q && (rd_wdog_next >= {1'b0, rd_wdog_limit});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_wdog_cnt_q <= {ANT_CFG_WDOG_W{1'b0}};
    end else if (rd_waiting) begin
      if (!rd_wdog_next[ANT_CFG_WDOG_W]) begin
        rd_wdog_cnt_q <= rd_wdog_next[ANT_CFG_WDOG_W-1:0];
      end
    end else begin
      rd_wdog_cnt_q <= {ANT_CFG_WDOG_W{1'b0}};
    end
  end

  // FAILURE AND ABANDON
  wire fl_fail_now = (rd_err && !fill_failed_q)
      || (rd_wdog_fire && fill_use_q && !fill_failed_q && (fl_filled_q != {1'b0, ctx_height}));
  assign fl_abandon = fill_start || fl_fail_now || rd_wdog_fire;
  wire [REF_LEDGER_CNT_W-1:0] rd_count_next = fl_count + {4'd0, fl_ar_hs} - {4'd0, rd_pop};
  wire rd_stale_pop = rd_pop && rd_is_stale;
  wire rd_stale_push = fl_ar_hs && (fl_ar_stale_q || fl_abandon);

  assign fill_abort  = fl_fail_now || rd_wdog_fire;

  // An abort in a fill start cycle belongs to the new fill: one that uses its reference fails at
  // line 0 before its first AR. A failure of the fill before in that cycle sends no stop beat.
  wire fl_start_fail = fill_start && fill_use && fill_abort;
  assign fl_stop_now = fill_start ? fl_start_fail : fl_fail_now;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_stale_q    <= {REF_LEDGER_CNT_W{1'b0}};
      fl_ar_stale_q <= 1'b0;
    end else begin
      if (fl_abandon) begin
        rd_stale_q <= rd_count_next;
      end else begin
        rd_stale_q <= rd_stale_q - {4'd0, rd_stale_pop} + {4'd0, rd_stale_push};
      end
      if (fl_ar_go) begin
        fl_ar_stale_q <= 1'b0;
      end else if (fl_abandon && fl_arvalid_q && !fl_ar_hs) begin
        fl_ar_stale_q <= 1'b1;
      end
    end
  end

  // FRAME FILL STATE
  wire [ANT_Y_W:0] fl_fail_base = fl_filled_q - 13'd16;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fl_run_q        <= 1'b0;
      fl_done_q       <= {ANT_Y_W{1'b0}};
      fl_filled_q     <= {(ANT_Y_W + 1) {1'b0}};
      fill_use_q      <= 1'b0;
      fill_failed_q   <= 1'b0;
      fill_fail_row_q <= {REF_TROW_W{1'b0}};
      fill_giveup_q   <= 1'b0;
      fill_ev_err     <= 1'b0;
      fill_ev_wdog    <= 1'b0;
    end else begin
      fill_ev_err  <= rd_err && !fill_failed_q;
      fill_ev_wdog <= rd_wdog_fire;
      if (fill_start) begin
        fl_run_q      <= fill_use && !fill_abort;
        fl_done_q     <= {ANT_Y_W{1'b0}};
        fl_filled_q   <= {(ANT_Y_W + 1) {1'b0}};
        fill_use_q    <= fill_use;
        fill_failed_q <= fl_start_fail;
        if (fl_start_fail) begin
          fill_fail_row_q <= {REF_TROW_W{1'b0}};
        end
      end else begin
        if (wr_eol_take) begin
          fl_done_q <= fl_done_q + 1'b1;
        end
        if (fl_fail_now) begin
          fl_run_q <= 1'b0;
          fill_failed_q <= 1'b1;
          fill_fail_row_q <= (fl_filled_q < 13'd16) ? {REF_TROW_W{1'b0}} : fl_fail_base[4+:REF_TROW_W];
        end else if (fl_ar_go && fl_line_end && (fl_line_q == ctx_height - 1'b1)) begin
          fl_run_q <= 1'b0;
        end
        if (rd_good && m_axi_rlast && rd_head_last) begin
          fl_filled_q <= fl_filled_q + 1'b1;
        end
      end
      if (rd_wdog_fire) begin
        fill_giveup_q <= 1'b1;
      end else if ((fl_count == {REF_LEDGER_CNT_W{1'b0}}) && !fl_arvalid_q) begin
        fill_giveup_q <= 1'b0;
      end
    end
  end

  // MC READINESS
  wire [ANT_Y_W:0] fl_lim_base = fl_filled_q - REF_WIN_LINES[ANT_Y_W:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_all_q     <= 1'b0;
      fill_lim_ok_q  <= 1'b0;
      fill_lim_row_q <= {REF_TROW_W{1'b0}};
    end else begin
      fill_all_q     <= fill_start ? !fill_use
          : (!fill_use_q || fill_failed_q || (fl_filled_q == {1'b0, ctx_height}));
      fill_lim_ok_q <= !fill_start && (fl_filled_q >= REF_WIN_LINES[ANT_Y_W:0]);
      fill_lim_row_q <= fl_lim_base[4+:REF_TROW_W];
    end
  end

  // UNUSED INPUTS
  /* verilator lint_off UNUSEDSIGNAL */
  // RID is always 0 because ARID is, and the ledger never refuses a push because AR waits for
  // room. RREADY follows reset alone. Only the tile-row bits of the line differences are used.
  wire rd_unused = |m_axi_rid || fl_led_in_ready || m_axi_rresp[0] || ref_active || |ctx_width[3:0]
      || |fl_fail_base || |fl_lim_base;
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
