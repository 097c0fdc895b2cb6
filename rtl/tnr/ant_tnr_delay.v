// Plain register delay line for datapath values that ride along the pixel pipeline.
module ant_tnr_delay #(
    parameter integer WIDTH  = 20,
    parameter integer STAGES = 1
) (
    clk,
    delay_in,
    delay_out
);

  input wire clk;
  input wire [WIDTH-1:0] delay_in;
  output wire [WIDTH-1:0] delay_out;

  reg [WIDTH-1:0] delay_q[0:STAGES-1];

  integer stage;

  always @(posedge clk) begin
    delay_q[0] <= delay_in;
    for (stage = 1; stage < STAGES; stage = stage + 1) begin
      delay_q[stage] <= delay_q[stage-1];
    end
  end

  assign delay_out = delay_q[STAGES-1];

endmodule
