module ptg_cancel_gen_chk
  import ptg_pkg::*;
#(
    parameter int VISIT_DEPTH = 8
) (
    input logic                                     clk,
    input logic                                     rst_n,
    input logic                                     take,
    input logic                                     pass_valid,
    input logic                                     pass_active,
    input logic                                     pass_done,
    input logic                                     idle,
    input logic                                     walking,
    input logic                                     scanning,
    input logic         [        SESSION_WIDTH-1:0] walk_session,
    input logic                                     read,
    input logic                                     read_head,
    input logic         [     ACCOUNT_ID_WIDTH-1:0] read_index,
    input logic                                     ready,
    input logic                                     answer,
    input logic                                     waiting,
    input logic         [$clog2(VISIT_DEPTH+1)-1:0] visit_count,
    input logic                                     visit_push,
    input logic                                     scan_read,
    input logic                                     marks_idle,
    input logic                                     cancel_valid,
    input logic                                     cancel_ready,
    input order_entry_t                             cancel_order
);

  // pass sequence
  take_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> idle && pass_valid);

  done_ends_pass :
  assert property (@(posedge clk) disable iff (!rst_n) pass_done |-> pass_active ##1 !pass_active);

  done_with_nothing_left :
  assert property (@(posedge clk) disable iff (!rst_n) pass_done |-> visit_count == '0
      && marks_idle);

  active_until_done :
  assert property (@(posedge clk) disable iff (!rst_n) pass_active && !pass_done |=> pass_active);

  // list reads, one in flight
  read_only_walking :
  assert property (@(posedge clk) disable iff (!rst_n) read |-> walking && !waiting);

  head_request_held :
  assert property (@(posedge clk) disable iff (!rst_n) read && read_head && !ready |=> read
      && read_head && $stable(
      read_index
  ));

  // a global walk takes the sessions in ascending order
  int                       reset_age;
  logic [SESSION_WIDTH-1:0] previous_session;
  logic                     previous_walking;

  always_ff @(posedge clk) begin
    previous_session <= walk_session;
    previous_walking <= walking;
  end

  ptg_reset_age #(.LIMIT(1)) u_reset_age (.clk, .rst_n, .age(reset_age));

  sessions_ascend :
  assert property (@(posedge clk) disable iff (!rst_n) reset_age >= 1 && walking && previous_walking
      && walk_session != previous_session |-> walk_session > previous_session);

  answer_while_waiting :
  assert property (@(posedge clk) disable iff (!rst_n) answer && walking |-> waiting);

  // visits
  visit_queue_bound :
  assert property (@(posedge clk) disable iff (!rst_n) visit_count <= ($clog2(
      VISIT_DEPTH + 1
  ))'(unsigned'(VISIT_DEPTH)));

  no_push_when_full :
  assert property (@(posedge clk) disable iff (!rst_n) visit_push |-> visit_count < ($clog2(
      VISIT_DEPTH + 1
  ))'(unsigned'(VISIT_DEPTH)));

  scan_marks_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) scan_read |-> scanning && marks_idle);

  // hand-over to the builder
  cancel_held :
  assert property (@(posedge clk) disable iff (!rst_n) cancel_valid && !cancel_ready |=>
      cancel_valid && $stable(
      cancel_order
  ));

  cancel_in_pass :
  assert property (@(posedge clk) disable iff (!rst_n) cancel_valid |-> pass_active);

  cancel_of_live_order :
  assert property (@(posedge clk) disable iff (!rst_n) cancel_valid |-> cancel_order.live
      && !cancel_order.ended);

endmodule

bind ptg_cancel_gen ptg_cancel_gen_chk #(
    .VISIT_DEPTH(VISIT_DEPTH)
) u_ptg_cancel_gen_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .take        (take),
    .pass_valid  (pass.pass_valid),
    .pass_active (pass.pass_active),
    .pass_done   (pass.pass_done),
    .idle        (pass_state == PASS_IDLE),
    .walking     (pass_state == PASS_WALK),
    .scanning    (pass_state == PASS_SCAN),
    .walk_session(walk_session),
    .read        (list.read),
    .read_head   (list.read_head),
    .read_index  (list.read_index),
    .ready       (list.ready),
    .answer      (list.answer),
    .waiting     (walk_state == WALK_WAIT),
    .visit_count (visit_count),
    .visit_push  (visit_push),
    .scan_read   (scan_read),
    .marks_idle  (marks_idle),
    .cancel_valid(cancel.valid),
    .cancel_ready(cancel.ready),
    .cancel_order(cancel.order)
);
