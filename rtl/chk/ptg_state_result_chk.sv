module ptg_state_result_chk
  import ptg_pkg::*;
#(
    parameter reason_vector_t OWN_FAILS = '0,
    parameter table_e         TABLE_ID  = TABLE_ACCOUNT_EXPOSURE
) (
    input logic           clk,
    input logic           rst_n,
    input logic           key_valid,
    input logic           check_valid,
    input logic           c0,
    input source_e        source,
    input logic           book_valid,
    input logic           result_valid,
    input source_e        result_source,
    input reason_vector_t result_fail,
    input logic           parity_error,
    input table_e         parity_table
);

  localparam int CommitDelay = C_COMMIT - C_KEYS;

  // keys of the last few cycles
  logic [CommitDelay-1:0] key_history;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      key_history <= '0;
    end else begin
      key_history <= {key_history[CommitDelay-2:0], key_valid};
    end
  end

  // cycles since reset
  int reset_age;

  ptg_reset_age #(.LIMIT(2)) u_reset_age (.clk, .rst_n, .age(reset_age));

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // order timing
  order_commit_follows_keys :
  assert property (key_valid |-> ##CommitDelay c0 && source == SOURCE_ORDER);

  order_commit_has_keys :
  assert property (c0 && source == SOURCE_ORDER |-> key_history[CommitDelay-1]);

  check_at_order_commit :
  assert property (c0 && source == SOURCE_ORDER |-> check_valid);

  book_in_c1 :
  assert property (c0 && source != SOURCE_HOST |=> book_valid);

  // result in C0 + 2 of every operation, fail bits of this unit for orders only
  result_follows_commit :
  assert property (c0 |-> ##2 result_valid && result_source == $past(source, 2));

  result_has_commit :
  assert property (reset_age >= 2 && result_valid |-> $past(c0, 2));

  result_fail_own :
  assert property (result_valid |-> (result_fail & ~OWN_FAILS) == '0
      && (result_source == SOURCE_ORDER || result_fail == '0));

  result_parity_table :
  assert property (result_valid && parity_error |-> parity_table == TABLE_ID
      && result_source != SOURCE_HOST);

  result_parity_fail :
  assert property (result_valid && result_source == SOURCE_ORDER |->
      result_fail[int'(REASON_PARITY)] == parity_error);

endmodule
