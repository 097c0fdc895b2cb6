// Bound assertions for ant_csr: APB protocol and register invariants.
module ant_csr_checker (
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
    top_ev,
    csr_cfg_next,
    csr_cfg_bank0,
    csr_cfg_bank1,
    csr_tbl_we,
    csr_map_we,
    csr_map_count,
    irq,
    cfg_work,
    commit_pending,
    restart_pending,
    last_parity,
    irq_enable,
    irq_status,
    ev_count,
    tbl_sel
);

  `include "ant_params.vh"
  `include "ant_regs.vh"
  `include "ant_events.vh"
  `include "ant_csr_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic psel;
  input logic penable;
  input logic pwrite;
  input logic [11:0] paddr;
  input logic [31:0] pwdata;
  input logic [31:0] prdata;
  input logic pready;
  input logic pslverr;
  input logic ing_fs_valid;
  input logic ing_fs_parity;
  input logic [ANT_EV_N-1:0] top_ev;
  input logic [ANT_CFG_W-1:0] csr_cfg_next;
  input logic [ANT_CFG_W-1:0] csr_cfg_bank0;
  input logic [ANT_CFG_W-1:0] csr_cfg_bank1;
  input logic csr_tbl_we;
  input logic csr_map_we;
  input logic [ANT_DPC_MAP_IDX_W:0] csr_map_count;
  input logic irq;
  input logic [ANT_CFG_W-1:0] cfg_work;
  input logic commit_pending;
  input logic restart_pending;
  input logic last_parity;
  input logic [ANT_EV_N-1:0] irq_enable;
  input logic [ANT_EV_N-1:0] irq_status;
  input logic [ANT_EV_N*ANT_CSR_CNT_COUNT_W-1:0] ev_count;
  input logic [1:0] tbl_sel;

  // BUS TERMS
  logic access;
  logic done;
  logic write_ok;
  logic [11:0] word_addr;
  logic map_locked;
  logic [ANT_CFG_W-1:0] restart_mask;
  logic [ANT_CFG_W-1:0] next_expected;

  assign access = psel && penable;
  assign done = access && pready;
  assign write_ok = done && pwrite && !pslverr;
  assign word_addr = {paddr[11:2], 2'b00};
  assign map_locked = csr_cfg_bank0[ANT_CFG_DPCS_EN_LSB] || csr_cfg_bank1[ANT_CFG_DPCS_EN_LSB];
  assign restart_mask = {{(ANT_CFG_W - 1) {1'b0}}, 1'b1} << ANT_CFG_RESTART_LSB;
  assign next_expected = ((commit_pending ? cfg_work : (last_parity ? csr_cfg_bank1 : csr_cfg_bank0))
      & ~restart_mask) | (restart_pending ? restart_mask : '0);

  // The formatter splits the arguments of sampled-value functions one per line, so the
  // properties below keep a hand layout.
  // verilog_format: off

  // APB PROTOCOL
  // pready is a flop with an asynchronous reset, so it is checked at the edges of a reset
  // that has lasted one cycle, when the flop has been cleared whatever its power-on value.
  logic past_valid = 1'b0;

  always_ff @(posedge clk) past_valid <= 1'b1;

  a_pready_clocked_reset :
  assert property (@(posedge clk) past_valid && !rst_n && !$past(rst_n) |-> !pready);

  a_zero_wait :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) |-> pready);

  a_enable_needs_select :
  assert property (@(posedge clk) disable iff (!rst_n) penable |-> psel);

  a_setup_then_access :
  assert property (@(posedge clk) disable iff (!rst_n) psel && !penable |=> psel && penable);

  a_stable_into_access :
  assert property (@(posedge clk) disable iff (!rst_n)
      psel && !penable |=> $stable(paddr) && $stable(pwrite) && (!pwrite || $stable(pwdata)));

  a_stable_while_waiting :
  assert property (@(posedge clk) disable iff (!rst_n)
      access && !pready |=> access && $stable(paddr) && $stable(pwrite) && $stable(pwdata));

  a_access_ends :
  assert property (@(posedge clk) disable iff (!rst_n) done |=> !penable);

  a_error_only_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> done);

  a_read_data_only_in_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(done && !pwrite && !pslverr) |-> prdata == 32'd0);

  // ERROR CASES
  a_error_read_only :
  assert property (@(posedge clk) disable iff (!rst_n)
      done && pwrite && (word_addr == ANT_REG_ID || word_addr == ANT_REG_STATUS ||
      word_addr == ANT_REG_DPC_MAP_COUNT) |-> pslverr);

  a_error_unmapped :
  assert property (@(posedge clk) disable iff (!rst_n)
      done && (word_addr == 12'h018 || word_addr == 12'h0FC || word_addr == 12'h188 ||
      word_addr == 12'h21C || word_addr == 12'hFFC) |-> pslverr);

  a_error_map_locked :
  assert property (@(posedge clk) disable iff (!rst_n)
      done && pwrite && map_locked && (word_addr == ANT_REG_DPC_MAP_DATA ||
      word_addr == ANT_REG_DPC_MAP_CTRL) |-> pslverr);

  a_error_table_select :
  assert property (@(posedge clk) disable iff (!rst_n)
      done && pwrite && word_addr == ANT_REG_TBL_DATA && tbl_sel == 2'd3 |-> pslverr);

  a_no_error_frame_level :
  assert property (@(posedge clk) disable iff (!rst_n)
      done && word_addr >= ANT_REG_CTRL && word_addr <= ANT_REG_LINE_TIMEOUT |-> !pslverr);

  // COMMIT AND CAPTURE
  a_next_is_selected_set :
  assert property (@(posedge clk) disable iff (!rst_n) csr_cfg_next == next_expected);

  a_work_has_no_restart :
  assert property (@(posedge clk) disable iff (!rst_n) (cfg_work & restart_mask) == '0);

  a_bank0_only_at_capture :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(ing_fs_valid && !ing_fs_parity) |=> $stable(csr_cfg_bank0));

  a_bank1_only_at_capture :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(ing_fs_valid && ing_fs_parity) |=> $stable(csr_cfg_bank1));

  a_bank0_capture :
  assert property (@(posedge clk) disable iff (!rst_n)
      ing_fs_valid && !ing_fs_parity |=> csr_cfg_bank0 == $past(csr_cfg_next));

  a_bank1_capture :
  assert property (@(posedge clk) disable iff (!rst_n)
      ing_fs_valid && ing_fs_parity |=> csr_cfg_bank1 == $past(csr_cfg_next));

  a_parity_follows :
  assert property (@(posedge clk) disable iff (!rst_n)
      ing_fs_valid |=> last_parity == $past(ing_fs_parity));

  a_commit_sets :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_ok && word_addr == ANT_REG_COMMAND && pwdata[ANT_CMD_COMMIT] |=> commit_pending);

  a_commit_clears :
  assert property (@(posedge clk) disable iff (!rst_n)
      ing_fs_valid && !(write_ok && word_addr == ANT_REG_COMMAND && pwdata[ANT_CMD_COMMIT])
      |=> !commit_pending);

  a_restart_clears :
  assert property (@(posedge clk) disable iff (!rst_n)
      ing_fs_valid && !(write_ok && word_addr == ANT_REG_COMMAND && pwdata[ANT_CMD_RESTART])
      |=> !restart_pending);

  // TABLE AND MAP PORTS
  a_table_after_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      csr_tbl_we |-> $past(write_ok && word_addr == ANT_REG_TBL_DATA));

  a_table_on_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_ok && word_addr == ANT_REG_TBL_DATA |=> csr_tbl_we);

  a_map_after_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      csr_map_we |-> $past(write_ok && word_addr == ANT_REG_DPC_MAP_DATA && !map_locked &&
      csr_map_count < 13'd4096));

  a_map_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n) csr_map_count <= 13'd4096);

  // INTERRUPTS AND COUNTERS
  a_irq_level :
  assert property (@(posedge clk) disable iff (!rst_n) irq == |(irq_status & irq_enable));

  // Previous-cycle copies are kept in flops because Verilator 5.052 returned stale $past
  // values for nets declared inside the generate loop.
  logic [ANT_EV_N-1:0] clear_mask;
  logic [ANT_EV_N-1:0] w1c_mask;
  logic [ANT_EV_N-1:0] clear_mask_q;
  logic [ANT_EV_N-1:0] event_q;
  logic [ANT_EV_N*ANT_CSR_CNT_COUNT_W-1:0] count_q;
  logic rst_n_q;

  assign clear_mask = (write_ok && word_addr == ANT_REG_CNT_CLEAR) ? pwdata[ANT_EV_N-1:0] : '0;
  assign w1c_mask = (write_ok && word_addr == ANT_REG_IRQ_STATUS) ? pwdata[ANT_EV_N-1:0] : '0;

  always @(posedge clk) begin
    clear_mask_q <= clear_mask;
    event_q <= top_ev;
    count_q <= ev_count;
    rst_n_q <= rst_n;
  end

  genvar i;
  generate
    for (i = 0; i < ANT_EV_N; i = i + 1) begin : g_event
      a_status_sets :
      assert property (@(posedge clk) disable iff (!rst_n) top_ev[i] |=> irq_status[i]);

      a_status_holds :
      assert property (@(posedge clk) disable iff (!rst_n)
          irq_status[i] && !w1c_mask[i] |=> irq_status[i]);

      a_status_only_by_event :
      assert property (@(posedge clk) disable iff (!rst_n)
          !irq_status[i] && !top_ev[i] |=> !irq_status[i]);

      a_count_clear :
      assert property (@(posedge clk) disable iff (!rst_n)
          rst_n_q && clear_mask_q[i] |-> ev_count[i*ANT_CSR_CNT_COUNT_W+:ANT_CSR_CNT_COUNT_W] ==
          {{(ANT_CSR_CNT_COUNT_W - 1) {1'b0}}, event_q[i]});

      a_count_step :
      assert property (@(posedge clk) disable iff (!rst_n)
          rst_n_q && !clear_mask_q[i] && event_q[i] |->
          ev_count[i*ANT_CSR_CNT_COUNT_W+:ANT_CSR_CNT_COUNT_W] ==
          (count_q[i*ANT_CSR_CNT_COUNT_W+:ANT_CSR_CNT_COUNT_W] == {ANT_CSR_CNT_COUNT_W{1'b1}} ?
          count_q[i*ANT_CSR_CNT_COUNT_W+:ANT_CSR_CNT_COUNT_W] :
          count_q[i*ANT_CSR_CNT_COUNT_W+:ANT_CSR_CNT_COUNT_W] + 1'b1));

      a_count_hold :
      assert property (@(posedge clk) disable iff (!rst_n)
          rst_n_q && !clear_mask_q[i] && !event_q[i] |->
          ev_count[i*ANT_CSR_CNT_COUNT_W+:ANT_CSR_CNT_COUNT_W] ==
          count_q[i*ANT_CSR_CNT_COUNT_W+:ANT_CSR_CNT_COUNT_W]);
    end
  endgenerate

  // verilog_format: on

endmodule

bind ant_csr ant_csr_checker u_csr_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .psel           (psel),
    .penable        (penable),
    .pwrite         (pwrite),
    .paddr          (paddr),
    .pwdata         (pwdata),
    .prdata         (prdata),
    .pready         (pready),
    .pslverr        (pslverr),
    .ing_fs_valid   (ing_fs_valid),
    .ing_fs_parity  (ing_fs_parity),
    .top_ev         (top_ev),
    .csr_cfg_next   (csr_cfg_next),
    .csr_cfg_bank0  (csr_cfg_bank0),
    .csr_cfg_bank1  (csr_cfg_bank1),
    .csr_tbl_we     (csr_tbl_we),
    .csr_map_we     (csr_map_we),
    .csr_map_count  (csr_map_count),
    .irq            (irq),
    .cfg_work       (u_config.cfg_work_q),
    .commit_pending (commit_pending),
    .restart_pending(restart_pending),
    .last_parity    (last_parity),
    .irq_enable     (irq_enable_q),
    .irq_status     (ev_irq_status),
    .ev_count       (ev_count),
    .tbl_sel        (tbl_sel_q)
);
