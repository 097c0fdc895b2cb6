// Beat windows, defect correction of every pixel, and the output FIFO of ant_dpc.
module ant_dpc_pix (
    clk,
    rst_n,
    dpc_fc0,
    dpc_fc1,
    dpc_src_valid,
    dpc_src_top,
    dpc_src_mid,
    dpc_src_bottom,
    dpc_src_sb,
    dpc_src_rows,
    dpc_src_ready,
    dpc_mask_valid,
    dpc_mask_data,
    dpc_mask_ready,
    dpc_out_valid,
    dpc_out_data,
    dpc_out_sb,
    mrg_tri_ready,
    dpc_ev
);

  /* verilator lint_off UNUSEDPARAM */
  // The shared include files define many names this unit does not use.
  `include "ant_params.vh"
  `include "ant_sideband.vh"
  `include "ant_regs.vh"
  `include "ant_events.vh"
  `include "ant_dpc_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;

  // FRAME COPIES
  /* verilator lint_off UNUSEDSIGNAL */
  // The map fields of the copies are used by the walk only.
  input wire [ANT_DPC_FC_W-1:0] dpc_fc0;
  input wire [ANT_DPC_FC_W-1:0] dpc_fc1;
  /* verilator lint_on UNUSEDSIGNAL */

  // CONCEALED BEATS, THREE ROWS
  input wire dpc_src_valid;
  input wire [ANT_TRIPLE_W-1:0] dpc_src_top;
  input wire [ANT_TRIPLE_W-1:0] dpc_src_mid;
  input wire [ANT_TRIPLE_W-1:0] dpc_src_bottom;
  input wire [ANT_SB_W-1:0] dpc_src_sb;
  input wire [ANT_EXP_N*ANT_DPC_ROWS_W-1:0] dpc_src_rows;
  output wire dpc_src_ready;

  // MAP HITS
  input wire dpc_mask_valid;
  input wire [ANT_LANES-1:0] dpc_mask_data;
  output wire dpc_mask_ready;

  // TRIPLE STREAM OUT
  output wire dpc_out_valid;
  output wire [ANT_TRIPLE_W-1:0] dpc_out_data;
  output wire [ANT_SB_W-1:0] dpc_out_sb;
  input wire mrg_tri_ready;

  // EVENTS
  output reg [1:0] dpc_ev;

  localparam integer ROW_HALF = 2 * ANT_PIX_W;  // two columns beside a beat

  // CURRENT BEAT
  reg cur_valid_q;
  reg [ANT_TRIPLE_W-1:0] cur_row_q[0:2];
  reg [ANT_SB_W-1:0] cur_sb_q;
  reg [ANT_EXP_N*ANT_DPC_ROWS_W-1:0] cur_rows_q;
  reg [ANT_EXP_N*ROW_HALF-1:0] left_q[0:2];  // columns x-2 and x-1, per lane
  reg [ANT_DPC_OUT_CNT_W-1:0] credit_q;
  wire [ANT_TRIPLE_W-1:0] src_row[0:2];
  wire cur_eol;
  wire cur_sol;
  wire emit;
  wire load;

  assign src_row[0] = dpc_src_top;
  assign src_row[1] = dpc_src_mid;
  assign src_row[2] = dpc_src_bottom;
  assign cur_eol = cur_sb_q[ANT_SB_EOL];
  assign cur_sol = cur_sb_q[ANT_SB_SOL];

  // A beat leaves the window once the next beat of its line is in, or at
  // once if it ends the line.
  assign emit = cur_valid_q && (cur_eol || dpc_src_valid) && dpc_mask_valid
      && (credit_q < ANT_DPC_OUT_DEPTH[ANT_DPC_OUT_CNT_W-1:0]);
  assign load = dpc_src_valid && (!cur_valid_q || emit);
  assign dpc_src_ready = load;
  assign dpc_mask_ready = emit;

  integer r;
  integer l;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cur_valid_q <= 1'b0;
    end else if (load) begin
      cur_valid_q <= 1'b1;
    end else if (emit) begin
      cur_valid_q <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (load) begin
      for (r = 0; r < 3; r = r + 1) begin
        cur_row_q[r] <= src_row[r];
        for (l = 0; l < ANT_EXP_N; l = l + 1) begin
          left_q[r][l*ROW_HALF+:ROW_HALF] <= cur_row_q[r][l*ANT_IN_DATA_W+2*ANT_PIX_W+:ROW_HALF];
        end
      end
      cur_sb_q   <= dpc_src_sb;
      cur_rows_q <= dpc_src_rows;
    end
  end

  // WINDOW ASSEMBLY
  // Columns outside the line hold whatever the neighbouring line left there.
  // Their taps are the reflected copies of taps inside, so the rank unit
  // leaves them out.
  reg [ANT_EXP_N*ANT_DPC_ROW_BITS-1:0] win_build[0:2];

  always @(*) begin
    for (r = 0; r < 3; r = r + 1) begin
      for (l = 0; l < ANT_EXP_N; l = l + 1) begin
        win_build[r][l*ANT_DPC_ROW_BITS+:ROW_HALF] = left_q[r][l*ROW_HALF+:ROW_HALF];
        win_build[r][l*ANT_DPC_ROW_BITS+2*ANT_PIX_W+:ANT_IN_DATA_W] =
            cur_row_q[r][l*ANT_IN_DATA_W+:ANT_IN_DATA_W];
        win_build[r][l*ANT_DPC_ROW_BITS+6*ANT_PIX_W+:ROW_HALF] =
            src_row[r][l*ANT_IN_DATA_W+:ROW_HALF];
      end
    end
  end

  // FRAME FIELDS OF THE BEAT
  wire [ANT_DPC_FC_W-1:0] cur_fc;
  wire [ANT_CFG_EXPN_W-1:0] cur_expn;
  wire [ANT_EXP_N-1:0] cur_lanes;

  assign cur_fc = cur_sb_q[ANT_SB_PAR] ? dpc_fc1 : dpc_fc0;
  assign cur_expn = cur_fc[ANT_DPC_FC_EXPN_LSB+:ANT_CFG_EXPN_W];
  assign cur_lanes = (cur_expn == 2'd3) ? 3'b111 : (cur_expn == 2'd2) ? 3'b011 : 3'b001;

  // WINDOW STAGE
  reg win_valid_q;
  reg [ANT_EXP_N*ANT_DPC_ROW_BITS-1:0] win_row_q[0:2];
  reg [ANT_CFG_DPC_THR_W-1:0] win_thr_q;
  reg [ANT_EXP_N*ANT_DPC_ROWS_W-1:0] win_rows_q;
  reg win_sol_q;
  reg win_eol_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_valid_q <= 1'b0;
    end else begin
      win_valid_q <= emit;
    end
  end

  always @(posedge clk) begin
    if (emit) begin
      for (r = 0; r < 3; r = r + 1) begin
        win_row_q[r] <= win_build[r];
      end
      win_thr_q  <= cur_fc[ANT_DPC_FC_THR_LSB+:ANT_CFG_DPC_THR_W];
      win_rows_q <= cur_rows_q;
      win_sol_q  <= cur_sol;
      win_eol_q  <= cur_eol;
    end
  end

  // BEAT FLAGS ALONG THE PIPELINE
  // Index 0 is the window stage, index 5 lines up with the rank outputs.
  localparam integer FLAG_W = ANT_SB_W + ANT_LANES + 2 + ANT_EXP_N;
  reg [FLAG_W-1:0] flag_q[0:5];
  reg [5:1] valid_q;
  reg [ANT_CFG_DPC_THR_W-1:0] thr_q[1:3];
  integer s;

  always @(posedge clk) begin
    if (emit) begin
      flag_q[0] <= {
        cur_lanes, cur_fc[ANT_DPC_FC_DPCD], cur_fc[ANT_DPC_FC_DPCS], dpc_mask_data, cur_sb_q
      };
    end
    for (s = 1; s < 6; s = s + 1) begin
      flag_q[s] <= flag_q[s-1];
    end
    thr_q[1] <= win_thr_q;
    thr_q[2] <= thr_q[1];
    thr_q[3] <= thr_q[2];
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= 5'd0;
    end else begin
      valid_q <= {valid_q[4:1], win_valid_q};
    end
  end

  // RANK UNITS
  wire [ANT_TRIPLE_W-1:0] pix_s5;
  wire [ANT_PIX_W-1:0] median_s5[0:ANT_EXP_N-1][0:ANT_LANES-1];
  wire defect_s5[0:ANT_EXP_N-1][0:ANT_LANES-1];

  genvar lane;
  genvar pix;
  generate
    for (lane = 0; lane < ANT_EXP_N; lane = lane + 1) begin : g_lane
      wire [ANT_DPC_ROW_BITS-1:0] top;
      wire [ANT_DPC_ROW_BITS-1:0] mid;
      wire [ANT_DPC_ROW_BITS-1:0] bottom;

      assign top    = win_row_q[0][lane*ANT_DPC_ROW_BITS+:ANT_DPC_ROW_BITS];
      assign mid    = win_row_q[1][lane*ANT_DPC_ROW_BITS+:ANT_DPC_ROW_BITS];
      assign bottom = win_row_q[2][lane*ANT_DPC_ROW_BITS+:ANT_DPC_ROW_BITS];

      wire top_used;
      wire bottom_used;

      assign top_used = win_rows_q[lane*ANT_DPC_ROWS_W+ANT_DPC_ROWS_TOP];
      assign bottom_used = win_rows_q[lane*ANT_DPC_ROWS_W+ANT_DPC_ROWS_BOTTOM];

      for (pix = 0; pix < ANT_LANES; pix = pix + 1) begin : g_pix
        wire [ANT_DPC_NB*ANT_PIX_W-1:0] neighbours;
        wire [ANT_DPC_NB-1:0] used;
        wire left_used;
        wire right_used;

        // Columns x-2 < 0 and x+2 >= W reflect onto x+2 and x-2.
        assign left_used = !(win_sol_q && (pix < 2));
        assign right_used = !(win_eol_q && (pix >= ANT_LANES - 2));
        assign used = {
          bottom_used && right_used,
          bottom_used,
          bottom_used && left_used,
          right_used,
          left_used,
          top_used && right_used,
          top_used,
          top_used && left_used
        };

        assign neighbours = {
          bottom[(pix+4)*ANT_PIX_W+:ANT_PIX_W],
          bottom[(pix+2)*ANT_PIX_W+:ANT_PIX_W],
          bottom[pix*ANT_PIX_W+:ANT_PIX_W],
          mid[(pix+4)*ANT_PIX_W+:ANT_PIX_W],
          mid[pix*ANT_PIX_W+:ANT_PIX_W],
          top[(pix+4)*ANT_PIX_W+:ANT_PIX_W],
          top[(pix+2)*ANT_PIX_W+:ANT_PIX_W],
          top[pix*ANT_PIX_W+:ANT_PIX_W]
        };

        ant_dpc_rank u_rank (
            .clk          (clk),
            .dpc_nb       (neighbours),
            .dpc_nb_used  (used),
            .dpc_pix      (mid[(pix+2)*ANT_PIX_W+:ANT_PIX_W]),
            .dpc_thr_s3   (thr_q[3]),
            .dpc_pix_s5   (pix_s5[(lane*ANT_LANES+pix)*ANT_PIX_W+:ANT_PIX_W]),
            .dpc_median_s5(median_s5[lane][pix]),
            .dpc_defect_s5(defect_s5[lane][pix])
        );
      end
    end
  endgenerate

  // STAGE 6, SELECT
  wire [ANT_SB_W-1:0] sb_s5;
  wire [ANT_LANES-1:0] mask_s5;
  wire static_en_s5;
  wire dynamic_en_s5;
  wire [ANT_EXP_N-1:0] lanes_s5;
  reg [ANT_TRIPLE_W-1:0] corr_s5;
  reg static_s5;
  reg dynamic_s5;
  reg out_push_q;
  reg [ANT_DPC_OUT_W-1:0] out_word_q;
  reg use_static;
  reg use_dynamic;

  assign {lanes_s5, dynamic_en_s5, static_en_s5, mask_s5, sb_s5} = flag_q[5];

  always @(*) begin
    static_s5  = 1'b0;
    dynamic_s5 = 1'b0;
    for (l = 0; l < ANT_EXP_N; l = l + 1) begin
      for (r = 0; r < ANT_LANES; r = r + 1) begin
        use_static = lanes_s5[l] && static_en_s5 && mask_s5[r];
        use_dynamic = lanes_s5[l] && dynamic_en_s5 && defect_s5[l][r];
        corr_s5[(l*ANT_LANES+r)*ANT_PIX_W+:ANT_PIX_W] =
            (use_static || use_dynamic) ? median_s5[l][r]
            : pix_s5[(l*ANT_LANES+r)*ANT_PIX_W+:ANT_PIX_W];
        static_s5 = static_s5 || use_static;
        dynamic_s5 = dynamic_s5 || use_dynamic;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_push_q <= 1'b0;
    end else begin
      out_push_q <= valid_q[5];
    end
  end

  always @(posedge clk) begin
    out_word_q <= {dynamic_s5, static_s5, sb_s5, corr_s5};
  end

  // OUTPUT FIFO
  // The window holds a beat back unless the FIFO has room for it and every
  // beat ahead of it in the pipeline, so the FIFO never refuses a push.
  wire out_fire;
  wire [ANT_DPC_OUT_W-1:0] out_head;
  /* verilator lint_off UNUSEDSIGNAL */
  // Room is kept by the credit count instead.
  wire out_in_ready;
  wire [ANT_DPC_OUT_CNT_W-1:0] out_count;
  /* verilator lint_on UNUSEDSIGNAL */

  ant_fifo #(
      .WIDTH  (ANT_DPC_OUT_W),
      .DEPTH  (ANT_DPC_OUT_DEPTH),
      .COUNT_W(ANT_DPC_OUT_CNT_W)
  ) u_out_fifo (
      .clk           (clk),
      .rst_n         (rst_n),
      .fifo_in_valid (out_push_q),
      .fifo_in_ready (out_in_ready),
      .fifo_in_data  (out_word_q),
      .fifo_out_valid(dpc_out_valid),
      .fifo_out_ready(mrg_tri_ready),
      .fifo_out_data (out_head),
      .fifo_count    (out_count)
  );

  assign out_fire = dpc_out_valid && mrg_tri_ready;
  assign dpc_out_data = out_head[ANT_TRIPLE_W-1:0];
  assign dpc_out_sb = out_head[ANT_TRIPLE_W+:ANT_SB_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_q <= {ANT_DPC_OUT_CNT_W{1'b0}};
      dpc_ev   <= 2'b00;
    end else begin
      credit_q <= credit_q + {{(ANT_DPC_OUT_CNT_W - 1) {1'b0}}, emit}
          - {{(ANT_DPC_OUT_CNT_W - 1) {1'b0}}, out_fire};
      dpc_ev <= out_fire ? out_head[ANT_TRIPLE_W+ANT_SB_W+:2] : 2'b00;
    end
  end

endmodule
