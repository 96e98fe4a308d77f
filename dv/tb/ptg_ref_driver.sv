module ptg_ref_driver
  import ptg_tb_pkg::*;
(
    input  logic         clk,
    input  logic         rst_n,
    input  longint       cycle,
    output logic         valid,
    input  logic         ready,
    output logic [15:0]  instrument,
    output logic [63:0]  price
);

  ptg_ref_port port;

  initial begin
    valid = 1'b0;
    instrument = '0;
    price = '0;
  end

  always @(posedge clk) begin
    if (port != null) begin
      if (port.drop) port.active = 1'b0;
      port.drop = 1'b0;
      if (rst_n && valid && ready) port.active = 1'b0;
      if (!port.active && port.queue.size() > 0 && port.queue[0].idle_before > 0) begin
        port.queue[0].idle_before--;
      end else if (!port.active && port.queue.size() > 0 && cycle + 1 >= port.queue[0].start_cycle) begin
        automatic ref_update_t u = port.queue.pop_front();
        port.active = 1'b1;
        instrument <= 16'(u.instrument);
        price <= u.price;
      end
      valid <= port.active;
    end
  end

endmodule
