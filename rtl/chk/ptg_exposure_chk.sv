module ptg_exposure_chk #(
    parameter int ACCOUNT_INDEX_WIDTH = 12
) (
    input logic                                       clk,
    input logic                                       rst_n,
    input logic                                       key_valid,
    input logic                                       config_valid,
    input logic                                       book_effective,
    input logic             [ACCOUNT_INDEX_WIDTH-1:0] book_account,
    input ptg_pkg::side_e                             book_side,
    input logic                                       c1_valid,
    input ptg_pkg::source_e                           c1_source,
    input logic                                       c1_in_use,
    input logic                                       c1_sell,
    input logic             [ACCOUNT_INDEX_WIDTH-1:0] c1_address
);

  import ptg_pkg::*;

  localparam int ConfigDelay = C_CONFIG - C_KEYS;

  // cycles since reset
  int reset_age;

  ptg_reset_age #(.LIMIT(ConfigDelay)) u_reset_age (.clk, .rst_n, .age(reset_age));

  config_has_keys :
  assert property (@(posedge clk) disable iff (!rst_n) reset_age >= ConfigDelay && config_valid
      |-> $past(key_valid, ConfigDelay));

  // an effective report changes the account and side that were prefetched for it
  report_matches_prefetch :
  assert property (@(posedge clk) disable iff (!rst_n)
      c1_valid && c1_source == SOURCE_REPORT && c1_in_use && book_effective |->
      book_account == c1_address && (book_side != SIDE_BUY) == c1_sell);

endmodule

bind ptg_exposure ptg_exposure_chk #(
    .ACCOUNT_INDEX_WIDTH(AccountIndexWidth)
) u_ptg_exposure_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .key_valid     (order_record.key_valid),
    .config_valid  (config_in.valid),
    .book_effective(book.effective),
    .book_account  (book.account[AccountIndexWidth-1:0]),
    .book_side     (book.side),
    .c1_valid      (c1_valid),
    .c1_source     (c1_source),
    .c1_in_use     (c1_in_use),
    .c1_sell       (c1_sell),
    .c1_address    (c1_address)
);

bind ptg_exposure ptg_state_result_chk #(
    .OWN_FAILS((ptg_pkg::reason_vector_t'(1) << int'(ptg_pkg::REASON_PARITY))
        | (ptg_pkg::reason_vector_t'(1) << int'(ptg_pkg::REASON_EXPOSURE))),
    .TABLE_ID(ptg_pkg::TABLE_ACCOUNT_EXPOSURE)
) u_ptg_state_result_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .key_valid    (order_record.key_valid),
    .check_valid  (check.valid),
    .c0           (commit.c0),
    .source       (commit.source),
    .book_valid   (book.valid),
    .result_valid (result.valid),
    .result_source(result.source),
    .result_fail  (result.fail),
    .parity_error (result.parity_error),
    .parity_table (result.parity_table)
);
