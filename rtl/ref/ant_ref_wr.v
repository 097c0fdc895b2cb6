// Reference write path: compander, packer, two-line write buffer, AW/W issue and write ledger.
module ant_ref_wr (
    clk,
    rst_n,
    ref_active,
    ctx_width,
    ctx_base_wr,
    ctx_pitch,
    ctx_wr_wdog,
    ctx_deadline,
    wr_sof_allow,
    tnr_wr_valid,
    tnr_wr_data,
    tnr_wr_sb,
    ref_wr_ready,
    wr_sof_take,
    wr_eol_take,
    wr_done,
    wr_clean,
    wr_ev_err,
    wr_ev_wdog,
    wr_ev_deadline,
    m_axi_awid,
    m_axi_awaddr,
    m_axi_awlen,
    m_axi_awsize,
    m_axi_awburst,
    m_axi_awcache,
    m_axi_awprot,
    m_axi_awvalid,
    m_axi_awready,
    m_axi_wdata,
    m_axi_wstrb,
    m_axi_wlast,
    m_axi_wvalid,
    m_axi_wready,
    m_axi_bid,
    m_axi_bresp,
    m_axi_bvalid,
    m_axi_bready
);

  /* verilator lint_off UNUSEDPARAM */
  // The shared include files define many names this module does not use.
  `include "ant_params.vh"
  `include "ant_regs.vh"
  `include "ant_sideband.vh"
  `include "ant_ref_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire ref_active;
  input wire [ANT_X_W-1:0] ctx_width;
  input wire [ANT_AXI_ADDR_W-1:0] ctx_base_wr;
  input wire [15:0] ctx_pitch;
  input wire [ANT_CFG_WDOG_W-1:0] ctx_wr_wdog;
  input wire [ANT_CFG_DEADLINE_W-1:0] ctx_deadline;
  input wire wr_sof_allow;
  input wire tnr_wr_valid;
  input wire [ANT_MDATA_W-1:0] tnr_wr_data;
  input wire [ANT_SB_W-1:0] tnr_wr_sb;
  output wire ref_wr_ready;
  output wire wr_sof_take;
  output wire wr_eol_take;
  output reg wr_done;
  output reg wr_clean;
  output reg wr_ev_err;
  output reg wr_ev_wdog;
  output reg wr_ev_deadline;
  output wire [ANT_AXI_ID_W-1:0] m_axi_awid;
  output wire [ANT_AXI_ADDR_W-1:0] m_axi_awaddr;
  output wire [ANT_AXI_LEN_W-1:0] m_axi_awlen;
  output wire [2:0] m_axi_awsize;
  output wire [1:0] m_axi_awburst;
  output wire [3:0] m_axi_awcache;
  output wire [2:0] m_axi_awprot;
  output wire m_axi_awvalid;
  input wire m_axi_awready;
  output wire [ANT_AXI_DATA_W-1:0] m_axi_wdata;
  output wire [ANT_AXI_STRB_W-1:0] m_axi_wstrb;
  output wire m_axi_wlast;
  output wire m_axi_wvalid;
  input wire m_axi_wready;
  input wire [ANT_AXI_ID_W-1:0] m_axi_bid;
  input wire [1:0] m_axi_bresp;
  input wire m_axi_bvalid;
  output wire m_axi_bready;

  // INPUT STAGE
  reg [1:0] wr_in_pos_q;
  reg [REF_WBUF_CNT_W-1:0] wr_used_q;
  reg wr_discard_q;
  reg wr_giveup_q;
  wire wr_in_sof = tnr_wr_sb[ANT_SB_SOF];
  wire [1:0] wr_in_pos = tnr_wr_sb[ANT_SB_SOL] ? 2'd0 : wr_in_pos_q;
  wire wr_in_drop = wr_in_sof ? wr_giveup_q : wr_discard_q;
  wire wr_in_new_word = (wr_in_pos == 2'd0) && !wr_in_drop;
  wire wr_in_room = !wr_in_new_word || (wr_used_q < REF_WBUF_DEPTH[REF_WBUF_CNT_W-1:0]);
  wire wr_in_take;
  wire wr_wdog_fire;

  assign ref_wr_ready = ref_active && wr_in_room && (!wr_in_sof || wr_sof_allow);
  assign wr_in_take   = tnr_wr_valid && ref_wr_ready;
  assign wr_sof_take  = wr_in_take && wr_in_sof;
  assign wr_eol_take  = wr_in_take && tnr_wr_sb[ANT_SB_EOL];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_in_pos_q  <= 2'd0;
      wr_discard_q <= 1'b0;
    end else begin
      if (wr_in_take) begin
        wr_in_pos_q <= wr_in_pos + 2'd1;
      end
      if (wr_wdog_fire) begin
        wr_discard_q <= 1'b1;
      end else if (wr_sof_take) begin
        wr_discard_q <= wr_giveup_q;
      end
    end
  end

  // COMPANDER PIPELINE
  reg [1:0] wr_valid_sh_q;
  reg [1:0] wr_drop_sh_q;
  reg [1:0] wr_pos_s1;
  reg [1:0] wr_pos_s2;
  reg [1:0] wr_eof_sh_q;
  reg [1:0] wr_fault_sh_q;
  wire [ANT_CDATA_W-1:0] wr_code_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_valid_sh_q <= 2'b00;
      wr_drop_sh_q  <= 2'b00;
      wr_eof_sh_q   <= 2'b00;
      wr_fault_sh_q <= 2'b00;
      wr_pos_s1     <= 2'd0;
      wr_pos_s2     <= 2'd0;
    end else begin
      wr_valid_sh_q <= {wr_valid_sh_q[0], wr_in_take};
      wr_drop_sh_q  <= {wr_drop_sh_q[0], wr_in_drop};
      wr_eof_sh_q   <= {wr_eof_sh_q[0], wr_in_take && tnr_wr_sb[ANT_SB_EOF]};
      wr_fault_sh_q <= {wr_fault_sh_q[0], tnr_wr_sb[ANT_SB_FAULT]};
      wr_pos_s1     <= wr_in_pos;
      wr_pos_s2     <= wr_pos_s1;
    end
  end

  ant_ref_compand u_compand (
      .clk         (clk),
      .cmp_in_data (tnr_wr_data),
      .cmp_out_data(wr_code_s2)
  );

  // PACKER
  wire                       wr_pk_valid = wr_valid_sh_q[1];
  wire                       wr_pk_drop = wr_drop_sh_q[1];
  reg  [ ANT_AXI_DATA_W-1:0] wr_pk_word_q;
  reg                        wr_pk_open_q;
  reg  [REF_WBUF_ADDR_W-1:0] wr_wptr_q;
  wire                       wr_pk_full = wr_pk_valid && !wr_pk_drop && (wr_pos_s2 == 2'd3);
  wire                       wr_pk_cut = wr_pk_valid && wr_pk_drop && wr_pk_open_q;
  wire                       wr_pk_write = wr_pk_full || wr_pk_cut;
  reg  [ ANT_AXI_DATA_W-1:0] wr_pk_wdata;

  always @(*) begin
    wr_pk_wdata = wr_pk_word_q;
    if (!wr_pk_drop) begin
      wr_pk_wdata[wr_pos_s2*ANT_CDATA_W+:ANT_CDATA_W] = wr_code_s2;
    end
  end

  always @(posedge clk) begin
    if (wr_pk_valid && !wr_pk_drop) begin
      wr_pk_word_q <= wr_pk_wdata;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_pk_open_q <= 1'b0;
      wr_wptr_q    <= {REF_WBUF_ADDR_W{1'b0}};
    end else begin
      if (wr_pk_write) begin
        wr_pk_open_q <= 1'b0;
      end else if (wr_pk_valid && !wr_pk_drop) begin
        wr_pk_open_q <= 1'b1;
      end
      if (wr_pk_write) begin
        wr_wptr_q <= (wr_wptr_q == REF_WBUF_DEPTH[REF_WBUF_ADDR_W-1:0] - 1'b1) ? {REF_WBUF_ADDR_W{1'b0}} : wr_wptr_q + 1'b1;
      end
    end
  end

  // WRITE BUFFER
  wire                       wr_rd_en;
  reg  [REF_WBUF_ADDR_W-1:0] wr_rptr_q;
  wire [ ANT_AXI_DATA_W-1:0] wr_rd_data;

  ant_ram_1r1w #(
      .DEPTH (REF_WBUF_DEPTH),
      .WIDTH (ANT_AXI_DATA_W),
      .ADDR_W(REF_WBUF_ADDR_W)
  ) u_wbuf (
      .clk      (clk),
      .ram_we   (wr_pk_write),
      .ram_waddr(wr_wptr_q),
      .ram_wdata(wr_pk_wdata),
      .ram_re   (wr_rd_en),
      .ram_raddr(wr_rptr_q),
      .ram_rdata(wr_rd_data)
  );

  // AW STAGE
  reg [REF_WBUF_CNT_W-1:0] wr_avail_q;
  reg [ANT_AXI_ADDR_W-1:0] wr_line_addr_q;
  reg [ANT_BAND_ADDR_W-1:0] wr_word_q;
  reg wr_awvalid_q;
  reg [ANT_AXI_ADDR_W-1:0] wr_awaddr_q;
  reg [3:0] wr_awlen_q;
  reg [REF_LEDGER_CNT_W-1:0] wr_live_q;
  reg [REF_LEDGER_CNT_W-1:0] wr_stale_q;
  wire [ANT_BAND_ADDR_W-1:0] wr_line_words = ctx_width[ANT_X_W-1:4];
  wire [ANT_BAND_ADDR_W-1:0] wr_words_left = wr_line_words - wr_word_q;
  wire [   REF_BURST_W-1:0] wr_burst_words = (wr_words_left > 8'd16) ? 5'd16 : wr_words_left[REF_BURST_W-1:0];
  wire [   REF_BURST_W-1:0] wr_skip_words = (wr_avail_q > 10'd16) ? 5'd16 : wr_avail_q[REF_BURST_W-1:0];
  wire wr_job_in_ready;
  wire [REF_LEDGER_CNT_W:0] wr_ledger_total = {1'b0, wr_live_q} + {1'b0, wr_stale_q};
  // No AW is decided in the expiry cycle either, or it would be issued one cycle into the
  // give-up and go out as a stale burst.
  wire                       wr_aw_go = !wr_awvalid_q && !wr_giveup_q && !wr_wdog_fire && wr_job_in_ready
      && (wr_burst_words != 5'd0) && (wr_avail_q >= {5'd0, wr_burst_words})
      && (wr_ledger_total < REF_LEDGER_DEPTH[REF_LEDGER_CNT_W:0]);
  wire                       wr_skip_go = !wr_awvalid_q && wr_giveup_q && wr_job_in_ready
      && (wr_avail_q != {REF_WBUF_CNT_W{1'b0}});
  wire wr_aw_hs = wr_awvalid_q && m_axi_awready;
  wire [   REF_BURST_W-1:0] wr_take_words = wr_aw_go ? wr_burst_words : wr_skip_go ? wr_skip_words : 5'd0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_avail_q     <= {REF_WBUF_CNT_W{1'b0}};
      wr_line_addr_q <= {ANT_AXI_ADDR_W{1'b0}};
      wr_word_q      <= {ANT_BAND_ADDR_W{1'b0}};
      wr_awvalid_q   <= 1'b0;
      wr_awaddr_q    <= {ANT_AXI_ADDR_W{1'b0}};
      wr_awlen_q     <= 4'd0;
    end else begin
      wr_avail_q <= wr_avail_q + {9'd0, wr_pk_write} - {5'd0, wr_take_words};
      if (wr_sof_take) begin
        wr_line_addr_q <= ctx_base_wr;
        wr_word_q      <= {ANT_BAND_ADDR_W{1'b0}};
      end else if (wr_aw_go) begin
        if (wr_words_left == {3'd0, wr_burst_words}) begin
          wr_word_q      <= {ANT_BAND_ADDR_W{1'b0}};
          wr_line_addr_q <= wr_line_addr_q + {16'd0, ctx_pitch};
        end else begin
          wr_word_q <= wr_word_q + 8'd16;
        end
      end
      if (wr_aw_go) begin
        wr_awvalid_q <= 1'b1;
        wr_awaddr_q  <= wr_line_addr_q + {19'd0, wr_word_q, 5'd0};
        wr_awlen_q   <= wr_burst_words[3:0] - 4'd1;
      end else if (wr_aw_hs) begin
        wr_awvalid_q <= 1'b0;
      end
    end
  end

  assign m_axi_awid    = ANT_AXI_WR_ID[ANT_AXI_ID_W-1:0];
  assign m_axi_awaddr  = wr_awaddr_q;
  assign m_axi_awlen   = {4'd0, wr_awlen_q};
  assign m_axi_awsize  = ANT_AXI_SIZE[2:0];
  assign m_axi_awburst = ANT_AXI_BURST_INCR;
  assign m_axi_awcache = 4'b0011;
  assign m_axi_awprot  = 3'b000;
  assign m_axi_awvalid = wr_awvalid_q;

  // W JOBS
  // A job is one burst to send, queued when its AW is decided so that WVALID never waits for
  // AWREADY, or a run of words to skip after a give-up. One AW is offered at a time, so the W
  // beats never run more than one burst ahead of the AW handshakes.
  wire wr_job_push = wr_aw_go || wr_skip_go;
  wire [4:0] wr_job_in = wr_aw_go ? {1'b1, wr_burst_words[3:0] - 4'd1} : {1'b0, wr_skip_words[3:0] - 4'd1};
  wire wr_job_valid;
  wire [4:0] wr_job_out;
  wire wr_job_pop;
  wire [REF_WJOB_CNT_W-1:0] wr_job_count;

  ant_ref_queue #(
      .WIDTH  (5),
      .DEPTH  (REF_WJOB_DEPTH),
      .ADDR_W (REF_WJOB_CNT_W - 1),
      .COUNT_W(REF_WJOB_CNT_W)
  ) u_wjob (
      .clk            (clk),
      .rst_n          (rst_n),
      .queue_in_valid (wr_job_push),
      .queue_in_ready (wr_job_in_ready),
      .queue_in_data  (wr_job_in),
      .queue_out_valid(wr_job_valid),
      .queue_out_ready(wr_job_pop),
      .queue_out_data (wr_job_out),
      .queue_count    (wr_job_count)
  );

  // W STAGE
  reg                       wr_wj_active_q;
  reg                       wr_wj_send_q;
  reg  [               4:0] wr_wj_left_q;
  reg                       wr_rd_pend_q;
  reg                       wr_rd_last_q;
  reg                       wr_rd_zero_q;
  wire                      wr_wout_in_ready;
  wire [REF_WOUT_CNT_W-1:0] wr_wout_count;
  wire                      wr_wout_valid;
  wire [ANT_AXI_DATA_W+1:0] wr_wout_data;
  wire                      wr_w_hs = wr_wout_valid && m_axi_wready;
  wire                      wr_wout_room = ({1'b0, wr_wout_count} + {3'd0, wr_rd_pend_q}) < 4'd3;
  wire                      wr_skip_now = wr_wj_active_q && !wr_wj_send_q;
  wire [               4:0] wr_skip_n = wr_wj_left_q;
  wire [ REF_WBUF_ADDR_W:0] wr_rptr_skip = {1'b0, wr_rptr_q} + {5'd0, wr_skip_n};

  assign wr_rd_en = wr_wj_active_q && wr_wj_send_q && wr_wout_room;
  assign wr_job_pop = wr_job_valid && (!wr_wj_active_q || wr_skip_now
      || (wr_rd_en && wr_wj_left_q == 5'd1));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_wj_active_q <= 1'b0;
      wr_wj_send_q   <= 1'b0;
      wr_wj_left_q   <= 5'd0;
      wr_rptr_q      <= {REF_WBUF_ADDR_W{1'b0}};
      wr_rd_pend_q   <= 1'b0;
      wr_rd_last_q   <= 1'b0;
      wr_rd_zero_q   <= 1'b0;
    end else begin
      if (wr_job_pop) begin
        wr_wj_active_q <= 1'b1;
        wr_wj_send_q   <= wr_job_out[4];
        wr_wj_left_q   <= {1'b0, wr_job_out[3:0]} + 5'd1;
      end else if (wr_skip_now || (wr_rd_en && wr_wj_left_q == 5'd1)) begin
        wr_wj_active_q <= 1'b0;
      end else if (wr_rd_en) begin
        wr_wj_left_q <= wr_wj_left_q - 5'd1;
      end
      if (wr_skip_now) begin
        wr_rptr_q <= (wr_rptr_skip >= REF_WBUF_DEPTH[REF_WBUF_ADDR_W:0]) ? wr_rptr_skip[REF_WBUF_ADDR_W-1:0] - REF_WBUF_DEPTH[REF_WBUF_ADDR_W-1:0]
            : wr_rptr_skip[REF_WBUF_ADDR_W-1:0];
      end else if (wr_rd_en) begin
        wr_rptr_q <= (wr_rptr_q == REF_WBUF_DEPTH[REF_WBUF_ADDR_W-1:0] - 1'b1) ? {REF_WBUF_ADDR_W{1'b0}} : wr_rptr_q + 1'b1;
      end
      wr_rd_pend_q <= wr_rd_en;
      wr_rd_last_q <= wr_rd_en && (wr_wj_left_q == 5'd1);
      wr_rd_zero_q <= wr_giveup_q;
    end
  end

  ant_ref_queue #(
      .WIDTH  (ANT_AXI_DATA_W + 2),
      .DEPTH  (REF_WOUT_DEPTH),
      .ADDR_W (REF_WOUT_CNT_W - 1),
      .COUNT_W(REF_WOUT_CNT_W)
  ) u_wout (
      .clk            (clk),
      .rst_n          (rst_n),
      .queue_in_valid (wr_rd_pend_q),
      .queue_in_ready (wr_wout_in_ready),
      .queue_in_data  ({wr_rd_zero_q, wr_rd_last_q, wr_rd_data}),
      .queue_out_valid(wr_wout_valid),
      .queue_out_ready(m_axi_wready),
      .queue_out_data (wr_wout_data),
      .queue_count    (wr_wout_count)
  );

  assign m_axi_wdata = wr_wout_data[ANT_AXI_DATA_W-1:0];
  assign m_axi_wlast = wr_wout_data[ANT_AXI_DATA_W];
  assign m_axi_wstrb  = wr_wout_data[ANT_AXI_DATA_W+1] ? {ANT_AXI_STRB_W{1'b0}} : {ANT_AXI_STRB_W{1'b1}};
  assign m_axi_wvalid = wr_wout_valid;

  // USED WORDS
  wire wr_reserve = wr_in_take && wr_in_new_word;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_used_q <= {REF_WBUF_CNT_W{1'b0}};
    end else begin
      wr_used_q <= wr_used_q + {9'd0, wr_reserve} - {9'd0, wr_rd_en}
          - (wr_skip_now ? {5'd0, wr_skip_n} : {REF_WBUF_CNT_W{1'b0}});
    end
  end

  // WRITE LEDGER
  // Live bursts belong to the frame being written, stale ones to an abandoned frame and
  // always sit ahead of the live ones, so two counters describe the in-order ledger.
  reg wr_bready_q;
  wire wr_b_hs = m_axi_bvalid && wr_bready_q;
  wire wr_b_stale = wr_b_hs && (wr_stale_q != {REF_LEDGER_CNT_W{1'b0}});
  wire wr_b_live = wr_b_hs && !wr_b_stale && (wr_live_q != {REF_LEDGER_CNT_W{1'b0}});
  wire wr_b_error = wr_b_live && m_axi_bresp[1];
  wire wr_abandon;
  // An AW accepted during a give-up was issued before it, so it belongs to the abandoned frame.
  wire wr_aw_live = wr_aw_hs && !wr_giveup_q;
  wire wr_aw_stale = wr_aw_hs && wr_giveup_q;
  wire [REF_LEDGER_CNT_W-1:0] wr_live_next = wr_live_q + {4'd0, wr_aw_live} - {4'd0, wr_b_live};
  wire [REF_LEDGER_CNT_W-1:0] wr_stale_next = wr_stale_q + {4'd0, wr_aw_stale} - {4'd0, wr_b_stale};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_bready_q <= 1'b0;
      wr_live_q   <= {REF_LEDGER_CNT_W{1'b0}};
      wr_stale_q  <= {REF_LEDGER_CNT_W{1'b0}};
    end else begin
      wr_bready_q <= 1'b1;
      if (wr_abandon) begin
        wr_live_q  <= {REF_LEDGER_CNT_W{1'b0}};
        wr_stale_q <= wr_stale_next + wr_live_next;
      end else begin
        wr_live_q  <= wr_live_next;
        wr_stale_q <= wr_stale_next;
      end
    end
  end

  assign m_axi_bready = wr_bready_q;

  // WATCHDOG
  // A full ledger with no B blocks the path as surely as a refused AW, so it counts too. The
  // frame's own deadline covers the wait for its last responses and holds that count off.
  reg [ANT_CFG_WDOG_W-1:0] wr_wdog_cnt_q;
  wire wr_dl_phase;
  wire wr_ledger_full = wr_ledger_total >= REF_LEDGER_DEPTH[REF_LEDGER_CNT_W:0];
  wire wr_b_blocked = wr_ledger_full && !wr_b_hs && !wr_dl_phase;
  wire wr_stalled = (wr_awvalid_q && !m_axi_awready) || (wr_wout_valid && !m_axi_wready) || wr_b_blocked;
  wire wr_moving = wr_aw_hs || wr_w_hs;
  wire [ANT_CFG_WDOG_W-1:0] wr_wdog_limit = (ctx_wr_wdog == {ANT_CFG_WDOG_W{1'b0}}) ? 16'd1 : ctx_wr_wdog;
  wire [ANT_CFG_WDOG_W:0] wr_wdog_next = {1'b0, wr_wdog_cnt_q} + 17'd1;

  assign wr_wdog_fire = wr_stalled && !wr_moving && !wr_giveup_q && (wr_wdog_next >= {1'b0, wr_wdog_limit});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_wdog_cnt_q <= {ANT_CFG_WDOG_W{1'b0}};
    end else if (wr_stalled && !wr_moving) begin
      if (!wr_wdog_next[ANT_CFG_WDOG_W]) begin
        wr_wdog_cnt_q <= wr_wdog_next[ANT_CFG_WDOG_W-1:0];
      end
    end else begin
      wr_wdog_cnt_q <= {ANT_CFG_WDOG_W{1'b0}};
    end
  end

  // GIVE-UP
  wire wr_idle = (wr_used_q == {REF_WBUF_CNT_W{1'b0}}) && (wr_avail_q == {REF_WBUF_CNT_W{1'b0}})
      && !wr_awvalid_q && (wr_job_count == {REF_WJOB_CNT_W{1'b0}}) && !wr_wj_active_q
      && !wr_rd_pend_q && !wr_wout_valid && (wr_live_q == {REF_LEDGER_CNT_W{1'b0}})
      && (wr_stale_q == {REF_LEDGER_CNT_W{1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_giveup_q <= 1'b0;
    end else if (wr_wdog_fire) begin
      wr_giveup_q <= 1'b1;
    end else if (wr_idle) begin
      wr_giveup_q <= 1'b0;
    end
  end

  // FRAME END AND DEADLINE
  reg wr_fr_active_q;
  reg wr_fr_eof_q;
  reg wr_fr_fault_q;
  reg wr_fr_err_q;
  reg wr_fr_wait_q;
  reg [ANT_CFG_DEADLINE_W-1:0] wr_dl_cnt_q;
  wire                          wr_flushed = (wr_used_q == {REF_WBUF_CNT_W{1'b0}})
      && (wr_avail_q == {REF_WBUF_CNT_W{1'b0}}) && !wr_awvalid_q
      && (wr_job_count == {REF_WJOB_CNT_W{1'b0}}) && !wr_wj_active_q && !wr_rd_pend_q && !wr_wout_valid
      && (wr_valid_sh_q == 2'b00);
  wire wr_fr_drop = wr_discard_q || wr_wdog_fire;
  wire wr_fr_end = wr_fr_active_q && wr_fr_eof_q && !wr_fr_wait_q && (wr_fr_drop || wr_flushed);
  wire [ANT_CFG_DEADLINE_W:0] wr_dl_next = {1'b0, wr_dl_cnt_q} + 21'd1;
  wire                          wr_dl_expire = wr_fr_wait_q && (wr_live_next != {REF_LEDGER_CNT_W{1'b0}})
      && (wr_dl_next >= {1'b0, ctx_deadline});
  wire wr_fr_quiet = wr_live_next == {REF_LEDGER_CNT_W{1'b0}};

  assign wr_abandon  = wr_wdog_fire || wr_dl_expire;
  assign wr_dl_phase = wr_fr_wait_q || (wr_fr_active_q && wr_fr_eof_q && wr_flushed);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_fr_active_q <= 1'b0;
      wr_fr_eof_q    <= 1'b0;
      wr_fr_fault_q  <= 1'b0;
      wr_fr_err_q    <= 1'b0;
      wr_fr_wait_q   <= 1'b0;
      wr_dl_cnt_q    <= {ANT_CFG_DEADLINE_W{1'b0}};
      wr_done        <= 1'b0;
      wr_clean       <= 1'b0;
      wr_ev_err      <= 1'b0;
      wr_ev_wdog     <= 1'b0;
      wr_ev_deadline <= 1'b0;
    end else begin
      wr_done        <= 1'b0;
      wr_ev_err      <= wr_b_error;
      wr_ev_wdog     <= wr_wdog_fire;
      wr_ev_deadline <= wr_dl_expire;
      if (wr_sof_take) begin
        wr_fr_active_q <= 1'b1;
        wr_fr_eof_q    <= 1'b0;
        wr_fr_err_q    <= 1'b0;
        wr_fr_wait_q   <= 1'b0;
      end else begin
        if (wr_eof_sh_q[1]) begin
          wr_fr_eof_q   <= 1'b1;
          wr_fr_fault_q <= wr_fault_sh_q[1];
        end
        if (wr_b_error) begin
          wr_fr_err_q <= 1'b1;
        end
        if (wr_fr_end) begin
          if (wr_fr_drop || wr_fr_quiet) begin
            wr_fr_active_q <= 1'b0;
            wr_done        <= 1'b1;
            wr_clean       <= !wr_fr_drop && !wr_fr_err_q && !wr_b_error && !wr_fr_fault_q;
          end else begin
            wr_fr_wait_q <= 1'b1;
            wr_dl_cnt_q  <= {ANT_CFG_DEADLINE_W{1'b0}};
          end
        end else if (wr_fr_wait_q) begin
          if (wr_dl_expire || wr_fr_quiet) begin
            wr_fr_wait_q   <= 1'b0;
            wr_fr_active_q <= 1'b0;
            wr_done        <= 1'b1;
            wr_clean       <= !wr_dl_expire && !wr_fr_err_q && !wr_b_error && !wr_fr_fault_q;
          end else begin
            wr_dl_cnt_q <= wr_dl_next[ANT_CFG_DEADLINE_W-1:0];
          end
        end
      end
    end
  end

  // UNUSED INPUTS
  /* verilator lint_off UNUSEDSIGNAL */
  // BID is always 0 because AWID is, and the output FIFO never refuses a read issued under wr_wout_room.
  wire wr_unused = |m_axi_bid || wr_wout_in_ready || m_axi_bresp[0] || |ctx_width[3:0];
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
