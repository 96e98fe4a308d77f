module ptg_position_chk (
    input logic clk,
    input logic rst_n,
    input logic book_effective,
    input logic [ptg_pkg::ACCOUNT_ID_WIDTH-1:0] book_account,
    input logic [ptg_pkg::INSTRUMENT_ID_WIDTH-1:0] book_instrument,
    input ptg_pkg::side_e book_side,
    input logic c1_valid,
    input ptg_pkg::source_e c1_source,
    input logic c1_in_use,
    input ptg_pkg::side_e c1_side,
    input logic [ptg_pkg::INSTRUMENT_ID_WIDTH+ptg_pkg::ACCOUNT_ID_WIDTH:0] c1_tag
);

  import ptg_pkg::*;

  // an effective report changes the pair and side that were prefetched for it
  report_matches_prefetch :
  assert property (@(posedge clk) disable iff (!rst_n)
      c1_valid && c1_source == SOURCE_REPORT && c1_in_use && book_effective |->
      c1_tag == {book_instrument, book_account, 1'b1} && book_side == c1_side);

endmodule

bind ptg_position ptg_position_chk u_ptg_position_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .book_effective (book.effective),
    .book_account   (book.account),
    .book_instrument(book.instrument),
    .book_side      (book.side),
    .c1_valid       (c1_valid),
    .c1_source      (c1_source),
    .c1_in_use      (c1_in_use),
    .c1_side        (c1_side),
    .c1_tag         (c1_tag)
);

bind ptg_position ptg_state_result_chk #(
    .OWN_FAILS((ptg_pkg::reason_vector_t'(1) << int'(ptg_pkg::REASON_PARITY))
        | (ptg_pkg::reason_vector_t'(1) << int'(ptg_pkg::REASON_POSITION_FULL))
        | (ptg_pkg::reason_vector_t'(1) << int'(ptg_pkg::REASON_SHORT_SELL))),
    .TABLE_ID(ptg_pkg::TABLE_POSITION)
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
