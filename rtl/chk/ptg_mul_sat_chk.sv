module ptg_mul_sat_chk #(
    parameter int TAG_WIDTH = 1
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        in_valid,
    input logic        [TAG_WIDTH-1:0] in_tag,
    input logic                        out_valid,
    input logic signed [         63:0] out_product,
    input logic                        out_saturated,
    input logic        [TAG_WIDTH-1:0] out_tag
);

  localparam logic signed [63:0] ProductMax = 64'sh7fff_ffff_ffff_ffff;
  localparam logic signed [63:0] ProductMin = 64'sh8000_0000_0000_0000;
  localparam int Latency = 5;

  // cycles since reset
  int reset_age;

  ptg_reset_age #(.LIMIT(Latency)) u_reset_age (.clk, .rst_n, .age(reset_age));
  logic product_at_limit;

  assign product_at_limit = out_product == ProductMax || out_product == -ProductMax;

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // latency
  valid_follows_input :
  assert property (in_valid |-> ##Latency out_valid);

  valid_has_input :
  assert property (out_valid |-> reset_age >= Latency && $past(in_valid, Latency));

  valid_low_after_reset :
  assert property (disable iff (1'b0) !rst_n |=> !out_valid);

  tag_follows_input :
  assert property (reset_age >= Latency && out_valid |-> out_tag == $past(in_tag, Latency));

  // result range
  product_not_min :
  assert property (out_product != ProductMin);

  saturated_at_limit :
  assert property (out_valid && out_saturated |-> product_at_limit);

endmodule

bind ptg_mul_sat ptg_mul_sat_chk #(
    .TAG_WIDTH(TAG_WIDTH)
) u_ptg_mul_sat_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .in_valid     (in_valid),
    .in_tag       (in_tag),
    .out_valid    (out_valid),
    .out_product  (out_product),
    .out_saturated(out_saturated),
    .out_tag      (out_tag)
);
