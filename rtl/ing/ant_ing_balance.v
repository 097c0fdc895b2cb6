// Numbering of exposure 1 or 2 at an exposure-0 period boundary: balance, renumbering and line checks.
module ant_ing_balance (
    bal_started,
    bal_height,
    bal_c0,
    bal_c0_inc,
    bal_next,
    bal_backstop,
    bal_balance,
    bal_count,
    bal_late,
    bal_exp0_start,
    bal_virtual_due,
    bal_virtual_start,
    bal_renumber,
    bal_line,
    bal_next_b,
    bal_balance_b,
    bal_count_b,
    bal_moved,
    bal_idx,
    bal_drop,
    bal_hold
);

  /* verilator lint_off UNUSEDPARAM */
  // The shared include files define many names this unit does not use.
  `include "ant_params.vh"
  `include "ant_ing_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire bal_started;
  input wire [ANT_Y_W-1:0] bal_height;
  input wire [ING_C0_W-1:0] bal_c0;
  input wire [ING_C0_W-1:0] bal_c0_inc;  // C0 after a virtual start
  input wire [ING_C0_W-1:0] bal_next;  // index the next line takes
  input wire [ING_STAG_W-1:0] bal_backstop;
  input wire [ING_BAL_W-1:0] bal_balance;
  input wire [1:0] bal_count;  // line starts in the period, saturating at 2
  input wire bal_late;  // frame start in this period, late enough to move
  input wire bal_exp0_start;
  input wire bal_virtual_due;
  input wire bal_virtual_start;
  output wire bal_renumber;
  output wire [ING_C0_W-1:0] bal_line;  // new number of the period's one line
  output wire [ING_C0_W-1:0] bal_next_b;
  output wire [ING_BAL_W-1:0] bal_balance_b;
  output wire [1:0] bal_count_b;
  output wire bal_moved;
  output wire [ING_C0_W-1:0] bal_idx;  // for a line starting now
  output wire bal_drop;
  output wire bal_hold;

  // AT A BOUNDARY
  // Renumbering needs c = 1, so the new balance is B itself and the line moves up by -B. The
  // sums are formed side by side from the registers instead of one after the other, because
  // they sit in front of the line start decision.
  wire signed [ING_BAL_W-1:0] balance;
  wire signed [ING_BAL_W+1:0] sum;
  wire        [ ING_C0_W-1:0] height_wide;
  wire        [ ING_C0_W-1:0] lift;  // -B
  wire        [ ING_C0_W-1:0] lifted;  // next index plus -B
  wire        [ ING_C0_W-1:0] limit_now;
  wire        [ ING_C0_W-1:0] limit_lifted;
  wire                        lifted_full;
  wire                        negative;  // B + c - 1 < 0
  wire                        due;
  wire        [ ING_C0_W-1:0] next_at;
  reg         [ING_BAL_W-1:0] balance_at;

  assign balance = bal_balance;
  assign sum = {{2{balance[ING_BAL_W-1]}}, balance} + {{ING_BAL_W{1'b0}}, bal_count} - 1'b1;
  assign height_wide = {1'b0, bal_height};
  assign lift = -{{(ING_C0_W - ING_BAL_W) {bal_balance[ING_BAL_W-1]}}, bal_balance};
  assign lifted = bal_next + lift;
  assign limit_now = bal_next + {{(ING_C0_W - ING_STAG_W) {1'b0}}, bal_backstop};
  assign limit_lifted = bal_next + (lift + {{(ING_C0_W - ING_STAG_W) {1'b0}}, bal_backstop});
  assign lifted_full = lifted >= height_wide;
  assign negative = bal_count == 2'd0 ? balance < 1 : bal_count == 2'd1 ? balance < 0
      : bal_count == 2'd2 ? balance < -1 : balance < -2;
  assign due = bal_started && bal_count == 2'd1 && bal_balance[ING_BAL_W-1] && bal_next < height_wide;
  assign bal_line = lifted_full ? height_wide - 1'b1 : lifted - 1'b1;
  assign next_at = due ? (lifted_full ? height_wide : lifted) : bal_next;

  // Saturating balance
  always @(*) begin
    if (due) begin
      balance_at = {ING_BAL_W{1'b0}};
    end else if (sum < -(2 ** (ING_BAL_W - 1))) begin
      balance_at = {1'b1, {(ING_BAL_W - 1) {1'b0}}};
    end else if (sum > 2 ** (ING_BAL_W - 1) - 1) begin
      balance_at = {1'b0, {(ING_BAL_W - 1) {1'b1}}};
    end else begin
      balance_at = sum[ING_BAL_W-1:0];
    end
  end

  // NEXT STATE
  // A moved frame start keeps the count over the virtual start.
  wire advance;

  assign advance       = bal_exp0_start || (bal_virtual_start && !bal_late);
  assign bal_moved     = bal_virtual_start && bal_late;
  assign bal_renumber  = advance && due;
  assign bal_next_b    = advance ? next_at : bal_next;
  assign bal_balance_b = advance ? balance_at : bal_balance;
  assign bal_count_b   = advance ? 2'd0 : bal_count;

  // LINE CHECKS
  // Worked out for both outcomes of a virtual start due now, which only picks one at the end.
  // A moved frame start raises the backstop with C0, so it gets the checks without a boundary.
  wire drop_now;
  wire drop_kept;
  wire drop_lifted;
  wire step;

  assign drop_now    = bal_next >= height_wide || limit_now <= bal_c0;
  assign drop_kept   = bal_next >= height_wide || limit_now <= bal_c0_inc;
  assign drop_lifted = lifted_full || limit_lifted <= bal_c0_inc;
  assign step        = bal_virtual_due && !bal_late;
  assign bal_idx     = step ? next_at : bal_next;
  assign bal_drop    = step ? (due ? drop_lifted : drop_kept) : drop_now;
  assign bal_hold    = step ? !due && negative : bal_count == 2'd0 && bal_balance[ING_BAL_W-1];

endmodule
