module ptg_axil_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        s_axil_awvalid,
    input logic        s_axil_awready,
    input logic [11:0] s_axil_awaddr,
    input logic        s_axil_wvalid,
    input logic        s_axil_wready,
    input logic [31:0] s_axil_wdata,
    input logic [ 3:0] s_axil_wstrb,
    input logic        s_axil_bvalid,
    input logic        s_axil_bready,
    input logic [ 1:0] s_axil_bresp,
    input logic        s_axil_arvalid,
    input logic        s_axil_arready,
    input logic [11:0] s_axil_araddr,
    input logic        s_axil_rvalid,
    input logic        s_axil_rready,
    input logic [31:0] s_axil_rdata,
    input logic [ 1:0] s_axil_rresp
);

  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespSlverr = 2'b10;

  // reset
  quiet_in_reset :
  assert property (@(posedge clk) !rst_n |-> !s_axil_awready && !s_axil_wready && !s_axil_arready
      && !s_axil_bvalid && !s_axil_rvalid);

  // write acceptance
  write_ready_together :
  assert property (@(posedge clk) s_axil_awready == s_axil_wready);

  write_needs_both_valids :
  assert property (@(posedge clk) s_axil_awready |-> s_axil_awvalid && s_axil_wvalid);

  write_waits_for_response :
  assert property (@(posedge clk) s_axil_awready |-> !s_axil_bvalid);

  write_accepted_when_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_awvalid && s_axil_wvalid && !s_axil_bvalid |-> s_axil_awready);

  // cycles since reset
  int reset_age;

  ptg_reset_age #(.LIMIT(1)) u_reset_age (.clk, .rst_n, .age(reset_age));

  // write response
  response_follows_write :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_awready |=> s_axil_bvalid);

  response_has_write :
  assert property (@(posedge clk) disable iff (!rst_n) reset_age >= 1 && $rose(
      s_axil_bvalid
  ) |-> $past(
      s_axil_awready
  ));

  response_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(
      s_axil_bresp
  ));

  response_code :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_bvalid |-> s_axil_bresp == RespOkay || s_axil_bresp == RespSlverr);

  // read acceptance
  read_needs_valid :
  assert property (@(posedge clk) s_axil_arready |-> s_axil_arvalid && !s_axil_rvalid);

  read_accepted_when_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_arvalid && !s_axil_rvalid |-> s_axil_arready);

  // read data
  data_follows_read :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_arready |=> s_axil_rvalid);

  data_has_read :
  assert property (@(posedge clk) disable iff (!rst_n) reset_age >= 1 && $rose(
      s_axil_rvalid
  ) |-> $past(
      s_axil_arready
  ));

  data_held :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_rvalid && !s_axil_rready |=>
      s_axil_rvalid && $stable(
      s_axil_rdata
  ) && $stable(
      s_axil_rresp
  ));

  data_code :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_rvalid |-> s_axil_rresp == RespOkay || s_axil_rresp == RespSlverr);

  error_reads_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_rvalid && s_axil_rresp == RespSlverr |-> s_axil_rdata == '0);

  // the master must hold a request until it is taken
  address_write_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_awvalid && !s_axil_awready |=> s_axil_awvalid && $stable(
      s_axil_awaddr
  ));

  data_write_held :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_wvalid && !s_axil_wready |=>
      s_axil_wvalid && $stable(
      s_axil_wdata
  ) && $stable(
      s_axil_wstrb
  ));

  address_read_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_arvalid && !s_axil_arready |=> s_axil_arvalid && $stable(
      s_axil_araddr
  ));

endmodule

bind ptg_axil ptg_axil_chk u_ptg_axil_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .s_axil_awvalid(s_axil_awvalid),
    .s_axil_awready(s_axil_awready),
    .s_axil_awaddr (s_axil_awaddr),
    .s_axil_wvalid (s_axil_wvalid),
    .s_axil_wready (s_axil_wready),
    .s_axil_wdata  (s_axil_wdata),
    .s_axil_wstrb  (s_axil_wstrb),
    .s_axil_bvalid (s_axil_bvalid),
    .s_axil_bready (s_axil_bready),
    .s_axil_bresp  (s_axil_bresp),
    .s_axil_arvalid(s_axil_arvalid),
    .s_axil_arready(s_axil_arready),
    .s_axil_araddr (s_axil_araddr),
    .s_axil_rvalid (s_axil_rvalid),
    .s_axil_rready (s_axil_rready),
    .s_axil_rdata  (s_axil_rdata),
    .s_axil_rresp  (s_axil_rresp)
);
