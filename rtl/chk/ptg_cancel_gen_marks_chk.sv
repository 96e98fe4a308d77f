module ptg_cancel_gen_marks_chk (
    input logic clk,
    input logic rst_n,
    input logic clear,
    input logic mark,
    input logic mark_space,
    input logic scan_read,
    input logic idle,
    input logic scan_answer
);

  no_mark_when_full :
  assert property (@(posedge clk) disable iff (!rst_n) mark |-> mark_space);

  scan_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) scan_read |-> idle);

  scan_answered :
  assert property (@(posedge clk) disable iff (!rst_n) scan_read |-> ##4 scan_answer);

  clear_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) clear |-> idle);

endmodule

bind ptg_cancel_gen_marks ptg_cancel_gen_marks_chk u_ptg_cancel_gen_marks_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .clear      (clear),
    .mark       (mark),
    .mark_space (mark_space),
    .scan_read  (scan_read),
    .idle       (idle),
    .scan_answer(scan_answer)
);
