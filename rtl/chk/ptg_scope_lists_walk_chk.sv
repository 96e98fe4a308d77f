module ptg_scope_lists_walk_chk
  import ptg_pkg::*;
(
    input logic                       clk,
    input logic                       rst_n,
    input logic                       read,
    input logic                       read_head,
    input logic                       read_account,
    input logic                       ready,
    input logic                       answer,
    input logic                       answer_error,
    input logic   [SESSION_WIDTH-1:0] head_session,
    input link_t                      head_link,
    input logic                       head_error,
    input logic                       session_head_write,
    input logic   [SESSION_WIDTH-1:0] session_head_session,
    input link_t                      session_head_link,
    input link_t                      session_head_now,
    input logic                       session_head_now_error,
    input logic                       parity_event,
    input table_e                     parity_table,
    input logic                       parity_ready,
    input logic                       list_event_pending,
    input logic                       walker_event_held
);

  logic issue;

  assign issue = read && ready;

  // cycles since reset
  int reset_age;

  ptg_reset_age #(.LIMIT(4)) u_reset_age (.clk, .rst_n, .age(reset_age));

  // reads and answers
  answer_in_time :
  assert property (@(posedge clk) disable iff (!rst_n) issue |-> ##4 answer);

  answer_of_issue :
  assert property (@(posedge clk) disable iff (!rst_n)
      reset_age >= 4 && answer |-> $past(issue, 4));

  error_with_answer :
  assert property (@(posedge clk) disable iff (!rst_n) answer_error |-> answer);

  session_head_always_ready :
  assert property (@(posedge clk) disable iff (!rst_n) read && read_head && !read_account
      |-> ready);

  // the head answer holds the head as left by the list change of the cycle before
  head_after_write :
  assert property (@(posedge clk) disable iff (!rst_n) session_head_write
      && session_head_session == head_session |=> head_link == $past(
      session_head_link
  ) && !head_error);

  head_as_stored :
  assert property (@(posedge clk) disable iff (!rst_n) !(session_head_write
      && session_head_session == head_session) |=> head_link == $past(
      session_head_now
  ) && head_error == $past(
      session_head_now_error
  ));

  // walker events
  walker_event_of_walker :
  assert property (@(posedge clk) disable iff (!rst_n) parity_event && parity_ready
      |-> parity_table == TABLE_ORDER_STORE || parity_table == TABLE_CANCEL_MARKS);

  walker_event_taken :
  assert property (@(posedge clk) disable iff (!rst_n) parity_event && parity_ready |=>
      walker_event_held);

  list_event_single :
  assert property (@(posedge clk) disable iff (!rst_n) answer_error |-> !list_event_pending);

endmodule

bind ptg_scope_lists_walk ptg_scope_lists_walk_chk u_ptg_scope_lists_walk_chk (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .read                  (walk.read),
    .read_head             (walk.read_head),
    .read_account          (walk.read_account),
    .ready                 (walk.ready),
    .answer                (walk.answer),
    .answer_error          (walk.answer_error),
    .head_session          (walk.head_session),
    .head_link             (walk.head_link),
    .head_error            (walk.head_error),
    .session_head_write    (session_head_write),
    .session_head_session  (session_head_session),
    .session_head_link     (session_head_link),
    .session_head_now      (session_head_word[walk.head_session][LINK_WIDTH-1:0]),
    .session_head_now_error(^session_head_word[walk.head_session]),
    .parity_event          (walk.parity_event),
    .parity_table          (walk.parity_table),
    .parity_ready          (walk.parity_ready),
    .list_event_pending    (list_event_pending),
    .walker_event_held     (walker_event_held)
);
