module ptg_formal_reset (
    input  logic clk,
    input  logic rst_n,
    output logic started
);

  // reset in the first cycle only
  logic after_first = 1'b0;

  always_ff @(posedge clk) after_first <= 1'b1;

  assign started = after_first;

  always_comb begin
    assume (after_first == rst_n);
  end

endmodule
