module ptg_cancel_gen_marks_chk (
    input logic clk,
    input logic rst_n,
    input logic clear,
    input logic mark,
    input logic mark_space,
    input logic scan_read,
    input logic idle,
    input logic scan_answer,
    input logic scan_marked,
    input logic read_error,
    input logic parity_event,
    input logic parity_ready,
    input logic parity_word_changes
);

  // cycles since reset
  int reset_age;

  ptg_reset_age #(.LIMIT(1)) u_reset_age (.clk, .rst_n, .age(reset_age));

  no_mark_when_full :
  assert property (@(posedge clk) disable iff (!rst_n) mark |-> mark_space);

  scan_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) scan_read |-> idle);

  scan_answered :
  assert property (@(posedge clk) disable iff (!rst_n) scan_read |-> ##4 scan_answer);

  clear_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) clear |-> idle);

  // a word with bad parity never reads as unmarked
  bad_word_all_marked :
  assert property (@(posedge clk) disable iff (!rst_n) reset_age >= 1 && scan_answer && $past(
      read_error
  ) |-> scan_marked);

  event_held :
  assert property (@(posedge clk) disable iff (!rst_n) parity_event && !parity_ready |=>
      parity_event && !parity_word_changes);

endmodule

bind ptg_cancel_gen_marks ptg_cancel_gen_marks_chk u_ptg_cancel_gen_marks_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .clear              (clear),
    .mark               (mark),
    .mark_space         (mark_space),
    .scan_read          (scan_read),
    .idle               (idle),
    .scan_answer        (scan_answer),
    .scan_marked        (!scan_dirty || scan_marks == '1),
    .read_error         (read_error && scan_busy),
    .parity_event       (parity_event),
    .parity_ready       (parity_ready),
    .parity_word_changes(mark_read_done || scan_read_done)
);
