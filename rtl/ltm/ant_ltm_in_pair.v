// Input line pair buffer: pair beats, odd line readout and the credit-gated beat queue.
module ant_ltm_in_pair (
    clk,
    rst_n,
    ltm_in_lb_valid,
    ltm_in_lb_data,
    ltm_in_lb_line,
    ltm_in_lb_beat,
    ltm_in_lb_last_beat,
    ltm_in_lb_eol,
    ltm_in_lb_eof,
    ltm_in_lb_par,
    ltm_in_lb_rep,
    ltm_in_lb_carry,
    ltm_in_lb_fault,
    ltm_in_room,
    ltm_map_credit,
    ltm_in_valid,
    ltm_in_sb,
    ltm_in_pix_top,
    ltm_in_pix_bot
);

  /* verilator lint_off UNUSEDPARAM */
  `include "ant_ltm_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  parameter integer WORDS = LTM_IN_WORDS;
  parameter integer ADDR_W = LTM_IN_ADDR_W;

  localparam integer EntryW = LTM_SB_W + 2 * LTM_BEAT_W;
  localparam [LTM_IN_OCC_W-1:0] OccFull = LTM_IN_DEPTH[LTM_IN_OCC_W-1:0];

  input wire clk;
  input wire rst_n;
  input wire ltm_in_lb_valid;
  input wire [LTM_BEAT_W-1:0] ltm_in_lb_data;
  input wire [LTM_Y_W-1:0] ltm_in_lb_line;
  input wire [LTM_BEAT_IDX_W-1:0] ltm_in_lb_beat;
  input wire [LTM_BEAT_IDX_W-1:0] ltm_in_lb_last_beat;
  input wire ltm_in_lb_eol;
  input wire ltm_in_lb_eof;
  input wire ltm_in_lb_par;
  input wire ltm_in_lb_rep;
  input wire [LTM_CARRY_W-1:0] ltm_in_lb_carry;
  input wire ltm_in_lb_fault;
  output wire ltm_in_room;
  input wire ltm_map_credit;
  output wire ltm_in_valid;
  output wire [LTM_SB_W-1:0] ltm_in_sb;
  output wire [LTM_BEAT_W-1:0] ltm_in_pix_top;
  output wire [LTM_BEAT_W-1:0] ltm_in_pix_bot;

  // PAIR BEAT SIDEBAND
  // An odd line beat emits the even line above it, so the line number drops its low bit.
  wire                   lb_odd;
  wire                   lb_first;
  reg                    even_rep_q;
  reg  [LTM_CARRY_W-1:0] even_carry_q;
  reg  [   LTM_SB_W-1:0] pair_sb;

  assign lb_odd   = ltm_in_lb_line[0];
  assign lb_first = (ltm_in_lb_beat == {LTM_BEAT_IDX_W{1'b0}});

  always @(*) begin
    pair_sb                                  = {LTM_SB_W{1'b0}};
    pair_sb[LTM_SB_SOF]                      = lb_first && (ltm_in_lb_line[LTM_Y_W-1:1] == 0);
    pair_sb[LTM_SB_SOL]                      = lb_first;
    pair_sb[LTM_SB_EOL]                      = ltm_in_lb_eol;
    pair_sb[LTM_SB_KIND]                     = LTM_KIND_PAIR[0];
    pair_sb[LTM_SB_PAR]                      = ltm_in_lb_par;
    pair_sb[LTM_SB_REP]                      = even_rep_q;
    pair_sb[LTM_SB_LINE_LSB+:LTM_Y_W]        = {ltm_in_lb_line[LTM_Y_W-1:1], 1'b0};
    pair_sb[LTM_SB_BEAT_LSB+:LTM_BEAT_IDX_W] = ltm_in_lb_beat;
    pair_sb[LTM_SB_CARRY_LSB+:LTM_CARRY_W]   = even_carry_q;
  end

  // WRITE HALF AND EVEN LINE
  // The halves alternate per line pair across frames, so a new frame never writes the half that
  // the last odd line of the frame before is still read from.
  reg half_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      half_q       <= 1'b0;
      even_rep_q   <= 1'b0;
      even_carry_q <= {LTM_CARRY_W{1'b0}};
    end else if (ltm_in_lb_valid && ltm_in_lb_eol) begin
      if (lb_odd) begin
        half_q <= !half_q;
      end else begin
        even_rep_q   <= ltm_in_lb_rep;
        even_carry_q <= ltm_in_lb_carry;
      end
    end
  end

  // STAGE 0: BUFFER ACCESS
  // Even beat indices are held, odd ones write the two-beat word. An odd line also reads the
  // stored even word at its even beat index, before the odd word replaces it.
  reg                  s0_valid_q;
  reg                  s0_odd_q;
  reg                  s0_second_q;
  reg                  s0_half_q;
  reg [    ADDR_W-1:0] s0_addr_q;
  reg [  LTM_SB_W-1:0] s0_sb_q;
  reg [LTM_BEAT_W-1:0] s0_data_q;
  reg [LTM_BEAT_W-1:0] hold_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s0_valid_q  <= 1'b0;
      s0_odd_q    <= 1'b0;
      s0_second_q <= 1'b0;
      s0_half_q   <= 1'b0;
      s0_addr_q   <= {ADDR_W{1'b0}};
      s0_sb_q     <= {LTM_SB_W{1'b0}};
    end else begin
      s0_valid_q <= ltm_in_lb_valid;
      if (ltm_in_lb_valid) begin
        s0_odd_q    <= lb_odd;
        s0_second_q <= ltm_in_lb_beat[0];
        s0_half_q   <= half_q;
        s0_addr_q   <= ltm_in_lb_beat[ADDR_W:1];
        s0_sb_q     <= pair_sb;
      end
    end
  end

  always @(posedge clk) begin
    if (ltm_in_lb_valid) begin
      s0_data_q <= ltm_in_lb_data;
    end
    if (s0_valid_q && !s0_second_q) begin
      hold_q <= s0_data_q;
    end
  end

  // ODD LINE READOUT
  // Starts after the odd line's last beat, so its first read follows that beat's write.
  wire                      rd_load;
  wire                      rd_last;
  reg                       rd_busy_q;
  reg  [LTM_BEAT_IDX_W-1:0] rd_beat_q;
  reg  [LTM_BEAT_IDX_W-1:0] rd_last_q;
  reg  [       LTM_Y_W-1:0] rd_line_q;
  reg                       rd_par_q;
  reg                       rd_rep_q;
  reg  [   LTM_CARRY_W-1:0] rd_carry_q;
  reg                       rd_eof_q;
  reg                       rd_fault_q;
  reg                       rd_half_q;
  reg  [  LTM_IN_OCC_W-1:0] occ_q;
  reg  [      LTM_SB_W-1:0] rd_sb;

  assign rd_load = rd_busy_q && (occ_q < OccFull);
  assign rd_last = (rd_beat_q == rd_last_q);

  always @(*) begin
    rd_sb                                  = {LTM_SB_W{1'b0}};
    rd_sb[LTM_SB_EOF]                      = rd_eof_q && rd_last;
    rd_sb[LTM_SB_SOL]                      = (rd_beat_q == {LTM_BEAT_IDX_W{1'b0}});
    rd_sb[LTM_SB_EOL]                      = rd_last;
    rd_sb[LTM_SB_KIND]                     = LTM_KIND_ODD[0];
    rd_sb[LTM_SB_PAR]                      = rd_par_q;
    rd_sb[LTM_SB_REP]                      = rd_rep_q;
    rd_sb[LTM_SB_FAULT]                    = rd_eof_q && rd_last && rd_fault_q;
    rd_sb[LTM_SB_LINE_LSB+:LTM_Y_W]        = rd_line_q;
    rd_sb[LTM_SB_BEAT_LSB+:LTM_BEAT_IDX_W] = rd_beat_q;
    rd_sb[LTM_SB_CARRY_LSB+:LTM_CARRY_W]   = rd_carry_q;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_busy_q  <= 1'b0;
      rd_beat_q  <= {LTM_BEAT_IDX_W{1'b0}};
      rd_last_q  <= {LTM_BEAT_IDX_W{1'b0}};
      rd_line_q  <= {LTM_Y_W{1'b0}};
      rd_par_q   <= 1'b0;
      rd_rep_q   <= 1'b0;
      rd_carry_q <= {LTM_CARRY_W{1'b0}};
      rd_eof_q   <= 1'b0;
      rd_fault_q <= 1'b0;
      rd_half_q  <= 1'b0;
    end else if (ltm_in_lb_valid && ltm_in_lb_eol && lb_odd) begin
      rd_busy_q  <= 1'b1;
      rd_beat_q  <= {LTM_BEAT_IDX_W{1'b0}};
      rd_last_q  <= ltm_in_lb_last_beat;
      rd_line_q  <= ltm_in_lb_line;
      rd_par_q   <= ltm_in_lb_par;
      rd_rep_q   <= ltm_in_lb_rep;
      rd_carry_q <= ltm_in_lb_carry;
      rd_eof_q   <= ltm_in_lb_eof;
      rd_fault_q <= ltm_in_lb_fault;
      rd_half_q  <= half_q;
    end else if (rd_load) begin
      rd_beat_q <= rd_beat_q + 1'b1;
      if (rd_last) begin
        rd_busy_q <= 1'b0;
      end
    end
  end

  reg                r0_valid_q;
  reg                r0_second_q;
  reg                r0_half_q;
  reg [  ADDR_W-1:0] r0_addr_q;
  reg [LTM_SB_W-1:0] r0_sb_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r0_valid_q  <= 1'b0;
      r0_second_q <= 1'b0;
      r0_half_q   <= 1'b0;
      r0_addr_q   <= {ADDR_W{1'b0}};
      r0_sb_q     <= {LTM_SB_W{1'b0}};
    end else begin
      r0_valid_q <= rd_load;
      if (rd_load) begin
        r0_second_q <= rd_beat_q[0];
        r0_half_q   <= rd_half_q;
        r0_addr_q   <= rd_beat_q[ADDR_W:1];
        r0_sb_q     <= rd_sb;
      end
    end
  end

  // BUFFER HALVES
  // Each half is a single port. Its line pair uses it at most once per beat, and the readout of
  // the other half never overlaps a line pair of its own.
  wire [              1:0] acc_use;
  wire [              1:0] read_use;
  wire [LTM_IN_WORD_W-1:0] half_rdata[0:1];

  genvar half;
  generate
    for (half = 0; half < 2; half = half + 1) begin : g_half
      assign acc_use[half]  = s0_valid_q && (s0_half_q == half) && (s0_second_q || s0_odd_q);
      assign read_use[half] = r0_valid_q && (r0_half_q == half) && !r0_second_q;

      ant_ram_sp #(
          .DEPTH (WORDS),
          .WIDTH (LTM_IN_WORD_W),
          .ADDR_W(ADDR_W)
      ) u_ram (
          .clk      (clk),
          .ram_en   (acc_use[half] || read_use[half]),
          .ram_we   (acc_use[half] && s0_second_q),
          .ram_addr (acc_use[half] ? s0_addr_q : r0_addr_q),
          .ram_wdata({s0_data_q, hold_q}),
          .ram_rdata(half_rdata[half])
      );
    end
  endgenerate

  // STAGE 1: PAIR BEATS
  reg                      s1_valid_q;
  reg                      s1_second_q;
  reg                      s1_half_q;
  reg  [     LTM_SB_W-1:0] s1_sb_q;
  reg  [   LTM_BEAT_W-1:0] s1_data_q;
  reg  [   LTM_BEAT_W-1:0] even_upper_q;
  wire [LTM_IN_WORD_W-1:0] s1_word;
  wire [   LTM_BEAT_W-1:0] s1_top;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q  <= 1'b0;
      s1_second_q <= 1'b0;
      s1_half_q   <= 1'b0;
      s1_sb_q     <= {LTM_SB_W{1'b0}};
    end else begin
      s1_valid_q <= s0_valid_q && s0_odd_q;
      if (s0_valid_q && s0_odd_q) begin
        s1_second_q <= s0_second_q;
        s1_half_q   <= s0_half_q;
        s1_sb_q     <= s0_sb_q;
      end
    end
  end

  assign s1_word = half_rdata[s1_half_q];
  assign s1_top  = s1_second_q ? even_upper_q : s1_word[LTM_BEAT_W-1:0];

  always @(posedge clk) begin
    if (s0_valid_q && s0_odd_q) begin
      s1_data_q <= s0_data_q;
    end
    if (s1_valid_q && !s1_second_q) begin
      even_upper_q <= s1_word[LTM_IN_WORD_W-1:LTM_BEAT_W];
    end
  end

  // STAGE 1: ODD BEATS
  reg                      r1_valid_q;
  reg                      r1_second_q;
  reg                      r1_half_q;
  reg  [     LTM_SB_W-1:0] r1_sb_q;
  reg  [   LTM_BEAT_W-1:0] odd_upper_q;
  wire [LTM_IN_WORD_W-1:0] r1_word;
  wire [   LTM_BEAT_W-1:0] r1_top;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r1_valid_q  <= 1'b0;
      r1_second_q <= 1'b0;
      r1_half_q   <= 1'b0;
      r1_sb_q     <= {LTM_SB_W{1'b0}};
    end else begin
      r1_valid_q <= r0_valid_q;
      if (r0_valid_q) begin
        r1_second_q <= r0_second_q;
        r1_half_q   <= r0_half_q;
        r1_sb_q     <= r0_sb_q;
      end
    end
  end

  assign r1_word = half_rdata[r1_half_q];
  assign r1_top  = r1_second_q ? odd_upper_q : r1_word[LTM_BEAT_W-1:0];

  always @(posedge clk) begin
    if (r1_valid_q && !r1_second_q) begin
      odd_upper_q <= r1_word[LTM_IN_WORD_W-1:LTM_BEAT_W];
    end
  end

  // BEAT QUEUE
  // Every beat that enters stage 0 or the readout stage has a queue entry waiting for it, so a
  // push always finds room and only the queue output waits for a credit.
  wire                    push;
  wire [      EntryW-1:0] push_entry;
  wire                    queue_valid;
  wire                    queue_pop;
  wire [      EntryW-1:0] queue_entry;
  /* verilator lint_off UNUSEDSIGNAL */
  // Read by the bound checker only.
  wire                    queue_ready;
  wire [LTM_IN_OCC_W-1:0] queue_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign push = s1_valid_q || r1_valid_q;
  assign push_entry = s1_valid_q ? {s1_sb_q, s1_data_q, s1_top} :
      {r1_sb_q, {LTM_BEAT_W{1'b0}}, r1_top};
  assign queue_pop = queue_valid && ltm_map_credit;

  ant_fifo #(
      .WIDTH  (EntryW),
      .DEPTH  (LTM_IN_DEPTH),
      .COUNT_W(LTM_IN_OCC_W)
  ) u_queue (
      .clk           (clk),
      .rst_n         (rst_n),
      .fifo_in_valid (push),
      .fifo_in_ready (queue_ready),
      .fifo_in_data  (push_entry),
      .fifo_out_valid(queue_valid),
      .fifo_out_ready(ltm_map_credit),
      .fifo_out_data (queue_entry),
      .fifo_count    (queue_count)
  );

  // OCCUPANCY
  // Beats started and not yet sent. The count leaves out this cycle's pop, so the room decision
  // comes from flops alone and the credit reaches only this adder.
  wire start_emit;

  assign start_emit = (ltm_in_lb_valid && lb_odd) || rd_load;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      occ_q <= {LTM_IN_OCC_W{1'b0}};
    end else begin
      occ_q <= occ_q + {{(LTM_IN_OCC_W - 1) {1'b0}}, start_emit} -
          {{(LTM_IN_OCC_W - 1) {1'b0}}, queue_pop};
    end
  end

  assign ltm_in_room    = !rd_busy_q && (occ_q < OccFull);
  assign ltm_in_valid   = queue_pop;
  assign ltm_in_sb      = queue_entry[EntryW-1-:LTM_SB_W];
  assign ltm_in_pix_bot = queue_entry[2*LTM_BEAT_W-1:LTM_BEAT_W];
  assign ltm_in_pix_top = queue_entry[LTM_BEAT_W-1:0];

endmodule
