module ptg_ref_monitor
  import ptg_tb_pkg::*;
(
    input logic         clk,
    input logic         rst_n,
    input longint       cycle,
    input logic         valid,
    input logic         ready,
    input logic [15:0]  instrument,
    input logic [63:0]  price
);

  ref_sample_t samples[$];

  always @(posedge clk) begin
    ref_sample_t s;
    s.cycle = cycle;
    s.reset = !rst_n;
    s.valid = valid === 1'b1;
    s.ready = ready === 1'b1;
    s.instrument = instrument;
    s.price = price;
    samples.push_back(s);
  end

endmodule
