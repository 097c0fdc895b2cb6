// APB DRIVER
class ant_apb_driver;
  virtual ant_apb_if vif;
  virtual ant_sys_if sys;
  semaphore lock;
  longint accesses;
  longint last_done;

  function new(virtual ant_apb_if v, virtual ant_sys_if s);
    vif = v;
    sys = s;
    lock = new(1);
  endfunction

  function void idle();
    vif.psel <= 1'b0;
    vif.penable <= 1'b0;
    vif.pwrite <= 1'b0;
    vif.paddr <= '0;
    vif.pwdata <= '0;
  endfunction

  // Setup starts at the next edge; the access ends at the edge that sees pready.
  task access(bit write, bit [11:0] addr, bit [31:0] wdata, output bit [31:0] rdata,
              output bit slverr);
    lock.get(1);
    @(posedge vif.clk);
    vif.psel <= 1'b1;
    vif.penable <= 1'b0;
    vif.pwrite <= write;
    vif.paddr <= addr;
    vif.pwdata <= wdata;
    @(posedge vif.clk);
    vif.penable <= 1'b1;
    forever begin
      @(posedge vif.clk);
      if (vif.pready) break;
    end
    rdata = vif.prdata;
    slverr = vif.pslverr;
    last_done = longint'(sys.cycle);
    idle();
    accesses++;
    lock.put(1);
  endtask

  task write(bit [11:0] addr, bit [31:0] data);
    bit [31:0] r;
    bit e;
    access(1'b1, addr, data, r, e);
    if (e) ant_log::error($sformatf("APB write %03h = %08h got PSLVERR", addr, data));
  endtask

  task read(bit [11:0] addr, output bit [31:0] data);
    bit e;
    access(1'b0, addr, 32'd0, data, e);
    if (e) ant_log::error($sformatf("APB read %03h got PSLVERR", addr));
  endtask
endclass

// OUTPUT SINK
// TREADY is random per cycle, with occasional long stalls.
class ant_out_beat;
  longint cycle;
  bit [79:0] data;
  bit [7:0] user;
  bit last;
endclass

class ant_out_sink;
  virtual ant_out_if vif;
  virtual ant_sys_if sys;
  ant_rng rng;
  int ready_percent = 100;
  int stall_permille = 0;  // chance per cycle that a long stall starts
  int stall_max = 200;
  int stall_gap = 0;  // cycles after a long stall before the next may start
  int stall_left;
  int since_stall;
  longint stall_cycles;
  ant_out_beat beats[$];
  longint count;
  longint last_cycle;
  int frames_started;  // output frame starts since the last reset

  function new(virtual ant_out_if v, virtual ant_sys_if s, ant_rng r);
    vif = v;
    sys = s;
    rng = r;
  endfunction

  task run();
    ant_out_beat b;
    vif.tready <= 1'b0;
    forever begin
      @(posedge vif.clk);
      if (sys.rst_n && vif.tvalid && vif.tready) begin
        b = new;
        b.cycle = longint'(sys.cycle);
        b.data = vif.tdata;
        b.user = vif.tuser;
        b.last = vif.tlast;
        beats.push_back(b);
        count++;
        if (b.user[0]) frames_started++;
        last_cycle = b.cycle;
      end
      if (stall_left > 0) begin
        stall_left--;
        stall_cycles++;
        since_stall = 0;
        vif.tready <= 1'b0;
      end else if (since_stall >= stall_gap && int'(rng.next() % 1000) < stall_permille) begin
        stall_left = rng.range(1, stall_max);
        vif.tready <= 1'b0;
      end else begin
        if (since_stall < stall_gap) since_stall++;
        vif.tready <= rng.chance(ready_percent);
      end
    end
  endtask
endclass
