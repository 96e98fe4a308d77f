module ptg_control_cover (
    input logic clk,
    input logic rst_n,
    input logic ports_ready,
    input logic shadow_hold,
    input logic report_hold,
    input logic table_busy,
    input logic host_parity,
    input logic report_config_parity,
    input logic cancel_parity,
    input logic [2:0] parity_events
);

  // cycles since reset
  int reset_age;

  ptg_reset_age #(.LIMIT(1)) u_reset_age (.clk, .rst_n, .age(reset_age));

  write_held_by_shadow :
  cover property (@(posedge clk) disable iff (!rst_n) table_busy && shadow_hold);

  hold_by_report :
  cover property (@(posedge clk) disable iff (!rst_n) table_busy && report_hold);

  // parity events outside the order-side message
  host_read_parity :
  cover property (@(posedge clk) disable iff (!rst_n) host_parity);

  report_config_parity_seen :
  cover property (@(posedge clk) disable iff (!rst_n) report_config_parity);

  cancel_build_parity :
  cover property (@(posedge clk) disable iff (!rst_n) cancel_parity);

  parity_events_together :
  cover property (@(posedge clk) disable iff (!rst_n) parity_events >= 3'd2);

  init_done :
  cover property (@(posedge clk) disable iff (!rst_n) reset_age >= 1 && $rose(ports_ready));

endmodule

bind ptg_control ptg_control_cover u_control_cover (
    .clk                 (clk),
    .rst_n               (rst_n),
    .ports_ready         (status.ports_ready),
    .shadow_hold         (shadow_hold),
    .report_hold         (u_shadow_bank.report_hold),
    .table_busy          (table_busy),
    .host_parity         (host_parity_event),
    .report_config_parity(u_parity_log.report_parity_hit),
    .cancel_parity       (cancel_parity_event),
    .parity_events       (u_parity_log.parity_add_q)
);
