// HDR merge, integer steps exactly as specified.
class ant_model_mrg;
  int unsigned frame_n;
  int unsigned frame_f;
  int unsigned ratio[3];
  int unsigned black[3];
  int unsigned knee[3];
  int unsigned sat[3];
  int unsigned noise_a[3];
  int unsigned noise_b[3];
  bit [31:0] r2[3];
  int unsigned mr[3];
  int er[3];
  int unsigned span[3];
  int ks[3];
  int unsigned rs[3];
  int unsigned q[3];
  int unsigned fl[3];
  int unsigned cf[3];
  bit ghost_en;
  int unsigned k2;
  int unsigned mk;
  int kk;

  // ARITHMETIC HELPERS
  static function int lod(longint unsigned v);
    for (int i = 63; i >= 0; i--) if (v[i]) return i;
    return -1;
  endfunction

  static function void norm(longint unsigned v, output int unsigned m, output int k);
    k = lod(v);
    if (k >= 15) m = int'(v >> (k - 15));
    else m = int'(v << (15 - k));
  endfunction

  static function int unsigned seed(int i);
    return (int'(1 << 24) + (2 * i + 129)) / (2 * (2 * i + 129));
  endfunction

  static function int unsigned recip(int unsigned m);
    longint t;
    longint p;
    longint d;
    longint h;
    longint g;
    t = longint'(seed(int'(m[14:9])));
    p = longint'(m) * t;
    d = (longint'(1) << 31) - p;
    h = d >>> 9;
    g = t * (h < 0 ? -h : h);
    if (h >= 0) return int'(t + (g >> 22));
    return int'(t - (g >> 22));
  endfunction

  // FRAME CONSTANTS
  function void setup(ant_cfg c, ant_tables t);
    bit [31:0] entry;
    int unsigned m;
    int k;
    longint unsigned v;
    frame_n = c.expn < 1 ? 1 : c.expn;
    frame_f = c.frac > 2 ? 2 : c.frac;
    ghost_en = c.ghost_en;
    k2 = c.ghost_k2;
    mk = 0;
    kk = 0;
    if (k2 > 0) norm(longint'(k2), mk, kk);
    for (int e = 0; e < 3; e++) begin
      ratio[e] = c.ratio[e];
      black[e] = c.black[e];
      knee[e] = c.knee[e];
      sat[e] = c.sat[e];
      entry = t.noise[c.nbank][8*e+c.gain[e]];
      noise_a[e] = {16'd0, entry[15:0]};
      noise_b[e] = {16'd0, entry[31:16]};
      r2[e] = ratio[e] * ratio[e];
      mr[e] = 0;
      er[e] = 0;
      if (r2[e] > 0) begin
        norm(longint'(r2[e]), mr[e], k);
        er[e] = k - 15;
      end
      span[e] = sat[e] > knee[e] ? sat[e] - knee[e] : 0;
      ks[e] = 0;
      rs[e] = 0;
      if (span[e] > 0) begin
        norm(longint'(span[e]), m, ks[e]);
        rs[e] = recip(m);
      end
      fl[e] = (e == int'(frame_n) - 1) ? (c.floor_level > 32768 ? 32768 : (c.floor_level < 1 ? 1 : c.floor_level)) : 0;
      v = (sat[e] > black[e] ? longint'(sat[e]) - longint'(black[e]) : 64'd0) * longint'(ratio[e]);
      v = v >> (8 - frame_f);
      cf[e] = v > 64'd1048575 ? 1048575 : int'(v);
    end
    for (int e = 0; e < 3; e++) begin
      q[e] = 0;
      if (e < int'(frame_n) - 1) begin
        if (ratio[e] == 0) q[e] = 4095;
        else begin
          norm(longint'(ratio[e]), m, k);
          v = (longint'(ratio[frame_n-1]) * longint'(recip(m))) >> (16 + k);
          v = v + (v >> 4) + 4;
          q[e] = v > 4095 ? 4095 : int'(v);
        end
      end
    end
  endfunction

  // GHOST TEST
  function void ghost(longint unsigned y[3], bit satf[3], bit [2:0] unt, int unsigned mv[3], int ev[3],
                      output bit gh[3]);
    int n = int'(frame_n);
    int r = -1;
    longint unsigned d;
    longint unsigned sq;
    longint unsigned vs;
    longint unsigned tp;
    int unsigned md;
    int kd;
    int unsigned ml;
    int el;
    int eb;
    int de;
    int unsigned mb;
    int unsigned mo;
    int unsigned msum;
    int es;
    int unsigned mt;
    int exp_limit;
    int t;
    for (int e = 0; e < n && r < 0; e++) if (!unt[e] && !satf[e]) r = e;
    for (int e = 0; e < n && r < 0; e++) if (!satf[e]) r = e;
    if (r < 0) r = n - 1;
    for (int e = 0; e < 3; e++) begin
      gh[e] = 0;
      if (!ghost_en || e >= n || e == r || unt[e] || unt[r]) continue;
      d = y[e] > y[r] ? y[e] - y[r] : y[r] - y[e];
      if (d == 0 || (y[e] <= y[r] && satf[e])) continue;
      if (k2 == 0) begin
        gh[e] = 1;
        continue;
      end

      // Squared difference
      norm(d, md, kd);
      sq = longint'(md) * longint'(md);
      t = sq >= 64'h8000_0000 ? 16 : 15;
      ml = int'((sq >> t) & 64'hFFFF);
      el = 2 * kd + t - 46;

      // Threshold from the variance sum
      if (ev[e] >= ev[r]) begin
        eb = ev[e];
        de = ev[e] - ev[r];
        mb = mv[e];
        mo = mv[r];
      end else begin
        eb = ev[r];
        de = ev[r] - ev[e];
        mb = mv[r];
        mo = mv[e];
      end
      vs = longint'(mb) + (de >= 16 ? 64'd0 : (longint'(mo) >> de));
      if (vs >= 64'h1_0000) begin
        msum = int'(vs >> 1);
        es = eb + 1;
      end else begin
        msum = int'(vs);
        es = eb;
      end
      tp = longint'(msum) * longint'(mk);
      t = tp >= 64'h8000_0000 ? 16 : 15;
      mt = int'((tp >> t) & 64'hFFFF);
      exp_limit = es + kk + t - 23;
      gh[e] = el > exp_limit || (el == exp_limit && ml > mt);
    end
  endfunction

  // ONE PIXEL
  function bit [19:0] pixel(int unsigned x[3], bit [2:0] unt);
    int unsigned p[3];
    longint unsigned y[3];
    bit satf[3];
    bit excl[3];
    int unsigned rb[3];
    int unsigned ro[3];
    int unsigned mv[3];
    int ev[3];
    longint unsigned wp[3];
    int unsigned wn[3];
    int ew[3];
    int unsigned wa[3];
    bit gh[3];
    int emax;
    bit any;
    int unsigned cval;
    longint unsigned s;
    longint unsigned pv;
    int unsigned msv;
    int ksv;
    int k;
    int tsh;
    int unsigned w;
    int unsigned mw;
    int kw;
    int unsigned rw;
    int largest;
    int unsigned share[3];
    int unsigned rest;
    longint unsigned acc;
    longint unsigned out;
    longint unsigned prod;

    for (int e = 0; e < 3; e++) begin
      p[e] = x[e] > black[e] ? x[e] - black[e] : 0;
      y[e] = longint'(p[e]) * longint'(ratio[e]);
      satf[e] = x[e] >= sat[e];
      if (satf[e]) rb[e] = 0;
      else if (x[e] <= knee[e]) rb[e] = 32768;
      else begin
        cval = sat[e] - x[e];
        if (cval < q[e]) cval = q[e];
        prod = (longint'(cval) * longint'(rs[e])) >> (ks[e] + 1);
        rb[e] = prod > 32768 ? 32768 : int'(prod);
      end
    end

    for (int e = 0; e < 3; e++) begin
      excl[e] = e >= int'(frame_n);
      if (unt[e] && !excl[e])
        for (int j = 0; j < int'(frame_n); j++) if (j != e && !unt[j] && !satf[j]) excl[e] = 1;
      ro[e] = excl[e] ? 0 : (rb[e] > fl[e] ? rb[e] : fl[e]);
    end

    // VARIANCE
    for (int e = 0; e < 3; e++) begin
      s = longint'(noise_a[e]) * longint'(p[e]) + 256 * longint'(noise_b[e]);
      mv[e] = 32768;
      ev[e] = -15;
      if (s > 0 && r2[e] > 0) begin
        norm(s, msv, ksv);
        pv = longint'(msv) * longint'(mr[e]);
        tsh = pv >= 64'h8000_0000 ? 16 : 15;
        mv[e] = int'((pv >> tsh) & 64'hFFFF);
        ev[e] = (ksv - 15) + er[e] + tsh - 24;
        if (ev[e] < -15) begin
          mv[e] = 32768;
          ev[e] = -15;
        end
      end
    end

    ghost(y, satf, unt, mv, ev, gh);

    // WEIGHTS
    any = 0;
    emax = 0;
    for (int e = 0; e < 3; e++) begin
      wp[e] = longint'(ro[e]) * longint'(recip(mv[e]));
      wn[e] = 0;
      ew[e] = 0;
      if (wp[e] > 0) begin
        norm(wp[e], wn[e], k);
        ew[e] = k - ev[e];
        if (!gh[e] && (!any || ew[e] > emax)) begin
          emax = ew[e];
          any = 1;
        end
      end
    end
    w = 0;
    for (int e = 0; e < 3; e++) begin
      wa[e] = (wp[e] > 0 && !gh[e] && emax - ew[e] <= 13) ? wn[e] >> (emax - ew[e] + 2) : 0;
      w += wa[e];
    end

    // SHARES
    if (w == 0) return 20'd0;
    norm(longint'(w), mw, kw);
    rw = recip(mw);
    largest = 0;
    for (int e = 1; e < 3; e++) if (wa[e] > wa[largest]) largest = e;
    rest = 0;
    for (int e = 0; e < 3; e++) begin
      share[e] = int'((longint'(wa[e]) * longint'(rw)) >> (kw + 1));
      if (e != largest) rest += share[e];
    end
    share[largest] = 32768 - rest;
    acc = 0;
    for (int e = 0; e < 3; e++) acc += longint'(share[e]) * y[e];
    out = (acc + (longint'(1) << (22 - frame_f))) >> (23 - frame_f);
    if (out > 64'd1048575) out = 1048575;

    // CLIP FLOOR
    for (int e = 0; e < int'(frame_n) - 1; e++)
    if (satf[e] && !excl[e] && !gh[e] && longint'(cf[e]) > out) out = longint'(cf[e]);
    return 20'(out);
  endfunction

  // WHOLE FRAME
  static function void run(ant_cfg c, ant_tables t, ant_ing_frame f, ref bit [19:0] merged[][]);
    ant_model_mrg m = new;
    int unsigned x[3];
    m.setup(c, t);
    merged = new[f.height];
    for (int yy = 0; yy < f.height; yy++) begin
      merged[yy] = new[f.width];
      for (int xx = 0; xx < f.width; xx++) begin
        for (int e = 0; e < 3; e++) x[e] = {20'd0, f.pix[e][yy][xx]};
        merged[yy][xx] = m.pixel(x, f.unt[yy]);
      end
    end
  endfunction
endclass
