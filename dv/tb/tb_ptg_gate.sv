module tb_ptg_gate
  import ptg_pkg::*;
  import ptg_model_pkg::*;
  import ptg_tb_pkg::*;
  import ptg_test_pkg::*;
  import ptg_state_test_pkg::*;
  import ptg_throttle_test_pkg::*;
#(
    parameter bit MASS_CANCEL_EN       = 1'b1,
    parameter bit AUDIT_EN             = 1'b1,
    parameter bit RATIO_EN             = 1'b1,
    parameter int NUM_ACCOUNTS         = 4096,
    parameter int NUM_INSTRUMENTS      = 65536,
    parameter int NUM_ORDERS           = 65536,
    parameter int NUM_POSITION_BUCKETS = 2048,
    parameter int NUM_BOOK_BUCKETS     = 8192
);

  localparam int WatchdogIdle = 20000;

  // clock, cycle count and time
  logic clk = 1'b0;
  logic rst_n;
  longint cycle;
  bit [63:0] time_base;
  logic [63:0] time_ns = '0;

  always #1.28 clk = ~clk;

  ptg_tb_if tb_if (.clk(clk));
  assign rst_n = tb_if.rst_n;
  assign cycle = tb_if.cycle;
  assign tb_if.irq = irq;

  always @(posedge clk) time_ns <= time_base + 64'((cycle + 1) * 256 / 100);

  // dut ports
  logic s_order_tvalid, s_order_tready, s_order_tlast;
  logic [63:0] s_order_tdata;
  logic [7:0] s_order_tkeep;
  logic [5:0] s_order_tuser;
  logic m_egress_tvalid, m_egress_tready, m_egress_tlast;
  logic [63:0] m_egress_tdata;
  logic [7:0] m_egress_tkeep;
  logic [5:0] m_egress_tuser;
  logic s_report_tvalid, s_report_tready, s_report_tlast;
  logic [63:0] s_report_tdata;
  logic [7:0] s_report_tkeep;
  logic [5:0] s_report_tuser;
  logic s_ref_valid, s_ref_ready;
  logic [15:0] s_ref_instrument;
  logic [63:0] s_ref_price;
  logic m_notice_tvalid, m_notice_tready, m_notice_tlast;
  logic [63:0] m_notice_tdata;
  logic [7:0] m_notice_tkeep;
  logic [5:0] m_notice_tuser;
  logic m_audit_tvalid, m_audit_tready, m_audit_tlast;
  logic [63:0] m_audit_tdata;
  logic [7:0] m_audit_tkeep;
  logic s_axil_awvalid, s_axil_awready, s_axil_wvalid, s_axil_wready;
  logic s_axil_bvalid, s_axil_bready, s_axil_arvalid, s_axil_arready;
  logic s_axil_rvalid, s_axil_rready;
  logic [11:0] s_axil_awaddr, s_axil_araddr;
  logic [2:0] s_axil_awprot, s_axil_arprot;
  logic [31:0] s_axil_wdata, s_axil_rdata;
  logic [3:0] s_axil_wstrb;
  logic [1:0] s_axil_bresp, s_axil_rresp;
  logic irq;

  ptg_gate #(
      .MASS_CANCEL_EN      (MASS_CANCEL_EN),
      .AUDIT_EN            (AUDIT_EN),
      .RATIO_EN            (RATIO_EN),
      .NUM_ACCOUNTS        (NUM_ACCOUNTS),
      .NUM_INSTRUMENTS     (NUM_INSTRUMENTS),
      .NUM_ORDERS          (NUM_ORDERS),
      .NUM_POSITION_BUCKETS(NUM_POSITION_BUCKETS),
      .NUM_BOOK_BUCKETS    (NUM_BOOK_BUCKETS)
  ) u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_order_tvalid  (s_order_tvalid),
      .s_order_tready  (s_order_tready),
      .s_order_tdata   (s_order_tdata),
      .s_order_tkeep   (s_order_tkeep),
      .s_order_tlast   (s_order_tlast),
      .s_order_tuser   (s_order_tuser),
      .m_egress_tvalid (m_egress_tvalid),
      .m_egress_tready (m_egress_tready),
      .m_egress_tdata  (m_egress_tdata),
      .m_egress_tkeep  (m_egress_tkeep),
      .m_egress_tlast  (m_egress_tlast),
      .m_egress_tuser  (m_egress_tuser),
      .s_report_tvalid (s_report_tvalid),
      .s_report_tready (s_report_tready),
      .s_report_tdata  (s_report_tdata),
      .s_report_tkeep  (s_report_tkeep),
      .s_report_tlast  (s_report_tlast),
      .s_report_tuser  (s_report_tuser),
      .s_ref_valid     (s_ref_valid),
      .s_ref_ready     (s_ref_ready),
      .s_ref_instrument(s_ref_instrument),
      .s_ref_price     (s_ref_price),
      .m_notice_tvalid (m_notice_tvalid),
      .m_notice_tready (m_notice_tready),
      .m_notice_tdata  (m_notice_tdata),
      .m_notice_tkeep  (m_notice_tkeep),
      .m_notice_tlast  (m_notice_tlast),
      .m_notice_tuser  (m_notice_tuser),
      .m_audit_tvalid  (m_audit_tvalid),
      .m_audit_tready  (m_audit_tready),
      .m_audit_tdata   (m_audit_tdata),
      .m_audit_tkeep   (m_audit_tkeep),
      .m_audit_tlast   (m_audit_tlast),
      .time_ns         (time_ns),
      .s_axil_awvalid  (s_axil_awvalid),
      .s_axil_awready  (s_axil_awready),
      .s_axil_awaddr   (s_axil_awaddr),
      .s_axil_awprot   (s_axil_awprot),
      .s_axil_wvalid   (s_axil_wvalid),
      .s_axil_wready   (s_axil_wready),
      .s_axil_wdata    (s_axil_wdata),
      .s_axil_wstrb    (s_axil_wstrb),
      .s_axil_bvalid   (s_axil_bvalid),
      .s_axil_bready   (s_axil_bready),
      .s_axil_bresp    (s_axil_bresp),
      .s_axil_arvalid  (s_axil_arvalid),
      .s_axil_arready  (s_axil_arready),
      .s_axil_araddr   (s_axil_araddr),
      .s_axil_arprot   (s_axil_arprot),
      .s_axil_rvalid   (s_axil_rvalid),
      .s_axil_rready   (s_axil_rready),
      .s_axil_rdata    (s_axil_rdata),
      .s_axil_rresp    (s_axil_rresp),
      .irq             (irq)
  );

  // bus functional models
  ptg_stream_driver u_order_driver (
      .clk   (clk),
      .rst_n (rst_n),
      .cycle (cycle),
      .tvalid(s_order_tvalid),
      .tready(s_order_tready),
      .tdata (s_order_tdata),
      .tkeep (s_order_tkeep),
      .tlast (s_order_tlast),
      .tuser (s_order_tuser)
  );

  ptg_stream_driver u_report_driver (
      .clk   (clk),
      .rst_n (rst_n),
      .cycle (cycle),
      .tvalid(s_report_tvalid),
      .tready(s_report_tready),
      .tdata (s_report_tdata),
      .tkeep (s_report_tkeep),
      .tlast (s_report_tlast),
      .tuser (s_report_tuser)
  );

  ptg_ref_driver u_ref_driver (
      .clk       (clk),
      .rst_n     (rst_n),
      .cycle     (cycle),
      .valid     (s_ref_valid),
      .ready     (s_ref_ready),
      .instrument(s_ref_instrument),
      .price     (s_ref_price)
  );

  ptg_stream_sink u_egress_sink (
      .clk   (clk),
      .rst_n (rst_n),
      .tvalid(m_egress_tvalid),
      .tready(m_egress_tready),
      .tlast (m_egress_tlast)
  );

  ptg_stream_sink u_notice_sink (
      .clk   (clk),
      .rst_n (rst_n),
      .tvalid(m_notice_tvalid),
      .tready(m_notice_tready),
      .tlast (m_notice_tlast)
  );

  ptg_stream_sink u_audit_sink (
      .clk   (clk),
      .rst_n (rst_n),
      .tvalid(m_audit_tvalid),
      .tready(m_audit_tready),
      .tlast (m_audit_tlast)
  );

  ptg_axil_host u_host (
      .clk    (clk),
      .rst_n  (rst_n),
      .cycle  (cycle),
      .awvalid(s_axil_awvalid),
      .awready(s_axil_awready),
      .awaddr (s_axil_awaddr),
      .awprot (s_axil_awprot),
      .wvalid (s_axil_wvalid),
      .wready (s_axil_wready),
      .wdata  (s_axil_wdata),
      .wstrb  (s_axil_wstrb),
      .bvalid (s_axil_bvalid),
      .bready (s_axil_bready),
      .bresp  (s_axil_bresp),
      .arvalid(s_axil_arvalid),
      .arready(s_axil_arready),
      .araddr (s_axil_araddr),
      .arprot (s_axil_arprot),
      .rvalid (s_axil_rvalid),
      .rready (s_axil_rready),
      .rdata  (s_axil_rdata),
      .rresp  (s_axil_rresp)
  );

  // monitors
  ptg_stream_monitor u_order_monitor (
      .clk    (clk),
      .rst_n  (rst_n),
      .cycle  (cycle),
      .tvalid (s_order_tvalid),
      .tready (s_order_tready),
      .tdata  (s_order_tdata),
      .tkeep  (s_order_tkeep),
      .tlast  (s_order_tlast),
      .tuser  (s_order_tuser),
      .time_ns(time_ns)
  );

  ptg_stream_monitor u_report_monitor (
      .clk    (clk),
      .rst_n  (rst_n),
      .cycle  (cycle),
      .tvalid (s_report_tvalid),
      .tready (s_report_tready),
      .tdata  (s_report_tdata),
      .tkeep  (s_report_tkeep),
      .tlast  (s_report_tlast),
      .tuser  (s_report_tuser),
      .time_ns(time_ns)
  );

  ptg_stream_monitor u_egress_monitor (
      .clk    (clk),
      .rst_n  (rst_n),
      .cycle  (cycle),
      .tvalid (m_egress_tvalid),
      .tready (m_egress_tready),
      .tdata  (m_egress_tdata),
      .tkeep  (m_egress_tkeep),
      .tlast  (m_egress_tlast),
      .tuser  (m_egress_tuser),
      .time_ns(time_ns)
  );

  ptg_stream_monitor u_notice_monitor (
      .clk    (clk),
      .rst_n  (rst_n),
      .cycle  (cycle),
      .tvalid (m_notice_tvalid),
      .tready (m_notice_tready),
      .tdata  (m_notice_tdata),
      .tkeep  (m_notice_tkeep),
      .tlast  (m_notice_tlast),
      .tuser  (m_notice_tuser),
      .time_ns(time_ns)
  );

  ptg_stream_monitor u_audit_monitor (
      .clk    (clk),
      .rst_n  (rst_n),
      .cycle  (cycle),
      .tvalid (m_audit_tvalid),
      .tready (m_audit_tready),
      .tdata  (m_audit_tdata),
      .tkeep  (m_audit_tkeep),
      .tlast  (m_audit_tlast),
      .tuser  (6'h0),
      .time_ns(time_ns)
  );

  ptg_ref_monitor u_ref_monitor (
      .clk       (clk),
      .rst_n     (rst_n),
      .cycle     (cycle),
      .valid     (s_ref_valid),
      .ready     (s_ref_ready),
      .instrument(s_ref_instrument),
      .price     (s_ref_price)
  );

  ptg_model model;
  ptg_scoreboard sb;
  ptg_state_tests tests;
  ptg_throttle_tests throttle_tests;
  ptg_mix_test_pkg::ptg_mix_tests mix_tests;
  ptg_port_test_pkg::ptg_port_tests port_tests;
  ptg_reset_test_pkg::ptg_reset_tests reset_tests;
  ptg_cancel_test_pkg::ptg_cancel_monitor cancel_monitor;

  // every port sample of a cycle goes to the scoreboard half a cycle later, in a fixed order
  always @(negedge clk) begin
    while (sb != null && u_order_monitor.samples.size() > 0) begin
      automatic stream_sample_t order = u_order_monitor.samples.pop_front();
      automatic stream_sample_t report = u_report_monitor.samples.pop_front();
      automatic stream_sample_t egress = u_egress_monitor.samples.pop_front();
      automatic stream_sample_t notice = u_notice_monitor.samples.pop_front();
      automatic stream_sample_t audit = u_audit_monitor.samples.pop_front();
      automatic ref_sample_t quote = u_ref_monitor.samples.pop_front();
      egress = cancel_monitor.egress_filter(egress);
      audit = cancel_monitor.audit_filter(audit);
      sb.begin_cycle(order.cycle, order.reset);
      model.report_hold.port_sample(report.cycle, report.reset, report.valid && report.ready,
                                    report.last);
      while (u_host.events.size() > 0 && u_host.events[0].respond <= order.cycle)
        sb.host_event(u_host.events.pop_front());
      while (tests.orders.started.size() > 0 && tests.orders.started[0].c0 <= order.cycle)
        sb.note_stimulus(tests.orders.started.pop_front());
      while (tests.reports.started.size() > 0 && tests.reports.started[0].c0 <= order.cycle)
        sb.note_report(tests.reports.started.pop_front());
      sb.ref_sample(quote);
      sb.order_sample(order);
      sb.report_sample(report);
      sb.egress_sample(egress);
      sb.notice_sample(notice);
      sb.audit_sample(audit);
      sb.end_cycle(order.cycle);
    end
  end

  // a scope-list link or account head, an order-store entry or a word of the walker's record of
  // cancelled slots with inverted parity, for the mass-cancel tests; the paths exist only in the
  // build with behavioural RAMs
`ifndef PTG_ASAP7_MACROS
  always @(posedge clk)
    if (cancel_monitor != null && cancel_monitor.flip_slot >= 0 &&
        cancel_monitor.flip_word != ptg_cancel_test_pkg::FlipCancelMarks) begin
      case (cancel_monitor.flip_word)
        0: u_dut.u_scope_lists.u_session_next.u_ram.g_flop.mem[cancel_monitor.flip_slot][LINK_WIDTH] ^= 1'b1;
        ptg_cancel_test_pkg::FlipOrderStore:
        u_dut.u_book.u_store.u_ram.g_flop.mem[cancel_monitor.flip_slot][ORDER_ENTRY_WIDTH] ^= 1'b1;
        ptg_cancel_test_pkg::FlipAccountHead:
        u_dut.u_scope_lists.u_account_head.u_ram.g_flop.mem[cancel_monitor.flip_slot][LINK_WIDTH] ^= 1'b1;
        default:
        u_dut.u_scope_lists.u_account_next.u_ram.g_flop.mem[cancel_monitor.flip_slot][LINK_WIDTH] ^= 1'b1;
      endcase
      cancel_monitor.flip_slot = -1;
      cancel_monitor.flips_done++;
    end

  if (MASS_CANCEL_EN) begin : g_marks_flip
    localparam int MarksParityBit = NUM_ORDERS < 64 ? NUM_ORDERS : 64;
    always @(posedge clk)
      if (cancel_monitor != null && cancel_monitor.flip_slot >= 0 &&
          cancel_monitor.flip_word == ptg_cancel_test_pkg::FlipCancelMarks) begin
        u_dut.g_mass_cancel.u_cancel_gen.u_marks.u_ram.g_flop.mem[cancel_monitor.flip_slot][MarksParityBit] ^= 1'b1;
        cancel_monitor.flip_slot = -1;
        cancel_monitor.flips_done++;
      end
  end
`endif

  // open transfers, for placing a reset inside a message
  assign tb_if.order_inside = s_order_tvalid && s_order_tready && !s_order_tlast;
  assign tb_if.report_inside = s_report_tvalid && s_report_tready && !s_report_tlast;
  assign tb_if.egress_inside = m_egress_tvalid && m_egress_tready && !m_egress_tlast;
  assign tb_if.notice_inside = m_notice_tvalid && m_notice_tready && !m_notice_tlast;
  assign tb_if.write_accepted = s_axil_awvalid && s_axil_awready && s_axil_wvalid && s_axil_wready;
  assign tb_if.read_accepted = s_axil_arvalid && s_axil_arready;
  assign tb_if.write_presented = s_axil_awvalid && s_axil_wvalid;
  assign tb_if.read_presented = s_axil_arvalid;

  // readies and report ends for the port tests
  assign tb_if.order_ready = s_order_tready;
  assign tb_if.report_ready = s_report_tready;
  assign tb_if.ref_ready = s_ref_ready;
  assign tb_if.report_end = s_report_tvalid && s_report_tready && s_report_tlast;

  // every ready and valid output and irq low in every reset cycle, the first one included
  bit reset_previous = 1'b0;
  always @(posedge clk) begin
    if (!rst_n) begin
      automatic string high = "";
      if (s_order_tready !== 1'b0) high = {high, " s_order_tready"};
      if (s_report_tready !== 1'b0) high = {high, " s_report_tready"};
      if (s_ref_ready !== 1'b0) high = {high, " s_ref_ready"};
      if (m_egress_tvalid !== 1'b0) high = {high, " m_egress_tvalid"};
      if (m_notice_tvalid !== 1'b0) high = {high, " m_notice_tvalid"};
      if (m_audit_tvalid !== 1'b0) high = {high, " m_audit_tvalid"};
      if (s_axil_awready !== 1'b0) high = {high, " s_axil_awready"};
      if (s_axil_wready !== 1'b0) high = {high, " s_axil_wready"};
      if (s_axil_bvalid !== 1'b0) high = {high, " s_axil_bvalid"};
      if (s_axil_arready !== 1'b0) high = {high, " s_axil_arready"};
      if (s_axil_rvalid !== 1'b0) high = {high, " s_axil_rvalid"};
      if (irq !== 1'b0) high = {high, " irq"};
      if (high != "")
        ptg_log::error($sformatf("output high in reset cycle %0d (reset cycle %0d of this reset):%s",
                                 cycle, reset_previous ? cycle - tb_if.reset_entry + 1 : 1, high));
      if (!reset_previous) tb_if.reset_entry <= cycle;
      tb_if.reset_checked <= tb_if.reset_checked + 1;
    end
    reset_previous <= !rst_n;
  end

  // watchdog
  longint activity_total = 0;
  longint activity_cycle = 0;
  longint max_cycles;
  always @(posedge clk) begin
    if (tests != null && tests.running) begin
      automatic longint total = u_order_monitor.transfers + u_report_monitor.transfers +
          u_egress_monitor.transfers + u_notice_monitor.transfers + u_audit_monitor.transfers +
          u_host.accesses;
      if (total != activity_total) begin
        activity_total = total;
        activity_cycle = cycle;
      end else if (cycle - activity_cycle > WatchdogIdle) begin
        ptg_log::error($sformatf("watchdog: no port activity for %0d cycles, %s", WatchdogIdle,
                                 sb.pending_text()));
        tests.finish();
      end
      if (cycle > max_cycles) begin
        ptg_log::error($sformatf("watchdog: cycle limit %0d reached, %s", max_cycles, sb.pending_text()));
        tests.finish();
      end
    end
  end

  initial begin
    string test_name;
    bit [63:0] seed;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "random";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("MAX_CYCLES=%d", max_cycles)) max_cycles = 3_000_000;
    void'($value$plusargs("ERROR_LIMIT=%d", ptg_log::limit));
    $display("test %s seed %0d, %0d accounts, %0d instruments, features %b%b%b", test_name, seed,
             NUM_ACCOUNTS, NUM_INSTRUMENTS, MASS_CANCEL_EN, AUDIT_EN, RATIO_EN);
    time_base = {16'h0017, 16'(seed * 977), 32'h0};
    void'($value$plusargs("TIME_BASE=%h", time_base));
    model = new(NUM_ACCOUNTS, NUM_INSTRUMENTS, NUM_ORDERS, MASS_CANCEL_EN, AUDIT_EN, RATIO_EN,
                NUM_POSITION_BUCKETS, NUM_BOOK_BUCKETS);
    sb = new(model, NUM_INSTRUMENTS);
    cancel_monitor = new(model, sb);
    if (ptg_throttle_tests::owns(test_name)) begin
      throttle_tests = new(tb_if, model, sb, seed);
      tests = throttle_tests;
    end else if (ptg_mix_test_pkg::ptg_mix_tests::owns(test_name)) begin
      mix_tests = new(tb_if, model, sb, seed);
      tests = mix_tests;
    end else if (ptg_port_test_pkg::ptg_port_tests::owns(test_name)) begin
      port_tests = new(tb_if, model, sb, seed);
      tests = port_tests;
    end else if (ptg_cancel_test_pkg::owns(test_name)) begin
      tests = ptg_cancel_test_pkg::create_tests(tb_if, model, sb, seed, cancel_monitor);
    end else if (ptg_reset_test_pkg::ptg_reset_tests::owns(test_name)) begin
      reset_tests = new(tb_if, model, sb, seed);
      tests = reset_tests;
    end else begin
      tests = new(tb_if, model, sb, seed);
    end
    void'($value$plusargs("CASES=%s", tests.cases_dir));
    u_order_driver.port = tests.orders;
    u_report_driver.port = tests.reports;
    u_ref_driver.port = tests.refs;
    u_host.port = tests.host;
    u_egress_sink.control = tests.egress;
    u_notice_sink.control = tests.notices;
    u_audit_sink.control = tests.audits;
    tests.run(test_name);
  end

endmodule
