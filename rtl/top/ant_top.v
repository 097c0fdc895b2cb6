// Anteater-ISP top level: HDR merge and motion-compensated temporal denoiser.
module ant_top (
    input  wire         clk,
    input  wire         rst_n,

    // SENSOR STREAM, NO BACK-PRESSURE
    input  wire         s_axis_tvalid,
    input  wire [47:0]  s_axis_tdata,
    input  wire [3:0]   s_axis_tuser,
    input  wire         s_axis_tlast,

    // OUTPUT STREAM
    output wire         m_axis_tvalid,
    input  wire         m_axis_tready,
    output wire [79:0]  m_axis_tdata,
    output wire [7:0]   m_axis_tuser,
    output wire         m_axis_tlast,

    // AXI4 MANAGER, WRITE ADDRESS
    output wire [3:0]   m_axi_awid,
    output wire [31:0]  m_axi_awaddr,
    output wire [7:0]   m_axi_awlen,
    output wire [2:0]   m_axi_awsize,
    output wire [1:0]   m_axi_awburst,
    output wire [3:0]   m_axi_awcache,
    output wire [2:0]   m_axi_awprot,
    output wire         m_axi_awvalid,
    input  wire         m_axi_awready,

    // AXI4 MANAGER, WRITE DATA
    output wire [255:0] m_axi_wdata,
    output wire [31:0]  m_axi_wstrb,
    output wire         m_axi_wlast,
    output wire         m_axi_wvalid,
    input  wire         m_axi_wready,

    // AXI4 MANAGER, WRITE RESPONSE
    input  wire [3:0]   m_axi_bid,
    input  wire [1:0]   m_axi_bresp,
    input  wire         m_axi_bvalid,
    output wire         m_axi_bready,

    // AXI4 MANAGER, READ ADDRESS
    output wire [3:0]   m_axi_arid,
    output wire [31:0]  m_axi_araddr,
    output wire [7:0]   m_axi_arlen,
    output wire [2:0]   m_axi_arsize,
    output wire [1:0]   m_axi_arburst,
    output wire [3:0]   m_axi_arcache,
    output wire [2:0]   m_axi_arprot,
    output wire         m_axi_arvalid,
    input  wire         m_axi_arready,

    // AXI4 MANAGER, READ DATA
    input  wire [3:0]   m_axi_rid,
    input  wire [255:0] m_axi_rdata,
    input  wire [1:0]   m_axi_rresp,
    input  wire         m_axi_rlast,
    input  wire         m_axi_rvalid,
    output wire         m_axi_rready,

    // APB
    input  wire         psel,
    input  wire         penable,
    input  wire         pwrite,
    input  wire [11:0]  paddr,
    input  wire [31:0]  pwdata,
    output wire [31:0]  prdata,
    output wire         pready,
    output wire         pslverr,

    output wire         irq
);

  // Shared include files define more names than the top uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "ant_params.vh"
  `include "ant_sideband.vh"
  `include "ant_regs.vh"
  `include "ant_events.vh"
  /* verilator lint_on UNUSEDPARAM */

  // RESET
  wire top_rst_n;

  ant_reset_sync u_reset_sync (
      .clk      (clk),
      .rst_in_n (rst_n),
      .rst_out_n(top_rst_n)
  );

  // CONFIGURATION
  wire [ANT_CFG_W-1:0] csr_cfg_next;
  wire [ANT_CFG_W-1:0] csr_cfg_bank0;
  wire [ANT_CFG_W-1:0] csr_cfg_bank1;
  wire                 csr_tbl_we;
  wire [1:0]           csr_tbl_sel;
  wire                 csr_tbl_bank;
  wire [ANT_TBL_IDX_W-1:0] csr_tbl_idx;
  wire [31:0]          csr_tbl_data;
  wire                 csr_map_we;
  wire [ANT_DPC_MAP_IDX_W-1:0] csr_map_idx;
  wire [2*ANT_Y_W-1:0] csr_map_data;
  wire [ANT_DPC_MAP_IDX_W:0] csr_map_count;

  // INGRESS
  wire                    ing_fs_valid;
  wire                    ing_fs_parity;
  wire                    ing_busy;
  wire [8:0]              ing_ev;
  wire                    ing_tri_valid;
  wire [ANT_TRIPLE_W-1:0] ing_tri_data;
  wire [ANT_SB_W-1:0]     ing_tri_sb;
  wire                    dpc_tri_ready;

  // DEFECT CORRECTION
  wire                    dpc_out_valid;
  wire [ANT_TRIPLE_W-1:0] dpc_out_data;
  wire [ANT_SB_W-1:0]     dpc_out_sb;
  wire                    mrg_tri_ready;
  wire [1:0]              dpc_ev;

  // MERGE
  wire                   mrg_pix_valid;
  wire [ANT_MDATA_W-1:0] mrg_pix_data;
  wire [ANT_SB_W-1:0]    mrg_pix_sb;
  wire                   me_pix_ready;

  // MOTION ESTIMATOR AND DELAY LINE
  wire                   me_out_valid;
  wire [ANT_MDATA_W-1:0] me_out_row0;
  wire [ANT_MDATA_W-1:0] me_out_row2;
  wire [ANT_SB_W-1:0]    me_out_sb;
  wire [ANT_MEV_W-1:0]   me_out_mev;
  wire                   tnr_pix_ready;
  wire                   me_dec_ready;
  wire                   me_rf_req_valid;
  wire [ANT_Y_W-1:0]     me_rf_req_line0;
  wire [ANT_Y_W-1:0]     me_rf_req_line1;
  wire [ANT_X_W:0]       me_rf_req_x;

  // TEMPORAL DENOISER
  wire                   tnr_mc_req_valid;
  wire [ANT_Y_W-1:0]     tnr_mc_req_line;
  wire [ANT_BEAT_W-1:0]  tnr_mc_req_beat;
  wire [ANT_MV_W-1:0]    tnr_mc_req_mvx;
  wire [ANT_MV_W-1:0]    tnr_mc_req_mvy;
  wire                   tnr_wr_valid;
  wire [ANT_MDATA_W-1:0] tnr_wr_data;
  wire [ANT_SB_W-1:0]    tnr_wr_sb;
  wire                   tnr_ev_frame_done;

  // REFERENCE ENGINE
  wire                   ref_mc_req_ready;
  wire                   ref_mc_rsp_valid;
  wire [ANT_MDATA_W-1:0] ref_mc_rsp_data;
  wire                   ref_mc_rsp_ok;
  wire                   ref_wr_ready;
  wire                   ref_dec_valid;
  wire                   ref_dec_use_ref;
  wire                   ref_fill_valid;
  wire [ANT_Y_W-1:0]     ref_fill_line;
  wire [ANT_BAND_ADDR_W-1:0] ref_fill_word;
  wire [ANT_AXI_DATA_W-1:0]  ref_fill_data;
  wire                   ref_rf_req_ready;
  wire                   ref_rf_rsp_valid;
  wire [48*ANT_CPIX_W-1:0] ref_rf_rsp_data0;
  wire [48*ANT_CPIX_W-1:0] ref_rf_rsp_data1;
  wire [1:0]             ref_buf_valid;
  wire [5:0]             ref_ev;

  // EVENTS
  wire [ANT_EV_N-1:0] top_ev;

  assign top_ev = {dpc_ev, tnr_ev_frame_done, ref_ev, ing_ev};

  ant_ing u_ing (
      .clk           (clk),
      .rst_n         (top_rst_n),
      .s_axis_tvalid (s_axis_tvalid),
      .s_axis_tdata  (s_axis_tdata),
      .s_axis_tuser  (s_axis_tuser),
      .s_axis_tlast  (s_axis_tlast),
      .csr_cfg_next  (csr_cfg_next),
      .ing_fs_valid  (ing_fs_valid),
      .ing_fs_parity (ing_fs_parity),
      .ing_busy      (ing_busy),
      .ing_ev        (ing_ev),
      .ing_tri_valid (ing_tri_valid),
      .ing_tri_data  (ing_tri_data),
      .ing_tri_sb    (ing_tri_sb),
      .dpc_tri_ready (dpc_tri_ready)
  );

  ant_dpc u_dpc (
      .clk           (clk),
      .rst_n         (top_rst_n),
      .csr_cfg_bank0 (csr_cfg_bank0),
      .csr_cfg_bank1 (csr_cfg_bank1),
      .csr_map_we    (csr_map_we),
      .csr_map_idx   (csr_map_idx),
      .csr_map_data  (csr_map_data),
      .csr_map_count (csr_map_count),
      .ing_tri_valid (ing_tri_valid),
      .ing_tri_data  (ing_tri_data),
      .ing_tri_sb    (ing_tri_sb),
      .dpc_tri_ready (dpc_tri_ready),
      .dpc_out_valid (dpc_out_valid),
      .dpc_out_data  (dpc_out_data),
      .dpc_out_sb    (dpc_out_sb),
      .mrg_tri_ready (mrg_tri_ready),
      .dpc_ev        (dpc_ev)
  );

  ant_mrg u_mrg (
      .clk           (clk),
      .rst_n         (top_rst_n),
      .csr_cfg_bank0 (csr_cfg_bank0),
      .csr_cfg_bank1 (csr_cfg_bank1),
      .csr_tbl_we    (csr_tbl_we),
      .csr_tbl_sel   (csr_tbl_sel),
      .csr_tbl_bank  (csr_tbl_bank),
      .csr_tbl_idx   (csr_tbl_idx),
      .csr_tbl_data  (csr_tbl_data),
      .dpc_out_valid (dpc_out_valid),
      .dpc_out_data  (dpc_out_data),
      .dpc_out_sb    (dpc_out_sb),
      .mrg_tri_ready (mrg_tri_ready),
      .mrg_pix_valid (mrg_pix_valid),
      .mrg_pix_data  (mrg_pix_data),
      .mrg_pix_sb    (mrg_pix_sb),
      .me_pix_ready  (me_pix_ready)
  );

  ant_me u_me (
      .clk              (clk),
      .rst_n            (top_rst_n),
      .csr_cfg_bank0    (csr_cfg_bank0),
      .csr_cfg_bank1    (csr_cfg_bank1),
      .mrg_pix_valid    (mrg_pix_valid),
      .mrg_pix_data     (mrg_pix_data),
      .mrg_pix_sb       (mrg_pix_sb),
      .me_pix_ready     (me_pix_ready),
      .ref_dec_valid    (ref_dec_valid),
      .ref_dec_use_ref  (ref_dec_use_ref),
      .me_dec_ready     (me_dec_ready),
      .ref_fill_valid   (ref_fill_valid),
      .ref_fill_line    (ref_fill_line),
      .ref_fill_word    (ref_fill_word),
      .ref_fill_data    (ref_fill_data),
      .me_rf_req_valid  (me_rf_req_valid),
      .me_rf_req_line0  (me_rf_req_line0),
      .me_rf_req_line1  (me_rf_req_line1),
      .me_rf_req_x      (me_rf_req_x),
      .ref_rf_req_ready (ref_rf_req_ready),
      .ref_rf_rsp_valid (ref_rf_rsp_valid),
      .ref_rf_rsp_data0 (ref_rf_rsp_data0),
      .ref_rf_rsp_data1 (ref_rf_rsp_data1),
      .me_out_valid     (me_out_valid),
      .me_out_row0      (me_out_row0),
      .me_out_row2      (me_out_row2),
      .me_out_sb        (me_out_sb),
      .me_out_mev       (me_out_mev),
      .tnr_pix_ready    (tnr_pix_ready)
  );

  ant_tnr u_tnr (
      .clk               (clk),
      .rst_n             (top_rst_n),
      .csr_cfg_bank0     (csr_cfg_bank0),
      .csr_cfg_bank1     (csr_cfg_bank1),
      .csr_tbl_we        (csr_tbl_we),
      .csr_tbl_sel       (csr_tbl_sel),
      .csr_tbl_bank      (csr_tbl_bank),
      .csr_tbl_idx       (csr_tbl_idx),
      .csr_tbl_data      (csr_tbl_data),
      .me_out_valid      (me_out_valid),
      .me_out_row0       (me_out_row0),
      .me_out_row2       (me_out_row2),
      .me_out_sb         (me_out_sb),
      .me_out_mev        (me_out_mev),
      .tnr_pix_ready     (tnr_pix_ready),
      .tnr_mc_req_valid  (tnr_mc_req_valid),
      .tnr_mc_req_line   (tnr_mc_req_line),
      .tnr_mc_req_beat   (tnr_mc_req_beat),
      .tnr_mc_req_mvx    (tnr_mc_req_mvx),
      .tnr_mc_req_mvy    (tnr_mc_req_mvy),
      .ref_mc_req_ready  (ref_mc_req_ready),
      .ref_mc_rsp_valid  (ref_mc_rsp_valid),
      .ref_mc_rsp_data   (ref_mc_rsp_data),
      .ref_mc_rsp_ok     (ref_mc_rsp_ok),
      .m_axis_tvalid     (m_axis_tvalid),
      .m_axis_tready     (m_axis_tready),
      .m_axis_tdata      (m_axis_tdata),
      .m_axis_tuser      (m_axis_tuser),
      .m_axis_tlast      (m_axis_tlast),
      .tnr_wr_valid      (tnr_wr_valid),
      .tnr_wr_data       (tnr_wr_data),
      .tnr_wr_sb         (tnr_wr_sb),
      .ref_wr_ready      (ref_wr_ready),
      .tnr_ev_frame_done (tnr_ev_frame_done)
  );

  ant_ref u_ref (
      .clk              (clk),
      .rst_n            (top_rst_n),
      .csr_cfg_bank0    (csr_cfg_bank0),
      .csr_cfg_bank1    (csr_cfg_bank1),
      .ing_fs_valid     (ing_fs_valid),
      .ing_fs_parity    (ing_fs_parity),
      .tnr_wr_valid     (tnr_wr_valid),
      .tnr_wr_data      (tnr_wr_data),
      .tnr_wr_sb        (tnr_wr_sb),
      .ref_wr_ready     (ref_wr_ready),
      .tnr_mc_req_valid (tnr_mc_req_valid),
      .tnr_mc_req_line  (tnr_mc_req_line),
      .tnr_mc_req_beat  (tnr_mc_req_beat),
      .tnr_mc_req_mvx   (tnr_mc_req_mvx),
      .tnr_mc_req_mvy   (tnr_mc_req_mvy),
      .ref_mc_req_ready (ref_mc_req_ready),
      .ref_mc_rsp_valid (ref_mc_rsp_valid),
      .ref_mc_rsp_data  (ref_mc_rsp_data),
      .ref_mc_rsp_ok    (ref_mc_rsp_ok),
      .ref_dec_valid    (ref_dec_valid),
      .ref_dec_use_ref  (ref_dec_use_ref),
      .me_dec_ready     (me_dec_ready),
      .ref_fill_valid   (ref_fill_valid),
      .ref_fill_line    (ref_fill_line),
      .ref_fill_word    (ref_fill_word),
      .ref_fill_data    (ref_fill_data),
      .me_rf_req_valid  (me_rf_req_valid),
      .me_rf_req_line0  (me_rf_req_line0),
      .me_rf_req_line1  (me_rf_req_line1),
      .me_rf_req_x      (me_rf_req_x),
      .ref_rf_req_ready (ref_rf_req_ready),
      .ref_rf_rsp_valid (ref_rf_rsp_valid),
      .ref_rf_rsp_data0 (ref_rf_rsp_data0),
      .ref_rf_rsp_data1 (ref_rf_rsp_data1),
      .m_axi_awid       (m_axi_awid),
      .m_axi_awaddr     (m_axi_awaddr),
      .m_axi_awlen      (m_axi_awlen),
      .m_axi_awsize     (m_axi_awsize),
      .m_axi_awburst    (m_axi_awburst),
      .m_axi_awcache    (m_axi_awcache),
      .m_axi_awprot     (m_axi_awprot),
      .m_axi_awvalid    (m_axi_awvalid),
      .m_axi_awready    (m_axi_awready),
      .m_axi_wdata      (m_axi_wdata),
      .m_axi_wstrb      (m_axi_wstrb),
      .m_axi_wlast      (m_axi_wlast),
      .m_axi_wvalid     (m_axi_wvalid),
      .m_axi_wready     (m_axi_wready),
      .m_axi_bid        (m_axi_bid),
      .m_axi_bresp      (m_axi_bresp),
      .m_axi_bvalid     (m_axi_bvalid),
      .m_axi_bready     (m_axi_bready),
      .m_axi_arid       (m_axi_arid),
      .m_axi_araddr     (m_axi_araddr),
      .m_axi_arlen      (m_axi_arlen),
      .m_axi_arsize     (m_axi_arsize),
      .m_axi_arburst    (m_axi_arburst),
      .m_axi_arcache    (m_axi_arcache),
      .m_axi_arprot     (m_axi_arprot),
      .m_axi_arvalid    (m_axi_arvalid),
      .m_axi_arready    (m_axi_arready),
      .m_axi_rid        (m_axi_rid),
      .m_axi_rdata      (m_axi_rdata),
      .m_axi_rresp      (m_axi_rresp),
      .m_axi_rlast      (m_axi_rlast),
      .m_axi_rvalid     (m_axi_rvalid),
      .m_axi_rready     (m_axi_rready),
      .ref_buf_valid    (ref_buf_valid),
      .ref_ev           (ref_ev)
  );

  ant_csr u_csr (
      .clk           (clk),
      .rst_n         (top_rst_n),
      .psel          (psel),
      .penable       (penable),
      .pwrite        (pwrite),
      .paddr         (paddr),
      .pwdata        (pwdata),
      .prdata        (prdata),
      .pready        (pready),
      .pslverr       (pslverr),
      .ing_fs_valid  (ing_fs_valid),
      .ing_fs_parity (ing_fs_parity),
      .ing_busy      (ing_busy),
      .ref_buf_valid (ref_buf_valid),
      .top_ev        (top_ev),
      .csr_cfg_next  (csr_cfg_next),
      .csr_cfg_bank0 (csr_cfg_bank0),
      .csr_cfg_bank1 (csr_cfg_bank1),
      .csr_tbl_we    (csr_tbl_we),
      .csr_tbl_sel   (csr_tbl_sel),
      .csr_tbl_bank  (csr_tbl_bank),
      .csr_tbl_idx   (csr_tbl_idx),
      .csr_tbl_data  (csr_tbl_data),
      .csr_map_we    (csr_map_we),
      .csr_map_idx   (csr_map_idx),
      .csr_map_data  (csr_map_data),
      .csr_map_count (csr_map_count),
      .irq           (irq)
  );

endmodule
