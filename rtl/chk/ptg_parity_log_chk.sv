module ptg_parity_log_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        counter_clear,
    input logic        log_write,
    input logic        inject_write,
    input logic        inject_arm,
    input logic        inject_taken,
    input logic        log_valid,
    input logic        first_valid,
    input logic [ 2:0] parity_add,
    input logic [31:0] parity_count
);

  // cycles since reset
  int reset_age;

  ptg_reset_age #(.LIMIT(2)) u_reset_age (.clk, .rst_n, .age(reset_age));

  // log
  log_held :
  assert property (@(posedge clk) disable iff (!rst_n) log_valid && !log_write |=> log_valid);

  log_set_by_event :
  assert property (@(posedge clk) disable iff (!rst_n)
      reset_age >= 1 && $rose(log_valid) |-> $past(first_valid));

  log_cleared_by_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      reset_age >= 1 && $fell(log_valid) |-> $past(log_write));

  // every event is counted, and a clear restarts from the events of its cycle
  event_needs_count :
  assert property (@(posedge clk) disable iff (!rst_n) first_valid |-> parity_add != '0);

  count_adds_events :
  assert property (@(posedge clk) disable iff (!rst_n) reset_age >= 2 && !$past(
      counter_clear, 2
  ) |-> parity_count == $past(
      parity_count
  ) + 32'($past(
      parity_add
  )));

  count_restarts_on_clear :
  assert property (@(posedge clk) disable iff (!rst_n) reset_age >= 2 && $past(
      counter_clear, 2
  ) |-> parity_count == 32'($past(
      parity_add
  )));

  // injection
  arm_cleared_by_write :
  assert property (@(posedge clk) disable iff (!rst_n) reset_age >= 1 && $fell(
      inject_arm
  ) |-> $past(
      inject_taken || inject_write
  ));

endmodule

bind ptg_parity_log ptg_parity_log_chk u_ptg_parity_log_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .counter_clear(counter_clear),
    .log_write    (log_write),
    .inject_write (inject_write),
    .inject_arm   (inject_arm),
    .inject_taken (inject_taken),
    .log_valid    (log_valid),
    .first_valid  (first_valid_q),
    .parity_add   (parity_add_q),
    .parity_count (parity_count)
);
