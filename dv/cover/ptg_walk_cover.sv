module ptg_walk_cover (
    input logic clk,
    input logic rst_n,
    input logic cursor_removed,
    input logic cursor_removed_next,
    input logic switch_to_scan
);

  cursor_order_leaves :
  cover property (@(posedge clk) disable iff (!rst_n) cursor_removed_next && !cursor_removed);

  walk_switches_to_scan :
  cover property (@(posedge clk) disable iff (!rst_n) switch_to_scan);

endmodule

bind ptg_cancel_gen ptg_walk_cover u_walk_cover (
    .clk                (clk),
    .rst_n              (rst_n),
    .cursor_removed     (current_removed),
    .cursor_removed_next(current_removed_next),
    .switch_to_scan     (switch_to_scan)
);
