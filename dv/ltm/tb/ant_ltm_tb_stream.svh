// INPUT BEAT AS DRIVEN
typedef struct {
  bit [79:0] data;
  bit [7:0] user;
  bit last;
  int gap;  // cycles with tvalid low before the beat is offered
  int hold;  // cycles the beat is offered before it is withdrawn, 0 to offer it until taken
  bit excess;  // beat after beat W/4 - 1 of a long line
  int line;  // line of the frame as sent
  int index;  // beat of that line as sent
} ant_ltm_item_t;

// FRAME AS SENT
// The geometry and the faults of one frame on the wire. Line and beat numbers are those of
// the frame as sent.
class ant_ltm_frame_spec;
  int width = 256;
  int height = 64;
  ant_ltm_scene scene;
  int scene_frame;
  int short_lines[int];  // line -> beats sent, TLAST on the last of them
  int long_lines[int];  // line -> beats sent after beat W/4 - 1
  int gaps[int];  // line * 4096 + beat -> idle cycles before that beat
  int cut_line = -1;  // the frame stops inside this line ...
  int cut_beats = 0;  // ... after this many beats of it
  int cut_hold = 0;  // a frame start is offered this long after the cut and withdrawn
  int extra_beats = 0;  // beats without frame start after line H-1
  bit extra_last = 1;  // TLAST on the last extra beat
  int outside_before = 0;  // beats without frame start before the frame
  bit sof = 1;
  int line_gap = 0;
  int frame_gap = 0;
  int valid_gap_percent = 0;
  int valid_gap_max = 4;
endclass

// STREAM DRIVER
class ant_ltm_stream;
  virtual ant_ltm_in_if vif;
  virtual ant_ltm_sys_if sys;
  ant_ltm_rng rng;
  ant_ltm_item_t items[$];
  bit busy;
  bit flush_req;
  longint beats_sent;
  longint offered_cycles;  // cycles with tvalid high
  longint stalled_cycles;  // cycles with tvalid high and tready low
  bit count_stalls = 0;

  // Excess beats of long lines
  bit check_excess = 0;  // each must be taken in the cycle it is first offered
  bit offering_excess;  // an excess beat is on the port
  longint excess_taken;
  longint excess_late;

  function new(virtual ant_ltm_in_if v, virtual ant_ltm_sys_if s, ant_ltm_rng r);
    vif = v;
    sys = s;
    rng = r;
  endfunction

  function bit idle();
    return items.size() == 0 && !busy;
  endfunction

  function void flush();
    items.delete();
    pending_gap = 0;
    flush_req = 1;
  endfunction

  function void push(bit [79:0] data, bit [7:0] user, bit last, int gap);
    ant_ltm_item_t it;
    it.data = data;
    it.user = user;
    it.last = last;
    it.hold = 0;
    it.excess = 0;
    it.line = -1;
    it.index = -1;
    it.gap = gap + pending_gap;
    pending_gap = 0;
    items.push_back(it);
  endfunction

  function bit [79:0] beat_data(ant_ltm_frame_spec f, int y, int b);
    bit [79:0] d;
    for (int n = 0; n < 4; n++)
    d[20*n+:20] = 20'(f.scene.pixel(f.scene_frame, y, 4 * b + n, f.width, f.height));
    return d;
  endfunction

  // Carried TUSER bits of a line, nonzero so that generated lines stand out
  static function bit [6:0] carry(int frame, int y);
    return 7'(((frame * 37 + y * 5) % 127) + 1);
  endfunction

  function int gap_for(ant_ltm_frame_spec f, int y, int b);
    int g = 0;
    if (f.gaps.exists(y * 4096 + b)) g += f.gaps[y*4096+b];
    if (f.valid_gap_percent > 0 && rng.chance(f.valid_gap_percent)) g += rng.range(1, f.valid_gap_max);
    if (b == 0 && y > 0) g += f.line_gap;
    return g;
  endfunction

  function void add_frame(ant_ltm_frame_spec f);
    int beats = f.width / 4;
    for (int i = 0; i < f.outside_before; i++)
    push(beat_data(f, 0, i % beats), {carry(f.scene_frame, 0), 1'b0}, i == f.outside_before - 1, 0);
    for (int y = 0; y < f.height; y++) begin
      int n = beats;
      bit last_on_n = 1;
      if (f.short_lines.exists(y)) n = f.short_lines[y];
      if (f.long_lines.exists(y)) n = beats + f.long_lines[y];
      if (y == f.cut_line) begin
        n = f.cut_beats;
        last_on_n = 0;
      end
      for (int b = 0; b < n; b++) begin
        bit [7:0] user = {carry(f.scene_frame, y), f.sof && y == 0 && b == 0};
        push(beat_data(f, y, b % beats), user, last_on_n && b == n - 1, gap_for(f, y, b));
        items[items.size()-1].line = y;
        items[items.size()-1].index = b;
        items[items.size()-1].excess = b >= beats;
      end
      if (y == f.cut_line) break;
    end
    if (f.cut_line >= 0 && f.cut_hold > 0) begin
      push(beat_data(f, 0, 0), {carry(f.scene_frame, 0), 1'b1}, 0, 0);
      items[items.size()-1].hold = f.cut_hold;
    end
    if (f.cut_line < 0 || f.cut_hold > 0)
      for (int i = 0; i < f.extra_beats; i++)
    push(beat_data(f, 0, i % beats), {carry(f.scene_frame, f.height), 1'b0},
         f.extra_last && i == f.extra_beats - 1, 0);
    if (f.frame_gap > 0) push_gap(f.frame_gap);
  endfunction

  // An idle stretch is carried by the gap of the next beat.
  int pending_gap;
  function void push_gap(int cycles);
    pending_gap += cycles;
  endfunction

  longint withdrawn;

  // An excess beat is dropped without waiting, whatever the output does.
  function void excess_beat(ant_ltm_item_t it, int offered);
    excess_taken++;
    if (!check_excess || offered == 1) return;
    excess_late++;
    ant_ltm_log::error($sformatf(
                       "excess beat %0d of long line %0d taken after %0d cycles offered, expected in its first",
                       it.index, it.line, offered));
  endfunction

  task run();
    ant_ltm_item_t it;
    int offered;
    vif.tvalid <= 1'b0;
    vif.tdata <= '0;
    vif.tuser <= '0;
    vif.tlast <= 1'b0;
    forever begin
      if (items.size() == 0) begin
        busy = 0;
        vif.tvalid <= 1'b0;
        @(posedge vif.clk);
        continue;
      end
      busy = 1;
      flush_req = 0;
      it = items.pop_front();
      if (it.gap > 0) begin
        vif.tvalid <= 1'b0;
        repeat (it.gap) @(posedge vif.clk);
      end
      if (flush_req) continue;
      vif.tvalid <= 1'b1;
      vif.tdata <= it.data;
      vif.tuser <= it.user;
      vif.tlast <= it.last;
      offering_excess = it.excess;
      offered = 0;
      forever begin
        @(posedge vif.clk);
        offered++;
        if (count_stalls) begin
          offered_cycles++;
          if (vif.tready !== 1'b1) stalled_cycles++;
        end
        if (flush_req) break;
        if (sys.rst_n === 1'b1 && vif.tready === 1'b1) break;
        if (it.hold > 0 && offered >= it.hold) begin
          withdrawn++;
          break;
        end
      end
      if (!flush_req && !(it.hold > 0 && offered >= it.hold)) begin
        beats_sent++;
        if (it.excess) excess_beat(it, offered);
      end
      offering_excess = 0;
      vif.tvalid <= 1'b0;
    end
  endtask
endclass
