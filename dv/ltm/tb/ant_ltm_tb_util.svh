// RANDOM SOURCE
// Every component draws from its own xorshift stream seeded from the test seed, so a run is
// reproducible from its seed alone.
class ant_ltm_rng;
  bit [63:0] state;

  function new(longint unsigned seed, int salt = 0);
    state = seed * 64'h9E37_79B9_7F4A_7C15 + 64'(salt) * 64'hBF58_476D_1CE4_E5B9 + 64'h1;
    if (state == 0) state = 64'h1;
    repeat (4) void'(next());
  endfunction

  static function ant_ltm_rng make(longint unsigned seed, int salt);
    ant_ltm_rng r = new(seed, salt);
    return r;
  endfunction

  function bit [31:0] next();
    state ^= state << 13;
    state ^= state >> 7;
    state ^= state << 17;
    return state[63:32];
  endfunction

  function int range(int lo, int hi);
    longint unsigned span;
    if (hi <= lo) return lo;
    span = longint'(hi) - longint'(lo) + 1;
    return int'(longint'(lo) + longint'(64'(next()) % span));
  endfunction

  function bit chance(int percent);
    return int'(next() % 100) < percent;
  endfunction

  function real uniform();
    return real'(next()) / 4294967296.0;
  endfunction
endclass

// ERROR LOG
class ant_ltm_log;
  static int errors = 0;
  static int shown = 0;
  static int max_shown = 25;
  static string first_error = "";

  static function void error(string msg);
    errors++;
    if (first_error == "") first_error = msg;
    if (shown < max_shown) begin
      shown++;
      $display("[%0t] ERROR: %s", $time, msg);
    end else if (shown == max_shown) begin
      shown++;
      $display("[%0t] ERROR: further errors not shown", $time);
    end
  endfunction

  // Shown whatever the count, for end-of-test checks
  static function void error_always(string msg);
    errors++;
    if (first_error == "") first_error = msg;
    $display("[%0t] ERROR: %s", $time, msg);
  endfunction

  static function void info(string msg);
    $display("[%0t] %s", $time, msg);
  endfunction
endclass
