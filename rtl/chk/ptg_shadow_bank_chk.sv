module ptg_shadow_bank_chk
  import ptg_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic commit_write,
    input logic active_bank,
    input logic shadow_hold,
    input logic order_hold,
    input logic report_hold,
    input logic report_start,
    input logic report_done,
    input logic report_open,
    input logic report_open_tracked
);

  // cycles since reset
  int reset_age;

  ptg_reset_age #(.LIMIT(HOST_VISIBLE_DELAY)) u_reset_age (.clk, .rst_n, .age(reset_age));

  // banks
  bank_flips_on_commit :
  assert property (@(posedge clk) disable iff (!rst_n) reset_age >= HOST_VISIBLE_DELAY && $changed(
      active_bank
  ) |-> $past(
      commit_write, HOST_VISIBLE_DELAY
  ));

  commit_flips_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_write |-> ##HOST_VISIBLE_DELAY $changed(
      active_bank
  ));

  hold_after_commit :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_write |=> order_hold [* SHADOW_HOLD_CYCLES]);

  hold_is_order_or_report :
  assert property (@(posedge clk) disable iff (!rst_n) shadow_hold == (order_hold || report_hold));

  // cycles since the last commit, saturating
  int since_commit;

  always_ff @(posedge clk) begin
    if (!rst_n) since_commit <= SHADOW_HOLD_CYCLES + 2;
    else if (commit_write) since_commit <= 1;
    else if (since_commit <= SHADOW_HOLD_CYCLES + 1) since_commit <= since_commit + 1;
  end

  hold_only_after_commit :
  assert property (@(posedge clk) disable iff (!rst_n)
      order_hold |-> since_commit <= SHADOW_HOLD_CYCLES);

  hold_ends_after_commit :
  assert property (@(posedge clk) disable iff (!rst_n) reset_age >= 1 && $fell(
      order_hold
  ) |-> since_commit == SHADOW_HOLD_CYCLES + 1);

  // reports: at most one open, and the hold of a report ends in its r_sched + T_R
  one_open_report :
  assert property (@(posedge clk) disable iff (!rst_n) report_start && report_open |-> report_done);

  done_of_open_report :
  assert property (@(posedge clk) disable iff (!rst_n) report_done |-> report_open || report_start);

  // report dones of the last T_R - 1 cycles, bit k the done of k + 1 cycles ago
  logic [T_R-2:0] done_history;

  always_ff @(posedge clk) begin
    if (!rst_n) done_history <= '0;
    else done_history <= {done_history[T_R-3:0], report_done};
  end

  report_hold_ends_at_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      reset_age >= 1 && $fell(report_hold) |-> done_history[T_R-2]);

  report_hold_needs_commit :
  assert property (@(posedge clk) disable iff (!rst_n) reset_age >= 1 && $rose(
      report_hold
  ) |-> since_commit <= HOST_VISIBLE_DELAY + 1);

  // an open report across a commit holds until it is done, however long it lasts
  tracked_report_is_open :
  assert property (@(posedge clk) disable iff (!rst_n) report_open_tracked |-> report_open);

  open_report_tracked_at_commit :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_write && report_open && !report_done |=> report_open_tracked);

  tracked_report_stays_tracked :
  assert property (@(posedge clk) disable iff (!rst_n)
      report_open_tracked && !report_done |=> report_open_tracked);

  tracked_report_holds :
  assert property (@(posedge clk) disable iff (!rst_n) report_open_tracked |-> shadow_hold);

endmodule

bind ptg_shadow_bank ptg_shadow_bank_chk u_ptg_shadow_bank_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .commit_write       (commit_write),
    .active_bank        (active_bank),
    .shadow_hold        (shadow_hold),
    .order_hold         (order_hold),
    .report_hold        (report_hold),
    .report_start       (report_start),
    .report_done        (report_done),
    .report_open        (report_open),
    .report_open_tracked(report_open_tracked)
);
