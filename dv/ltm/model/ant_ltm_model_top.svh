// One frame as the model follows it from its open to its last output beat.
class ant_ltm_frame;
  int number;
  bit parity;
  ant_ltm_cfg cfg;
  bit [LTM_CURVE_W-1:0] curve[LTM_CURVE_N];  // the frame's bank when it opened
  ant_ltm_grid active;  // null when no grid is valid for the frame
  ant_ltm_splat splat;
  ant_ltm_grid built;
  bit fault;
  bit complete;
  bit timed_out;
  bit cut;
  int repaired_lines;
  int beats_out;
endclass

// BLOCK MODEL
// Fed with every accepted input beat, every cycle that counts toward the frame timeout and
// every APB access, it predicts each output beat in order, the registers and the events.
class ant_ltm_model;
  typedef enum int {
    NO_FRAME,
    OPEN,
    COMPLETE
  } state_e;

  ant_ltm_model_csr csr;
  ant_ltm_beat out_q[$];
  ant_ltm_frame frames[$];  // every frame opened, oldest first
  int frames_opened;
  int beats_predicted;
  int smoothed_frames;  // frames whose build blended in the active grid
  longint local_quads;  // quads that took B from a grid
  longint local_quads_moved;  // of those, quads with B != L

  // INPUT STATE
  state_e state;
  ant_ltm_frame cur;  // frame open or last opened
  ant_ltm_grid active;  // active grid between frames, null when none is valid
  bit next_parity;
  int line;
  int beat;
  bit dropping;  // long line, dropping up to TLAST
  bit line_repaired;
  bit [LTM_CARRY_W-1:0] line_carry;
  bit [LTM_BEAT_W-1:0] line_buf[];
  bit [LTM_BEAT_W-1:0] even_buf[];
  bit even_repaired;
  bit [LTM_CARRY_W-1:0] even_carry;
  int odd_gain[];  // d of every quad of the line pair, signed Q5.10
  int odd_gain_global[];  // the same with B = Lf
  int idle;

  function new();
    csr = new;
    reset();
  endfunction

  function void reset();
    csr.reset();
    out_q.delete();
    state = NO_FRAME;
    cur = null;
    active = null;
    next_parity = 0;
    line = 0;
    beat = 0;
    dropping = 0;
    idle = 0;
  endfunction

  function ant_ltm_cfg cfg();
    return cur.cfg;
  endfunction

  // FRAME OPEN
  function void open_frame();
    ant_ltm_frame f = new;
    ant_ltm_frame last = cur;
    f.number = frames_opened++;
    f.parity = next_parity;
    next_parity = !next_parity;
    f.cfg = csr.committed_cfg();
    f.curve = csr.curve[f.cfg.curve_bank];
    f.splat = new;
    csr.commit_pending = 0;

    // Grid ownership
    if (last != null && !last.fault && f.cfg.same_geometry(last.cfg)) active = last.built;
    else if (active != null && !f.cfg.same_geometry(active.cfg)) active = null;
    if (last != null && last.fault) csr.raise(LTM_EV_GRID_DROP);
    f.active = active;
    csr.grid_valid = active != null;

    cur = f;
    frames.push_back(f);
    state = OPEN;
    csr.frame_open = 1;
    line = 0;
    beat = 0;
    dropping = 0;
    idle = 0;
    line_buf = new[f.cfg.beats()];
    even_buf = new[f.cfg.beats()];
    odd_gain = new[f.cfg.beats() * 2];
    odd_gain_global = new[f.cfg.beats() * 2];
  endfunction

  // INPUT
  function void in_beat(bit [LTM_BEAT_W-1:0] data, bit [LTM_TUSER_IN_W-1:0] user, bit last);
    idle = 0;
    if (state == OPEN && user[0]) begin
      csr.raise(LTM_EV_CUT_FRAME);
      cur.cut = 1;
      close_early();
    end
    if (state != OPEN) begin
      if (user[0] && csr.committed[0][LTM_CTRL_EN]) open_frame();
      else begin
        if (state == COMPLETE) begin
          csr.raise(LTM_EV_EXTRA_BEAT);
          cur.fault = 1;
        end else csr.raise(LTM_EV_OUTSIDE_BEAT);
        return;
      end
    end
    if (dropping) begin
      if (last) begin
        dropping = 0;
        next_line();
      end
      return;
    end
    if (beat == 0) begin
      line_carry = user[LTM_TUSER_IN_W-1:1];
      line_repaired = 0;
    end
    put_beat(data);
    if (beat == cfg().beats()) begin
      // A missing TLAST on the last beat makes the line long. Line H-1 still ends there, and
      // what follows it up to TLAST is extra.
      if (!last) begin
        csr.raise(LTM_EV_LONG_LINE);
        line_repaired = 1;
        dropping = line != cfg().height - 1;
      end
      finish_line();
      if (!dropping) next_line();
    end else if (last) begin
      csr.raise(LTM_EV_SHORT_LINE);
      line_repaired = 1;
      pad_line();
    end
  endfunction

  // A frame start offered and not taken. The cut is decided at the first such offer, so the
  // frame closes even if the sender withdraws the beat.
  function void in_offer_start();
    if (state != OPEN) return;
    csr.raise(LTM_EV_CUT_FRAME);
    cur.cut = 1;
    close_early();
  endfunction

  // One cycle with the block ready and no beat offered
  function void in_idle();
    if (state != OPEN || cfg().fto == 0) return;
    idle++;
    if (idle >= cfg().fto) begin
      csr.raise(LTM_EV_TIMEOUT);
      cur.timed_out = 1;
      close_early();
      state = NO_FRAME;
      csr.frame_open = 0;
    end
  endfunction

  // REPAIR
  function void pad_line();
    while (beat < cfg().beats()) put_beat('0);
    finish_line();
    next_line();
  endfunction

  // Completes the line in progress and generates every line the frame still owes.
  function void close_early();
    cur.fault = 1;
    if (dropping) begin
      dropping = 0;
      next_line();
    end else if (beat > 0) begin
      line_repaired = 1;
      pad_line();
    end
    while (state == OPEN) begin
      line_carry = '0;
      line_repaired = 1;
      pad_line();
    end
  endfunction

  // LINES
  function void put_beat(bit [LTM_BEAT_W-1:0] data);
    line_buf[beat] = data;
    if (line % 2 == 0) even_buf[beat] = data;
    else pair_beat(beat);
    beat++;
  endfunction

  function void finish_line();
    if (line_repaired) cur.repaired_lines++;
    if (line_repaired) cur.fault = 1;
    if (line % 2 == 0) begin
      even_repaired = line_repaired;
      even_carry = line_carry;
    end else begin
      for (int b = 0; b < cfg().beats(); b++) odd_beat(b);
    end
  endfunction

  function void next_line();
    line++;
    beat = 0;
    if (line == cfg().height) begin
      state = COMPLETE;
      csr.frame_open = 0;
      cur.complete = 1;
      cur.built = ant_ltm_build::build(cur.splat, cur.cfg, cur.active, cur.number);
      if (cur.active != null && cur.cfg.rate < 256) smoothed_frames++;
    end
  endfunction

  // PAIR AND ODD BEATS
  static function int pixel(bit [LTM_BEAT_W-1:0] d, int lane);
    return int'(d[LTM_PIX_W*lane+:LTM_PIX_W]);
  endfunction

  function void pair_beat(int b);
    ant_ltm_cfg c = cfg();
    bit [LTM_BEAT_W-1:0] top = even_buf[b];
    bit [LTM_BEAT_W-1:0] bot = line_buf[b];
    bit [LTM_OUT_BEAT_W-1:0] out = '0;
    bit [LTM_OUT_BEAT_W-1:0] out_global = '0;
    int k = line / 2;
    for (int q = 0; q < LTM_QUADS; q++) begin
      int pix[4];
      int l;
      int lf;
      int base;
      int j = 2 * b + q;
      pix[0] = pixel(top, 2 * q);
      pix[1] = pixel(top, 2 * q + 1);
      pix[2] = pixel(bot, 2 * q);
      pix[3] = pixel(bot, 2 * q + 1);
      l = ant_ltm_math::quad_log(pix, c);
      lf = ant_ltm_math::quad_log_fine(pix, c);
      cur.splat.add(2 * j, 2 * k, l, c);
      if (c.local_mode && cur.active != null) begin
        base = cur.active.slice(2 * j, 2 * k, l, c);
        local_quads++;
        if (base != lf) local_quads_moved++;
      end else base = lf;
      odd_gain[j] = ant_ltm_math::log_gain(base, lf, c.k, cur.curve);
      out[LTM_OUT_PIX_W*(2*q)+:LTM_OUT_PIX_W] = 12'(ant_ltm_math::out_pixel(odd_gain[j], pix[0]));
      out[LTM_OUT_PIX_W*(2*q+1)+:LTM_OUT_PIX_W] = 12'(ant_ltm_math::out_pixel(odd_gain[j], pix[1]));
      odd_gain_global[j] = ant_ltm_math::log_gain(lf, lf, c.k, cur.curve);
      for (int n = 0; n < 2; n++)
      out_global[LTM_OUT_PIX_W*(2*q+n)+:LTM_OUT_PIX_W] =
          12'(ant_ltm_math::out_pixel(odd_gain_global[j], pix[n]));
    end
    emit(out, out_global, line - 1, b, even_carry, even_repaired);
  endfunction

  function void odd_beat(int b);
    bit [LTM_OUT_BEAT_W-1:0] out = '0;
    bit [LTM_OUT_BEAT_W-1:0] out_global = '0;
    for (int n = 0; n < LTM_LANES; n++) begin
      out[LTM_OUT_PIX_W*n+:LTM_OUT_PIX_W] =
          12'(ant_ltm_math::out_pixel(odd_gain[2*b+n/2], pixel(line_buf[b], n)));
      out_global[LTM_OUT_PIX_W*n+:LTM_OUT_PIX_W] =
          12'(ant_ltm_math::out_pixel(odd_gain_global[2*b+n/2], pixel(line_buf[b], n)));
    end
    emit(out, out_global, line, b, line_carry, line_repaired);
  endfunction

  function void emit(bit [LTM_OUT_BEAT_W-1:0] data, bit [LTM_OUT_BEAT_W-1:0] global_data, int y,
                     int b, bit [LTM_CARRY_W-1:0] carry, bit repaired);
    ant_ltm_beat o = new;
    o.data = data;
    o.global_data = global_data;
    o.user = {repaired, carry, y == 0 && b == 0};
    o.last = b == cfg().beats() - 1;
    o.frame = cur.number;
    o.line = y;
    o.index = b;
    out_q.push_back(o);
    beats_predicted++;
    cur.beats_out++;
    if (y == cfg().height - 1 && o.last) csr.raise(LTM_EV_FRAME_DONE);
  endfunction

  // APB
  function void apb(bit write, bit [11:0] addr, bit [31:0] wdata, output bit [31:0] rdata,
                    output bit slverr);
    csr.access(write, addr, wdata, rdata, slverr);
  endfunction
endclass
