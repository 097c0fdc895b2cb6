// Registers, commit, counters, interrupt status and curve banks.
class ant_ltm_model_csr;
  localparam int Frame = 8;  // frame-level registers from CTRL to RATE

  bit [31:0] working[Frame];
  bit [31:0] committed[Frame];
  bit commit_pending;
  bit frame_open;
  bit grid_valid;
  bit [LTM_EV_N-1:0] irq_status;
  bit [LTM_EV_N-1:0] irq_enable;
  int unsigned cnt[LTM_EV_N];
  int unsigned raised[LTM_EV_N];  // events since reset, never cleared
  bit [LTM_CURVE_W-1:0] curve[2][LTM_CURVE_N];
  int curve_writes[2];  // writes to each bank since reset

  function new();
    reset();
  endfunction

  // FRAME-LEVEL REGISTERS
  static function int frame_index(bit [11:0] addr);
    case (addr)
      LTM_REG_CTRL: return 0;
      LTM_REG_FRAME_SIZE: return 1;
      LTM_REG_FRAME_TIMEOUT: return 2;
      LTM_REG_LUMA_RB: return 3;
      LTM_REG_LUMA_G: return 4;
      LTM_REG_LFLOOR: return 5;
      LTM_REG_DETAIL: return 6;
      LTM_REG_RATE: return 7;
      default: return -1;
    endcase
  endfunction

  static function bit [31:0] frame_mask(int i);
    case (i)
      0: return 32'h0000_01FF;
      1: return 32'h0FFF_0FFF;
      2: return 32'h00FF_FFFF;
      3: return 32'h01FF_01FF;
      4: return 32'h0000_01FF;
      5: return 32'h0000_1FFF;
      6: return 32'h0000_01FF;
      default: return 32'h0000_01FF;
    endcase
  endfunction

  static function bit [31:0] frame_reset(int i);
    case (i)
      0: return LTM_RST_CTRL;
      1: return LTM_RST_FRAME_SIZE;
      2: return LTM_RST_FRAME_TIMEOUT;
      3: return LTM_RST_LUMA_RB;
      4: return LTM_RST_LUMA_G;
      5: return LTM_RST_LFLOOR;
      6: return LTM_RST_DETAIL;
      default: return LTM_RST_RATE;
    endcase
  endfunction

  static function bit [LTM_CURVE_W-1:0] curve_reset(int i);
    return LTM_CURVE_W'((3072 * i + 40) / 80);
  endfunction

  function void reset();
    for (int i = 0; i < Frame; i++) begin
      working[i] = frame_reset(i);
      committed[i] = frame_reset(i);
    end
    commit_pending = 0;
    frame_open = 0;
    grid_valid = 0;
    irq_status = '0;
    irq_enable = LTM_EV_N'(LTM_RST_IRQ_ENABLE);
    foreach (cnt[i]) begin
      cnt[i] = 0;
      raised[i] = 0;
    end
    for (int b = 0; b < 2; b++)
    for (int i = 0; i < LTM_CURVE_N; i++) curve[b][i] = curve_reset(i);
    curve_writes = '{0, 0};
  endfunction

  // DECODE
  static function ant_ltm_cfg decode(bit [31:0] r[Frame]);
    ant_ltm_cfg c = new;
    c.en = r[0][LTM_CTRL_EN];
    c.local_mode = r[0][LTM_CTRL_LOCAL];
    c.cfa = int'(r[0][LTM_CTRL_CFA_LSB+:2]);
    c.s_sel = int'(r[0][LTM_CTRL_S_LSB+:2]);
    c.bw_sel = int'(r[0][LTM_CTRL_BW_LSB+:2]);
    c.curve_bank = int'(r[0][LTM_CTRL_CURVE_BANK]);
    c.width = int'(r[1][11:0]);
    c.height = int'(r[1][27:16]);
    c.fto = int'(r[2][23:0]);
    c.cr = int'(r[3][8:0]);
    c.cb = int'(r[3][24:16]);
    c.cg = int'(r[4][8:0]);
    c.lfloor = int'(r[5][12:0]);
    c.k = int'(r[6][8:0]) > 256 ? 256 : int'(r[6][8:0]);
    c.rate = int'(r[7][8:0]) > 256 ? 256 : int'(r[7][8:0]);
    return c;
  endfunction

  function ant_ltm_cfg committed_cfg();
    return decode(committed);
  endfunction

  static function bit legal(bit [31:0] r[Frame]);
    int w = int'(r[1][11:0]);
    int h = int'(r[1][27:16]);
    int s_sel = int'(r[0][LTM_CTRL_S_LSB+:2]);
    int s;
    if (w % 16 != 0 || w < LTM_MIN_WIDTH || w > LTM_MAX_WIDTH) return 0;
    if (h % 2 != 0 || h < LTM_MIN_HEIGHT || h > LTM_MAX_HEIGHT) return 0;
    if (s_sel > 2) return 0;
    s = 32 << s_sel;
    return (w - 1) / s + 2 <= LTM_GRID_X_MAX && (h - 1) / s + 2 <= LTM_GRID_Y_MAX;
  endfunction

  // EVENTS
  function void raise(int ev);
    irq_status[ev] = 1'b1;
    raised[ev]++;
    if (ev != LTM_EV_FRAME_DONE && cnt[ev] < 65535) cnt[ev]++;
  endfunction

  function bit irq();
    return |(irq_status & irq_enable);
  endfunction

  function bit [31:0] status();
    bit [31:0] v = '0;
    v[LTM_STATUS_GRID_VALID] = grid_valid;
    v[LTM_STATUS_COMMIT_PENDING] = commit_pending;
    v[LTM_STATUS_FRAME_OPEN] = frame_open;
    return v;
  endfunction

  // A read whose value depends on when the stream's events reach the registers
  static function bit timed(bit [11:0] addr);
    bit [11:0] a = addr & 12'hFFC;
    return a == LTM_REG_STATUS || a == LTM_REG_IRQ_STATUS ||
        (a >= LTM_REG_CNT_BASE + 4 && a <= LTM_REG_CNT_BASE + 28);
  endfunction

  static function bit mapped(bit [11:0] addr);
    return frame_index(addr) >= 0 || addr == LTM_REG_ID || addr == LTM_REG_COMMAND ||
        addr == LTM_REG_STATUS || addr == LTM_REG_IRQ_STATUS || addr == LTM_REG_IRQ_ENABLE ||
        (addr >= LTM_REG_CNT_BASE + 4 && addr <= LTM_REG_CNT_BASE + 28) ||
        (addr >= LTM_REG_CURVE0_BASE && addr <= LTM_REG_CURVE0_BASE + 4 * 80) ||
        (addr >= LTM_REG_CURVE1_BASE && addr <= LTM_REG_CURVE1_BASE + 4 * 80);
  endfunction

  // PSLVERR of an access, decided before it acts
  function bit refused(bit write, bit [11:0] paddr, bit [31:0] wdata);
    bit [11:0] addr = paddr & 12'hFFC;
    if (!mapped(addr)) return 1;
    if (!write) return 0;
    if (addr == LTM_REG_ID || addr == LTM_REG_STATUS ||
        (addr >= LTM_REG_CNT_BASE + 4 && addr <= LTM_REG_CNT_BASE + 28))
      return 1;
    return addr == LTM_REG_COMMAND && wdata[LTM_CMD_COMMIT] && !legal(working);
  endfunction

  // APB ACCESS
  // One access cycle: the read value is the state before the edge, a write acts at the edge.
  function void access(bit write, bit [11:0] paddr, bit [31:0] wdata, output bit [31:0] rdata,
                       output bit slverr);
    bit [11:0] addr = paddr & 12'hFFC;
    int fi = frame_index(addr);
    rdata = '0;
    slverr = refused(write, paddr, wdata);
    if (slverr) return;
    if (fi >= 0) begin
      if (write) working[fi] = wdata & frame_mask(fi);
      else rdata = working[fi];
    end else if (addr >= LTM_REG_CURVE0_BASE && addr <= LTM_REG_CURVE0_BASE + 4 * 80) begin
      if (write) begin
        curve[0][(addr-LTM_REG_CURVE0_BASE)>>2] = wdata[LTM_CURVE_W-1:0];
        curve_writes[0]++;
      end else rdata = 32'(curve[0][(addr-LTM_REG_CURVE0_BASE)>>2]);
    end else if (addr >= LTM_REG_CURVE1_BASE && addr <= LTM_REG_CURVE1_BASE + 4 * 80) begin
      if (write) begin
        curve[1][(addr-LTM_REG_CURVE1_BASE)>>2] = wdata[LTM_CURVE_W-1:0];
        curve_writes[1]++;
      end else rdata = 32'(curve[1][(addr-LTM_REG_CURVE1_BASE)>>2]);
    end else if (addr >= LTM_REG_CNT_BASE + 4 && addr <= LTM_REG_CNT_BASE + 28) begin
      rdata = cnt[(addr-LTM_REG_CNT_BASE)>>2];
    end else begin
      case (addr)
        LTM_REG_ID: rdata = LTM_ID_VALUE;
        LTM_REG_STATUS: rdata = status();
        LTM_REG_COMMAND: begin
          if (write && wdata[LTM_CMD_COMMIT]) begin
            committed = working;
            commit_pending = 1;
          end
          if (write && wdata[LTM_CMD_CLEAR_COUNTERS]) for (int i = 1; i < LTM_EV_N; i++) cnt[i] = 0;
        end
        LTM_REG_IRQ_STATUS: begin
          if (write) irq_status &= ~wdata[LTM_EV_N-1:0];
          else rdata = 32'(irq_status);
        end
        default: begin
          if (write) irq_enable = wdata[LTM_EV_N-1:0];
          else rdata = 32'(irq_enable);
        end
      endcase
    end
  endfunction
endclass
