// Grid build: swap and validity at each frame start, and the parameters of the build.
module ant_ltm_grid_frame (
    clk,
    rst_n,
    ltm_csr_cfg_bank0,
    ltm_csr_cfg_bank1,
    frame_sof,
    frame_par,
    frame_eof,
    frame_eof_fault,
    frame_extra,
    frame_splat_short,
    frame_build_done,
    frame_started,
    frame_active_next,
    frame_valid,
    frame_drop,
    frame_nx,
    frame_ny,
    frame_rate,
    frame_smooth,
    frame_lfloor,
    frame_bw_sel
);

  /* verilator lint_off UNUSEDPARAM */
  // The shared include files define many names this unit does not use.
  `include "ant_ltm_defs.vh"
  `include "ant_ltm_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer KeyW = LTM_GRID_KEY_W;
  localparam [LTM_RATE_W-1:0] RateOff = 9'd256;

  input wire clk;
  input wire rst_n;
  input wire [LTM_CFG_W-1:0] ltm_csr_cfg_bank0;
  input wire [LTM_CFG_W-1:0] ltm_csr_cfg_bank1;
  input wire frame_sof;
  input wire frame_par;
  input wire frame_eof;
  input wire frame_eof_fault;
  input wire frame_extra;
  input wire frame_splat_short;  // the splat broke the row order of the build
  input wire frame_build_done;  // last vertex of the build written
  output wire frame_started;
  output wire frame_active_next;  // active grid from the next cycle on
  output wire frame_valid;
  output wire frame_drop;
  output wire [LTM_GX_W:0] frame_nx;
  output wire [LTM_GY_W:0] frame_ny;
  output wire [LTM_RATE_W-1:0] frame_rate;
  output wire frame_smooth;
  output wire [LTM_LOG_W-1:0] frame_lfloor;
  output wire [LTM_BW_SEL_W-1:0] frame_bw_sel;

  // NEW FRAME PARAMETERS
  // The builder reads W, H, S, Lfloor, Bw and RATE, and a legal frame has at most 64 vertices
  // on either axis.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [LTM_CFG_W-1:0] cfg;
  wire [LTM_X_W-1:0] width;
  wire [LTM_Y_W-1:0] height;
  wire [LTM_S_SEL_W-1:0] s_sel;
  wire [LTM_LOG_W-1:0] lfloor;
  wire [LTM_BW_SEL_W-1:0] bw_sel;
  wire [LTM_RATE_W-1:0] rate_field;
  wire [LTM_RATE_W-1:0] rate;
  wire [KeyW-1:0] key;
  wire [LTM_X_W-1:0] vertices_x;
  wire [LTM_Y_W-1:0] vertices_y;
  /* verilator lint_on UNUSEDSIGNAL */

  assign cfg = frame_par ? ltm_csr_cfg_bank1 : ltm_csr_cfg_bank0;
  assign width = cfg[LTM_CFG_W_LSB+:LTM_X_W];
  assign height = cfg[LTM_CFG_H_LSB+:LTM_Y_W];
  assign s_sel = cfg[LTM_CFG_S_LSB+:LTM_S_SEL_W];
  assign lfloor = cfg[LTM_CFG_LFLOOR_LSB+:LTM_LOG_W];
  assign bw_sel = cfg[LTM_CFG_BW_LSB+:LTM_BW_SEL_W];
  assign rate_field = cfg[LTM_CFG_RATE_LSB+:LTM_RATE_W];
  assign rate = (rate_field > RateOff) ? RateOff : rate_field;
  assign key = {width, height, s_sel, lfloor, bw_sel};
  assign vertices_x = ((width - 1'b1) >> (5 + s_sel)) + 12'd2;
  assign vertices_y = ((height - 1'b1) >> (5 + s_sel)) + 12'd2;

  // GRID STATE
  reg started_q;
  reg active_q;
  reg valid_q;
  reg drop_q;
  reg [KeyW-1:0] key_q[0:1];
  reg [1:0] complete_q;
  reg [1:0] fault_q;

  wire build;
  wire build_fault;
  wire take_build;
  wire keep_active;
  wire next_active;

  assign build = !active_q;
  assign build_fault = fault_q[build] || frame_extra || (frame_eof && frame_eof_fault) ||
      frame_splat_short;
  assign take_build = started_q && complete_q[build] && !build_fault && (key_q[build] == key);
  assign keep_active = valid_q && (key_q[active_q] == key);
  assign next_active = take_build ? build : active_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started_q <= 1'b0;
      active_q <= 1'b0;
      valid_q <= 1'b0;
      drop_q <= 1'b0;
      key_q[0] <= {KeyW{1'b0}};
      key_q[1] <= {KeyW{1'b0}};
      complete_q <= 2'b00;
      fault_q <= 2'b00;
    end else begin
      drop_q <= frame_sof && started_q && build_fault;
      if (frame_sof) begin
        // The grid that is not active after the decision builds this frame.
        started_q <= 1'b1;
        active_q <= next_active;
        valid_q <= take_build || keep_active;
        key_q[!next_active] <= key;
        complete_q[!next_active] <= 1'b0;
        fault_q[!next_active] <= 1'b0;
      end else begin
        if (build_fault) begin
          fault_q[build] <= 1'b1;
        end
        if (frame_build_done) begin
          complete_q[build] <= 1'b1;
        end
      end
    end
  end

  // BUILD PARAMETERS
  reg [LTM_GX_W:0] nx_q;
  reg [LTM_GY_W:0] ny_q;
  reg [LTM_RATE_W-1:0] rate_q;
  reg smooth_q;
  reg [LTM_LOG_W-1:0] lfloor_q;
  reg [LTM_BW_SEL_W-1:0] bw_sel_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nx_q <= {(LTM_GX_W + 1) {1'b0}};
      ny_q <= {(LTM_GY_W + 1) {1'b0}};
      rate_q <= RateOff;
      smooth_q <= 1'b0;
      lfloor_q <= {LTM_LOG_W{1'b0}};
      bw_sel_q <= {LTM_BW_SEL_W{1'b0}};
    end else if (frame_sof) begin
      nx_q <= vertices_x[LTM_GX_W:0];
      ny_q <= vertices_y[LTM_GY_W:0];
      rate_q <= rate;
      smooth_q <= (take_build || keep_active) && (rate != RateOff);
      lfloor_q <= lfloor;
      bw_sel_q <= bw_sel;
    end
  end

  assign frame_started = started_q;
  assign frame_active_next = frame_sof ? next_active : active_q;
  assign frame_valid = valid_q;
  assign frame_drop = drop_q;
  assign frame_nx = nx_q;
  assign frame_ny = ny_q;
  assign frame_rate = rate_q;
  assign frame_smooth = smooth_q;
  assign frame_lfloor = lfloor_q;
  assign frame_bw_sel = bw_sel_q;

endmodule
