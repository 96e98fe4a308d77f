module ptg_verdict_chk
  import ptg_pkg::*;
(
    input logic           clk,
    input logic           rst_n,
    input logic           check_valid,
    input reason_vector_t check_fail,
    input logic           verdict_valid,
    input reason_e        verdict_reason,
    input logic           verdict_release,
    input logic           book_valid,
    input source_e        book_source,
    input reason_vector_t book_fail,
    input logic           exposure_valid,
    input source_e        exposure_source,
    input reason_vector_t exposure_fail,
    input logic           position_valid,
    input source_e        position_source,
    input reason_vector_t position_fail,
    input logic           throttle_valid,
    input source_e        throttle_source,
    input reason_vector_t throttle_fail,
    input logic           check_event,
    input logic           state_event,
    input logic           order_event
);

  localparam int LATENCY = C_VERDICT - C_COMMIT;

  // the fail vector at the last edges
  reason_vector_t fail_history[LATENCY];
  reason_vector_t verdict_fail;

  always_ff @(posedge clk) begin
    fail_history[0] <= check_fail;
    for (int stage = 1; stage < LATENCY; stage++) begin
      fail_history[stage] <= fail_history[stage-1];
    end
  end

  assign verdict_fail = fail_history[LATENCY-1] | book_fail | exposure_fail | position_fail
      | throttle_fail;

  // cycles since reset
  int reset_age;

  ptg_reset_age #(.LIMIT(LATENCY)) u_reset_age (.clk, .rst_n, .age(reset_age));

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
  assert property (@(posedge clk) disable iff (!rst_n)
      verdict_valid |-> reset_age >= LATENCY && $past(check_valid, LATENCY));

  // every state unit has the order's result in c27
  results_with_verdict :
  assert property (@(posedge clk) disable iff (!rst_n)
      verdict_valid |-> book_valid && exposure_valid && position_valid && throttle_valid
          && book_source == SOURCE_ORDER && exposure_source == SOURCE_ORDER
          && position_source == SOURCE_ORDER && throttle_source == SOURCE_ORDER);

  state_codes_only :
  assert property (@(posedge clk) disable iff (!rst_n)
      verdict_valid |-> ((book_fail | exposure_fail | position_fail | throttle_fail)
          & ~((32'd1 << NUM_REASONS) - (32'd1 << int'(REASON_DUPLICATE))
          | (32'd1 << int'(REASON_PARITY)))) == '0);

  // one parity event per message, a cycle after its verdict
  order_event_has_source :
  assert property (@(posedge clk) disable iff (!rst_n) reset_age >= 1 && order_event |-> $past(
      verdict_valid
  ) && $past(
      state_event || check_event
  ));

  check_event_with_verdict :
  assert property (@(posedge clk) disable iff (!rst_n) check_event |-> verdict_valid);

  order_event_follows_source :
  assert property (@(posedge clk) disable iff (!rst_n)
      verdict_valid && (state_event || check_event) |=> order_event);

  verdict_low_after_reset :
  assert property (@(posedge clk) !rst_n |=> !verdict_valid);

  // reason is the lowest failing code
  reason_fails :
  assert property (@(posedge clk) disable iff (!rst_n)
      reset_age >= LATENCY && verdict_valid && verdict_reason != REASON_NONE
      |-> verdict_fail[verdict_reason[4:0]]);

  no_lower_code_fails :
  assert property (@(posedge clk) disable iff (!rst_n)
      reset_age >= LATENCY && verdict_valid
      |-> (verdict_fail & ((32'd1 << verdict_reason) - 32'd1)) == '0);

  none_means_no_code :
  assert property (@(posedge clk) disable iff (!rst_n)
      reset_age >= LATENCY && verdict_valid && verdict_reason == REASON_NONE
      |-> verdict_fail[NUM_REASONS-1:1] == '0);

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
    .verdict_release(verdict.release_message),
    .book_valid     (book_result.valid),
    .book_source    (book_result.source),
    .book_fail      (book_result.fail),
    .exposure_valid (exposure_result.valid),
    .exposure_source(exposure_result.source),
    .exposure_fail  (exposure_result.fail),
    .position_valid (position_result.valid),
    .position_source(position_result.source),
    .position_fail  (position_result.fail),
    .throttle_valid (throttle_result.valid),
    .throttle_source(throttle_result.source),
    .throttle_fail  (throttle_result.fail),
    .check_event    (config_event),
    .state_event    (state_event),
    .order_event    (order_parity.event_valid)
);
