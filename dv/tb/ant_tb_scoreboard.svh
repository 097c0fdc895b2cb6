// ONE OUTPUT FRAME AS THE SCOREBOARD CLOSED IT
typedef struct {
  int epoch;  // resets seen before the frame
  int number;
  bit restarted;
  bit unpredictable;
  bit whole;
  int errors;
  longint end_cycle;
  int moved_tiles;  // tiles the model gave a vector other than zero
} ant_frame_result_t;

// FRAME CUT BY A RESET
// Beats the block sent before the reset that no prediction covered yet, and the write bursts it
// issued before the reset for frames whose reference was not yet checked. The model of the ended
// epoch goes on taking the sensor stream, with no register write and no bus traffic, as if the
// reset had not come. The block is causal, so every beat it sent and every burst it issued before
// the reset must match the frames that model predicts.
class ant_cut;
  ant_model model;
  ant_out_beat beats[$];
  int epoch;
  longint reset_cycle;
  int number;  // frame the next beat belongs to
  ant_out_frame frame;
  int line;
  int beat;
  int compared;  // beats of the current frame
  int errors;

  // Reference writes
  ant_wr_burst bursts[$];
  longint burst_index;  // epoch index of bursts[0]
  ant_ref_frame refs[$];
  longint ref_first[$];  // epoch index of each frame's first burst
  longint next_first;  // of the next frame the model predicts
  bit ref_done;
  int ref_bursts[int];  // by frame number
  int ref_words[int];
  int ref_beats_owed[int];  // W beats of accepted bursts that the reset cut off
  int ref_bad[int];
endclass

