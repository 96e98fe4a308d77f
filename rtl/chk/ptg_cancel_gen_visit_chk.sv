module ptg_cancel_gen_visit_chk #(
    parameter int DEPTH = 8,
    localparam int POINTER_WIDTH = $clog2(DEPTH) + 1
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     push,
    input logic                     pop,
    input logic                     store_answer,
    input logic                     kill_answer,
    input logic [POINTER_WIDTH-1:0] head,
    input logic [POINTER_WIDTH-1:0] issue_pointer,
    input logic [POINTER_WIDTH-1:0] answer_pointer,
    input logic [POINTER_WIDTH-1:0] kill_pointer,
    input logic [POINTER_WIDTH-1:0] tail,
    input logic                     walk_item_usable,
    input logic                     head_decided,
    input logic                     cancel_valid,
    input logic                     head_bad,
    input logic                     parity_event,
    input logic                     parity_ready
);

  localparam logic [POINTER_WIDTH-1:0] FULL = POINTER_WIDTH'(DEPTH);

  // pointers keep their order: head, kill, answer, issue, tail
  pointers_ordered :
  assert property (@(posedge clk) disable iff (!rst_n) tail - head <= FULL
      && issue_pointer - head <= tail - head && answer_pointer - head <= issue_pointer - head
      && kill_pointer - head <= answer_pointer - head);

  no_push_when_full :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> tail - head < FULL);

  answer_of_issue :
  assert property (@(posedge clk) disable iff (!rst_n) store_answer |-> answer_pointer
      != issue_pointer);

  kill_of_answer :
  assert property (@(posedge clk) disable iff (!rst_n) kill_answer |-> kill_pointer
      != answer_pointer);

  pop_after_kill :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> head != kill_pointer);

  // a walked order still live at its decision belongs to the pass scope, unless its entry is bad
  walked_order_in_scope :
  assert property (@(posedge clk) disable iff (!rst_n) head_decided |-> walk_item_usable);

  // an order whose entry has bad parity is skipped, and only once its event is taken
  no_cancel_from_bad_entry :
  assert property (@(posedge clk) disable iff (!rst_n) cancel_valid |-> !head_bad);

  bad_entry_held_for_event :
  assert property (@(posedge clk) disable iff (!rst_n) parity_event && !parity_ready |-> !pop);

endmodule

bind ptg_cancel_gen_visit ptg_cancel_gen_visit_chk #(
    .DEPTH(DEPTH)
) u_ptg_cancel_gen_visit_chk (
    .clk(clk),
    .rst_n(rst_n),
    .push(push),
    .pop(pop),
    .store_answer(store.answer),
    .kill_answer(kill_trail[KILL_LATENCY-1]),
    .head(head),
    .issue_pointer(issue_pointer),
    .answer_pointer(answer_pointer),
    .kill_pointer(kill_pointer),
    .tail(tail),
    .walk_item_usable(!head_item.walk || head_item.dead || head_item.usable || head_item.bad
        || !entries[head_entry].live || entries[head_entry].ended),
    .head_decided(head_decided),
    .cancel_valid(cancel.valid),
    .head_bad(head_item.bad),
    .parity_event(parity_event),
    .parity_ready(parity_ready)
);
