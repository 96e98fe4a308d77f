module ptg_egress_cover
  import ptg_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic egress_valid,
    input logic egress_ready,
    input logic order_valid,
    input logic order_active,
    input logic order_waiting,
    input logic fifo_empty,
    input logic cancel_valid,
    input logic cancel_due,
    input logic cancel_last,
    input logic cancel_active,
    input logic cancel_selected
);

  logic cancel_start;
  logic cancel_end;

  assign cancel_start = cancel_selected && !cancel_active && egress_ready;
  assign cancel_end = cancel_selected && cancel_last && egress_ready;

  egress_stall :
  cover property (@(posedge clk) disable iff (!rst_n) egress_valid && !egress_ready);

  released_from_fifo :
  cover property (@(posedge clk) disable iff (!rst_n)
      !fifo_empty && !cancel_selected && egress_ready);

  // cancel insertion at message boundaries
  cancel_ahead_of_release :
  cover property (@(posedge clk) disable iff (!rst_n) cancel_start && order_valid);

  cancel_after_message :
  cover property (@(posedge clk) disable iff (!rst_n)
      cancel_valid && cancel_due && order_active ##[1:24] cancel_start);

  cancel_behind_presented :
  cover property (@(posedge clk) disable iff (!rst_n)
      cancel_valid && cancel_due && order_waiting && !cancel_active);

  cancels_back_to_back :
  cover property (@(posedge clk) disable iff (!rst_n) cancel_end ##1 cancel_start);

  cancel_stalled :
  cover property (@(posedge clk) disable iff (!rst_n) cancel_selected && !egress_ready);

endmodule

bind ptg_egress ptg_egress_cover u_egress_cover (
    .clk            (clk),
    .rst_n          (rst_n),
    .egress_valid   (m_tvalid),
    .egress_ready   (m_tready),
    .order_valid    (order_valid),
    .order_active   (order_active),
    .order_waiting  (order_waiting),
    .fifo_empty     (fifo_empty),
    .cancel_valid   (cancel.valid),
    .cancel_due     (cancel.due),
    .cancel_last    (cancel.last),
    .cancel_active  (cancel_active),
    .cancel_selected(cancel_selected)
);
