module ptg_cancel_layout_read_chk
  import ptg_pkg::*;
#(
    parameter int SESSION_ROWS  = 2 * NUM_SESSIONS,
    parameter int IMAGE_ROWS    = 2 * NUM_LAYOUTS,
    parameter int TEMPLATE_ROWS = 2 * NUM_TEMPLATES
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     request,
    input logic                     response,
    input logic                     parity_event,
    input logic [ SESSION_ROWS-1:0] session_select,
    input logic                     session_copies_equal,
    input logic [   IMAGE_ROWS-1:0] image_select,
    input logic                     image_copies_equal,
    input logic [TEMPLATE_ROWS-1:0] template_select,
    input logic                     template_copies_equal
);

  localparam int AgeLimit = CANCEL_LAYOUT_LATENCY > 2 ? CANCEL_LAYOUT_LATENCY : 2;

  // cycles since reset
  int reset_age;

  ptg_reset_age #(.LIMIT(AgeLimit)) u_reset_age (.clk, .rst_n, .age(reset_age));

  // answer timing
  answer_in_three :
  assert property (@(posedge clk) disable iff (!rst_n)
      request |-> ##CANCEL_LAYOUT_LATENCY response);

  answer_has_request :
  assert property (@(posedge clk) disable iff (!rst_n)
      reset_age >= CANCEL_LAYOUT_LATENCY && response |-> $past(
      request, CANCEL_LAYOUT_LATENCY
  ));

  event_after_answer :
  assert property (@(posedge clk) disable iff (!rst_n)
      reset_age >= 1 && parity_event |-> $past(response));

  // one row per read, the same in every select copy
  one_session_row :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(session_select));

  one_image_row :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(image_select));

  one_template_row :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(template_select));

  session_row_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      reset_age >= 1 && $past(request) |-> $onehot(session_select));

  image_and_template_rows_read :
  assert property (@(posedge clk) disable iff (!rst_n) reset_age >= 2 && $past(
      request, 2
  ) |-> $onehot(
      image_select
  ) && $onehot(
      template_select
  ));

  select_copies_equal :
  assert property (@(posedge clk) disable iff (!rst_n)
      session_copies_equal && image_copies_equal && template_copies_equal);

endmodule

bind ptg_cancel_layout_read ptg_cancel_layout_read_chk u_ptg_cancel_layout_read_chk (
    .clk                  (clk),
    .rst_n                (rst_n),
    .request              (cancel_layout.request),
    .response             (cancel_layout.response),
    .parity_event         (parity_event),
    .session_select       (session_select_q[0]),
    .session_copies_equal ($unsigned(session_select_q) == {SessionChunks{session_select_q[0]}}),
    .image_select         (image_select_q[0]),
    .image_copies_equal   ($unsigned(image_select_q) == {ImageChunks{image_select_q[0]}}),
    .template_select      (template_select_q[0]),
    .template_copies_equal($unsigned(template_select_q) == {TemplateChunks{template_select_q[0]}})
);
