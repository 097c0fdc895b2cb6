// Unit testbench of the grid builder with a splat row model, a slicer model and a reference.
module tb_ltm_grid;

  /* verilator lint_off UNUSEDPARAM */
  `include "ant_ltm_defs.vh"
  `include "ant_ltm_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam int SplatLat = 1;
  localparam int WordW = LTM_GRID_WORD_W;
  localparam int AccW = LTM_ACC_W;
  localparam int SplatWordW = LTM_BINS * AccW;
  localparam int MaxX = LTM_GRID_X_MAX;
  localparam int MaxY = LTM_GRID_Y_MAX;
  localparam int LogMax = 8191;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint cycle = 0;

  always #1 clk = !clk;
  always @(posedge clk) cycle <= cycle + 1;

  // DUT PORTS
  logic [LTM_CFG_W-1:0] bank[2];
  logic row_done = 0;
  logic [5:0] row_index = 0;
  logic [1:0] row_slot = 0;
  logic row_par = 0;
  logic frame_done = 0;
  wire rd_en;
  wire [5:0] rd_col;
  wire [5:0] rd_slots;
  logic [3*SplatWordW-1:0] rd_data;
  wire slot_free;
  wire [1:0] free_slot;
  logic in_extra = 0;
  logic sof = 0;
  logic sof_par = 0;
  logic eof = 0;
  logic eof_fault = 0;
  logic slice_rd = 0;
  logic [5:0] slice_col = 0;
  logic [5:0] slice_row = 0;
  wire [WordW-1:0] upper;
  wire [WordW-1:0] lower;
  wire grid_valid;
  wire grid_drop;

  ant_ltm_grid #(
      .SPLAT_RD_LAT(SplatLat)
  ) dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .ltm_csr_cfg_bank0   (bank[0]),
      .ltm_csr_cfg_bank1   (bank[1]),
      .ltm_splat_row_done  (row_done),
      .ltm_splat_row       (row_index),
      .ltm_splat_slot      (row_slot),
      .ltm_splat_par       (row_par),
      .ltm_splat_frame_done(frame_done),
      .ltm_grid_rd_en      (rd_en),
      .ltm_grid_rd_col     (rd_col),
      .ltm_grid_rd_slots   (rd_slots),
      .ltm_splat_rd_data   (rd_data),
      .ltm_grid_slot_free  (slot_free),
      .ltm_grid_free_slot  (free_slot),
      .ltm_in_extra        (in_extra),
      .ltm_slice_sof       (sof),
      .ltm_slice_par       (sof_par),
      .ltm_slice_eof       (eof),
      .ltm_slice_fault     (eof_fault),
      .ltm_slice_rd_en     (slice_rd),
      .ltm_slice_rd_col    (slice_col),
      .ltm_slice_rd_row    (slice_row),
      .ltm_grid_rd_upper   (upper),
      .ltm_grid_rd_lower   (lower),
      .ltm_grid_valid      (grid_valid),
      .ltm_grid_drop       (grid_drop)
  );

  // CHECK COUNTS
  int errors = 0;
  int checked_vertices = 0;
  int checked_reads = 0;
  int frames_done = 0;
  int swaps = 0;
  int drops = 0;
  int smoothed = 0;

  function automatic void fail(input string message);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, message);
  endfunction

  // SPLAT MODEL
  // Four row slots. A slot is filled with noise when it is taken, so a read of a slot that was
  // released too early, or not yet reported, returns noise.
  logic [SplatWordW-1:0] slot_mem[4][MaxX];
  bit slot_held[4];

  always @(posedge clk) begin
    if (rd_en) begin
      for (int k = 0; k < 3; k++) rd_data[k*SplatWordW+:SplatWordW] <= slot_mem[rd_slots[2*k+:2]][rd_col];
    end
  end

  always @(posedge clk) begin
    if (rst_n && slot_free) begin
      if (!slot_held[free_slot]) fail($sformatf("slot %0d released but not held", free_slot));
      slot_held[free_slot] = 1'b0;
    end
  end

  function automatic int take_slot();
    for (int s = 0; s < 4; s++) begin
      if (!slot_held[s]) begin
        slot_held[s] = 1'b1;
        for (int i = 0; i < MaxX; i++) begin
          for (int w = 0; w < SplatWordW; w += 32) slot_mem[s][i][w+:32] = $urandom;
        end
        return s;
      end
    end
    return -1;
  endfunction

  // FRAME PARAMETERS
  typedef struct {
    int width;
    int height;
    int s_sel;
    int lfloor;
    int bw_sel;
    int rate;
  } params_t;

  function automatic int nx_of(params_t p);
    return (p.width - 1) / (32 << p.s_sel) + 2;
  endfunction

  function automatic int ny_of(params_t p);
    return (p.height - 1) / (32 << p.s_sel) + 2;
  endfunction

  function automatic logic [40:0] key_of(params_t p);
    return {12'(p.width), 12'(p.height), 2'(p.s_sel), 13'(p.lfloor), 2'(p.bw_sel)};
  endfunction

  function automatic logic [LTM_CFG_W-1:0] cfg_of(params_t p);
    logic [LTM_CFG_W-1:0] cfg;
    cfg = {LTM_CFG_W{1'b0}};
    for (int b = 0; b < LTM_CFG_W; b += 32) cfg[b+:32] = $urandom;
    cfg[LTM_CFG_W_LSB+:12] = 12'(p.width);
    cfg[LTM_CFG_H_LSB+:12] = 12'(p.height);
    cfg[LTM_CFG_S_LSB+:2] = 2'(p.s_sel);
    cfg[LTM_CFG_LFLOOR_LSB+:13] = 13'(p.lfloor);
    cfg[LTM_CFG_BW_LSB+:2] = 2'(p.bw_sel);
    cfg[LTM_CFG_RATE_LSB+:9] = 9'(p.rate);
    return cfg;
  endfunction

  function automatic params_t random_params();
    params_t p;
    int spacing;
    int w_max;
    int h_max;
    int pick;
    p.s_sel = $urandom_range(0, 2);
    spacing = 32 << p.s_sel;
    w_max = (MaxX - 1) * spacing;
    h_max = (MaxY - 1) * spacing;
    if (w_max > 3840) w_max = 3840;
    if (h_max > 2160) h_max = 2160;
    pick = $urandom_range(0, 9);
    if (pick < 3) begin
      // the tightest completion cases: narrow frames at small spacing
      p.width = 256 + 16 * $urandom_range(0, 4);
      p.height = 64 + 2 * $urandom_range(0, 60);
    end else if (pick < 5) begin
      p.width = 16 * $urandom_range(16, w_max / 16);
      p.height = 64 + 2 * $urandom_range(0, 20);
    end else begin
      p.width = 16 * $urandom_range(16, w_max / 16);
      p.height = 2 * $urandom_range(32, h_max / 2);
    end
    // Multiples of S appear now and then, the rest are not.
    if ($urandom_range(0, 5) == 0) p.width = (p.width / spacing) * spacing;
    if (p.width < 256) p.width = 256;
    if ($urandom_range(0, 5) == 0) p.height = (p.height / spacing) * spacing;
    if (p.height < 64) p.height = 64;
    p.lfloor = ($urandom_range(0, 3) == 0) ? $urandom_range(0, 8191) : $urandom_range(0, 2048);
    p.bw_sel = $urandom_range(0, 3);
    case ($urandom_range(0, 7))
      0: p.rate = 0;
      1: p.rate = 1;
      2: p.rate = 256;
      3: p.rate = $urandom_range(257, 511);
      4: p.rate = 255;
      default: p.rate = $urandom_range(0, 256);
    endcase
    return p;
  endfunction

  // REFERENCE
  // The grid build as the specification gives it, in plain integers.
  typedef int grid_t[MaxY][MaxX][LTM_BINS];
  typedef longint wide_t[MaxY][MaxX][LTM_BINS];

  grid_t sum_in;
  grid_t cnt_in;
  grid_t ref_active;
  grid_t ref_build;
  bit ref_started;
  bit ref_valid;
  logic [40:0] ref_active_key;
  logic [40:0] ref_build_key;
  bit ref_build_fault;

  // Blur in place over module-level arrays, one axis at a time, zero outside the grid.
  wide_t blur_a;
  wide_t blur_t;

  function automatic void blur(input int ny, input int nx);
    for (int j = 0; j < ny; j++)
    for (int i = 0; i < nx; i++)
    for (int b = 0; b < LTM_BINS; b++)
    blur_t[j][i][b] = (b > 0 ? blur_a[j][i][b-1] : 0) + 2 * blur_a[j][i][b] +
        (b < LTM_BINS - 1 ? blur_a[j][i][b+1] : 0);
    for (int j = 0; j < ny; j++)
    for (int i = 0; i < nx; i++)
    for (int b = 0; b < LTM_BINS; b++)
    blur_a[j][i][b] = (i > 0 ? blur_t[j][i-1][b] : 0) + 2 * blur_t[j][i][b] +
        (i < nx - 1 ? blur_t[j][i+1][b] : 0);
    for (int j = 0; j < ny; j++)
    for (int i = 0; i < nx; i++)
    for (int b = 0; b < LTM_BINS; b++)
    blur_t[j][i][b] = (j > 0 ? blur_a[j-1][i][b] : 0) + 2 * blur_a[j][i][b] +
        (j < ny - 1 ? blur_a[j+1][i][b] : 0);
  endfunction

  wide_t bs;
  wide_t bc;

  function automatic void reference_build(params_t p, bit smooth);
    int ny = ny_of(p);
    int nx = nx_of(p);
    int r = (p.rate > 256) ? 256 : p.rate;
    for (int j = 0; j < ny; j++)
    for (int i = 0; i < nx; i++)
    for (int b = 0; b < LTM_BINS; b++)
    blur_a[j][i][b] = sum_in[j][i][b];
    blur(ny, nx);
    bs = blur_t;
    for (int j = 0; j < ny; j++)
    for (int i = 0; i < nx; i++)
    for (int b = 0; b < LTM_BINS; b++)
    blur_a[j][i][b] = cnt_in[j][i][b];
    blur(ny, nx);
    bc = blur_t;
    for (int j = 0; j < ny; j++)
    for (int i = 0; i < nx; i++)
    for (int b = 0; b < LTM_BINS; b++) begin
      longint bn;
      if (bs[j][i][b] >= (64'd1 << LTM_BSUM_W) || bc[j][i][b] >= (64'd1 << LTM_BCNT_W))
        fail("blurred value exceeds its width");
      if (bc[j][i][b] == 0) bn = p.lfloor + b * (64 << p.bw_sel);
      else bn = (2 * bs[j][i][b] + bc[j][i][b]) / (2 * bc[j][i][b]);
      if (bn > LogMax) bn = LogMax;
      if (smooth) begin
        longint prev = ref_active[j][i][b];
        longint delta = r * (bn - prev) + 128;
        // floor division by 256, the arithmetic shift
        longint step = (delta >= 0) ? delta / 256 : -((-delta + 255) / 256);
        bn = prev + step;
      end
      ref_build[j][i][b] = int'(bn);
    end
  endfunction

  // BANK ACCESS
  // A bank word is kept in seven 30-bit parts, part 0 in the low bits.
`define LTM_TB_BANK_WORD(bank) \
  {dut.u_mem.g_bank[bank].g_part[6].u_ram.g_array.ram_array[addr], \
   dut.u_mem.g_bank[bank].g_part[5].u_ram.g_array.ram_array[addr], \
   dut.u_mem.g_bank[bank].g_part[4].u_ram.g_array.ram_array[addr], \
   dut.u_mem.g_bank[bank].g_part[3].u_ram.g_array.ram_array[addr], \
   dut.u_mem.g_bank[bank].g_part[2].u_ram.g_array.ram_array[addr], \
   dut.u_mem.g_bank[bank].g_part[1].u_ram.g_array.ram_array[addr], \
   dut.u_mem.g_bank[bank].g_part[0].u_ram.g_array.ram_array[addr]}

  function automatic logic [WordW-1:0] bank_word(int grid, int parity, int addr);
    logic [7*30-1:0] parts;
    case (grid * 2 + parity)
      0: parts = `LTM_TB_BANK_WORD(0);
      1: parts = `LTM_TB_BANK_WORD(1);
      2: parts = `LTM_TB_BANK_WORD(2);
      default: parts = `LTM_TB_BANK_WORD(3);
    endcase
    return parts[WordW-1:0];
  endfunction

`undef LTM_TB_BANK_WORD

  task automatic check_build(params_t p);
    int grid = !dut.u_frame.active_q;
    for (int j = 0; j < ny_of(p); j++) begin
      for (int i = 0; i < nx_of(p); i++) begin
        logic [WordW-1:0] word = bank_word(grid, j % 2, (j / 2) * 64 + i);
        for (int b = 0; b < LTM_BINS; b++) begin
          checked_vertices++;
          if (int'(word[b*13+:13]) != ref_build[j][i][b]) begin
            fail($sformatf("vertex (%0d, %0d, %0d) is %0d, expected %0d", i, j, b,
                           word[b*13+:13], ref_build[j][i][b]));
          end
        end
      end
    end
  endtask

  // SLICER READS
  // Reads of the active grid are compared two cycles later while that grid is valid.
  bit reads_on = 0;
  int read_nx = 2;
  int read_ny = 2;
  int min_spacing = 1;

  typedef struct {
    longint due;
    bit check;
    logic [WordW-1:0] upper;
    logic [WordW-1:0] lower;
  } read_t;

  read_t pending[$];

  function automatic logic [WordW-1:0] ref_word(int j, int i);
    logic [WordW-1:0] word;
    for (int b = 0; b < LTM_BINS; b++) word[b*13+:13] = 13'(ref_active[j][i][b]);
    return word;
  endfunction

  initial begin
    static int gap = 0;
    forever begin
      @(negedge clk);
      while (pending.size() > 0 && pending[0].due == cycle) begin
        automatic read_t rd = pending.pop_front();
        if (rd.check) begin
          checked_reads++;
          if (upper !== rd.upper || lower !== rd.lower) fail("slicer read data differs");
        end
      end
      slice_rd = 1'b0;
      gap++;
      if (reads_on && gap >= min_spacing && $urandom_range(0, 5) == 0) begin
        automatic read_t rd;
        automatic int j = $urandom_range(0, read_ny - 2);
        automatic int i = $urandom_range(0, read_nx - 1);
        slice_rd = 1'b1;
        slice_col = 6'(i);
        slice_row = 6'(j);
        rd.due = cycle + 2;
        rd.check = ref_valid;
        rd.upper = ref_word(j, i);
        rd.lower = ref_word(j + 1, i);
        pending.push_back(rd);
        gap = 0;
      end
    end
  end

  // FRAME SEQUENCE
  bit parity = 1'b1;
  int splat_delay = 6;  // last pair beat at the slicer to the report of its row
  params_t cur;

  task automatic pulse_row(int j, int slot);
    row_done = 1'b1;
    row_index = 6'(j);
    row_slot = 2'(slot);
    row_par = parity;
    @(negedge clk);
    row_done = 1'b0;
  endtask

  task automatic fill_slot(int slot, int j, int nx);
    for (int i = 0; i < MaxX; i++) begin
      for (int b = 0; b < LTM_BINS; b++) begin
        if (i < nx) slot_mem[slot][i][b*AccW+:AccW] = {13'(cnt_in[j][i][b]), 25'(sum_in[j][i][b])};
        else slot_mem[slot][i][b*AccW+:AccW] = '0;
      end
    end
  endtask

  task automatic make_data(params_t p, int kind);
    int spacing = 32 << p.s_sel;
    int jl = (p.height - 2 + spacing / 2) / spacing;
    int il = (p.width - 2 + spacing / 2) / spacing;
    for (int j = 0; j < MaxY; j++) begin
      for (int i = 0; i < MaxX; i++) begin
        int level = $urandom_range(0, LogMax);
        for (int b = 0; b < LTM_BINS; b++) begin
          int c;
          int lo;
          int hi;
          sum_in[j][i][b] = 0;
          cnt_in[j][i][b] = 0;
          if (j > jl || i > il) continue;
          case (kind)
            0: c = 4096;
            1: c = ($urandom_range(0, 20) == 0) ? 1 : 0;
            default: c = ($urandom_range(0, 2) == 0) ? 0 : $urandom_range(1, ($urandom_range(0, 3) == 0) ? 4096 : 40);
          endcase
          if (c == 0) continue;
          cnt_in[j][i][b] = c;
          if (kind == 0) begin
            sum_in[j][i][b] = LogMax * c;
          end else begin
            lo = level - 300 < 0 ? 0 : level - 300;
            hi = level + 300 > LogMax ? LogMax : level + 300;
            sum_in[j][i][b] = c * lo + int'({$urandom} % (longint'(c) * (hi - lo) + 1));
          end
        end
      end
    end
  endtask

  task automatic frame_start(params_t p);
    bit take;
    bit keep;
    bit exp_valid;
    bit exp_drop;
    logic [40:0] key = key_of(p);
    reads_on = 1'b0;
    parity = !parity;
    bank[parity] = cfg_of(p);
    @(negedge clk);
    if (ref_started) check_build(cur);
    take = ref_started && !ref_build_fault && ref_build_key == key;
    keep = ref_valid && ref_active_key == key;
    exp_drop = ref_started && ref_build_fault;
    if (take) begin
      ref_active = ref_build;
      ref_active_key = ref_build_key;
      swaps++;
    end
    exp_valid = take || keep;
    ref_valid = exp_valid;
    if (exp_drop) drops++;
    ref_started = 1'b1;
    ref_build_key = key;
    ref_build_fault = 1'b0;
    sof = 1'b1;
    sof_par = parity;
    @(negedge clk);
    sof = 1'b0;
    if (grid_valid !== exp_valid) fail($sformatf("grid valid %0b, expected %0b", grid_valid, exp_valid));
    if (grid_drop !== exp_drop) fail($sformatf("grid drop %0b, expected %0b", grid_drop, exp_drop));
    read_nx = nx_of(p);
    read_ny = ny_of(p);
    cur = p;
  endtask

  // One frame from its start at the slicer up to the next start, which follows the frame's last
  // pair beat by W/4 + 3 + blank cycles, as the odd beats of line H-1 come in between.
  task automatic run_frame(params_t p, int kind, int blank, bit fault, bit extra, bit end_reads,
                           bit reset_inside);
    int nx = nx_of(p);
    int ny = ny_of(p);
    int spacing = 32 << p.s_sel;
    int jl = (p.height - 2 + spacing / 2) / spacing;
    int slots[MaxY];
    bit smooth;
    frame_start(p);
    smooth = ref_valid && p.rate < 256;
    if (smooth) smoothed++;
    make_data(p, kind);
    reference_build(p, smooth);
    reads_on = 1'b1;
    min_spacing = $urandom_range(1, 8);
    slots[0] = take_slot();
    if (slots[0] < 0) begin
      fail("no free slot at the frame start");
      return;
    end
    for (int j = 0; j < jl; j++) begin
      repeat ($urandom_range(2 * (nx + 1), 4 * (nx + 1))) @(negedge clk);
      if (reset_inside && j == jl / 2) begin
        reads_on = 1'b0;
        repeat (3) @(negedge clk);
        pending.delete();
        rst_n = 1'b0;
        repeat (3) @(negedge clk);
        for (int s = 0; s < 4; s++) slot_held[s] = 1'b0;
        ref_started = 1'b0;
        ref_valid = 1'b0;
        parity = 1'b1;
        rst_n = 1'b1;
        @(negedge clk);
        return;
      end
      fill_slot(slots[j], j, nx);
      if (j + 1 < ny) begin
        slots[j+1] = take_slot();
        if (slots[j+1] < 0) fail("no free slot for the next row");
      end
      pulse_row(j, slots[j]);
    end

    // The row of the last quad row closes SplatDelay cycles after the last pair beat, and the
    // empty rows below it follow at once.
    repeat ($urandom_range(p.width / 2, p.width)) @(negedge clk);
    reads_on = end_reads;
    min_spacing = 8;
    repeat (splat_delay) @(negedge clk);
    for (int j = jl; j < ny; j++) begin
      if (slots[j] < 0) return;
      fill_slot(slots[j], j, nx);
      if (j + 1 < ny) begin
        slots[j+1] = take_slot();
        if (slots[j+1] < 0) fail("no free slot for an empty row");
      end
      pulse_row(j, slots[j]);
    end
    frame_done = 1'b1;
    @(negedge clk);
    frame_done = 1'b0;
    if (extra) begin
      in_extra = 1'b1;
      ref_build_fault = 1'b1;
      @(negedge clk);
      in_extra = 1'b0;
    end

    // the last odd beat carries the end of frame
    repeat (p.width / 4 - 2 - splat_delay - (ny - jl) - (extra ? 1 : 0)) @(negedge clk);
    eof = 1'b1;
    eof_fault = fault;
    if (fault) ref_build_fault = 1'b1;
    @(negedge clk);
    eof = 1'b0;
    eof_fault = $urandom_range(0, 1);
    repeat (blank) @(negedge clk);
    frames_done++;
    $display("frame %0d: %0d x %0d, S %0d, rate %0d, kind %0d, blank %0d, errors %0d", frames_done,
             p.width, p.height, 32 << p.s_sel, p.rate, kind, blank, errors);
    $fflush();
  endtask

  task automatic settle();
    reads_on = 1'b0;
    repeat (10) @(negedge clk);
    pending.delete();
  endtask

  // TEST
  initial begin
    int seed;
    int frames;
    params_t p;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if ($value$plusargs("splat_delay=%d", splat_delay)) $display("splat delay %0d", splat_delay);
    void'($urandom(seed));
    if (!$value$plusargs("frames=%d", frames)) frames = 24;
    bank[0] = cfg_of(random_params());
    bank[1] = cfg_of(random_params());
    for (int s = 0; s < 4; s++) slot_held[s] = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    p = random_params();
    for (int f = 0; f < frames; f++) begin
      automatic int kind = $urandom_range(0, 9) == 0 ? 0 : $urandom_range(0, 9) == 0 ? 1 : 2;
      automatic int blank = ($urandom_range(0, 1) == 0) ? 0 : $urandom_range(1, 400);
      automatic bit fault = $urandom_range(0, 9) == 0;
      automatic bit extra = $urandom_range(0, 11) == 0;
      automatic bit end_reads = $urandom_range(0, 2) == 0;
      automatic bit reset_inside = (f == frames / 2);
      // Most frames keep the geometry, so grids swap in and smoothing runs.
      case ($urandom_range(0, 9))
        0, 1: p = random_params();
        2: p.lfloor = $urandom_range(0, 8191);
        3: p.rate = $urandom_range(0, 511);
        default: ;
      endcase
      // Frames 1 to 3 take the tightest completion case, three rows left at W = 256 and S = 32,
      // with no vertical blanking.
      if (f >= 1 && f <= 3) begin
        p.width = 256;
        p.height = 80;
        p.s_sel = 0;
        blank = 0;
      end
      run_frame(p, kind, blank, fault, extra, end_reads, reset_inside);
    end

    // a last frame start checks the final build
    frame_start(p);
    settle();

    $display("frames %0d, vertices checked %0d, slicer reads checked %0d, swaps %0d, drops %0d, smoothed builds %0d",
             frames_done, checked_vertices, checked_reads, swaps, drops, smoothed);
    if (checked_vertices == 0 || checked_reads == 0 || swaps == 0) fail("nothing was checked");
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

  initial begin
    #20000000;
    $display("TEST FAILED: time-out");
    $finish;
  end

endmodule
