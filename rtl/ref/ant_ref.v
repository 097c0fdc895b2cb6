// Reference engine: DRAM reference frames, reference band, read ports and per-frame decision.
module ant_ref (
    clk,
    rst_n,
    csr_cfg_bank0,
    csr_cfg_bank1,
    ing_fs_valid,
    ing_fs_parity,
    tnr_wr_valid,
    tnr_wr_data,
    tnr_wr_sb,
    ref_wr_ready,
    tnr_mc_req_valid,
    tnr_mc_req_line,
    tnr_mc_req_beat,
    tnr_mc_req_mvx,
    tnr_mc_req_mvy,
    ref_mc_req_ready,
    ref_mc_rsp_valid,
    ref_mc_rsp_data,
    ref_mc_rsp_ok,
    ref_dec_valid,
    ref_dec_use_ref,
    me_dec_ready,
    ref_fill_valid,
    ref_fill_line,
    ref_fill_word,
    ref_fill_data,
    me_rf_req_valid,
    me_rf_req_line0,
    me_rf_req_line1,
    me_rf_req_x,
    ref_rf_req_ready,
    ref_rf_rsp_valid,
    ref_rf_rsp_data0,
    ref_rf_rsp_data1,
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
    m_axi_bready,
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
    m_axi_rready,
    ref_buf_valid,
    ref_ev
);

  /* verilator lint_off UNUSEDPARAM */
  // The shared include files define many names this module does not use.
  `include "ant_params.vh"
  `include "ant_regs.vh"
  `include "ant_sideband.vh"
  `include "ant_events.vh"
  `include "ant_ref_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire [ANT_CFG_W-1:0] csr_cfg_bank0;
  input wire [ANT_CFG_W-1:0] csr_cfg_bank1;
  input wire ing_fs_valid;
  input wire ing_fs_parity;
  input wire tnr_wr_valid;
  input wire [ANT_MDATA_W-1:0] tnr_wr_data;
  input wire [ANT_SB_W-1:0] tnr_wr_sb;
  output wire ref_wr_ready;
  input wire tnr_mc_req_valid;
  input wire [ANT_Y_W-1:0] tnr_mc_req_line;
  input wire [ANT_BEAT_W-1:0] tnr_mc_req_beat;
  input wire [ANT_MV_W-1:0] tnr_mc_req_mvx;
  input wire [ANT_MV_W-1:0] tnr_mc_req_mvy;
  output wire ref_mc_req_ready;
  output wire ref_mc_rsp_valid;
  output wire [ANT_MDATA_W-1:0] ref_mc_rsp_data;
  output wire ref_mc_rsp_ok;
  output reg ref_dec_valid;
  output reg ref_dec_use_ref;
  input wire me_dec_ready;
  output wire ref_fill_valid;
  output wire [ANT_Y_W-1:0] ref_fill_line;
  output wire [ANT_BAND_ADDR_W-1:0] ref_fill_word;
  output wire [ANT_AXI_DATA_W-1:0] ref_fill_data;
  input wire me_rf_req_valid;
  input wire [ANT_Y_W-1:0] me_rf_req_line0;
  input wire [ANT_Y_W-1:0] me_rf_req_line1;
  input wire [ANT_X_W:0] me_rf_req_x;
  output wire ref_rf_req_ready;
  output wire ref_rf_rsp_valid;
  output wire [48*ANT_CPIX_W-1:0] ref_rf_rsp_data0;
  output wire [48*ANT_CPIX_W-1:0] ref_rf_rsp_data1;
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
  output wire [1:0] ref_buf_valid;
  output reg [5:0] ref_ev;

  // Frame record: {F, pitch, base, H, W}.
  localparam integer RecW = ANT_CFG_FRAC_W + 16 + ANT_AXI_ADDR_W + ANT_Y_W + ANT_X_W;

  // OUT OF RESET
  reg ref_active_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_active_q <= 1'b0;
    end else begin
      ref_active_q <= 1'b1;
    end
  end

  // FRAME-LEVEL COPIES
  // Only the fields this unit uses are kept, one copy per parity.
  localparam integer CopyW = RecW + 1 + ANT_AXI_ADDR_W + 2 * ANT_CFG_WDOG_W + ANT_CFG_DEADLINE_W;

  reg ref_fs_q;
  reg ref_fs_par_q;
  reg [CopyW-1:0] ref_copy_q[0:1];
  wire [ANT_CFG_W-1:0] ref_bank = ref_fs_par_q ? csr_cfg_bank1 : csr_cfg_bank0;
  wire [CopyW-1:0] ref_bank_fields = {
    ref_bank[ANT_CFG_DEADLINE_LSB+:ANT_CFG_DEADLINE_W],
    ref_bank[ANT_CFG_WR_WDOG_LSB+:ANT_CFG_WDOG_W],
    ref_bank[ANT_CFG_RD_WDOG_LSB+:ANT_CFG_WDOG_W],
    ref_bank[ANT_CFG_BASE_B_LSB+12+:20],
    12'd0,
    ref_bank[ANT_CFG_RESTART_LSB],
    ref_bank[ANT_CFG_FRAC_LSB+:ANT_CFG_FRAC_W],
    ref_bank[ANT_CFG_PITCH_LSB+9+:7],
    9'd0,
    ref_bank[ANT_CFG_BASE_A_LSB+12+:20],
    12'd0,
    ref_bank[ANT_CFG_HEIGHT_LSB+:ANT_CFG_HEIGHT_W],
    ref_bank[ANT_CFG_WIDTH_LSB+:ANT_CFG_WIDTH_W]
  };

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_fs_q     <= 1'b0;
      ref_fs_par_q <= 1'b0;
    end else begin
      ref_fs_q     <= ing_fs_valid;
      ref_fs_par_q <= ing_fs_parity;
    end
  end

  always @(posedge clk) begin
    if (ref_fs_q) begin
      ref_copy_q[ref_fs_par_q] <= ref_bank_fields;
    end
  end

  // DECISION
  reg [1:0] ref_open_q;  // frames opened and not yet decided
  reg ref_dec_par_q;
  reg ref_prev_done_q;
  reg ref_sof_allow_q;
  reg ref_fill_start_q;
  reg [1:0] ref_valid_q;
  reg [RecW-1:0] ref_rec_q[0:1];
  wire ref_rd_giveup;
  wire ref_wr_sof_take;
  wire ref_wr_done;
  wire ref_wr_clean;

  wire [CopyW-1:0] ref_copy = ref_copy_q[ref_dec_par_q];
  wire [ANT_X_W-1:0] ref_copy_width = ref_copy[0+:ANT_X_W];
  wire [ANT_Y_W-1:0] ref_copy_height = ref_copy[ANT_X_W+:ANT_Y_W];
  wire [ANT_AXI_ADDR_W-1:0] ref_copy_base_a = ref_copy[ANT_X_W+ANT_Y_W+:ANT_AXI_ADDR_W];
  wire [15:0] ref_copy_pitch = ref_copy[ANT_X_W+ANT_Y_W+ANT_AXI_ADDR_W+:16];
  wire [ANT_CFG_FRAC_W-1:0] ref_copy_frac = ref_copy[RecW-ANT_CFG_FRAC_W+:ANT_CFG_FRAC_W];
  wire ref_copy_restart = ref_copy[RecW];
  wire [ANT_AXI_ADDR_W-1:0] ref_copy_base_b = ref_copy[RecW+1+:ANT_AXI_ADDR_W];
  wire [ANT_CFG_WDOG_W-1:0] ref_copy_rd_wdog = ref_copy[RecW+1+ANT_AXI_ADDR_W+:ANT_CFG_WDOG_W];
  wire [ANT_CFG_WDOG_W-1:0] ref_copy_wr_wdog = ref_copy[RecW+1+ANT_AXI_ADDR_W+ANT_CFG_WDOG_W+:ANT_CFG_WDOG_W];
  wire [ANT_CFG_DEADLINE_W-1:0] ref_copy_deadline = ref_copy[CopyW-ANT_CFG_DEADLINE_W+:ANT_CFG_DEADLINE_W];
  wire [ANT_AXI_ADDR_W-1:0] ref_copy_base_rd = ref_dec_par_q ? ref_copy_base_a : ref_copy_base_b;
  wire [ANT_AXI_ADDR_W-1:0] ref_copy_base_wr = ref_dec_par_q ? ref_copy_base_b : ref_copy_base_a;
  wire [RecW-1:0] ref_want = {
    ref_copy_frac, ref_copy_pitch, ref_copy_base_rd, ref_copy_height, ref_copy_width
  };
  wire ref_dec_go = (ref_open_q != 2'd0) && ref_prev_done_q && !ref_dec_valid;
  wire ref_rd_abort;
  // A read abort clears both valid bits only at the end of its cycle but takes effect in it.
  wire ref_use = ref_valid_q[!ref_dec_par_q] && (ref_rec_q[!ref_dec_par_q] == ref_want)
      && !ref_copy_restart && !ref_rd_giveup && !ref_rd_abort;

  // FRAME CONTEXT
  reg [ANT_X_W-1:0] ctx_width_q;
  reg [ANT_Y_W-1:0] ctx_height_q;
  reg [ANT_CFG_FRAC_W-1:0] ctx_frac_q;
  reg [ANT_AXI_ADDR_W-1:0] ctx_base_rd_q;
  reg [ANT_AXI_ADDR_W-1:0] ctx_base_wr_q;
  reg [15:0] ctx_pitch_q;
  reg [ANT_CFG_WDOG_W-1:0] ctx_rd_wdog_q;
  reg [ANT_CFG_WDOG_W-1:0] ctx_wr_wdog_q;
  reg [ANT_CFG_DEADLINE_W-1:0] ctx_deadline_q;
  reg ctx_par_q;
  reg ctx_use_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_open_q       <= 2'd0;
      ref_dec_par_q    <= 1'b0;
      ref_prev_done_q  <= 1'b1;
      ref_sof_allow_q  <= 1'b0;
      ref_fill_start_q <= 1'b0;
      ref_dec_valid    <= 1'b0;
      ref_dec_use_ref  <= 1'b0;
      ctx_width_q      <= {ANT_X_W{1'b0}};
      ctx_height_q     <= {ANT_Y_W{1'b0}};
      ctx_frac_q       <= {ANT_CFG_FRAC_W{1'b0}};
      ctx_base_rd_q    <= {ANT_AXI_ADDR_W{1'b0}};
      ctx_base_wr_q    <= {ANT_AXI_ADDR_W{1'b0}};
      ctx_pitch_q      <= 16'd0;
      ctx_rd_wdog_q    <= {ANT_CFG_WDOG_W{1'b0}};
      ctx_wr_wdog_q    <= {ANT_CFG_WDOG_W{1'b0}};
      ctx_deadline_q   <= {ANT_CFG_DEADLINE_W{1'b0}};
      ctx_par_q        <= 1'b0;
      ctx_use_q        <= 1'b0;
    end else begin
      ref_open_q       <= ref_open_q + {1'b0, ref_fs_q} - {1'b0, ref_dec_go};
      ref_fill_start_q <= ref_dec_go;
      if (ref_dec_go) begin
        ref_dec_par_q   <= !ref_dec_par_q;
        ref_prev_done_q <= 1'b0;
        ref_dec_valid   <= 1'b1;
        ref_dec_use_ref <= ref_use;
        ctx_width_q     <= ref_copy_width;
        ctx_height_q    <= ref_copy_height;
        ctx_frac_q      <= ref_copy_frac;
        ctx_base_rd_q   <= ref_copy_base_rd;
        ctx_base_wr_q   <= ref_copy_base_wr;
        ctx_pitch_q     <= ref_copy_pitch;
        ctx_rd_wdog_q   <= ref_copy_rd_wdog;
        ctx_wr_wdog_q   <= ref_copy_wr_wdog;
        ctx_deadline_q  <= ref_copy_deadline;
        ctx_par_q       <= ref_dec_par_q;
        ctx_use_q       <= ref_use;
      end else begin
        if (ref_dec_valid && me_dec_ready) begin
          ref_dec_valid <= 1'b0;
        end
        if (ref_wr_done) begin
          ref_prev_done_q <= 1'b1;
        end
      end
      if (ref_dec_go) begin
        ref_sof_allow_q <= 1'b1;
      end else if (ref_wr_sof_take) begin
        ref_sof_allow_q <= 1'b0;
      end
    end
  end

  // VALIDITY
  // A frame's read failures are those from its fill start cycle up to the next frame's, so an
  // abort in the fill start cycle is the new frame's.
  reg ref_rd_failed_q;  // the current frame had a read failure

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_valid_q     <= 2'b00;
      ref_rd_failed_q <= 1'b0;
    end else begin
      ref_rd_failed_q <= ref_rd_abort || (ref_rd_failed_q && !ref_fill_start_q);
      if (ref_rd_abort) begin
        ref_valid_q <= 2'b00;
      end else if (ref_wr_sof_take) begin
        ref_valid_q[ctx_par_q] <= 1'b0;
      end else if (ref_wr_done && ref_wr_clean && !ref_rd_failed_q) begin
        ref_valid_q[ctx_par_q] <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (ref_wr_done && ref_wr_clean && !ref_rd_failed_q && !ref_rd_abort) begin
      ref_rec_q[ctx_par_q] <= {ctx_frac_q, ctx_pitch_q, ctx_base_wr_q, ctx_height_q, ctx_width_q};
    end
  end

  assign ref_buf_valid = ref_valid_q;

  // WRITE PATH
  wire ref_wr_eol_take;
  wire ref_wr_ev_err;
  wire ref_wr_ev_wdog;
  wire ref_wr_ev_deadline;

  ant_ref_wr u_wr (
      .clk           (clk),
      .rst_n         (rst_n),
      .ref_active    (ref_active_q),
      .ctx_width     (ctx_width_q),
      .ctx_base_wr   (ctx_base_wr_q),
      .ctx_pitch     (ctx_pitch_q),
      .ctx_wr_wdog   (ctx_wr_wdog_q),
      .ctx_deadline  (ctx_deadline_q),
      .wr_sof_allow  (ref_sof_allow_q),
      .tnr_wr_valid  (tnr_wr_valid),
      .tnr_wr_data   (tnr_wr_data),
      .tnr_wr_sb     (tnr_wr_sb),
      .ref_wr_ready  (ref_wr_ready),
      .wr_sof_take   (ref_wr_sof_take),
      .wr_eol_take   (ref_wr_eol_take),
      .wr_done       (ref_wr_done),
      .wr_clean      (ref_wr_clean),
      .wr_ev_err     (ref_wr_ev_err),
      .wr_ev_wdog    (ref_wr_ev_wdog),
      .wr_ev_deadline(ref_wr_ev_deadline),
      .m_axi_awid    (m_axi_awid),
      .m_axi_awaddr  (m_axi_awaddr),
      .m_axi_awlen   (m_axi_awlen),
      .m_axi_awsize  (m_axi_awsize),
      .m_axi_awburst (m_axi_awburst),
      .m_axi_awcache (m_axi_awcache),
      .m_axi_awprot  (m_axi_awprot),
      .m_axi_awvalid (m_axi_awvalid),
      .m_axi_awready (m_axi_awready),
      .m_axi_wdata   (m_axi_wdata),
      .m_axi_wstrb   (m_axi_wstrb),
      .m_axi_wlast   (m_axi_wlast),
      .m_axi_wvalid  (m_axi_wvalid),
      .m_axi_wready  (m_axi_wready),
      .m_axi_bid     (m_axi_bid),
      .m_axi_bresp   (m_axi_bresp),
      .m_axi_bvalid  (m_axi_bvalid),
      .m_axi_bready  (m_axi_bready)
  );

  // FILL PATH
  wire                        fill_we;
  wire                        fill_we_next;
  wire [ ANT_BAND_SLOT_W-1:0] fill_slot_next;
  wire [                 1:0] fill_sub_next;
  wire [  REF_SUB_ADDR_W-1:0] fill_addr_next;
  wire                        fill_use_q;
  wire                        fill_failed_q;
  wire [      REF_TROW_W-1:0] fill_fail_row_q;
  wire                        fill_all_q;
  wire                        fill_lim_ok_q;
  wire [      REF_TROW_W-1:0] fill_lim_row_q;
  wire                        fill_ev_err;
  wire                        fill_ev_wdog;
  wire                        fill_stop;
  /* verilator lint_off UNUSEDSIGNAL */
  // Read by the bound checker only.
  wire [REF_LEDGER_CNT_W-1:0] fill_rd_count;
  /* verilator lint_on UNUSEDSIGNAL */

  ant_ref_fill u_fill (
      .clk            (clk),
      .rst_n          (rst_n),
      .ref_active     (ref_active_q),
      .fill_start     (ref_fill_start_q),
      .fill_use       (ctx_use_q),
      .ctx_width      (ctx_width_q),
      .ctx_height     (ctx_height_q),
      .ctx_base_rd    (ctx_base_rd_q),
      .ctx_pitch      (ctx_pitch_q),
      .ctx_rd_wdog    (ctx_rd_wdog_q),
      .wr_eol_take    (ref_wr_eol_take),
      .fill_we        (fill_we),
      .fill_we_next   (fill_we_next),
      .fill_slot_next (fill_slot_next),
      .fill_sub_next  (fill_sub_next),
      .fill_addr_next (fill_addr_next),
      .fill_line      (ref_fill_line),
      .fill_word      (ref_fill_word),
      .fill_data      (ref_fill_data),
      .fill_stop      (fill_stop),
      .fill_use_q     (fill_use_q),
      .fill_failed_q  (fill_failed_q),
      .fill_fail_row_q(fill_fail_row_q),
      .fill_all_q     (fill_all_q),
      .fill_lim_ok_q  (fill_lim_ok_q),
      .fill_lim_row_q (fill_lim_row_q),
      .fill_giveup_q  (ref_rd_giveup),
      .fill_abort     (ref_rd_abort),
      .fill_ev_err    (fill_ev_err),
      .fill_ev_wdog   (fill_ev_wdog),
      .fill_rd_count  (fill_rd_count),
      .m_axi_arid     (m_axi_arid),
      .m_axi_araddr   (m_axi_araddr),
      .m_axi_arlen    (m_axi_arlen),
      .m_axi_arsize   (m_axi_arsize),
      .m_axi_arburst  (m_axi_arburst),
      .m_axi_arcache  (m_axi_arcache),
      .m_axi_arprot   (m_axi_arprot),
      .m_axi_arvalid  (m_axi_arvalid),
      .m_axi_arready  (m_axi_arready),
      .m_axi_rid      (m_axi_rid),
      .m_axi_rdata    (m_axi_rdata),
      .m_axi_rresp    (m_axi_rresp),
      .m_axi_rlast    (m_axi_rlast),
      .m_axi_rvalid   (m_axi_rvalid),
      .m_axi_rready   (m_axi_rready)
  );

  assign ref_fill_valid = fill_we || fill_stop;

  // BAND AND READ PORTS
  wire                                mc_take;
  wire                                mc_rd_en_next;
  wire [         ANT_BAND_SLOT_W-1:0] mc_rd_slot_next;
  wire [          REF_SUB_ADDR_W-1:0] mc_rd_div3_next;
  wire [                         1:0] mc_rd_mod3_next;
  wire                                rf_rd_en_next;
  wire [         ANT_BAND_SLOT_W-1:0] rf_rd_slot0_next;
  wire [         ANT_BAND_SLOT_W-1:0] rf_rd_slot1_next;
  wire [          REF_SUB_ADDR_W-1:0] rf_rd_div3_next;
  wire [                         1:0] rf_rd_mod3_next;
  wire [REF_SUB_N*ANT_AXI_DATA_W-1:0] band_rd_words0;
  wire [REF_SUB_N*ANT_AXI_DATA_W-1:0] band_rd_words1;

  // The band takes the fill data straight from the R channel, in the same cycle as the fill
  // path's own register.
  ant_ref_band u_band (
      .clk               (clk),
      .rst_n             (rst_n),
      .fill_we_next      (fill_we_next),
      .fill_slot_next    (fill_slot_next),
      .fill_sub_next     (fill_sub_next),
      .fill_addr_next    (fill_addr_next),
      .fill_data_next    (m_axi_rdata),
      .band_rd_en0_next  (mc_rd_en_next || rf_rd_en_next),
      .band_rd_slot0_next(mc_rd_en_next ? mc_rd_slot_next : rf_rd_slot0_next),
      .band_rd_en1_next  (rf_rd_en_next),
      .band_rd_slot1_next(rf_rd_slot1_next),
      .band_rd_div3_next (mc_rd_en_next ? mc_rd_div3_next : rf_rd_div3_next),
      .band_rd_mod3_next (mc_rd_en_next ? mc_rd_mod3_next : rf_rd_mod3_next),
      .band_rd_words0    (band_rd_words0),
      .band_rd_words1    (band_rd_words1)
  );

  ant_ref_mc u_mc (
      .clk             (clk),
      .rst_n           (rst_n),
      .ref_active      (ref_active_q),
      .ctx_width       (ctx_width_q),
      .ctx_height      (ctx_height_q),
      .fill_use_q      (fill_use_q),
      .fill_failed_q   (fill_failed_q),
      .fill_fail_row_q (fill_fail_row_q),
      .fill_all_q      (fill_all_q),
      .fill_lim_ok_q   (fill_lim_ok_q),
      .fill_lim_row_q  (fill_lim_row_q),
      .tnr_mc_req_valid(tnr_mc_req_valid),
      .tnr_mc_req_line (tnr_mc_req_line),
      .tnr_mc_req_beat (tnr_mc_req_beat),
      .tnr_mc_req_mvx  (tnr_mc_req_mvx),
      .tnr_mc_req_mvy  (tnr_mc_req_mvy),
      .ref_mc_req_ready(ref_mc_req_ready),
      .mc_take         (mc_take),
      .mc_rd_en_next   (mc_rd_en_next),
      .mc_rd_slot_next (mc_rd_slot_next),
      .mc_rd_div3_next (mc_rd_div3_next),
      .mc_rd_mod3_next (mc_rd_mod3_next),
      .band_rd_words0  (band_rd_words0),
      .ref_mc_rsp_valid(ref_mc_rsp_valid),
      .ref_mc_rsp_data (ref_mc_rsp_data),
      .ref_mc_rsp_ok   (ref_mc_rsp_ok)
  );

  ant_ref_rf u_rf (
      .clk             (clk),
      .rst_n           (rst_n),
      .ref_active      (ref_active_q),
      .ctx_width       (ctx_width_q),
      .mc_take         (mc_take),
      .me_rf_req_valid (me_rf_req_valid),
      .me_rf_req_line0 (me_rf_req_line0),
      .me_rf_req_line1 (me_rf_req_line1),
      .me_rf_req_x     (me_rf_req_x),
      .ref_rf_req_ready(ref_rf_req_ready),
      .rf_rd_en_next   (rf_rd_en_next),
      .rf_rd_slot0_next(rf_rd_slot0_next),
      .rf_rd_slot1_next(rf_rd_slot1_next),
      .rf_rd_div3_next (rf_rd_div3_next),
      .rf_rd_mod3_next (rf_rd_mod3_next),
      .band_rd_words0  (band_rd_words0),
      .band_rd_words1  (band_rd_words1),
      .ref_rf_rsp_valid(ref_rf_rsp_valid),
      .ref_rf_rsp_data0(ref_rf_rsp_data0),
      .ref_rf_rsp_data1(ref_rf_rsp_data1)
  );

  // EVENTS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_ev <= 6'd0;
    end else begin
      ref_ev[ANT_EV_RD_ERR-ANT_EV_RD_ERR]      <= fill_ev_err;
      ref_ev[ANT_EV_WR_ERR-ANT_EV_RD_ERR]      <= ref_wr_ev_err;
      ref_ev[ANT_EV_RD_WDOG-ANT_EV_RD_ERR]     <= fill_ev_wdog;
      ref_ev[ANT_EV_WR_WDOG-ANT_EV_RD_ERR]     <= ref_wr_ev_wdog;
      ref_ev[ANT_EV_B_DEADLINE-ANT_EV_RD_ERR]  <= ref_wr_ev_deadline;
      ref_ev[ANT_EV_REF_RESTART-ANT_EV_RD_ERR] <= ref_dec_go && !ref_use;
    end
  end

endmodule
