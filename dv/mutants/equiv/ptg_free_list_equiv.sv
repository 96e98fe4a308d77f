module ptg_free_list_equiv
  import ptg_pkg::*;
#(
    parameter int NUM_ORDERS = 8
) (
    input  logic  clk,
    input  logic  rst_n,
    input  logic  init_start,
    input  logic  push,
    input  slot_t push_slot,
    input  logic  pop,
    output logic  init_done,
    output logic  head_valid,
    output slot_t head_slot,
    output logic  parity_event
);

  // reset in the first cycle, so that both designs start alike
  logic started = 1'b0;
  logic reset_n;

  always_ff @(posedge clk) started <= 1'b1;

  assign reset_n = rst_n && started;

  // The book frees and takes slots only once the sweep is done.
  logic push_ready;
  logic pop_ready;

  assign push_ready = push && init_done;
  assign pop_ready  = pop && init_done;

  ptg_free_list #(
      .NUM_ORDERS(NUM_ORDERS)
  ) u_free_list (
      .clk         (clk),
      .rst_n       (reset_n),
      .init_start  (init_start),
      .init_done   (init_done),
      .push        (push_ready),
      .push_slot   (push_slot),
      .pop         (pop_ready),
      .head_valid  (head_valid),
      .head_slot   (head_slot),
      .parity_event(parity_event)
  );

endmodule
