module ptg_stream_monitor
  import ptg_tb_pkg::*;
(
    input logic         clk,
    input logic         rst_n,
    input longint       cycle,
    input logic         tvalid,
    input logic         tready,
    input logic [63:0]  tdata,
    input logic [ 7:0]  tkeep,
    input logic         tlast,
    input logic [ 5:0]  tuser,
    input logic [63:0]  time_ns
);

  stream_sample_t samples[$];
  longint transfers;

  always @(posedge clk) begin
    stream_sample_t s;
    s.cycle = cycle;
    s.reset = !rst_n;
    s.valid = tvalid === 1'b1;
    s.ready = tready === 1'b1;
    s.data = tdata;
    s.keep = tkeep;
    s.last = tlast === 1'b1;
    s.user = tuser;
    s.time_ns = time_ns;
    if (rst_n && s.valid && s.ready) transfers++;
    samples.push_back(s);
  end

endmodule