// SCOREBOARD
// Output beats are matched in order against the model's frames. Reference writes of frame n are
// checked once the output of frame n+1 has ended, because frame n's writes all fall between the
// end of output frame n-1 and the end of output frame n+1.
class ant_scoreboard;
  ant_model model;
  ant_axi_responder axi;
  ant_out_sink sink;

  ant_out_frame cur;
  int line;
  int beat;
  int cur_errors;
  int dut_frames;
  longint frame_end[int];
  ant_ref_frame ref_pending[$];
  ant_ref_frame ref_seen[$];
  longint epoch_start;

  // Frames cut by a reset, still waiting for their prediction
  ant_cut cuts[$];
  bit epoch_output;  // an output beat arrived in this epoch
  longint epoch_first_beat;

  // Write bursts of the epoch by position: frame n's bursts follow frame n-1's.
  longint first_burst[int];
  longint bursts_expected;
  bit first_aw_checked;
  longint ahead_seen;
  bit order_off;  // a write give-up ended the positional check of this epoch

  // Mismatches of the beat compared last
  string diffs[$];

  // Output frames as the block sent them, kept when a test asks for them.
  bit capture;
  ant_out_frame captured[$];

  // RESULTS
  ant_frame_result_t results[$];
  int epoch;
  int frames_checked;
  int frames_data_checked;
  int frames_restarted;
  longint beats_checked;
  int cut_frames;
  longint cut_beats_checked;
  int cut_errors;
  int cut_ref_frames;
  longint cut_bursts_checked;
  longint cut_words_checked;
  int cut_ref_errors;
  longint order_bursts_checked;
  int order_errors;
  int ref_frames_checked;
  longint words_checked;
  int frame_errors;
  int geometry_errors;
  int ref_errors;

  function new(ant_model m, ant_axi_responder a, ant_out_sink s);
    model = m;
    axi = a;
    sink = s;
  endfunction

  // The model of the ended epoch is kept while beats or write bursts of its frames wait for a
  // prediction.
  function void on_reset(longint now, ant_model ended);
    ant_cut k = new;
    if (cur != null)
      ant_log::info($sformatf("scoreboard: frame %0d cut by reset at line %0d", cur.number, line));
    k.model = ended;
    k.beats = sink.beats;
    k.epoch = epoch;
    k.reset_cycle = now;
    k.number = dut_frames;
    if (k.beats.size() > 0)
      ant_log::info($sformatf("scoreboard: %0d beats of frame %0d sent before the reset wait for its prediction",
                              k.beats.size(), k.number));
    take_bursts(k);
    if (k.beats.size() > 0 || !k.ref_done) cuts.push_back(k);
    cur = null;
    sink.beats.delete();
    sink.frames_started = 0;
    frame_end.delete();
    ref_pending.delete();
    ref_seen.delete();
    dut_frames = 0;
    epoch_start = now;
    epoch_output = 0;
    first_burst.delete();
    bursts_expected = 0;
    first_aw_checked = 0;
    ahead_seen = 0;
    order_off = 0;
    axi.new_epoch();
    epoch++;
  endfunction

  // The bursts of frames whose reference was already checked are dropped, and the rest wait for
  // the frames they belong to. Frame n's bursts follow frame n-1's in the order of the model's
  // write sequence, so the k-th burst of the epoch belongs to a known frame and position.
  function void take_bursts(ant_cut k);
    longint from = bursts_expected;
    foreach (ref_pending[i]) begin
      k.refs.push_back(ref_pending[i]);
      k.ref_first.push_back(first_burst[ref_pending[i].number]);
      if (first_burst[ref_pending[i].number] < from) from = first_burst[ref_pending[i].number];
    end
    k.next_first = bursts_expected;
    k.bursts = axi.bursts;
    k.burst_index = axi.bursts_dropped;
    while (k.bursts.size() > 0 && k.burst_index < from) begin
      void'(k.bursts.pop_front());
      k.burst_index++;
    end

    // A give-up drops the rest of a frame's writes and discards frames that start while it is
    // pending, which the model does not predict, so no burst position after it is known.
    if (k.bursts.size() > 0 && (ended_giveup(k.model) || order_off)) begin
      ant_log::info($sformatf(
          "scoreboard: %0d write bursts issued before the reset in cycle %0d not compared, the epoch had a write give-up or changing watchdog limits",
          k.bursts.size(), k.reset_cycle));
      k.bursts.delete();
    end
    k.ref_done = k.bursts.size() == 0;
    if (k.bursts.size() > 0)
      ant_log::info($sformatf("scoreboard: %0d write bursts issued before the reset wait for their frames, from burst %0d of the epoch",
                              k.bursts.size(), k.burst_index));
  endfunction

  static function bit ended_giveup(ant_model m);
    return m.cnt[ANT_EV_WR_WDOG] != 0 || !m.cnt_exact[ANT_EV_WR_WDOG];
  endfunction

  function bit pending();
    return cur != null || model.out_q.size() > 0;
  endfunction

  function void frame_error(string msg);
    cur_errors++;
    if (cur_errors <= 4)
      ant_log::error($sformatf("frame %0d line %0d beat %0d: %s", cur.number, line, beat, msg));
  endfunction

  // OUTPUT BEATS
  function void step(longint now);
    ant_out_beat b;
    // No beat of a cut frame may follow the reset.
    if (!epoch_output && sink.beats.size() > 0) begin
      epoch_output = 1;
      epoch_first_beat = sink.beats[0].cycle;
      if (!sink.beats[0].user[0])
        ant_log::error($sformatf("output beat in cycle %0d, the first since cycle %0d, is not a frame start",
                                 sink.beats[0].cycle, epoch_start));
    end
    check_early_writes();
    while (sink.beats.size() > 0) begin
      if (cur == null) begin
        if (model.out_q.size() == 0) break;
        cur = model.out_q.pop_front();
        line = 0;
        beat = 0;
        cur_errors = 0;
        if (cur.number != dut_frames)
          ant_log::error($sformatf("expected frame number %0d but the output has started %0d frames",
                                   cur.number, dut_frames));
      end
      b = sink.beats.pop_front();
      compare(b);
    end
    take_refs();
    check_refs(now, 0);
    step_cuts();
  endfunction

  function void take_refs();
    ant_ref_frame r;
    while (model.ref_q.size() > 0) begin
      r = model.ref_q.pop_front();
      first_burst[r.number] = bursts_expected;
      bursts_expected += bursts_of(r);
      ref_pending.push_back(r);
    end
  endfunction

  // Write data comes from the same beats as the output, at most one beat ahead of it, so the first
  // burst of an epoch follows its first output beat. Any earlier burst, such as one of a frame cut
  // by the reset issued after the reset, is an error.
  function void check_early_writes();
    ant_wr_burst b;
    if (!first_aw_checked && axi.bursts_dropped == 0 && axi.bursts.size() > 0) begin
      b = axi.bursts[0];
      first_aw_checked = 1;
      if (!epoch_output || b.cycle <= epoch_first_beat)
        ant_log::error($sformatf("AW %08h in cycle %0d comes before the first output beat since cycle %0d",
                                 b.addr, b.cycle, epoch_start));
    end
    if (axi.w_ahead != ahead_seen) begin
      ant_log::error($sformatf("%0d W beats more than one burst ahead of the AW handshakes, the last by cycle %0d",
                               axi.w_ahead - ahead_seen, sys_cycle()));
      ahead_seen = axi.w_ahead;
    end
  endfunction

  function longint sys_cycle();
    return longint'(axi.sys.cycle);
  endfunction

  function void compare(ant_out_beat b);
    int beats_per_line = cur.width / 4;
    bit first = (line == 0 && beat == 0);
    bit last = (beat == beats_per_line - 1);
    if (b.user[0] && !first) begin
      geometry_errors++;
      frame_error($sformatf("frame start inside the frame, %0d of %0d lines sent", line,
                            cur.height));
      frame_done(0);
      sink.beats.push_front(b);
      return;
    end
    if (!b.user[0] && first) begin
      geometry_errors++;
      frame_error("first beat of the frame without tuser[0]");
    end
    if (first) dut_frames++;
    if (capture) keep(b, first);
    if (b.last != last) begin
      geometry_errors++;
      frame_error($sformatf("tlast %0d, expected %0d", b.last, last));
    end
    diff_beat(cur, line, beat, b);
    foreach (diffs[i]) frame_error(diffs[i]);
    beats_checked++;
    if (last) begin
      beat = 0;
      line++;
      if (line == cur.height) begin
        frame_end[cur.number] = b.cycle;
        frame_done(1);
      end
    end else begin
      beat++;
    end
  endfunction

  // Pixels and the per-line and per-frame sideband of beat k of line y
  function void diff_beat(ant_out_frame f, int y, int k, ant_out_beat b);
    diffs.delete();
    if (f.unpredictable) return;
    for (int i = 0; i < 4; i++)
    if (b.data[20*i+:20] != f.pix[y][4*k+i])
      diffs.push_back($sformatf("pixel x=%0d: got %05h expected %05h", 4 * k + i, b.data[20*i+:20],
                                f.pix[y][4*k+i]));
    if (b.user[3:1] != f.rep[y])
      diffs.push_back($sformatf("repaired %03b expected %03b", b.user[3:1], f.rep[y]));
    if (b.user[6:4] != f.unt[y])
      diffs.push_back($sformatf("untrusted %03b expected %03b", b.user[6:4], f.unt[y]));
    if (b.user[7] != f.restarted)
      diffs.push_back($sformatf("restarted %0d expected %0d", b.user[7], f.restarted));
  endfunction

  function void keep(ant_out_beat b, bit first);
    ant_out_frame k;
    if (first) begin
      k = new;
      k.number = cur.number;
      k.width = cur.width;
      k.height = cur.height;
      k.pix = new[cur.height];
      foreach (k.pix[y]) k.pix[y] = new[cur.width];
      captured.push_back(k);
    end
    if (captured.size() == 0) return;
    k = captured[$];
    if (k.number != cur.number) return;
    for (int i = 0; i < 4; i++) k.pix[line][4*beat+i] = b.data[20*i+:20];
  endfunction

  function void frame_done(bit whole);
    results.push_back('{epoch, int'(cur.number), cur.restarted, cur.unpredictable, whole, cur_errors,
                        sink.last_cycle, cur.moved_tiles});
    frames_checked++;
    if (!cur.unpredictable) frames_data_checked++;
    if (cur.restarted) frames_restarted++;
    if (cur_errors != 0 || !whole) begin
      frame_errors++;
      ant_log::error($sformatf("frame %0d (%0dx%0d, restarted %0d): %0d mismatching beats%s",
                               cur.number, cur.width, cur.height, cur.restarted, cur_errors,
                               whole ? "" : ", cut short"));
    end
    cur = null;
  endfunction

  // CUT FRAMES
  function void cut_error(ant_cut k, string msg);
    k.errors++;
    cut_errors++;
    if (k.errors <= 4)
      ant_log::error($sformatf("frame %0d cut by the reset in cycle %0d, line %0d beat %0d: %s",
                               k.number, k.reset_cycle, k.line, k.beat, msg));
  endfunction

  function void step_cuts();
    int i = 0;
    while (i < cuts.size()) begin
      ant_cut k = cuts[i];
      while (k.beats.size() > 0 && (k.frame != null || k.model.out_q.size() > 0)) begin
        if (k.frame == null) begin
          k.frame = k.model.out_q.pop_front();
          k.line = 0;
          k.beat = 0;
          k.compared = 0;
          if (k.frame.number != k.number)
            ant_log::error($sformatf("cut frame: the model of the ended epoch predicted frame %0d, the block sent frame %0d",
                                     k.frame.number, k.number));
        end
        compare_cut(k, k.beats.pop_front());
      end
      if (k.beats.size() == 0 && k.frame != null) cut_done(k);
      step_cut_refs(k);
      if (k.beats.size() == 0 && k.ref_done) cuts.delete(i);
      else i++;
    end
  endfunction

  function void compare_cut(ant_cut k, ant_out_beat b);
    bit first = (k.line == 0 && k.beat == 0);
    bit last = (k.beat == k.frame.width / 4 - 1);
    if (b.user[0] && !first) begin
      cut_error(k, "frame start inside the frame");
      cut_done(k);
      k.number++;
      k.beats.push_front(b);
      return;
    end
    if (!b.user[0] && first) cut_error(k, "first beat of the frame without tuser[0]");
    if (b.last != last) cut_error(k, $sformatf("tlast %0d, expected %0d", b.last, last));
    diff_beat(k.frame, k.line, k.beat, b);
    foreach (diffs[j]) cut_error(k, diffs[j]);
    k.compared++;
    cut_beats_checked++;
    if (!last) begin
      k.beat++;
    end else begin
      k.beat = 0;
      k.line++;
      if (k.line == k.frame.height) begin
        cut_done(k);
        k.number++;
      end
    end
  endfunction

  function void cut_done(ant_cut k);
    string scope = "";
    if (k.frame.unpredictable) scope = " (geometry only, frame not predictable)";
    cut_frames++;
    ant_log::info($sformatf(
        "scoreboard: frame %0d cut by the reset in cycle %0d: %0d beats compared, %0d whole lines and %0d beats of %0dx%0d%s, %0d mismatches",
        k.frame.number, k.reset_cycle, k.compared, k.line, k.beat, k.frame.width, k.frame.height,
        scope, k.errors));
    k.frame = null;
  endfunction

  // CUT REFERENCE WRITES
  function void cut_ref_error(ant_cut k, int number, string msg);
    cut_ref_errors++;
    k.ref_bad[number]++;
    if (k.ref_bad[number] <= 4)
      ant_log::error($sformatf("reference frame %0d cut by the reset in cycle %0d: %s", number,
                               k.reset_cycle, msg));
  endfunction

  // Bursts are compared as the model of the ended epoch predicts their frames. A burst that the
  // reset cut after some of its W beats is compared on the beats taken.
  function void step_cut_refs(ant_cut k);
    ant_ref_frame r;
    int i;
    int words;
    string scope;
    if (k.ref_done) return;
    while (k.model.ref_q.size() > 0) begin
      r = k.model.ref_q.pop_front();
      k.refs.push_back(r);
      k.ref_first.push_back(k.next_first);
      k.next_first += bursts_of(r);
    end
    while (k.bursts.size() > 0 && k.burst_index < k.next_first) begin
      i = 0;
      while (i < k.refs.size() && k.burst_index >= k.ref_first[i] + bursts_of(k.refs[i])) i++;
      if (i == k.refs.size()) begin
        ant_log::error($sformatf("write burst %0d before the reset in cycle %0d belongs to no predicted frame",
                                 k.burst_index, k.reset_cycle));
        k.bursts.delete();
        break;
      end
      r = k.refs[i];
      words = compare_burst(r, int'(k.burst_index - k.ref_first[i]), k.bursts[0], 0);
      foreach (diffs[j]) cut_ref_error(k, r.number, diffs[j]);
      k.ref_bursts[r.number]++;
      k.ref_words[r.number] += words;
      k.ref_beats_owed[r.number] += k.bursts[0].len + 1 - k.bursts[0].data.size();
      cut_bursts_checked++;
      cut_words_checked += words;
      void'(k.bursts.pop_front());
      k.burst_index++;
    end
    if (k.bursts.size() > 0) return;
    k.ref_done = 1;
    foreach (k.refs[j]) begin
      r = k.refs[j];
      if (!k.ref_bursts.exists(r.number)) continue;
      cut_ref_frames++;
      scope = r.unpredictable ? " (addresses only, frame not predictable)" : "";
      ant_log::info($sformatf(
          "scoreboard: reference frame %0d cut by the reset in cycle %0d: %0d bursts and %0d of its %0d words issued before the reset compared%s, %0d W beats owed at the reset, %0d mismatches",
          r.number, k.reset_cycle, k.ref_bursts[r.number], k.ref_words[r.number],
          r.height * (r.width / 16), scope,
          k.ref_beats_owed[r.number], k.ref_bad.exists(r.number) ? k.ref_bad[r.number] : 0));
    end
  endfunction

  // WRITE SEQUENCE
  static function int bursts_per_line(ant_ref_frame r);
    return (r.width / 16 + ANT_AXI_MAX_BURST - 1) / ANT_AXI_MAX_BURST;
  endfunction

  static function int bursts_of(ant_ref_frame r);
    return r.height * bursts_per_line(r);
  endfunction

  // Burst j of frame r against the model: address, length, then data and strobe of every beat
  // taken. Fills diffs and returns the number of beats compared. A burst inside a write-error
  // window is compared too, because the block still issues it with the frame's words.
  function int compare_burst(ant_ref_frame r, int j, ant_wr_burst b, bit whole);
    int per_line = bursts_per_line(r);
    int y = j / per_line;
    int w0 = ANT_AXI_MAX_BURST * (j % per_line);
    int len = (r.width / 16 - w0 < ANT_AXI_MAX_BURST ? r.width / 16 - w0 : ANT_AXI_MAX_BURST) - 1;
    bit [31:0] addr = r.base + 32'(y) * 32'(r.pitch) + 32'(32 * w0);
    int beats = b.data.size();
    diffs.delete();
    if (b.addr != addr || b.len != len) begin
      diffs.push_back($sformatf("burst %0d (line %0d word %0d) in cycle %0d: AW %08h len %0d, expected %08h len %0d",
                                j, y, w0, b.cycle, b.addr, b.len, addr, len));
      return 0;
    end
    if (whole && beats != len + 1)
      diffs.push_back($sformatf("burst %0d (line %0d word %0d): %0d of %0d W beats", j, y, w0,
                                beats, len + 1));
    if (beats > len + 1) beats = len + 1;
    for (int i = 0; i < beats; i++) begin
      if (b.strb[i] != 32'hFFFF_FFFF)
        diffs.push_back($sformatf("line %0d word %0d at %08h: strobe %08h", y, w0 + i,
                                  addr + 32'(32 * i), b.strb[i]));
      else if (!r.unpredictable && b.data[i] != r.words[y][w0+i])
        diffs.push_back($sformatf("line %0d word %0d at %08h: got %064h expected %064h", y, w0 + i,
                                  addr + 32'(32 * i), b.data[i], r.words[y][w0+i]));
    end
    return beats;
  endfunction

  // Every burst of a frame must also come at its own position, so that a wrong or late burst, such
  // as one of a frame cut by a reset, cannot hide behind a later write to the same address.
  function void check_order(ant_ref_frame r);
    longint pos;
    int bad = 0;
    if (order_off) return;
    if (model.cnt[ANT_EV_WR_WDOG] != 0 || !model.cnt_exact[ANT_EV_WR_WDOG]) begin
      order_off = 1;
      ant_log::info($sformatf("scoreboard: write bursts compared by position up to frame %0d, the epoch then had a write give-up or changing watchdog limits",
                              r.number));
      return;
    end
    for (int j = 0; j < bursts_of(r); j++) begin
      pos = first_burst[r.number] + j - axi.bursts_dropped;
      diffs.delete();
      if (pos >= axi.bursts.size())
        diffs.push_back($sformatf("burst %0d of %0d never issued", j, bursts_of(r)));
      else
        void'(compare_burst(r, j, axi.bursts[pos], 1));
      order_bursts_checked++;
      foreach (diffs[i]) begin
        bad++;
        if (bad <= 3) ant_log::error($sformatf("reference frame %0d: %s", r.number, diffs[i]));
      end
    end
    if (bad != 0) begin
      order_errors++;
      ant_log::error($sformatf("reference frame %0d: %0d mismatches in the order of its bursts",
                               r.number, bad));
    end
  endfunction

  // Bursts up to the end of a checked frame are no longer needed.
  function void drop_bursts(ant_ref_frame r);
    longint upto = first_burst[r.number] + bursts_of(r);
    while (axi.bursts.size() > 0 && axi.bursts_dropped < upto) begin
      void'(axi.bursts.pop_front());
      axi.bursts_dropped++;
    end
  endfunction

  function bit cut_pending();
    return cuts.size() > 0;
  endfunction

  // REFERENCE WRITES
  function bit in_write_error(bit [31:0] addr);
    return ant_axi_responder::lookup(axi.wr_err, addr) != 2'b00;
  endfunction

  function void check_refs(longint now, bit final_check);
    int i = 0;
    while (i < ref_pending.size()) begin
      ant_ref_frame r = ref_pending[i];
      if (frame_end.exists(r.number + 1) || (final_check && frame_end.exists(r.number))) begin
        check_ref(r, now);
        check_order(r);
        drop_bursts(r);
        ref_seen.push_back(r);
        ref_pending.delete(i);
      end else begin
        i++;
      end
    end
  endfunction

  // A frame cut by a give-up may miss any word, and a frame discarded whole must write none.
  function void check_ref(ant_ref_frame r, longint now);
    longint from = frame_end.exists(r.number - 1) ? frame_end[r.number-1] : epoch_start;
    longint upto = frame_end.exists(r.number + 1) ? frame_end[r.number+1] + 1 : now;
    int bad = 0;
    int missing = 0;
    int written = 0;
    ant_wr_rec rec;
    bit [31:0] addr;
    if (r.unpredictable) return;
    for (int y = 0; y < r.height; y++) begin
      for (int w = 0; w < r.width / 16; w++) begin
        addr = r.base + 32'(y) * 32'(r.pitch) + 32'(32 * w);
        if (r.write_error && in_write_error(addr)) continue;
        rec = axi.written(addr, from, upto);
        if (rec != null) written++;
        if (r.fate == WRITES_NONE) begin
          if (rec != null && written <= 3)
            ant_log::error($sformatf("reference frame %0d line %0d word %0d at %08h written in cycle %0d, the frame was to be discarded",
                                     r.number, y, w, addr, rec.cycle));
          continue;
        end
        if (rec == null && r.fate == WRITES_CUT) continue;
        words_checked++;
        if (rec == null) begin
          missing++;
          if (missing + bad <= 3)
            ant_log::error($sformatf("reference frame %0d line %0d word %0d at %08h never written",
                                     r.number, y, w, addr));
        end else if (rec.data != r.words[y][w] || rec.strb != 32'hFFFF_FFFF) begin
          bad++;
          if (missing + bad <= 3)
            ant_log::error($sformatf(
                "reference frame %0d line %0d word %0d at %08h: got %064h strb %08h expected %064h",
                r.number, y, w, addr, rec.data, rec.strb, r.words[y][w]));
        end
      end
    end
    ref_frames_checked++;
    if (r.fate == WRITES_CUT)
      ant_log::info($sformatf("scoreboard: reference frame %0d cut by a give-up: %0d of %0d words written",
                              r.number, written, r.height * (r.width / 16)));
    if (r.fate == WRITES_NONE && written != 0) begin
      ref_errors++;
      ant_log::error($sformatf("reference frame %0d: %0d words written", r.number, written));
    end
    if (bad + missing != 0) begin
      ref_errors++;
      ant_log::error($sformatf("reference frame %0d: %0d words wrong, %0d missing", r.number, bad,
                               missing));
    end
  endfunction

  // Every strobed write of this epoch must land inside the buffer of a frame whose write window
  // covers it.
  function void check_stray(longint now);
    int stray = 0;
    foreach (axi.wr_log[i]) begin
      ant_wr_rec rec = axi.wr_log[i];
      bit owned = 0;
      if (rec.cycle < epoch_start) continue;
      foreach (ref_seen[j]) begin
        ant_ref_frame r = ref_seen[j];
        longint from = frame_end.exists(r.number - 1) ? frame_end[r.number-1] : epoch_start;
        longint upto = frame_end.exists(r.number + 1) ? frame_end[r.number+1] + 1 : now;
        longint lo = longint'(r.base);
        longint hi = lo + longint'(r.height - 1) * r.pitch + 2 * r.width;
        if (rec.cycle >= from && rec.cycle < upto && longint'(rec.addr) >= lo &&
            longint'(rec.addr) < hi)
          owned = 1;
      end
      if (!owned) begin
        stray++;
        if (stray <= 3)
          ant_log::error($sformatf("write at %08h in cycle %0d belongs to no frame's buffer",
                                   rec.addr, rec.cycle));
      end
    end
  endfunction

  function void final_check(longint now);
    if (cur != null) begin
      geometry_errors++;
      ant_log::error($sformatf("frame %0d incomplete: %0d of %0d lines, beat %0d", cur.number,
                               line, cur.height, beat));
    end
    if (model.out_q.size() > 0)
      ant_log::error($sformatf("%0d expected frames never produced, first is frame %0d",
                               model.out_q.size(), model.out_q[0].number));
    if (sink.beats.size() > 0)
      ant_log::error($sformatf("%0d output beats with no expected frame", sink.beats.size()));
    if (axi.w_early.size() > 0)
      ant_log::error($sformatf("%0d W beats taken at the end with no AW for them", axi.w_early.size()));
    foreach (cuts[i]) begin
      if (cuts[i].beats.size() > 0)
        ant_log::error($sformatf("frame %0d cut by the reset in cycle %0d was never predicted, %0d beats not compared",
                                 cuts[i].number, cuts[i].reset_cycle, cuts[i].beats.size()));
      if (cuts[i].bursts.size() > 0)
        ant_log::error($sformatf("%0d write bursts issued before the reset in cycle %0d were never predicted, from burst %0d of the epoch",
                                 cuts[i].bursts.size(), cuts[i].reset_cycle, cuts[i].burst_index));
    end
    take_refs();
    check_refs(now, 1);
    check_stray(now);
  endfunction

  // Result of frame number in the given epoch, 0 if it never closed.
  function bit result_of(int in_epoch, int number, output ant_frame_result_t r);
    foreach (results[i])
    if (results[i].epoch == in_epoch && results[i].number == number) begin
      r = results[i];
      return 1;
    end
    return 0;
  endfunction

  function string summary();
    return $sformatf(
        "frames %0d (data %0d, restarted %0d), beats %0d, cut frames %0d with %0d beats, reference frames %0d, words %0d, cut reference frames %0d with %0d bursts and %0d words, %0d bursts by position",
        frames_checked, frames_data_checked, frames_restarted, beats_checked, cut_frames,
        cut_beats_checked, ref_frames_checked, words_checked, cut_ref_frames, cut_bursts_checked,
        cut_words_checked, order_bursts_checked);
  endfunction
endclass
