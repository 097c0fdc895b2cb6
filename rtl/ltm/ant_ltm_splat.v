// Splat unit: quad sums and counts per vertex and intensity bin, in vertex-row slots.
module ant_ltm_splat (
    clk,
    rst_n,
    ltm_csr_cfg_bank0,
    ltm_csr_cfg_bank1,
    ltm_guide_valid,
    ltm_guide_sb,
    ltm_guide_l,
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
    ltm_grid_free_slot
);

  /* verilator lint_off UNUSEDPARAM */
  // The shared include files define many names this unit does not use.
  `include "ant_ltm_defs.vh"
  `include "ant_ltm_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Row slots and the grid's side of them:
  // - ltm_splat_row_done is high for one cycle per vertex row, rows 0 to ny - 1 of each frame in
  //   order, once the row's last column is written. ltm_splat_row, _slot and _par are valid with
  //   it, and ltm_splat_frame_done is high together with the row_done of row ny - 1.
  // - Every row holds a slot from its first quad until ltm_grid_slot_free names it. Row ny - 1
  //   may have collected no quad; it then takes a cleared slot when the frame's last quad row
  //   ends and is reported one cycle after row ny - 2.
  // - ltm_grid_rd_en with ltm_grid_rd_col and three slot fields in cycle t gives the three words
  //   on ltm_splat_rd_data in cycle t + LTM_SPLAT_RD_LAT (1), field order kept. A word reads zero
  //   where its row collected no quad in that column, and where the field names a slot that holds
  //   no reported row, so a don't-care field is harmless.
  // - A row takes the lowest free slot at its first quad, so the grid must have freed row j - 1
  //   by the time row j + 3 starts, and every row of frame n before frame n + 1 starts.
  localparam integer Slots = LTM_SPLAT_SLOTS;
  localparam integer ReadRows = LTM_SPLAT_RD_ROWS;
  localparam integer TagW = 4 + LTM_GY_W + 1 + 2 * LTM_SLOT_W;  // see TAG FIELDS
  localparam integer OffW = LTM_LOG_W + 2;  // signed L - Lfloor + Bw/2
  localparam integer PosW = LTM_X_W + 1;
  localparam [LTM_Y_W-1:0] LineStep = 2;  // line pair
  localparam [PosW-1:0] PairStep = 2;
  localparam [PosW-1:0] BeatStep = LTM_LANES[PosW-1:0];
  localparam [OffW-1:0] BinTop = LTM_BINS[OffW-1:0] - 1'b1;

  // TAG FIELDS
  localparam integer TagRowLast = 0;
  localparam integer TagFrameLast = 1;
  localparam integer TagEmptyAfter = 2;
  localparam integer TagKeep = 3;
  localparam integer TagRowLsb = 4;
  localparam integer TagPar = TagRowLsb + LTM_GY_W;
  localparam integer TagSlotLsb = TagPar + 1;
  localparam integer TagEmptySlotLsb = TagSlotLsb + LTM_SLOT_W;  // slot of an empty row ny - 1

  input wire clk;
  input wire rst_n;

  // SHADOW BANKS
  input wire [LTM_CFG_W-1:0] ltm_csr_cfg_bank0;
  input wire [LTM_CFG_W-1:0] ltm_csr_cfg_bank1;

  // GUIDE STREAM
  /* verilator lint_off UNUSEDSIGNAL */
  // The splat reads the beat kind, parity, position and line end of the sideband.
  input wire ltm_guide_valid;
  input wire [LTM_SB_W-1:0] ltm_guide_sb;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [LTM_QUADS*LTM_LOG_W-1:0] ltm_guide_l;

  // ROWS TO THE GRID
  output wire ltm_splat_row_done;
  output wire [LTM_GY_W-1:0] ltm_splat_row;
  output wire [LTM_SLOT_W-1:0] ltm_splat_slot;
  output wire ltm_splat_par;
  output wire ltm_splat_frame_done;

  // GRID READ PORT AND SLOT RELEASE
  input wire ltm_grid_rd_en;
  input wire [LTM_GX_W-1:0] ltm_grid_rd_col;
  input wire [ReadRows*LTM_SLOT_W-1:0] ltm_grid_rd_slots;
  output wire [ReadRows*LTM_SPLAT_WORD_W-1:0] ltm_splat_rd_data;
  input wire ltm_grid_slot_free;
  input wire [LTM_SLOT_W-1:0] ltm_grid_free_slot;

  // FRAME PARAMETERS
  /* verilator lint_off UNUSEDSIGNAL */
  // The splat reads S, Bw, Lfloor and H of the beat's bank.
  wire [LTM_CFG_W-1:0] cfg_beat;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [LTM_S_SEL_W-1:0] s_sel;
  wire [LTM_BW_SEL_W-1:0] bw_sel;
  wire [LTM_LOG_W-1:0] lfloor;
  wire [LTM_Y_W-1:0] height;
  wire [PosW-1:0] half_cell;
  wire [LTM_S_SEL_W:0] shift_cell;
  wire [OffW-1:0] half_bin;

  assign cfg_beat = ltm_guide_sb[LTM_SB_PAR] ? ltm_csr_cfg_bank1 : ltm_csr_cfg_bank0;
  assign s_sel = cfg_beat[LTM_CFG_S_LSB+:LTM_S_SEL_W];
  assign bw_sel = cfg_beat[LTM_CFG_BW_LSB+:LTM_BW_SEL_W];
  assign lfloor = cfg_beat[LTM_CFG_LFLOOR_LSB+:LTM_LOG_W];
  assign height = cfg_beat[LTM_CFG_H_LSB+:LTM_Y_W];
  assign shift_cell = {1'b0, s_sel} + 3'd5;
  assign half_cell = {{(PosW - 5) {1'b0}}, 5'd16} << s_sel;
  assign half_bin = {{(OffW - 6) {1'b0}}, 6'd32} << bw_sel;

  // VERTEX POSITION
  wire use_beat;
  wire [LTM_Y_W-1:0] line;
  wire [LTM_Y_W-1:0] line_next;
  wire [PosW-1:0] pos_x;
  wire [PosW-1:0] pos_y;
  wire [PosW-1:0] cell_x;
  wire [PosW-1:0] cell_x_next;
  wire [PosW-1:0] cell_y;
  wire [PosW-1:0] cell_y_next;
  /* verilator lint_off UNUSEDSIGNAL */
  // Legal frames keep vertex indices below 64, so the high bits of the positions are zero.
  wire [PosW-1:0] rows_last;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [PosW-1:0] col_index;
  wire [PosW-1:0] col_index_next;
  wire [PosW-1:0] row_index;
  wire [PosW-1:0] row_index_next;

  assign use_beat = ltm_guide_valid && (ltm_guide_sb[LTM_SB_KIND] == LTM_KIND_PAIR[0]);
  assign line = ltm_guide_sb[LTM_SB_LINE_LSB+:LTM_Y_W];
  assign line_next = line + LineStep;
  assign pos_x = {1'b0, ltm_guide_sb[LTM_SB_BEAT_LSB+:LTM_BEAT_IDX_W], 2'b00};
  assign pos_y = {1'b0, line};
  assign cell_x = pos_x + half_cell;
  assign cell_x_next = pos_x + half_cell + BeatStep;
  assign cell_y = pos_y + half_cell;
  assign cell_y_next = pos_y + half_cell + PairStep;
  assign col_index = cell_x >> shift_cell;
  assign col_index_next = cell_x_next >> shift_cell;
  assign row_index = cell_y >> shift_cell;
  assign row_index_next = cell_y_next >> shift_cell;
  assign rows_last = {1'b0, height - 1'b1} >> shift_cell;

  // INTENSITY BINS
  wire [LTM_BW_SEL_W+1:0] bin_shift;
  wire [LTM_BIN_W-1:0] bin_d[0:LTM_QUADS-1];

  assign bin_shift = {2'b00, bw_sel} + 4'd6;

  genvar quad;
  generate
    for (quad = 0; quad < LTM_QUADS; quad = quad + 1) begin : g_bin
      wire [OffW-1:0] offset;
      wire [OffW-1:0] scaled;

      assign offset = {2'b00, ltm_guide_l[quad*LTM_LOG_W+:LTM_LOG_W]} + half_bin - {2'b00, lfloor};
      assign scaled = offset >> bin_shift;
      assign bin_d[quad] = offset[OffW-1] ? {LTM_BIN_W{1'b0}} :
          ((scaled > BinTop) ? {LTM_BIN_W{1'b1}} : scaled[LTM_BIN_W-1:0]);
    end
  endgenerate

  // STAGE 1
  reg use_s1;
  reg col_last_s1;
  reg eol_s1;
  reg row_last_s1;
  reg frame_last_s1;
  reg par_s1;
  reg [LTM_GX_W-1:0] col_s1;
  reg [LTM_GY_W-1:0] row_s1;
  reg [LTM_GY_W-1:0] rows_last_s1;
  reg [LTM_BIN_W-1:0] bin0_s1;
  reg [LTM_BIN_W-1:0] bin1_s1;
  reg [LTM_LOG_W-1:0] l0_s1;
  reg [LTM_LOG_W-1:0] l1_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      use_s1 <= 1'b0;
    end else begin
      use_s1 <= use_beat;
    end
  end

  always @(posedge clk) begin
    col_last_s1 <= ltm_guide_sb[LTM_SB_EOL] || (col_index_next != col_index);
    eol_s1 <= ltm_guide_sb[LTM_SB_EOL];
    frame_last_s1 <= (line_next == height);
    row_last_s1 <= (line_next == height) || (row_index_next != row_index);
    par_s1 <= ltm_guide_sb[LTM_SB_PAR];
    col_s1 <= col_index[LTM_GX_W-1:0];
    row_s1 <= row_index[LTM_GY_W-1:0];
    rows_last_s1 <= rows_last[LTM_GY_W-1:0];
    bin0_s1 <= bin_d[0];
    bin1_s1 <= bin_d[1];
    l0_s1 <= ltm_guide_l[0+:LTM_LOG_W];
    l1_s1 <= ltm_guide_l[LTM_LOG_W+:LTM_LOG_W];
  end

  // SLOT ALLOCATION
  // The empty row ny - 1 takes its slot with the frame's last beat, which never starts a row.
  reg [Slots-1:0] busy_q;
  reg [Slots-1:0] ready_q;
  reg row_open_q;
  reg [LTM_SLOT_W-1:0] row_slot_q;
  reg row_keep_q;
  reg [LTM_SLOT_W-1:0] free_slot;
  reg free_any;
  wire row_start;
  wire row_end;
  wire empty_take;
  wire [LTM_SLOT_W-1:0] beat_slot;
  wire beat_keep;
  wire [Slots-1:0] release_mask;
  wire [Slots-1:0] take_mask;
  wire [Slots-1:0] report_mask;
  integer slot_index;

  always @(*) begin
    free_slot = {LTM_SLOT_W{1'b0}};
    free_any  = 1'b0;
    for (slot_index = Slots - 1; slot_index >= 0; slot_index = slot_index - 1) begin
      if (!busy_q[slot_index]) begin
        free_slot = slot_index[LTM_SLOT_W-1:0];
        free_any  = 1'b1;
      end
    end
  end

  assign row_start = use_s1 && !row_open_q;
  assign row_end = use_s1 && eol_s1 && row_last_s1;
  assign empty_take = row_end && frame_last_s1 && (row_s1 == rows_last_s1);
  assign beat_slot = row_open_q ? row_slot_q : free_slot;
  assign beat_keep = row_open_q ? row_keep_q : free_any;
  assign release_mask = ltm_grid_slot_free ? ({{(Slots - 1) {1'b0}}, 1'b1} << ltm_grid_free_slot) :
      {Slots{1'b0}};
  assign take_mask = ((row_start || empty_take) && free_any) ?
      ({{(Slots - 1) {1'b0}}, 1'b1} << free_slot) : {Slots{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= {Slots{1'b0}};
      ready_q <= {Slots{1'b0}};
      row_open_q <= 1'b0;
      row_slot_q <= {LTM_SLOT_W{1'b0}};
      row_keep_q <= 1'b0;
    end else begin
      busy_q  <= (busy_q & ~release_mask) | take_mask;
      ready_q <= (ready_q & ~release_mask) | report_mask;
      if (row_start) begin
        row_slot_q <= free_slot;
        row_keep_q <= free_any;
      end
      if (row_end) begin
        row_open_q <= 1'b0;
      end else if (row_start) begin
        row_open_q <= 1'b1;
      end
    end
  end

  // COLUMN ACCUMULATOR
  wire col_flush;
  wire [LTM_SPLAT_WORD_W-1:0] col_flush_data;
  reg [TagW+LTM_GX_W-1:0] tag_s2;
  reg [TagW+LTM_GX_W-1:0] tag_s3;
  wire [TagW+LTM_GX_W-1:0] tag_s1;

  assign tag_s1[TagRowLast] = eol_s1 && row_last_s1;
  assign tag_s1[TagFrameLast] = eol_s1 && frame_last_s1;
  assign tag_s1[TagEmptyAfter] = (row_s1 == rows_last_s1);
  assign tag_s1[TagKeep] = beat_keep;
  assign tag_s1[TagRowLsb+:LTM_GY_W] = row_s1;
  assign tag_s1[TagPar] = par_s1;
  assign tag_s1[TagSlotLsb+:LTM_SLOT_W] = beat_slot;
  assign tag_s1[TagEmptySlotLsb+:LTM_SLOT_W] = free_slot;
  assign tag_s1[TagW+:LTM_GX_W] = col_s1;

  ant_ltm_splat_column u_column (
      .clk           (clk),
      .rst_n         (rst_n),
      .col_use       (use_s1),
      .col_last      (col_last_s1),
      .col_bin0      (bin0_s1),
      .col_bin1      (bin1_s1),
      .col_l0        (l0_s1),
      .col_l1        (l1_s1),
      .col_flush     (col_flush),
      .col_flush_data(col_flush_data)
  );

  always @(posedge clk) begin
    tag_s2 <= tag_s1;
    tag_s3 <= tag_s2;
  end

  // ROW ACCUMULATORS
  wire rows_done;
  wire [TagW-1:0] rows_done_tag;

  ant_ltm_splat_rows #(
      .TAG_W(TagW)
  ) u_rows (
      .clk              (clk),
      .rst_n            (rst_n),
      .rows_clear       (|take_mask),
      .rows_clear_slot  (free_slot),
      .rows_flush       (col_flush),
      .rows_flush_keep  (tag_s3[TagKeep]),
      .rows_flush_slot  (tag_s3[TagSlotLsb+:LTM_SLOT_W]),
      .rows_flush_col   (tag_s3[TagW+:LTM_GX_W]),
      .rows_flush_data  (col_flush_data),
      .rows_flush_tag   (tag_s3[TagW-1:0]),
      .rows_done        (rows_done),
      .rows_done_tag    (rows_done_tag),
      .rows_ready       (ready_q),
      .ltm_grid_rd_en   (ltm_grid_rd_en),
      .ltm_grid_rd_col  (ltm_grid_rd_col),
      .ltm_grid_rd_slots(ltm_grid_rd_slots),
      .ltm_splat_rd_data(ltm_splat_rd_data)
  );

  // ROW AND FRAME REPORT
  // A frame whose last quad row ends in vertex row ny - 2 owes the empty row ny - 1, which is
  // reported in the next cycle.
  reg row_done_q;
  reg [LTM_GY_W-1:0] row_index_q;
  reg [LTM_SLOT_W-1:0] row_slot_out_q;
  reg row_par_q;
  reg frame_done_q;
  reg empty_owed_q;
  reg [LTM_SLOT_W-1:0] empty_slot_q;
  wire done_row_last;
  wire report_now;
  wire [LTM_SLOT_W-1:0] report_slot;

  assign done_row_last = rows_done && rows_done_tag[TagRowLast];
  assign report_now = empty_owed_q || (done_row_last && rows_done_tag[TagKeep]);
  assign report_slot = empty_owed_q ? empty_slot_q : rows_done_tag[TagSlotLsb+:LTM_SLOT_W];
  assign report_mask = report_now ? ({{(Slots - 1) {1'b0}}, 1'b1} << report_slot) : {Slots{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_done_q <= 1'b0;
      row_index_q <= {LTM_GY_W{1'b0}};
      row_slot_out_q <= {LTM_SLOT_W{1'b0}};
      row_par_q <= 1'b0;
      frame_done_q <= 1'b0;
      empty_owed_q <= 1'b0;
      empty_slot_q <= {LTM_SLOT_W{1'b0}};
    end else begin
      empty_owed_q <= done_row_last && rows_done_tag[TagFrameLast] && rows_done_tag[TagEmptyAfter];
      empty_slot_q <= rows_done_tag[TagEmptySlotLsb+:LTM_SLOT_W];
      if (empty_owed_q) begin
        row_done_q <= 1'b1;
        row_index_q <= row_index_q + 1'b1;
        row_slot_out_q <= empty_slot_q;
        frame_done_q <= 1'b1;
      end else begin
        row_done_q <= done_row_last;
        if (done_row_last) begin
          row_index_q <= rows_done_tag[TagRowLsb+:LTM_GY_W];
          row_slot_out_q <= rows_done_tag[TagSlotLsb+:LTM_SLOT_W];
          row_par_q <= rows_done_tag[TagPar];
        end
        frame_done_q <= done_row_last && rows_done_tag[TagFrameLast] &&
            !rows_done_tag[TagEmptyAfter];
      end
    end
  end

  assign ltm_splat_row_done = row_done_q;
  assign ltm_splat_row = row_index_q;
  assign ltm_splat_slot = row_slot_out_q;
  assign ltm_splat_par = row_par_q;
  assign ltm_splat_frame_done = frame_done_q;

endmodule
