// ant_ltm_map for proofs: under the credit rule the output FIFO never overflows.
module ant_ltm_map_fifo_formal (
    input logic clk,
    input logic rst_n,
    input logic ltm_in_valid,
    input logic m_axis_tready
);

  /* verilator lint_off UNUSEDPARAM */
  `include "ant_ltm_defs.vh"
  `include "ant_ltm_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // A small FIFO and a short upstream delay keep the state space small. The bound does not
  // depend on either, since the credit counts every beat from its start.
  localparam int Depth = 6;
  localparam int Upstream = 2;  // ltm_in_valid to ltm_slice_valid
  localparam int MapLatency = 13;
  localparam int CountW = $clog2(Depth + 1);

  logic ltm_map_credit;
  logic m_axis_tvalid;
  logic [Upstream-1:0] upstream_q;

  ant_ltm_map #(
      .FIFO_DEPTH(Depth)
  ) dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .ltm_csr_bank0     ('0),
      .ltm_csr_bank1     ('0),
      .ltm_csr_curve     ('0),
      .ltm_in_valid      (ltm_in_valid),
      .ltm_slice_valid   (upstream_q[Upstream-1]),
      .ltm_slice_sb      ('0),
      .ltm_slice_l       ('0),
      .ltm_slice_lp      ('0),
      .ltm_slice_b       ('0),
      .ltm_map_credit    (ltm_map_credit),
      .ltm_map_frame_done(),
      .m_axis_tvalid     (m_axis_tvalid),
      .m_axis_tready     (m_axis_tready),
      .m_axis_tdata      (),
      .m_axis_tuser      (),
      .m_axis_tlast      ()
  );

  // ENVIRONMENT
  // Reset is asserted in the first cycle, the upstream is a fixed delay without stalls and a
  // beat starts only in a cycle with credit.
  logic init_q = 1'b1;

  always_ff @(posedge clk) init_q <= 1'b0;

  always_comb if (init_q) assume (!rst_n);

  always_comb if (ltm_in_valid) assume (ltm_map_credit);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) upstream_q <= '0;
    else upstream_q <= {upstream_q[Upstream-2:0], ltm_in_valid};
  end

  // BEATS IN FLIGHT
  // Counted from the start to the push the design makes MapLatency cycles after the slice beat.
  logic [Upstream+MapLatency-1:0] flight_line_q;
  logic [CountW:0] flight_q;
  wire push = dut.map_push;
  wire push_ready = dut.u_fifo.fifo_in_ready;
  wire pop = m_axis_tvalid && m_axis_tready;
  wire [CountW-1:0] count = dut.map_fifo_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flight_line_q <= '0;
      flight_q <= '0;
    end else begin
      flight_line_q <= {flight_line_q[Upstream+MapLatency-2:0], ltm_in_valid};
      flight_q <= flight_q + (CountW + 1)'(ltm_in_valid) - (CountW + 1)'(push);
    end
  end

  logic [CountW:0] flight_sum;

  always_comb begin
    flight_sum = '0;
    for (int i = 0; i < Upstream + MapLatency - 1; i++) begin
      flight_sum = flight_sum + (CountW + 1)'(flight_line_q[i]);
    end
    flight_sum = flight_sum + (CountW + 1)'(push);
  end

  // PROPERTIES
  // The bound and the overflow check are the goal, the others make it inductive.
  always_comb begin
    if (rst_n && !init_q) begin
      a_no_overflow : assert (!push || push_ready || pop);
      a_credit_bound : assert (8'(count) + 8'(flight_q) <= 8'(Depth));
      a_push_at_latency : assert (push == flight_line_q[Upstream+MapLatency-1]);
      a_flight_sum : assert (flight_q == flight_sum);
      a_occupancy : assert (8'(dut.map_occ_q) == 8'(count) + 8'(flight_q));
      a_credit : assert (!dut.map_credit_q || dut.map_occ_q < (CountW + 1)'(Depth));
      a_upstream : assert (upstream_q == flight_line_q[Upstream-1:0]);
    end
  end

  for (genvar stage = 1; stage <= MapLatency; stage++) begin : g_stage
    always_comb begin
      if (rst_n && !init_q) begin
        a_stage_valid : assert (dut.map_valid_d[stage] == flight_line_q[Upstream+stage-1]);
      end
    end
  end

`ifdef LTM_MAP_FIFO_COVER
  always_comb begin
    if (rst_n && !init_q) begin
      c_fifo_full : cover (count == CountW'(Depth) && !m_axis_tready);
      c_full_then_push : cover (count == CountW'(Depth - 1) && push && !pop);
    end
  end
`endif

endmodule
