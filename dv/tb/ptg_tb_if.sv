interface ptg_tb_if (
    input logic clk
);
  logic rst_n = 1'b0;
  logic irq;
  longint cycle = 0;

  // transfers of this cycle that leave a message or an access open in the next one
  logic order_inside;
  logic report_inside;
  logic egress_inside;
  logic notice_inside;
  logic write_accepted;
  logic read_accepted;
  logic write_presented;
  logic read_presented;

  // stream readies and the report's last transfer
  logic order_ready;
  logic report_ready;
  logic ref_ready;
  logic report_end;

  // reset cycles whose outputs were checked
  longint reset_checked = 0;
  longint reset_entry = -1;

  always @(posedge clk) cycle <= cycle + 1;
endinterface
