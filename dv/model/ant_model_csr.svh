// Register file, commit and restart, shadow banks and tables.
class ant_model_csr;
  bit [31:0] working[64];
  bit [31:0] active[64];
  bit commit_pending;
  bit restart_pending;
  ant_cfg bank[2];
  ant_tables tables;
  bit [5:0] tbl_index;
  ant_defect_map map;
  bit dpcs_before_capture[2];
  longint capture_cycle;
  longint write_cycle;
  bit tbl_bank;
  bit [1:0] tbl_select;

  function new();
    reset();
  endfunction

  // FIELD MASKS AND RESET VALUES
  static function bit [31:0] field_mask(bit [11:0] addr);
    case (addr & 12'hFFC)
      ANT_REG_CTRL: return 32'h0000_1FFF;
      ANT_REG_FRAME_SIZE: return 32'h0FFF_0FFF;
      ANT_REG_FRAME_TIMEOUT: return 32'h00FF_FFFF;
      ANT_REG_LINE_TIMEOUT: return 32'h0000_FFFF;
      ANT_REG_BLACK0, ANT_REG_BLACK1, ANT_REG_BLACK2:
      return 32'h0000_0FFF;
      ANT_REG_RATIO1, ANT_REG_RATIO2: return 32'h0000_FFFF;
      ANT_REG_GAIN: return 32'h0000_0777;
      ANT_REG_KNEE0, ANT_REG_KNEE1, ANT_REG_KNEE2:
      return 32'h0FFF_0FFF;
      ANT_REG_FLOOR: return 32'h0000_FFFF;
      ANT_REG_GHOST: return 32'h0000_FFFF;
      ANT_REG_ME_ZERO: return 32'h7FFF_0FFF;
      ANT_REG_TNR_CAP: return 32'h0000_00FF;
      ANT_REG_TNR_OCC: return 32'h0000_03FF;
      ANT_REG_TNR_SPATIAL: return 32'h00FF_FFFF;
      ANT_REG_TNR_EDGE: return 32'h0000_03FF;
      ANT_REG_REF_BASE_A, ANT_REG_REF_BASE_B: return 32'hFFFF_F000;
      ANT_REG_REF_PITCH: return 32'h0000_FE00;
      ANT_REG_REF_RD_WDOG, ANT_REG_REF_WR_WDOG: return 32'h0000_FFFF;
      ANT_REG_REF_B_DEADLINE: return 32'h000F_FFFF;
      ANT_REG_DPC_CTRL: return 32'h0000_0FFF;
      default: return 32'h0;
    endcase
  endfunction

  static function bit [31:0] reset_value(bit [11:0] addr);
    case (addr & 12'hFFC)
      ANT_REG_CTRL: return 32'h0000_1716;
      ANT_REG_FRAME_SIZE: return {4'd0, 12'd2160, 4'd0, 12'd3840};
      ANT_REG_FRAME_TIMEOUT: return 32'h0010_0000;
      ANT_REG_LINE_TIMEOUT: return 32'd6400;
      ANT_REG_BLACK0, ANT_REG_BLACK1, ANT_REG_BLACK2:
      return 32'd64;
      ANT_REG_RATIO1: return 32'h0000_0800;
      ANT_REG_RATIO2: return 32'h0000_4000;
      ANT_REG_KNEE0, ANT_REG_KNEE1, ANT_REG_KNEE2:
      return {4'd0, 12'd4032, 4'd0, 12'd3072};
      ANT_REG_FLOOR: return 32'h0000_0100;
      ANT_REG_GHOST: return 32'h0000_0900;
      ANT_REG_ME_ZERO: return {1'b0, 3'd2, 12'd1024, 4'd0, 12'd64};
      ANT_REG_TNR_CAP: return 32'h0000_00C0;
      ANT_REG_TNR_OCC: return 32'd48;
      ANT_REG_TNR_SPATIAL: return {8'd0, 8'd1, 8'd2, 8'd4};
      ANT_REG_TNR_EDGE: return 32'd16;
      ANT_REG_REF_BASE_B: return 32'h0100_0000;
      ANT_REG_REF_PITCH: return 32'd7680;
      ANT_REG_REF_RD_WDOG, ANT_REG_REF_WR_WDOG: return 32'd4096;
      ANT_REG_REF_B_DEADLINE: return 32'd65536;
      ANT_REG_DPC_CTRL: return 32'd640;
      default: return 32'h0;
    endcase
  endfunction

  function void reset();
    for (int i = 0; i < 64; i++) begin
      working[i] = reset_value(12'(4 * i));
      active[i] = reset_value(12'(4 * i));
    end
    commit_pending = 0;
    restart_pending = 0;
    bank[0] = decode(active, 0);
    bank[1] = decode(active, 0);
    tables = new;
    map = new;
    dpcs_before_capture[0] = 0;
    dpcs_before_capture[1] = 0;
    capture_cycle = -1;
    write_cycle = 0;
    tbl_index = 0;
    tbl_bank = 0;
    tbl_select = 0;
  endfunction

  // DECODE
  static function int word(bit [11:0] addr);
    return int'(addr) >> 2;
  endfunction

  static function ant_cfg decode(bit [31:0] r[64], bit restart);
    ant_cfg c = new;
    bit [31:0] v;
    v = r[word(ANT_REG_CTRL)];
    c.en = v[0];
    c.expn = (v[2:1] == 0) ? 1 : int'(v[2:1]);
    c.frac = (v[4:3] == 3) ? 2 : int'(v[4:3]);
    c.nbank = v[5];
    c.sbank = v[6];
    c.abank = v[7];
    c.tnr_en = v[8];
    c.me_en = v[9];
    c.ghost_en = v[10];
    c.dpcs_en = v[11];
    c.dpcd_en = v[12];
    c.restart = restart;
    v = r[word(ANT_REG_FRAME_SIZE)];
    c.width = int'(v[11:0]);
    c.height = int'(v[27:16]);
    c.fto = longint'(r[word(ANT_REG_FRAME_TIMEOUT)]);
    c.lto = longint'(r[word(ANT_REG_LINE_TIMEOUT)]);
    for (int e = 0; e < 3; e++) begin
      v = r[word(ANT_REG_BLACK0)+e];
      c.black[e] = int'(v[11:0]);
      v = r[word(ANT_REG_KNEE0)+e];
      c.knee[e] = int'(v[11:0]);
      c.sat[e] = int'(v[27:16]);
      v = r[word(ANT_REG_GAIN)];
      c.gain[e] = int'(v[4*e+:3]);
    end
    c.ratio[0] = 256;
    c.ratio[1] = int'(r[word(ANT_REG_RATIO1)]);
    c.ratio[2] = int'(r[word(ANT_REG_RATIO2)]);
    c.floor_level = int'(r[word(ANT_REG_FLOOR)]);
    c.ghost_k2 = int'(r[word(ANT_REG_GHOST)]);
    v = r[word(ANT_REG_ME_ZERO)];
    c.zero_coarse = int'(v[11:0]);
    c.zero_refine = int'(v[27:16]);
    c.zero_shift = int'(v[30:28]);
    c.cap = int'(r[word(ANT_REG_TNR_CAP)]);
    c.occ = int'(r[word(ANT_REG_TNR_OCC)]);
    v = r[word(ANT_REG_TNR_SPATIAL)];
    c.spwc = int'(v[7:0]);
    c.spwe = int'(v[15:8]);
    c.spwd = int'(v[23:16]);
    v = r[word(ANT_REG_TNR_EDGE)];
    c.edge_limit = int'(v[9:0]);
    c.base[0] = r[word(ANT_REG_REF_BASE_A)];
    c.base[1] = r[word(ANT_REG_REF_BASE_B)];
    c.pitch = int'(r[word(ANT_REG_REF_PITCH)]);
    c.rd_wdog = int'(r[word(ANT_REG_REF_RD_WDOG)]);
    c.wr_wdog = int'(r[word(ANT_REG_REF_WR_WDOG)]);
    c.deadline = int'(r[word(ANT_REG_REF_B_DEADLINE)]);
    c.dpc_thr = int'(r[word(ANT_REG_DPC_CTRL)]);
    return c;
  endfunction

  static function bit is_frame_reg(bit [11:0] addr);
    bit [11:0] word = addr & 12'hFFC;
    return word >= ANT_REG_CTRL && word <= ANT_REG_DPC_CTRL && word != ANT_REG_COMMAND &&
        field_mask(word) != 0;
  endfunction

  static function ant_cfg decode_reset();
    bit [31:0] r[64];
    for (int i = 0; i < 64; i++) r[i] = reset_value(12'(4 * i));
    return decode(r, 0);
  endfunction

  // CONFIGURATION A FRAME START WOULD TAKE NOW
  function ant_cfg cfg_next();
    if (commit_pending) return decode(working, restart_pending);
    return decode(active, restart_pending);
  endfunction

  // ACCEPTED EXPOSURE-0 FRAME START, TAKEN IN THE CYCLE AFTER THE BEAT
  function ant_cfg capture(bit parity, longint beat_cycle);
    ant_cfg c = cfg_next();
    dpcs_before_capture[0] = bank[0].dpcs_en;
    dpcs_before_capture[1] = bank[1].dpcs_en;
    capture_cycle = beat_cycle + 1;
    if (commit_pending) active = working;
    commit_pending = 0;
    restart_pending = 0;
    bank[parity] = c;
    return c;
  endfunction

  // A map write in the capture cycle is checked against the banks before the capture.
  function bit map_locked();
    if (write_cycle == capture_cycle) return dpcs_before_capture[0] || dpcs_before_capture[1];
    return bank[0].dpcs_en || bank[1].dpcs_en;
  endfunction

  // APB WRITE, RETURNS 1 FOR PSLVERR
  function bit write(bit [11:0] addr, bit [31:0] data, ref int unsigned counters[18]);
    bit [5:0] index = addr[7:2];
    if (is_frame_reg(addr)) begin
      working[index] = data & field_mask(addr);
      if (addr[11:2] == ANT_REG_CTRL[11:2]) begin
        if (data[2:1] == 2'd0) working[index][2:1] = 2'd1;
        if (data[4:3] == 2'd3) working[index][4:3] = 2'd2;
      end
      return 0;
    end
    case (addr & 12'hFFC)
      ANT_REG_COMMAND: begin
        if (data[ANT_CMD_COMMIT]) commit_pending = 1;
        if (data[ANT_CMD_RESTART]) restart_pending = 1;
        return 0;
      end
      ANT_REG_IRQ_STATUS, ANT_REG_IRQ_ENABLE: return 0;
      ANT_REG_DPC_MAP_CTRL: begin
        if (map_locked()) return 1;
        if (data[0]) map.count = 0;
        return 0;
      end
      ANT_REG_CNT_CLEAR: begin
        for (int i = 0; i < ANT_EV_N; i++) if (data[i]) counters[i] = 0;
        return 0;
      end
      ANT_REG_TBL_CTRL: begin
        tbl_index = data[5:0];
        tbl_bank = data[8];
        tbl_select = data[13:12];
        return 0;
      end
      ANT_REG_TBL_DATA: begin
        if (tbl_select == 2'd3) return 1;
        case (tbl_select)
          ANT_TBL_NOISE:
          if (int'(tbl_index) < ANT_NOISE_ENTRIES) tables.noise[tbl_bank][5'(tbl_index)] = data;
          ANT_TBL_SIGMA: tables.sigma[tbl_bank][tbl_index] = data[15:0];
          ANT_TBL_ALPHA: tables.alpha[tbl_bank][tbl_index] = data[7:0];
          default: ;
        endcase
        tbl_index = tbl_index + 1;
        return 0;
      end
      ANT_REG_DPC_MAP_DATA: begin
        if (map_locked() || map.count >= ANT_DPC_MAP_ENTRIES) return 1;
        map.x[map.count] = data[11:0];
        map.y[map.count] = data[27:16];
        map.count++;
        return 0;
      end
      default: return 1;
    endcase
  endfunction
endclass
