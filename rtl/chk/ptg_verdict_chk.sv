module ptg_verdict_chk
  import ptg_pkg::*;
(
    input logic           clk,
    input logic           rst_n,
    input logic           check_valid,
    input reason_vector_t check_fail,
    input logic           verdict_valid,
    input reason_e        verdict_reason,
    input logic           verdict_release
);

  localparam int LATENCY = C_VERDICT - C_COMMIT;

  // rst_n and the fail vector at the last edges
  logic           [LATENCY-1:0] reset_history;
  reason_vector_t               fail_history  [LATENCY];
  reason_vector_t               verdict_fail;

  always_ff @(posedge clk) begin
    reset_history   <= {reset_history[LATENCY-2:0], rst_n};
    fail_history[0] <= check_fail;
    for (int stage = 1; stage < LATENCY; stage++) begin
      fail_history[stage] <= fail_history[stage-1];
    end
  end

  assign verdict_fail = fail_history[LATENCY-1];

  // fail vector
  check_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(check_valid));

  fail_known :
  assert property (@(posedge clk) disable iff (!rst_n) check_valid |-> !$isunknown(check_fail));

  fail_codes_only :
  assert property (@(posedge clk) disable iff (!rst_n)
      check_valid |-> !check_fail[0] && check_fail[REASON_VECTOR_WIDTH-1:NUM_REASONS] == '0);

  // latency
  verdict_follows_check :
  assert property (@(posedge clk) disable iff (!rst_n) check_valid |-> ##LATENCY verdict_valid);

  verdict_has_check :
  assert property (@(posedge clk) disable iff (!rst_n) verdict_valid |-> &reset_history && $past(
      check_valid, LATENCY
  ));

  verdict_low_after_reset :
  assert property (@(posedge clk) !rst_n |=> !verdict_valid);

  // reason is the lowest failing code
  reason_fails :
  assert property (@(posedge clk) disable iff (!rst_n)
      verdict_valid && verdict_reason != REASON_NONE |-> verdict_fail[verdict_reason[4:0]]);

  no_lower_code_fails :
  assert property (@(posedge clk) disable iff (!rst_n)
      verdict_valid |-> (verdict_fail & ((32'd1 << verdict_reason) - 32'd1)) == '0);

  none_means_no_code :
  assert property (@(posedge clk) disable iff (!rst_n)
      verdict_valid && verdict_reason == REASON_NONE |-> verdict_fail[NUM_REASONS-1:1] == '0);

  release_means_none :
  assert property (@(posedge clk) disable iff (!rst_n)
      verdict_valid |-> verdict_release == (verdict_reason == REASON_NONE));

endmodule

bind ptg_verdict ptg_verdict_chk u_ptg_verdict_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .check_valid    (check.valid),
    .check_fail     (check.fail),
    .verdict_valid  (verdict.valid),
    .verdict_reason (verdict.reason),
    .verdict_release(verdict.release_message)
);
