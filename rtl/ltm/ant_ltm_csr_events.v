// Event counters and interrupt status of the tone mapper register block.
module ant_ltm_csr_events (
    clk,
    rst_n,
    ev_pulse,
    ev_cnt_clear,
    ev_irq_clear,
    ev_count,
    ev_irq_status
);

  /* verilator lint_off UNUSEDPARAM */
  `include "ant_ltm_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire [LTM_EV_N-1:0] ev_pulse;
  input wire ev_cnt_clear;
  input wire [LTM_EV_N-1:0] ev_irq_clear;
  output wire [LTM_EV_N*LTM_CNT_REG_W-1:0] ev_count;
  output wire [LTM_EV_N-1:0] ev_irq_status;

  // SATURATING COUNTERS
  // Event 0 has no counter. A clear wins over an event in the same cycle.
  assign ev_count[0+:LTM_CNT_REG_W] = {LTM_CNT_REG_W{1'b0}};

  genvar event_index;
  generate
    for (event_index = 1; event_index < LTM_EV_N; event_index = event_index + 1) begin : g_counter
      reg [LTM_CNT_REG_W-1:0] count_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          count_q <= {LTM_CNT_REG_W{1'b0}};
        end else if (ev_cnt_clear) begin
          count_q <= {LTM_CNT_REG_W{1'b0}};
        end else if (ev_pulse[event_index] && (count_q != {LTM_CNT_REG_W{1'b1}})) begin
          count_q <= count_q + 1'b1;
        end
      end

      assign ev_count[event_index*LTM_CNT_REG_W+:LTM_CNT_REG_W] = count_q;
    end
  endgenerate

  // INTERRUPT STATUS
  reg [LTM_EV_N-1:0] status_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      status_q <= {LTM_EV_N{1'b0}};
    end else begin
      status_q <= (status_q & ~ev_irq_clear) | ev_pulse;
    end
  end

  assign ev_irq_status = status_q;

endmodule
