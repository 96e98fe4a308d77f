module ptg_exposure_chk #(
    parameter int ACCOUNT_INDEX_WIDTH = 12
) (
    input logic                                              clk,
    input logic                                              rst_n,
    input logic                                              key_valid,
    input logic                                              config_valid,
    input logic                                              check_valid,
    input logic                                              c0,
    input ptg_pkg::source_e                                  source,
    input logic                                              book_valid,
    input logic                                              book_effective,
    input logic                    [ACCOUNT_INDEX_WIDTH-1:0] book_account,
    input ptg_pkg::side_e                                    book_side,
    input logic                                              c1_valid,
    input ptg_pkg::source_e                                  c1_source,
    input logic                                              c1_in_use,
    input logic                                              c1_sell,
    input logic                    [ACCOUNT_INDEX_WIDTH-1:0] c1_address,
    input logic                                              result_valid,
    input ptg_pkg::source_e                                  result_source,
    input ptg_pkg::reason_vector_t                           result_fail,
    input logic                                              parity_error,
    input ptg_pkg::table_e                                   parity_table
);

  import ptg_pkg::*;

  localparam int CommitDelay = C_COMMIT - C_KEYS;
  localparam int ConfigDelay = C_CONFIG - C_KEYS;

  localparam reason_vector_t OwnFails = (reason_vector_t'(1) << int'(REASON_PARITY))
      | (reason_vector_t'(1) << int'(REASON_EXPOSURE));

  // keys of the last few cycles
  logic [CommitDelay-1:0] key_history;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      key_history <= '0;
    end else begin
      key_history <= {key_history[CommitDelay-2:0], key_valid};
    end
  end

  // order timing
  order_commit_follows_keys :
  assert property (@(posedge clk) disable iff (!rst_n)
      key_valid |-> ##CommitDelay c0 && source == SOURCE_ORDER);

  order_commit_has_keys :
  assert property (@(posedge clk) disable iff (!rst_n)
      c0 && source == SOURCE_ORDER |-> key_history[CommitDelay-1]);

  config_has_keys :
  assert property (@(posedge clk) disable iff (!rst_n) config_valid |-> key_history[ConfigDelay-1]);

  check_at_order_commit :
  assert property (@(posedge clk) disable iff (!rst_n)
      c0 && source == SOURCE_ORDER |-> check_valid);

  book_in_c1 :
  assert property (@(posedge clk) disable iff (!rst_n) c0 && source != SOURCE_HOST |=> book_valid);

  // an effective report changes the account and side that were prefetched for it
  report_matches_prefetch :
  assert property (@(posedge clk) disable iff (!rst_n)
      c1_valid && c1_source == SOURCE_REPORT && c1_in_use && book_effective |->
      book_account == c1_address && (book_side != SIDE_BUY) == c1_sell);

  // result in C0 + 2 of every operation, fail bits of this unit for orders only
  result_follows_commit :
  assert property (@(posedge clk) disable iff (!rst_n)
      c0 |-> ##2 result_valid && result_source == $past(
      source, 2
  ));

  result_has_commit :
  assert property (@(posedge clk) disable iff (!rst_n) result_valid |-> $past(c0, 2));

  result_fail_own :
  assert property (@(posedge clk) disable iff (!rst_n)
      result_valid |-> (result_fail & ~OwnFails) == '0
      && (result_source == SOURCE_ORDER || result_fail == '0));

  result_parity_table :
  assert property (@(posedge clk) disable iff (!rst_n)
      result_valid && parity_error |-> parity_table == TABLE_ACCOUNT_EXPOSURE
      && result_source != SOURCE_HOST);

  result_parity_fail :
  assert property (@(posedge clk) disable iff (!rst_n)
      result_valid && result_source == SOURCE_ORDER |->
      result_fail[int'(REASON_PARITY)] == parity_error);

endmodule

bind ptg_exposure ptg_exposure_chk #(
    .ACCOUNT_INDEX_WIDTH(AccountIndexWidth)
) u_ptg_exposure_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .key_valid     (order_record.key_valid),
    .config_valid  (config_in.valid),
    .check_valid   (check.valid),
    .c0            (commit.c0),
    .source        (commit.source),
    .book_valid    (book.valid),
    .book_effective(book.effective),
    .book_account  (book.account[AccountIndexWidth-1:0]),
    .book_side     (book.side),
    .c1_valid      (c1_valid),
    .c1_source     (c1_source),
    .c1_in_use     (c1_in_use),
    .c1_sell       (c1_sell),
    .c1_address    (c1_address),
    .result_valid  (result.valid),
    .result_source (result.source),
    .result_fail   (result.fail),
    .parity_error  (result.parity_error),
    .parity_table  (result.parity_table)
);
