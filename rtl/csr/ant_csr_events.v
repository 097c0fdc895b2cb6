// Event counters and interrupt status of the register block.
module ant_csr_events #(
    parameter integer EV_N  = 18,
    parameter integer CNT_W = 16
) (
    input  wire                  clk,
    input  wire                  rst_n,
    input  wire [      EV_N-1:0] ev_pulse,
    input  wire [      EV_N-1:0] ev_cnt_clear,
    input  wire [      EV_N-1:0] ev_irq_clear,
    output wire [EV_N*CNT_W-1:0] ev_count,
    output wire [      EV_N-1:0] ev_irq_status
);

  reg [CNT_W-1:0] ev_count_q  [0:EV_N-1];
  reg [ EV_N-1:0] ev_status_q;

  // SATURATING COUNTERS
  genvar i;
  generate
    for (i = 0; i < EV_N; i = i + 1) begin : g_counter
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          ev_count_q[i] <= {CNT_W{1'b0}};
        end else if (ev_cnt_clear[i]) begin
          // An increment in the clear cycle is kept, so the counter reads 1.
          ev_count_q[i] <= {{(CNT_W - 1) {1'b0}}, ev_pulse[i]};
        end else if (ev_pulse[i] && (ev_count_q[i] != {CNT_W{1'b1}})) begin
          ev_count_q[i] <= ev_count_q[i] + 1'b1;
        end
      end

      assign ev_count[i*CNT_W+:CNT_W] = ev_count_q[i];
    end
  endgenerate

  // INTERRUPT STATUS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ev_status_q <= {EV_N{1'b0}};
    end else begin
      ev_status_q <= (ev_status_q & ~ev_irq_clear) | ev_pulse;
    end
  end

  assign ev_irq_status = ev_status_q;

endmodule
