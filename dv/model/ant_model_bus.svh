// Read and write watchdogs and the write-response deadline, timed at the manager port.
class ant_model_bus;
  localparam int LEDGER_DEPTH = 16;  // write bursts between AW and B

  typedef struct {
    bit [31:0] last_addr;  // AW address of the frame's last burst
    int rd_limit;
    int wr_limit;
    longint deadline;
  } frame_t;

  typedef struct {
    bit frame_last;
    bit w_done;
  } burst_t;

  int unsigned ev[18];
  bit limits_set;
  bit limits_known;  // 0 once two open frames disagree on a limit

  frame_t frames[$];
  int rd_limit;
  int wr_limit;
  longint deadline;

  // READ SIDE
  int rd_out;
  longint rd_quiet;
  bit rd_giveup;

  // WRITE SIDE
  burst_t bursts[$];
  int w_burst;  // burst that takes the next W beat
  int w_early;  // WLAST beats taken before the AW of their burst
  longint wr_stall;
  bit wr_giveup;
  bit b_waiting;
  longint b_from;

  function new();
    reset();
  endfunction

  function void reset();
    for (int i = 0; i < 18; i++) ev[i] = 0;
    limits_set = 0;
    limits_known = 1;
    frames.delete();
    rd_limit = 4096;
    wr_limit = 4096;
    deadline = 65536;
    rd_out = 0;
    rd_quiet = 0;
    rd_giveup = 0;
    bursts.delete();
    w_burst = 0;
    w_early = 0;
    wr_stall = 0;
    wr_giveup = 0;
    b_waiting = 0;
    b_from = 0;
  endfunction

  // FRAME OPENED BY INGRESS
  // The block takes the limits into its frame context at the frame's decision, which the ports do
  // not show. They are exact only while every frame since reset has the same limits.
  function void frame_opened(ant_cfg c, bit parity);
    frame_t f;
    int bursts_per_line = (c.width / 16 + ANT_AXI_MAX_BURST - 1) / ANT_AXI_MAX_BURST;
    f.last_addr = c.base[parity] + 32'(c.height - 1) * 32'(c.pitch) + 32'(512 * (bursts_per_line - 1));
    f.rd_limit = c.rd_wdog[15:0] == 0 ? 1 : int'(c.rd_wdog[15:0]);
    f.wr_limit = c.wr_wdog[15:0] == 0 ? 1 : int'(c.wr_wdog[15:0]);
    f.deadline = longint'(c.deadline[19:0]);
    if (limits_set && (f.rd_limit != rd_limit || f.wr_limit != wr_limit || f.deadline != deadline))
      limits_known = 0;
    limits_set = 1;
    rd_limit = f.rd_limit;
    wr_limit = f.wr_limit;
    deadline = f.deadline;
    frames.push_back(f);
    if (frames.size() > 8) void'(frames.pop_front());
  endfunction

  function void w_done(int index);
    bursts[index].w_done = 1;
    if (bursts[index].frame_last && !wr_giveup) begin
      b_waiting = 1;
      b_from = 0;
    end
    w_burst++;
  endfunction

  // ONE CLOCK EDGE
  function void edge_seen(ant_bus_edge_t e);
    read_side(e);
    write_side(e);
  endfunction

  // RD_WDOG waiting cycles in a row start a give-up. A cycle without an R beat waits when reads
  // are outstanding, or when none is and an offered AR is not taken. An AR handshake with reads
  // outstanding therefore leaves the count running. The give-up lasts until no AR is offered or
  // outstanding, and holds the watchdog off.
  function void read_side(ant_bus_edge_t e);
    if (!e.r && (rd_out > 0 || (e.ar_offered && !e.ar))) rd_quiet++;
    else rd_quiet = 0;

    if (e.ar) rd_out++;
    if (e.r && e.r_last && rd_out > 0) rd_out--;

    if (rd_giveup && rd_out == 0 && !e.ar_offered) rd_giveup = 0;
    if (!rd_giveup && rd_quiet >= rd_limit) begin
      ev[ANT_EV_RD_WDOG]++;
      rd_giveup = 1;
      rd_quiet = 0;
    end
  endfunction

  // WR_WDOG blocked cycles in a row start a give-up. A cycle with no AW or W handshake is blocked
  // when AWVALID or WVALID is high, or when the ledger is full with no B and no deadline running.
  // The give-up lasts until every accepted burst has had its W beats and its B and no AW is
  // offered, and holds the watchdog off like the read give-up.
  function void write_side(ant_bus_edge_t e);
    burst_t head;
    bit ledger_full = bursts.size() >= LEDGER_DEPTH;
    bit deadline_runs = b_waiting;  // from the cycle after w to its end

    // W beats of the bursts come in AW order, but those of one burst may come before its AW.
    // The deadline starts at the later of the frame's last W beat and its last AW handshake.
    // A given-up frame completes without a deadline, even when its last burst was accepted
    // before the give-up.
    if (e.aw) begin
      burst_t n;
      n.frame_last = 0;
      n.w_done = 0;
      for (int i = 0; i < frames.size(); i++)
      if (frames[i].last_addr == e.aw_addr) begin
        n.frame_last = 1;
        frames = frames[i+1:$];
        break;
      end
      bursts.push_back(n);
      if (w_early > 0 && w_burst == bursts.size() - 1) begin
        w_early--;
        w_done(w_burst);
      end
    end
    if (e.w && e.w_last) begin
      if (w_burst < bursts.size()) w_done(w_burst);
      else w_early++;
    end

    // Responses come in AW order
    if (e.b && bursts.size() > 0 && bursts[0].w_done) begin
      head = bursts.pop_front();
      w_burst--;
      if (head.frame_last) b_waiting = 0;
    end

    // A last B is in time up to cycle w + B_DEADLINE + 1 after the last W beat in cycle w
    if (b_waiting) begin
      if (b_from >= (deadline == 0 ? 1 : deadline) + 1) begin
        ev[ANT_EV_B_DEADLINE]++;
        b_waiting = 0;
      end
      b_from++;
    end

    // Write watchdog
    if (!e.aw && !e.w && (e.aw_offered || e.w_offered || (ledger_full && !e.b && !deadline_runs)))
      wr_stall++;
    else wr_stall = 0;
    if (wr_giveup && bursts.size() == 0 && !e.aw_offered) wr_giveup = 0;
    if (!wr_giveup && wr_stall >= wr_limit) begin
      ev[ANT_EV_WR_WDOG]++;
      wr_giveup = 1;
      wr_stall = 0;
    end
  endfunction
endclass
