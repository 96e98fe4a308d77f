module ptg_book_commit_chk (
    input logic clk,
    input logic rst_n,
    input logic c0,
    input logic apply_valid,
    input logic c1_valid,
    input logic book_valid,
    input logic result_valid,
    input logic list_insert,
    input logic list_remove,
    input logic candidate_pop,
    input logic candidate_push,
    input logic candidate_way_write,
    input logic candidate_entry_write
);

  // cycles since reset
  int reset_age;

  ptg_reset_age #(.LIMIT(2)) u_reset_age (.clk, .rst_n, .age(reset_age));

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // commit window
  commits_two_apart :
  assert property (c0 |=> !c0);

  apply_two_after_c0 :
  assert property (c0 |-> ##2 apply_valid);

  apply_has_c0 :
  assert property (reset_age >= 2 && apply_valid |-> $past(c0, 2));

  stage_follows_c0 :
  assert property (reset_age >= 1 |-> c1_valid == $past(c0));

  book_in_c1 :
  assert property (reset_age >= 1 |-> book_valid == $past(c0));

  result_in_c0_plus_2 :
  assert property (reset_age >= 2 |-> result_valid == $past(c0, 2));

  // candidates
  one_list_change :
  assert property (!(list_insert && list_remove));

  insert_or_delete :
  assert property (apply_valid |-> !(candidate_pop && candidate_push));

  slot_moves_with_way :
  assert property (apply_valid && (candidate_pop || candidate_push) |-> candidate_way_write
                   && candidate_entry_write);

endmodule

bind ptg_book_commit ptg_book_commit_chk u_ptg_book_commit_chk (
    .clk                  (clk),
    .rst_n                (rst_n),
    .c0                   (commit.c0),
    .apply_valid          (commit.apply_valid),
    .c1_valid             (c1_valid),
    .book_valid           (book_out.valid),
    .result_valid         (result.valid),
    .list_insert          (list.insert),
    .list_remove          (list.remove),
    .candidate_pop        (candidate.pop),
    .candidate_push       (candidate.push),
    .candidate_way_write  (candidate.way_write),
    .candidate_entry_write(candidate.entry_write)
);
