typedef enum int {
  LTM_SINK_READY,  // always ready
  LTM_SINK_RANDOM,  // ready with a fixed chance per cycle
  LTM_SINK_STALLS  // ready apart from long stalls
} ant_ltm_sink_e;

// OUTPUT SINK
class ant_ltm_sink;
  virtual ant_ltm_out_if vif;
  virtual ant_ltm_sys_if sys;
  ant_ltm_rng rng;
  ant_ltm_sink_e mode = LTM_SINK_READY;
  int ready_percent = 50;
  int stall_permille = 2;  // chance per cycle that a long stall starts
  int stall_min = 500;
  int stall_max = 3000;
  int stall_left;
  longint stall_cycles;
  int forced_stall;  // cycles of a stall a test asked for

  function new(virtual ant_ltm_out_if v, virtual ant_ltm_sys_if s, ant_ltm_rng r);
    vif = v;
    sys = s;
    rng = r;
  endfunction

  function void stall(int cycles);
    forced_stall = cycles;
  endfunction

  task run();
    vif.tready <= 1'b0;
    forever begin
      bit ready;
      @(posedge vif.clk);
      if (forced_stall > 0) begin
        forced_stall--;
        stall_cycles++;
        ready = 0;
      end else begin
        case (mode)
          LTM_SINK_RANDOM: ready = rng.chance(ready_percent);
          LTM_SINK_STALLS: begin
            if (stall_left > 0) begin
              stall_left--;
              stall_cycles++;
              ready = 0;
            end else if (int'(rng.next() % 1000) < stall_permille) begin
              stall_left = rng.range(stall_min, stall_max);
              ready = 0;
            end else ready = 1;
          end
          default: ready = 1;
        endcase
      end
      vif.tready <= ready;
    end
  endtask
endclass
