module ptg_verdict_cover
  import ptg_pkg::*;
(
    input logic           clk,
    input logic           rst_n,
    input logic           verdict_valid,
    input logic           verdict_release,
    input reason_e        verdict_reason,
    input logic           verdict_matched,
    input logic [2:0]     verdict_kind,
    input reason_vector_t book_fail,
    input reason_vector_t exposure_fail,
    input reason_vector_t position_fail,
    input reason_vector_t throttle_fail
);

  localparam int FIRST_THROTTLE_BIT = int'(REASON_SESSION_THROTTLE);
  localparam int LAST_THROTTLE_BIT = int'(REASON_RATIO);

  reason_vector_t state_fail;
  logic           decided;

  assign state_fail = book_fail | exposure_fail | position_fail | throttle_fail;
  assign decided = rst_n && verdict_valid;

  covergroup verdict_cg @(posedge clk);
    reason: coverpoint verdict_reason iff (decided) {
      bins code[] = {[REASON_NONE:REASON_RATIO]};
    }
    kind: coverpoint verdict_kind iff (decided && verdict_matched) {
      bins new_order = {ORDER_NEW};
      bins cancel = {ORDER_CANCEL};
      bins replace = {ORDER_REPLACE};
    }
    outcome: coverpoint verdict_release iff (decided) {
      bins rejected = {1'b0};
      bins released = {1'b1};
    }
    kind_outcome: cross kind, outcome;
  endgroup

  verdict_cg verdict_group = new;

  // priority between the stateless and the state checks
  stateless_over_state :
  cover property (@(posedge clk) decided && state_fail != '0
      && verdict_reason != REASON_NONE && verdict_reason < REASON_DUPLICATE);

  two_state_checks :
  cover property (@(posedge clk) decided && $countones(state_fail) >= 2);

  throttle_under_state_check :
  cover property (@(posedge clk) decided
      && throttle_fail[LAST_THROTTLE_BIT:FIRST_THROTTLE_BIT] != '0
      && verdict_reason >= REASON_DUPLICATE && verdict_reason < REASON_SESSION_THROTTLE);

endmodule

bind ptg_gate ptg_verdict_cover u_verdict_cover (
    .clk            (clk),
    .rst_n          (rst_n),
    .verdict_valid  (verdict.valid),
    .verdict_release(verdict.release_message),
    .verdict_reason (verdict.reason),
    .verdict_matched(verdict.matched),
    .verdict_kind   (verdict.kind),
    .book_fail      (book_result.fail),
    .exposure_fail  (exposure_result.fail),
    .position_fail  (position_result.fail),
    .throttle_fail  (throttle_result.fail)
);
