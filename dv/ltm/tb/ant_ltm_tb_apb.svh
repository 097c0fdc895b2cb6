// APB DRIVER
// The monitor checks every access against the model; these tasks add what a test expects.
class ant_ltm_apb;
  virtual ant_ltm_apb_if vif;
  semaphore lock;
  longint accesses;
  bit start_now;  // next access starts in the current cycle, not at the next edge

  function new(virtual ant_ltm_apb_if v);
    vif = v;
    lock = new(1);
  endfunction

  function void idle();
    vif.psel <= 1'b0;
    vif.penable <= 1'b0;
    vif.pwrite <= 1'b0;
    vif.paddr <= '0;
    vif.pwdata <= '0;
  endfunction

  // Setup starts at the next edge, or at once after start_now; the access ends at the edge
  // that sees pready.
  task access(bit write, bit [11:0] addr, bit [31:0] wdata, output bit [31:0] rdata,
              output bit slverr);
    lock.get(1);
    if (!start_now) @(posedge vif.clk);
    start_now = 0;
    vif.psel <= 1'b1;
    vif.penable <= 1'b0;
    vif.pwrite <= write;
    vif.paddr <= addr;
    vif.pwdata <= wdata;
    @(posedge vif.clk);
    vif.penable <= 1'b1;
    forever begin
      @(posedge vif.clk);
      if (vif.pready === 1'b1) break;
    end
    rdata = vif.prdata;
    slverr = vif.pslverr;
    idle();
    accesses++;
    lock.put(1);
  endtask

  task write(bit [11:0] addr, bit [31:0] data, bit expect_error = 0);
    bit [31:0] r;
    bit e;
    access(1'b1, addr, data, r, e);
    if (e != expect_error)
      ant_ltm_log::error($sformatf("APB write %03h = %08h: PSLVERR %0d, expected %0d", addr, data,
                                   e, expect_error));
  endtask

  task read(bit [11:0] addr, output bit [31:0] data, input bit expect_error = 0);
    bit e;
    access(1'b0, addr, 32'd0, data, e);
    if (e != expect_error)
      ant_ltm_log::error($sformatf("APB read %03h: PSLVERR %0d, expected %0d", addr, e,
                                   expect_error));
  endtask

  task commit(bit expect_error = 0);
    write(LTM_REG_COMMAND, 32'h1 << LTM_CMD_COMMIT, expect_error);
  endtask
endclass
