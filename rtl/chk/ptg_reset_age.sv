module ptg_reset_age #(
    parameter int LIMIT = 1
) (
    input  logic clk,
    input  logic rst_n,
    output int   age
);

  // Edges with rst_n high since the last reset edge, saturating at LIMIT. A property that looks
  // back k cycles is qualified with age >= k, because a 1-edge reset leaves power-up contents in
  // the values sampled at the reset edge.
  always_ff @(posedge clk) begin
    if (!rst_n) age <= 0;
    else if (age < LIMIT) age <= age + 1;
  end

endmodule
