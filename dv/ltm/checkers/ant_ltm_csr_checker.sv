// Bound assertions for ant_ltm_csr: APB protocol, refused commits, counters and interrupt.
module ant_ltm_csr_checker (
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
    irq,
    work_cfg,
    work_en,
    next_cfg,
    next_en,
    commit_pending,
    ev_count,
    ev_irq_status,
    irq_enable
);

  `include "ant_ltm_defs.vh"
  `include "ant_ltm_regs.vh"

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
  input logic ltm_in_open;
  input logic irq;
  input logic [LTM_CFG_W-1:0] work_cfg;
  input logic work_en;
  input logic [LTM_CFG_W-1:0] next_cfg;
  input logic next_en;
  input logic commit_pending;
  input logic [LTM_EV_N*LTM_CNT_REG_W-1:0] ev_count;
  input logic [LTM_EV_N-1:0] ev_irq_status;
  input logic [LTM_EV_N-1:0] irq_enable;

  // BUS TERMS
  logic access;
  logic done;
  logic write_done;
  logic command_write;
  logic refused_commit;
  logic read_only_write;

  assign access = psel && penable;
  assign done = access && pready;
  assign write_done = done && pwrite;
  assign command_write = write_done && {paddr[11:2], 2'b00} == LTM_REG_COMMAND;
  assign refused_commit = command_write && pwdata[LTM_CMD_COMMIT] && pslverr;
  assign read_only_write = write_done && ({paddr[11:2], 2'b00} == LTM_REG_ID ||
      {paddr[11:2], 2'b00} == LTM_REG_STATUS ||
      (paddr[11:2] > LTM_REG_CNT_BASE[11:2] && paddr[11:2] < LTM_REG_CNT_BASE[11:2] + LTM_EV_N));

  logic past_valid = 1'b0;
  logic rst_n_q;

  always_ff @(posedge clk) begin
    past_valid <= 1'b1;
    rst_n_q <= rst_n;
  end

  // ARMING
  // Nothing is checked before the first reset, so the random power-on state raises no failure.
  logic armed_q = 1'b0;

  always_ff @(posedge clk) begin
    if (!rst_n) armed_q <= 1'b1;
  end

  // The formatter splits the arguments of sampled-value functions one per line, so the
  // properties below keep a hand layout.
  // verilog_format: off

  // APB PROTOCOL
  // pready is a flop with an asynchronous reset, so it is checked once the reset has lasted one
  // edge, whatever its power-on value.
  a_pready_low_in_reset :
  assert property (@(posedge clk) past_valid && !rst_n && !rst_n_q |-> !pready);

  a_pready_low_after_reset :
  assert property (@(posedge clk) past_valid && rst_n && !rst_n_q |-> !pready);

  a_zero_wait :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_q) rst_n_q |-> pready);

  a_error_only_in_access :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_q) pslverr |-> done);

  a_rdata_only_in_read :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_q) !(done && !pwrite) |-> prdata == '0);

  a_error_read_zero :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_q) pslverr |-> prdata == '0);

  a_read_only_refused :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_q) read_only_write |-> pslverr);

  // REFUSED COMMIT
  a_refused_commit_keeps_sets :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_q)
      refused_commit |=> $stable(work_cfg) && $stable(work_en) && $stable(next_cfg) &&
      $stable(next_en));

  a_refused_commit_keeps_pending :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_q)
      refused_commit && !ltm_in_open |=> $stable(commit_pending));

  a_commit_sets_pending :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_q)
      command_write && pwdata[LTM_CMD_COMMIT] && !pslverr |=> commit_pending &&
      next_cfg == $past(work_cfg) && next_en == $past(work_en));

  // INTERRUPT
  a_irq_level :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_q)
      irq == |(ev_irq_status & irq_enable));

  // verilog_format: on

  // COUNTERS
  // A counter only steps up by one and stays at its maximum, unless an accepted CLEAR_COUNTERS
  // zeroes it. A refused commit never clears. Previous-cycle copies are kept in flops, because
  // the simulator returned stale $past values for nets declared inside a generate loop.
  logic clear_done;
  logic clear_done_q;
  logic [LTM_EV_N*LTM_CNT_REG_W-1:0] ev_count_q;

  assign clear_done = command_write && pwdata[LTM_CMD_CLEAR_COUNTERS] && !pslverr;

  always_ff @(posedge clk) begin
    clear_done_q <= clear_done;
    ev_count_q   <= ev_count;
  end

  genvar i;
  generate
    for (i = 1; i < LTM_EV_N; i = i + 1) begin : g_counter
      logic [LTM_CNT_REG_W-1:0] count;
      logic [LTM_CNT_REG_W-1:0] count_before;

      assign count = ev_count[i*LTM_CNT_REG_W+:LTM_CNT_REG_W];
      assign count_before = ev_count_q[i*LTM_CNT_REG_W+:LTM_CNT_REG_W];

      // verilog_format: off
      a_count_saturates :
      assert property (@(posedge clk) disable iff (!rst_n || !armed_q)
          rst_n_q && !clear_done_q && count_before == {LTM_CNT_REG_W{1'b1}} |->
          count == {LTM_CNT_REG_W{1'b1}});

      a_count_steps :
      assert property (@(posedge clk) disable iff (!rst_n || !armed_q)
          rst_n_q && !clear_done_q |-> count == count_before || count == count_before + 1'b1);

      a_count_clears :
      assert property (@(posedge clk) disable iff (!rst_n || !armed_q)
          rst_n_q && clear_done_q |-> count == '0);
      // verilog_format: on
    end
  endgenerate

endmodule

bind ant_ltm_csr ant_ltm_csr_checker u_csr_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .psel          (psel),
    .penable       (penable),
    .pwrite        (pwrite),
    .paddr         (paddr),
    .pwdata        (pwdata),
    .prdata        (prdata),
    .pready        (pready),
    .pslverr       (pslverr),
    .ltm_in_open   (ltm_in_open),
    .irq           (irq),
    .work_cfg      (work_cfg_q),
    .work_en       (work_en_q),
    .next_cfg      (next_cfg_q),
    .next_en       (next_en_q),
    .commit_pending(commit_pending_q),
    .ev_count      (ev_count),
    .ev_irq_status (ev_irq_status),
    .irq_enable    (irq_enable_q)
);
