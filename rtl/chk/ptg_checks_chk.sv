module ptg_checks_chk
  import ptg_pkg::*;
(
    input logic                                  clk,
    input logic                                  rst_n,
    input logic                                  key_valid,
    input logic                                  config_valid,
    input logic                                  price_valid,
    input logic                                  frame_done,
    input logic                                  notional_valid,
    input logic                                  collar_valid,
    input logic                                  check_valid,
    input logic                                  check_matched,
    input logic           [                 2:0] check_kind,
    input reason_vector_t                        fail,
    input logic           [ACCOUNT_ID_WIDTH-1:0] kill_account,
    input logic           [ACCOUNT_ID_WIDTH-1:0] record_account,
    input logic                                  parity_event
);

  localparam int ConfigDelay = C_CONFIG - C_KEYS;
  localparam int PriceDelay = C_PRICE - C_KEYS;
  localparam int DoneDelay = C_STATIC - C_KEYS;
  localparam int CheckDelay = C_COMMIT - C_KEYS;

  // key_valid at the last few edges
  logic [CheckDelay-1:0] key_history;

  always_ff @(posedge clk) key_history <= {key_history[CheckDelay-2:0], key_valid};

  // cycles since reset
  int reset_age;

  ptg_reset_age #(.LIMIT(CheckDelay)) u_reset_age (.clk, .rst_n, .age(reset_age));

  // check timing
  check_follows_key :
  assert property (@(posedge clk) disable iff (!rst_n) key_valid |-> ##CheckDelay check_valid);

  check_has_key :
  assert property (@(posedge clk) disable iff (!rst_n)
      check_valid |-> reset_age >= CheckDelay && key_history[CheckDelay-1]);

  // input strobes line up with the keys
  config_follows_key :
  assert property (@(posedge clk) disable iff (!rst_n) key_valid |-> ##ConfigDelay config_valid);

  price_follows_key :
  assert property (@(posedge clk) disable iff (!rst_n) key_valid |-> ##PriceDelay price_valid);

  done_follows_key :
  assert property (@(posedge clk) disable iff (!rst_n) key_valid |-> ##DoneDelay frame_done);

  done_has_key :
  assert property (@(posedge clk) disable iff (!rst_n)
      frame_done |-> reset_age >= DoneDelay && key_history[DoneDelay-1]);

  // both products finish in c24
  products_together :
  assert property (@(posedge clk) disable iff (!rst_n) notional_valid == collar_valid);

  // fail vector holds only stateless codes
  fail_known :
  assert property (@(posedge clk) disable iff (!rst_n) check_valid |-> !$isunknown(fail));

  fail_codes_stateless :
  assert property (@(posedge clk) disable iff (!rst_n) check_valid |-> !fail[int'(REASON_NONE)]
      && fail[REASON_VECTOR_WIDTH-1:int'(REASON_DUPLICATE)] == '0);

  // a kill applies to new orders and replaces only
  killed_needs_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      check_valid && fail[int'(REASON_KILLED)] && !fail[int'(REASON_FRAMING)]
      |-> check_matched && check_kind inside {3'(ORDER_NEW), 3'(ORDER_REPLACE)});

  kill_account_from_record :
  assert property (@(posedge clk) disable iff (!rst_n)
      key_valid |-> kill_account == record_account);

  parity_event_with_check :
  assert property (@(posedge clk) disable iff (!rst_n) parity_event |-> check_valid);

  parity_event_with_fail :
  assert property (@(posedge clk) disable iff (!rst_n) parity_event |-> fail[int'(REASON_PARITY)]);

endmodule

bind ptg_checks ptg_checks_chk u_ptg_checks_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .key_valid     (record.key_valid),
    .config_valid  (config_in.valid),
    .price_valid   (record.price_valid),
    .frame_done    (frame.done),
    .notional_valid(notional_valid),
    .collar_valid  (collar_valid),
    .check_valid   (check.valid),
    .check_matched (check.matched),
    .check_kind    (check.kind),
    .fail          (check.fail),
    .kill_account  (kill.account),
    .record_account(record.account),
    .parity_event  (parity.event_valid)
);
