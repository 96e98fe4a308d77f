`timescale 1ns / 1ps

module tb_ptg_gate_reset;

  // The reset is synchronous and the specification sets no minimum length, so one clock edge
  // with rst_n low is the case to check.
  localparam int ResetCycles = 1;

  // init sweep limit at the reduced sizes, 2 x 1024 + 64, then idle cycles
  localparam int CheckCycles = 2112 + 256;
  localparam int ReportLimit = 20;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [63:0] time_ns = '0;

  always #1.28 clk = ~clk;
  always @(posedge clk) time_ns <= time_ns + 64'd3;

  // idle inputs
  logic s_order_tvalid = 1'b0, s_order_tlast = 1'b0;
  logic [63:0] s_order_tdata = '0;
  logic [7:0] s_order_tkeep = '0;
  logic [5:0] s_order_tuser = '0;
  logic s_report_tvalid = 1'b0, s_report_tlast = 1'b0;
  logic [63:0] s_report_tdata = '0;
  logic [7:0] s_report_tkeep = '0;
  logic [5:0] s_report_tuser = '0;
  logic s_ref_valid = 1'b0;
  logic [15:0] s_ref_instrument = '0;
  logic [63:0] s_ref_price = '0;
  logic m_egress_tready = 1'b1, m_notice_tready = 1'b1, m_audit_tready = 1'b1;
  logic s_axil_awvalid = 1'b0, s_axil_wvalid = 1'b0, s_axil_arvalid = 1'b0;
  logic s_axil_bready = 1'b1, s_axil_rready = 1'b1;
  logic [11:0] s_axil_awaddr = '0, s_axil_araddr = '0;
  logic [2:0] s_axil_awprot = '0, s_axil_arprot = '0;
  logic [31:0] s_axil_wdata = '0;
  logic [3:0] s_axil_wstrb = '0;

  // outputs
  logic s_order_tready, s_report_tready, s_ref_ready;
  logic m_egress_tvalid, m_egress_tlast;
  logic [63:0] m_egress_tdata;
  logic [7:0] m_egress_tkeep;
  logic [5:0] m_egress_tuser;
  logic m_notice_tvalid, m_notice_tlast;
  logic [63:0] m_notice_tdata;
  logic [7:0] m_notice_tkeep;
  logic [5:0] m_notice_tuser;
  logic m_audit_tvalid, m_audit_tlast;
  logic [63:0] m_audit_tdata;
  logic [7:0] m_audit_tkeep;
  logic s_axil_awready, s_axil_wready, s_axil_bvalid, s_axil_arready, s_axil_rvalid;
  logic [1:0] s_axil_bresp, s_axil_rresp;
  logic [31:0] s_axil_rdata;
  logic irq;

  ptg_gate u_dut (.*);

  // Every ready and valid output is a handshake that the neighbour acts on in any cycle, and irq
  // goes to an interrupt controller unqualified, so none of them may be unknown. Data, keep,
  // last, user and response outputs are qualified by their valid and are left out.
  localparam int NumControls = 12;
  string names[NumControls] = '{
      "s_order_tready", "s_report_tready", "s_ref_ready", "m_egress_tvalid", "m_notice_tvalid",
      "m_audit_tvalid", "s_axil_awready", "s_axil_wready", "s_axil_bvalid", "s_axil_arready",
      "s_axil_rvalid", "irq"
  };
  wire [NumControls-1:0] controls = {
    s_order_tready, s_report_tready, s_ref_ready, m_egress_tvalid, m_notice_tvalid,
    m_audit_tvalid, s_axil_awready, s_axil_wready, s_axil_bvalid, s_axil_arready,
    s_axil_rvalid, irq
  };

  int errors = 0;

  // Icarus misreads $isunknown with a variable bit select, so each bit is compared instead.
  task automatic check(input string phase, input int cycle, input bit low);
    for (int index = 0; index < NumControls; index++) begin
      automatic logic value = controls[NumControls-1-index];
      if ((value !== 1'b0 && value !== 1'b1) || (low && value !== 1'b0)) begin
        errors++;
        if (errors <= ReportLimit)
          $display("FAIL reset check: %s is %b in %s cycle %0d", names[index], value, phase, cycle);
      end
    end
  endtask

  initial begin
    repeat (ResetCycles) @(posedge clk);
    @(negedge clk) rst_n <= 1'b1;
  end

  // every output sampled 0.28 ns before each clock edge, the first one included
  int first_ready = -1;
  initial begin
    #1.0;
    for (int cycle = 1; cycle <= ResetCycles + CheckCycles; cycle++) begin
      if (cycle <= ResetCycles) begin
        check("reset", cycle, 1'b1);
      end else begin
        check("post-reset", cycle - ResetCycles, 1'b0);
        if (first_ready < 0 && s_order_tready === 1'b1) first_ready = cycle - ResetCycles;
      end
      #2.56;
    end
    $display("reset held %0d cycles, %0d controls checked over %0d cycles after it, %0d failures",
             ResetCycles, NumControls, CheckCycles, errors);
    $display("s_order_tready first high in cycle %0d after reset", first_ready);
    if (errors == 0) $display("RESET CHECK PASSED");
    else $display("RESET CHECK FAILED");
    $finish;
  end

endmodule
