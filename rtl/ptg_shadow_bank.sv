module ptg_shadow_bank
  import ptg_pkg::*;
(
    input  logic clk,
    input  logic rst_n,
    input  logic commit_write,
    input  logic report_start,
    input  logic report_done,
    output logic active_bank,
    output logic shadow_hold
);

  localparam int HoldWidth = $clog2(SHADOW_HOLD_CYCLES + 1);
  localparam int ReportTailWidth = $clog2(T_R);

  // bank commit: a commit written in cycle w is seen by a first beat in w + 4
  logic [HOST_VISIBLE_DELAY-2:0] commit_pipe;
  logic active_bank_q;
  logic [HoldWidth-1:0] hold_count;
  logic order_hold;
  logic report_hold;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      commit_pipe   <= '0;
      active_bank_q <= 1'b0;
      hold_count    <= '0;
    end else begin
      commit_pipe <= {commit_pipe[HOST_VISIBLE_DELAY-3:0], commit_write};
      if (commit_pipe[HOST_VISIBLE_DELAY-2]) begin
        active_bank_q <= !active_bank_q;
      end
      if (commit_write) begin
        hold_count <= HoldWidth'(SHADOW_HOLD_CYCLES);
      end else if (hold_count != '0) begin
        hold_count <= hold_count - 1'b1;
      end
    end
  end

  assign order_hold  = hold_count != '0;
  assign active_bank = active_bank_q;

  // Banked writes also wait for every report that sampled the old bank, until its r_sched + T_R.
  // A report starts in the cycle after its first beat and is done in r_sched + 1, so one that
  // starts by w + 4 sampled the bank before a commit in w. At most one report is open, and a
  // one-beat report can start and be done in the same cycle. A report done by w reaches its
  // r_sched + T_R within the order-side hold, so only open and later reports are tracked. An open
  // report stays tracked however long it lasts and across later commits.
  logic [HOST_VISIBLE_DELAY-1:0] commit_recent;
  logic report_open;
  logic report_open_tracked;
  logic start_tracked;
  logic done_tracked;
  logic [ReportTailWidth-1:0] tracked_tail;

  assign start_tracked = commit_write || commit_recent != '0;
  assign done_tracked  = report_open ? report_open_tracked || commit_write : start_tracked;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      commit_recent       <= '0;
      report_open         <= 1'b0;
      report_open_tracked <= 1'b0;
      tracked_tail        <= '0;
    end else begin
      commit_recent <= {commit_recent[HOST_VISIBLE_DELAY-2:0], commit_write};
      if (report_start && !(report_done && !report_open)) begin
        report_open         <= 1'b1;
        report_open_tracked <= start_tracked;
      end else if (report_done) begin
        report_open         <= 1'b0;
        report_open_tracked <= 1'b0;
      end else if (commit_write) begin
        report_open_tracked <= report_open;
      end
      if (report_done && done_tracked) begin
        tracked_tail <= ReportTailWidth'(T_R - 2);
      end else if (tracked_tail != '0) begin
        tracked_tail <= tracked_tail - 1'b1;
      end
    end
  end

  assign report_hold = report_open_tracked || tracked_tail != '0;
  assign shadow_hold = order_hold || report_hold;

endmodule
