// Grid builder: blur, normalization and smoothing of the splat rows into two grids.
module ant_ltm_grid (
    clk,
    rst_n,
    ltm_csr_cfg_bank0,
    ltm_csr_cfg_bank1,
    ltm_splat_row_done,
    ltm_splat_row,
    ltm_splat_slot,
    ltm_splat_par,
    ltm_splat_frame_done,
    ltm_grid_rd_en,
    ltm_grid_rd_col,
    ltm_grid_rd_slots,
    ltm_splat_rd_data,
    ltm_grid_slot_free,
    ltm_grid_free_slot,
    ltm_in_extra,
    ltm_slice_sof,
    ltm_slice_par,
    ltm_slice_eof,
    ltm_slice_fault,
    ltm_slice_rd_en,
    ltm_slice_rd_col,
    ltm_slice_rd_row,
    ltm_grid_rd_upper,
    ltm_grid_rd_lower,
    ltm_grid_valid,
    ltm_grid_drop
);

  /* verilator lint_off UNUSEDPARAM */
  // The shared include files define many names this unit does not use.
  `include "ant_ltm_defs.vh"
  `include "ant_ltm_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Cycles from ltm_grid_rd_en to ltm_splat_rd_data.
  parameter integer SPLAT_RD_LAT = 1;

  localparam integer Rows = LTM_GRID_SPLAT_ROWS;
  localparam integer SplatWordW = LTM_BINS * LTM_ACC_W;
  localparam integer WordW = LTM_GRID_WORD_W;
  localparam integer BlurLat = 4;
  localparam integer DivLat = 9;
  localparam integer VertexLat = SPLAT_RD_LAT + BlurLat + DivLat;  // step register to quotient
  localparam integer PrevLat = VertexLat - 1;  // smoothing read data to quotient
  localparam integer SlotW = LTM_SLOT_W;
  localparam integer ProdW = LTM_LOG_W + LTM_RATE_W + 2;
  localparam integer AccW = LTM_LOG_W + LTM_LOG_FRAC + 3;

  input wire clk;
  input wire rst_n;

  // SHADOW BANKS
  input wire [LTM_CFG_W-1:0] ltm_csr_cfg_bank0;
  input wire [LTM_CFG_W-1:0] ltm_csr_cfg_bank1;

  // SPLAT ROWS
  // Rows 0 to ny - 1 of every frame are reported in order, each with the slot that holds it.
  input wire ltm_splat_row_done;
  input wire [LTM_GY_W-1:0] ltm_splat_row;
  input wire [SlotW-1:0] ltm_splat_slot;
  input wire ltm_splat_par;
  input wire ltm_splat_frame_done;

  // SPLAT READS
  // One vertex column of the three slots of rows j - 1, j and j + 1 (slot fields in that
  // order from bit 0) per request. The data follows SPLAT_RD_LAT cycles later, row j - 1 in
  // the low word, bin b of a word in bits [b * LTM_ACC_W +: LTM_ACC_W] with the count above the
  // sum. A slot field of a row outside the grid is a don't care.
  output wire ltm_grid_rd_en;
  output wire [LTM_GX_W-1:0] ltm_grid_rd_col;
  output wire [Rows*SlotW-1:0] ltm_grid_rd_slots;
  input wire [Rows*SplatWordW-1:0] ltm_splat_rd_data;

  // SLOT RELEASE
  // One pulse per reported row, after the last read of that row has returned.
  output wire ltm_grid_slot_free;
  output wire [SlotW-1:0] ltm_grid_free_slot;

  // FRAME MARKERS
  // ltm_slice_par is valid with ltm_slice_sof and ltm_slice_fault with ltm_slice_eof.
  input wire ltm_in_extra;
  input wire ltm_slice_sof;
  input wire ltm_slice_par;
  input wire ltm_slice_eof;
  input wire ltm_slice_fault;

  // SLICER READS
  // A read in cycle T returns rows row and row + 1 of the active grid at column col in cycle
  // T + LTM_GRID_RD_LAT (2). Reads from the cycle of ltm_slice_sof on see the grid decided by
  // that marker. Slicer reads always win, and the builder waits.
  input wire ltm_slice_rd_en;
  input wire [LTM_GX_W-1:0] ltm_slice_rd_col;
  input wire [LTM_GY_W-1:0] ltm_slice_rd_row;
  output wire [WordW-1:0] ltm_grid_rd_upper;
  output wire [WordW-1:0] ltm_grid_rd_lower;

  // STATUS
  // ltm_grid_valid holds the decision of the latest ltm_slice_sof from the next cycle on, and
  // ltm_grid_drop pulses once in that cycle when the previous frame's grid is discarded.
  output wire ltm_grid_valid;
  output wire ltm_grid_drop;

  // FRAME CONTROL
  wire frame_started;
  wire frame_active_next;
  wire frame_valid;
  wire frame_drop;
  wire [LTM_GX_W:0] frame_nx;
  wire [LTM_GY_W:0] frame_ny;
  wire [LTM_RATE_W-1:0] frame_rate;
  wire frame_smooth;
  wire [LTM_LOG_W-1:0] frame_lfloor;
  wire [LTM_BW_SEL_W-1:0] frame_bw_sel;
  wire splat_short;  // the splat broke the row order of the build
  wire build_done;

  ant_ltm_grid_frame u_frame (
      .clk              (clk),
      .rst_n            (rst_n),
      .ltm_csr_cfg_bank0(ltm_csr_cfg_bank0),
      .ltm_csr_cfg_bank1(ltm_csr_cfg_bank1),
      .frame_sof        (ltm_slice_sof),
      .frame_par        (ltm_slice_par),
      .frame_eof        (ltm_slice_eof),
      .frame_eof_fault  (ltm_slice_fault),
      .frame_extra      (ltm_in_extra),
      .frame_splat_short(splat_short),
      .frame_build_done (build_done),
      .frame_started    (frame_started),
      .frame_active_next(frame_active_next),
      .frame_valid      (frame_valid),
      .frame_drop       (frame_drop),
      .frame_nx         (frame_nx),
      .frame_ny         (frame_ny),
      .frame_rate       (frame_rate),
      .frame_smooth     (frame_smooth),
      .frame_lfloor     (frame_lfloor),
      .frame_bw_sel     (frame_bw_sel)
  );

  assign ltm_grid_valid = frame_valid;
  assign ltm_grid_drop  = frame_drop;

  // ROW REPORTS
  // A report out of order or of another frame, or a frame end before the last row, leaves a
  // grid that must never be applied, so it counts as a fault of the build.
  reg [LTM_GY_W:0] reported_q;
  reg [SlotW-1:0] slot_of_row_q[0:3];
  reg build_par_q;
  wire [LTM_GY_W:0] reported_next;

  // The splat reports the frame's end together with its last row.
  assign reported_next = reported_q + {{LTM_GY_W{1'b0}}, ltm_splat_row_done};
  assign splat_short = (ltm_splat_frame_done && (reported_next != frame_ny)) ||
      (ltm_splat_row_done && ((ltm_splat_par != build_par_q) ||
      ({1'b0, ltm_splat_row} != reported_q)));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      build_par_q <= 1'b0;
    end else if (ltm_slice_sof) begin
      build_par_q <= ltm_slice_par;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reported_q <= {(LTM_GY_W + 1) {1'b0}};
    end else if (ltm_slice_sof) begin
      reported_q <= {(LTM_GY_W + 1) {1'b0}};
    end else if (ltm_splat_row_done) begin
      reported_q <= reported_q + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (ltm_splat_row_done) begin
      slot_of_row_q[ltm_splat_row[1:0]] <= ltm_splat_slot;
    end
  end

  // STEP SCHEDULE
  // Row j is finalized once row j + 1 is reported, the last row once it is reported itself.
  // Each row takes nx + 1 steps: columns 0 to nx - 1 are read, and step k completes vertex
  // k - 1, so the last step reads nothing.
  reg [LTM_GY_W:0] row_q;
  reg [LTM_GX_W:0] col_q;

  wire row_ready;
  wire step_vertex;
  wire step_stall;
  wire step;
  wire step_dummy;
  wire [1:0] row_up;
  wire [1:0] row_down;

  assign row_ready = frame_started && (row_q < frame_ny) &&
      ((reported_q >= row_q + 7'd2) || (reported_q == frame_ny));
  assign step_vertex = (col_q != {(LTM_GX_W + 1) {1'b0}});
  assign step_stall = frame_smooth && step_vertex && ltm_slice_rd_en;
  assign step = row_ready && !step_stall;
  assign step_dummy = (col_q == frame_nx);
  assign row_up = row_q[1:0] - 1'b1;
  assign row_down = row_q[1:0] + 1'b1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_q <= {(LTM_GY_W + 1) {1'b0}};
      col_q <= {(LTM_GX_W + 1) {1'b0}};
    end else if (ltm_slice_sof) begin
      row_q <= {(LTM_GY_W + 1) {1'b0}};
      col_q <= {(LTM_GX_W + 1) {1'b0}};
    end else if (step) begin
      if (step_dummy) begin
        row_q <= row_q + 1'b1;
        col_q <= {(LTM_GX_W + 1) {1'b0}};
      end else begin
        col_q <= col_q + 1'b1;
      end
    end
  end

  // STEP REGISTER
  reg rd_en_q;
  reg [LTM_GX_W-1:0] rd_col_q;
  reg [Rows*SlotW-1:0] rd_slots_q;
  reg step_valid_q;
  reg step_vertex_q;
  reg step_left_edge_q;
  reg step_has_up_q;
  reg step_has_down_q;
  reg step_dummy_q;
  reg [LTM_GY_W-1:0] step_row_q;
  reg [LTM_GX_W-1:0] step_vcol_q;
  reg step_last_q;
  reg step_free_up_q;  // frees row j - 1 once the last column of row j is read
  reg step_free_self_q;  // frees the last row after its own last column
  reg [SlotW-1:0] step_slot_up_q;
  reg [SlotW-1:0] step_slot_self_q;

  wire last_row;
  wire [LTM_GX_W-1:0] col_low;
  wire [LTM_GX_W-1:0] vertex_col;
  wire prev_req;  // smoothing read of the vertex this step completes

  assign last_row = (row_q == frame_ny - 1'b1);
  assign col_low = col_q[LTM_GX_W-1:0];
  assign vertex_col = col_low - 1'b1;
  assign prev_req = step && step_vertex && frame_smooth;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_en_q <= 1'b0;
      step_valid_q <= 1'b0;
      step_free_up_q <= 1'b0;
      step_free_self_q <= 1'b0;
    end else begin
      rd_en_q <= step && !step_dummy;
      step_valid_q <= step;
      step_free_up_q <= step && (col_q == frame_nx - 1'b1) && (row_q != {(LTM_GY_W + 1) {1'b0}});
      step_free_self_q <= step && step_dummy && last_row;
    end
  end

  always @(posedge clk) begin
    rd_col_q <= col_low;
    rd_slots_q <= {slot_of_row_q[row_down], slot_of_row_q[row_q[1:0]], slot_of_row_q[row_up]};
    step_vertex_q <= step_vertex;
    step_left_edge_q <= (col_q == {{LTM_GX_W{1'b0}}, 1'b1});
    step_has_up_q <= (row_q != {(LTM_GY_W + 1) {1'b0}});
    step_has_down_q <= !last_row;
    step_dummy_q <= step_dummy;
    step_row_q <= row_q[LTM_GY_W-1:0];
    step_vcol_q <= vertex_col;
    step_last_q <= step_dummy && last_row;
    step_slot_up_q <= slot_of_row_q[row_up];
    step_slot_self_q <= slot_of_row_q[row_q[1:0]];
  end

  assign ltm_grid_rd_en = rd_en_q;
  assign ltm_grid_rd_col = rd_col_q;
  assign ltm_grid_rd_slots = rd_slots_q;

  // SPLAT READ LATENCY
  reg [SPLAT_RD_LAT-1:0] arrive_valid_q;
  reg [SPLAT_RD_LAT-1:0] arrive_free_up_q;
  reg [SPLAT_RD_LAT-1:0] arrive_free_self_q;
  reg arrive_left_edge_q[0:SPLAT_RD_LAT-1];
  reg arrive_has_up_q[0:SPLAT_RD_LAT-1];
  reg arrive_has_down_q[0:SPLAT_RD_LAT-1];
  reg arrive_dummy_q[0:SPLAT_RD_LAT-1];
  reg [SlotW-1:0] arrive_slot_up_q[0:SPLAT_RD_LAT-1];
  reg [SlotW-1:0] arrive_slot_self_q[0:SPLAT_RD_LAT-1];
  integer stage;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arrive_valid_q[0] <= 1'b0;
      arrive_free_up_q[0] <= 1'b0;
      arrive_free_self_q[0] <= 1'b0;
    end else begin
      arrive_valid_q[0] <= step_valid_q;
      arrive_free_up_q[0] <= step_free_up_q;
      arrive_free_self_q[0] <= step_free_self_q;
    end
  end

  genvar hop;
  generate
    for (hop = 1; hop < SPLAT_RD_LAT; hop = hop + 1) begin : g_arrive
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          arrive_valid_q[hop] <= 1'b0;
          arrive_free_up_q[hop] <= 1'b0;
          arrive_free_self_q[hop] <= 1'b0;
        end else begin
          arrive_valid_q[hop] <= arrive_valid_q[hop-1];
          arrive_free_up_q[hop] <= arrive_free_up_q[hop-1];
          arrive_free_self_q[hop] <= arrive_free_self_q[hop-1];
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    arrive_left_edge_q[0] <= step_left_edge_q;
    arrive_has_up_q[0] <= step_has_up_q;
    arrive_has_down_q[0] <= step_has_down_q;
    arrive_dummy_q[0] <= step_dummy_q;
    arrive_slot_up_q[0] <= step_slot_up_q;
    arrive_slot_self_q[0] <= step_slot_self_q;
    for (stage = 1; stage < SPLAT_RD_LAT; stage = stage + 1) begin
      arrive_left_edge_q[stage] <= arrive_left_edge_q[stage-1];
      arrive_has_up_q[stage] <= arrive_has_up_q[stage-1];
      arrive_has_down_q[stage] <= arrive_has_down_q[stage-1];
      arrive_dummy_q[stage] <= arrive_dummy_q[stage-1];
      arrive_slot_up_q[stage] <= arrive_slot_up_q[stage-1];
      arrive_slot_self_q[stage] <= arrive_slot_self_q[stage-1];
    end
  end

  // SLOT RELEASE
  // The last row frees its upper neighbour and then itself, on consecutive steps.
  reg free_q;
  reg [SlotW-1:0] free_slot_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_q <= 1'b0;
      free_slot_q <= {SlotW{1'b0}};
    end else begin
      free_q <= arrive_free_up_q[SPLAT_RD_LAT-1] || arrive_free_self_q[SPLAT_RD_LAT-1];
      if (arrive_free_up_q[SPLAT_RD_LAT-1]) begin
        free_slot_q <= arrive_slot_up_q[SPLAT_RD_LAT-1];
      end else if (arrive_free_self_q[SPLAT_RD_LAT-1]) begin
        free_slot_q <= arrive_slot_self_q[SPLAT_RD_LAT-1];
      end
    end
  end

  assign ltm_grid_slot_free = free_q;
  assign ltm_grid_free_slot = free_slot_q;

  // BLUR
  wire [LTM_BINS*LTM_BSUM_W-1:0] blur_sum;
  wire [LTM_BINS*LTM_BCNT_W-1:0] blur_cnt;

  ant_ltm_grid_blur u_blur (
      .clk              (clk),
      .rst_n            (rst_n),
      .blur_in_valid    (arrive_valid_q[SPLAT_RD_LAT-1]),
      .blur_in_left_edge(arrive_left_edge_q[SPLAT_RD_LAT-1]),
      .blur_in_has_up   (arrive_has_up_q[SPLAT_RD_LAT-1]),
      .blur_in_has_down (arrive_has_down_q[SPLAT_RD_LAT-1]),
      .blur_in_dummy    (arrive_dummy_q[SPLAT_RD_LAT-1]),
      .blur_in_data     (ltm_splat_rd_data),
      .blur_out_sum     (blur_sum),
      .blur_out_cnt     (blur_cnt)
  );

  // NORMALIZATION
  // An empty vertex falls back to Lfloor + b Bw, with Bw = 64 << BW in Q5.8.
  wire [LTM_BINS*LTM_LOG_W-1:0] quotient;

  genvar bin;
  generate
    for (bin = 0; bin < LTM_BINS; bin = bin + 1) begin : g_div
      localparam [LTM_LOG_W+1:0] BinIndex = bin;
      wire [LTM_LOG_W+1:0] position;
      wire [LTM_LOG_W-1:0] fallback;

      assign position = {2'b00, frame_lfloor} + (BinIndex << (6 + frame_bw_sel));
      assign fallback = (position > {2'b00, {LTM_LOG_W{1'b1}}}) ? {LTM_LOG_W{1'b1}} :
          position[LTM_LOG_W-1:0];

      ant_ltm_grid_div u_div (
          .clk         (clk),
          .div_sum     (blur_sum[bin*LTM_BSUM_W+:LTM_BSUM_W]),
          .div_cnt     (blur_cnt[bin*LTM_BCNT_W+:LTM_BCNT_W]),
          .div_fallback(fallback),
          .div_b       (quotient[bin*LTM_LOG_W+:LTM_LOG_W])
      );
    end
  endgenerate

  // VERTEX TAGS
  // Row, column and the last-vertex flag ride along from the step register to the quotient.
  reg [VertexLat-1:0] tag_valid_q;
  reg [LTM_GY_W-1:0] tag_row_q[0:VertexLat-1];
  reg [LTM_GX_W-1:0] tag_col_q[0:VertexLat-1];
  reg [VertexLat-1:0] tag_last_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_valid_q <= {VertexLat{1'b0}};
    end else begin
      tag_valid_q <= {tag_valid_q[VertexLat-2:0], step_valid_q && step_vertex_q};
    end
  end

  always @(posedge clk) begin
    tag_row_q[0]  <= step_row_q;
    tag_col_q[0]  <= step_vcol_q;
    tag_last_q[0] <= step_last_q;
    for (stage = 1; stage < VertexLat; stage = stage + 1) begin
      tag_row_q[stage]  <= tag_row_q[stage-1];
      tag_col_q[stage]  <= tag_col_q[stage-1];
      tag_last_q[stage] <= tag_last_q[stage-1];
    end
  end

  // SMOOTHING READ
  // The previous vertex is read with the step and travels beside the column to the quotient.
  wire [WordW-1:0] prev_word;
  wire [WordW-1:0] slice_upper;
  wire [WordW-1:0] slice_lower;
  reg [WordW-1:0] prev_q[0:PrevLat-1];

  always @(posedge clk) begin
    prev_q[0] <= prev_word;
    for (stage = 1; stage < PrevLat; stage = stage + 1) begin
      prev_q[stage] <= prev_q[stage-1];
    end
  end

  // SMOOTHING
  reg t1_valid_q;
  reg t2_valid_q;
  reg wr_en_q;
  reg t1_last_q;
  reg t2_last_q;
  reg wr_last_q;
  reg [LTM_GY_W-1:0] t1_row_q;
  reg [LTM_GY_W-1:0] t2_row_q;
  reg [LTM_GX_W-1:0] t1_col_q;
  reg [LTM_GX_W-1:0] t2_col_q;
  reg [WordW-1:0] t1_new_q;
  reg [WordW-1:0] t2_new_q;
  reg [WordW-1:0] t1_prev_q;
  reg [WordW-1:0] t2_prev_q;
  wire [WordW-1:0] wr_data;  // registered in the banks
  reg [LTM_BINS*(LTM_LOG_W+1)-1:0] t1_diff_q;
  reg [LTM_BINS*ProdW-1:0] t2_prod_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      t1_valid_q <= 1'b0;
      t2_valid_q <= 1'b0;
      wr_en_q <= 1'b0;
    end else begin
      t1_valid_q <= tag_valid_q[VertexLat-1];
      t2_valid_q <= t1_valid_q;
      wr_en_q <= t2_valid_q;
    end
  end

  always @(posedge clk) begin
    t1_last_q <= tag_last_q[VertexLat-1];
    t1_row_q  <= tag_row_q[VertexLat-1];
    t1_col_q  <= tag_col_q[VertexLat-1];
    t1_new_q  <= quotient;
    t1_prev_q <= prev_q[PrevLat-1];
    t2_last_q <= t1_last_q;
    t2_row_q  <= t1_row_q;
    t2_col_q  <= t1_col_q;
    t2_new_q  <= t1_new_q;
    t2_prev_q <= t1_prev_q;
    wr_last_q <= t2_last_q;
  end

  generate
    for (bin = 0; bin < LTM_BINS; bin = bin + 1) begin : g_smooth
      wire signed [LTM_LOG_W:0] diff;
      wire signed [ProdW-1:0] prod;
      // The sum lies in [0, 2^21), so only the result bits are kept.
      /* verilator lint_off UNUSEDSIGNAL */
      wire signed [AccW-1:0] acc;
      /* verilator lint_on UNUSEDSIGNAL */

      assign diff = t1_diff_q[bin*(LTM_LOG_W+1)+:LTM_LOG_W+1];
      assign prod = $signed({1'b0, frame_rate}) * diff;
      assign acc = $signed(
          {2'b00, t2_prev_q[bin*LTM_LOG_W+:LTM_LOG_W], 8'h80}
      ) + $signed(
          t2_prod_q[bin*ProdW+:ProdW]
      );

      always @(posedge clk) begin
        t1_diff_q[bin*(LTM_LOG_W+1)+:LTM_LOG_W+1] <= {1'b0, quotient[bin*LTM_LOG_W+:LTM_LOG_W]} -
            {1'b0, prev_q[PrevLat-1][bin*LTM_LOG_W+:LTM_LOG_W]};
        t2_prod_q[bin*ProdW+:ProdW] <= prod;
      end

      assign wr_data[bin*LTM_LOG_W+:LTM_LOG_W] = frame_smooth ?
          acc[LTM_LOG_FRAC+:LTM_LOG_W] : t2_new_q[bin*LTM_LOG_W+:LTM_LOG_W];
    end
  endgenerate

  assign build_done = wr_en_q && wr_last_q;

  // GRID MEMORY
  // Requests go to the memory one cycle before the RAM access, which registers them per bank.
  ant_ltm_grid_mem u_mem (
      .clk            (clk),
      .rst_n          (rst_n),
      .mem_active_next(frame_active_next),
      .mem_slice_en   (ltm_slice_rd_en),
      .mem_slice_col  (ltm_slice_rd_col),
      .mem_slice_row  (ltm_slice_rd_row),
      .mem_prev_en    (prev_req),
      .mem_prev_col   (vertex_col),
      .mem_prev_row   (row_q[LTM_GY_W-1:0]),
      .mem_wr_en      (t2_valid_q),
      .mem_wr_col     (t2_col_q),
      .mem_wr_row     (t2_row_q),
      .mem_wr_data    (wr_data),
      .mem_upper      (slice_upper),
      .mem_lower      (slice_lower),
      .mem_prev       (prev_word)
  );

  assign ltm_grid_rd_upper = slice_upper;
  assign ltm_grid_rd_lower = slice_lower;

endmodule
