// awprot and arprot are ignored, which slang would report as unused ports
// verilog_format: off
`pragma diagnostic push
`pragma diagnostic ignore="-Wunused-port"
// verilog_format: on
module ptg_axil (
    input logic clk,
    input logic rst_n,

    // host
    input  logic        s_axil_awvalid,
    output logic        s_axil_awready,
    // protection and the byte offset within a word select nothing
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [11:0] s_axil_awaddr,
    input  logic [ 2:0] s_axil_awprot,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic        s_axil_wvalid,
    output logic        s_axil_wready,
    input  logic [31:0] s_axil_wdata,
    input  logic [ 3:0] s_axil_wstrb,
    output logic        s_axil_bvalid,
    input  logic        s_axil_bready,
    output logic [ 1:0] s_axil_bresp,
    input  logic        s_axil_arvalid,
    output logic        s_axil_arready,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [11:0] s_axil_araddr,
    input  logic [ 2:0] s_axil_arprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic        s_axil_rvalid,
    input  logic        s_axil_rready,
    output logic [31:0] s_axil_rdata,
    output logic [ 1:0] s_axil_rresp,

    // register file
    output logic        write_valid,
    output logic [11:0] write_address,
    output logic [31:0] write_data,
    output logic [ 3:0] write_strobe,
    input  logic        write_error,
    output logic [11:0] read_address,
    input  logic [31:0] read_data,
    input  logic        read_error
);

  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespSlverr = 2'b10;

  // write channel
  logic write_accept;
  logic bvalid_q;
  logic [1:0] bresp_q;

  assign write_accept = rst_n && s_axil_awvalid && s_axil_wvalid && !bvalid_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bvalid_q <= 1'b0;
      bresp_q  <= RespOkay;
    end else if (write_accept) begin
      bvalid_q <= 1'b1;
      bresp_q  <= write_error ? RespSlverr : RespOkay;
    end else if (s_axil_bready) begin
      bvalid_q <= 1'b0;
    end
  end

  assign write_valid = write_accept;
  assign write_address = {s_axil_awaddr[11:2], 2'b00};
  assign write_data = s_axil_wdata;
  assign write_strobe = s_axil_wstrb;

  // read channel
  logic read_accept;
  logic rvalid_q;
  logic [31:0] rdata_q;
  logic [1:0] rresp_q;

  assign read_accept = rst_n && s_axil_arvalid && !rvalid_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rvalid_q <= 1'b0;
      rdata_q  <= '0;
      rresp_q  <= RespOkay;
    end else if (read_accept) begin
      rvalid_q <= 1'b1;
      rdata_q  <= read_error ? '0 : read_data;
      rresp_q  <= read_error ? RespSlverr : RespOkay;
    end else if (s_axil_rready) begin
      rvalid_q <= 1'b0;
    end
  end

  assign read_address   = {s_axil_araddr[11:2], 2'b00};

  // the response valids are gated with rst_n so that they are low from the first reset
  // cycle, before the synchronous reset has reached the flops
  assign s_axil_awready = write_accept;
  assign s_axil_wready  = write_accept;
  assign s_axil_bvalid  = bvalid_q && rst_n;
  assign s_axil_bresp   = bresp_q;
  assign s_axil_arready = read_accept;
  assign s_axil_rvalid  = rvalid_q && rst_n;
  assign s_axil_rdata   = rdata_q;
  assign s_axil_rresp   = rresp_q;

endmodule

// verilog_format: off
`pragma diagnostic pop
// verilog_format: on
