module ptg_counters_chk (
    input logic clk,
    input logic rst_n,
    input logic counter_clear,
    input logic clear_copy_all,
    input logic clear_copy_any
);

  // cycles since reset
  int reset_age;

  ptg_reset_age #(.LIMIT(1)) u_reset_age (.clk, .rst_n, .age(reset_age));

  // clear copies
  clear_reaches_every_counter :
  assert property (@(posedge clk) disable iff (!rst_n) counter_clear |=> clear_copy_all);

  clear_copy_from_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      reset_age >= 1 && clear_copy_any |-> $past(counter_clear));

endmodule

bind ptg_counters ptg_counters_chk u_ptg_counters_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .counter_clear (counter_clear),
    .clear_copy_all(&clear_copy),
    .clear_copy_any(|clear_copy)
);
