module ptg_gate
  import ptg_pkg::*;
#(
    parameter bit MASS_CANCEL_EN       = 1'b1,
    parameter bit AUDIT_EN             = 1'b1,
    parameter bit RATIO_EN             = 1'b1,
    parameter int NUM_ACCOUNTS         = DEFAULT_ACCOUNTS,
    parameter int NUM_INSTRUMENTS      = DEFAULT_INSTRUMENTS,
    parameter int NUM_ORDERS           = DEFAULT_ORDERS,
    parameter int NUM_POSITION_BUCKETS = DEFAULT_POSITION_BUCKETS,
    parameter int NUM_BOOK_BUCKETS     = DEFAULT_BOOK_BUCKETS
) (
    input logic clk,
    input logic rst_n,

    // order ingress
    input  logic                     s_order_tvalid,
    output logic                     s_order_tready,
    input  logic [   DATA_WIDTH-1:0] s_order_tdata,
    input  logic [   KEEP_WIDTH-1:0] s_order_tkeep,
    input  logic                     s_order_tlast,
    input  logic [SESSION_WIDTH-1:0] s_order_tuser,

    // egress
    output logic                     m_egress_tvalid,
    input  logic                     m_egress_tready,
    output logic [   DATA_WIDTH-1:0] m_egress_tdata,
    output logic [   KEEP_WIDTH-1:0] m_egress_tkeep,
    output logic                     m_egress_tlast,
    output logic [SESSION_WIDTH-1:0] m_egress_tuser,

    // report ingress
    input  logic                     s_report_tvalid,
    output logic                     s_report_tready,
    input  logic [   DATA_WIDTH-1:0] s_report_tdata,
    input  logic [   KEEP_WIDTH-1:0] s_report_tkeep,
    input  logic                     s_report_tlast,
    input  logic [SESSION_WIDTH-1:0] s_report_tuser,

    // reference price
    input  logic                           s_ref_valid,
    output logic                           s_ref_ready,
    input  logic [INSTRUMENT_ID_WIDTH-1:0] s_ref_instrument,
    input  logic [        PRICE_WIDTH-1:0] s_ref_price,

    // reject notice
    output logic                     m_notice_tvalid,
    input  logic                     m_notice_tready,
    output logic [   DATA_WIDTH-1:0] m_notice_tdata,
    output logic [   KEEP_WIDTH-1:0] m_notice_tkeep,
    output logic                     m_notice_tlast,
    output logic [SESSION_WIDTH-1:0] m_notice_tuser,

    // audit
    output logic                  m_audit_tvalid,
    input  logic                  m_audit_tready,
    output logic [DATA_WIDTH-1:0] m_audit_tdata,
    output logic [KEEP_WIDTH-1:0] m_audit_tkeep,
    output logic                  m_audit_tlast,

    // time
    input logic [TIME_WIDTH-1:0] time_ns,

    // host
    input  logic        s_axil_awvalid,
    output logic        s_axil_awready,
    input  logic [11:0] s_axil_awaddr,
    input  logic [ 2:0] s_axil_awprot,
    input  logic        s_axil_wvalid,
    output logic        s_axil_wready,
    input  logic [31:0] s_axil_wdata,
    input  logic [ 3:0] s_axil_wstrb,
    output logic        s_axil_bvalid,
    input  logic        s_axil_bready,
    output logic [ 1:0] s_axil_bresp,
    input  logic        s_axil_arvalid,
    output logic        s_axil_arready,
    input  logic [11:0] s_axil_araddr,
    input  logic [ 2:0] s_axil_arprot,
    output logic        s_axil_rvalid,
    input  logic        s_axil_rready,
    output logic [31:0] s_axil_rdata,
    output logic [ 1:0] s_axil_rresp,

    output logic irq
);

  // unit connections
  ptg_status_if status ();
  ptg_ctrl_if lookup_ctrl ();
  ptg_ctrl_if book_ctrl ();
  ptg_ctrl_if exposure_ctrl ();
  ptg_ctrl_if position_ctrl ();
  ptg_ctrl_if lists_ctrl ();
  ptg_table_if lookup_table ();
  ptg_table_if exposure_table ();
  ptg_table_if position_table ();
  ptg_table_if book_table ();
  ptg_table_if lists_table ();
  ptg_parity_if check_parity ();
  ptg_parity_if order_parity ();
  ptg_parity_if report_parity ();
  ptg_parity_if list_parity ();
  ptg_parity_if free_parity ();
  ptg_credit_if credit ();

  ptg_beat_if order_beat ();
  ptg_beat_if held_beat ();
  ptg_frame_if order_frame ();
  ptg_template_if order_templates ();
  ptg_session_if order_session ();
  ptg_record_if order_record ();
  ptg_config_if order_config ();
  ptg_check_if order_check ();
  ptg_verdict_if verdict ();

  ptg_beat_if report_beat ();
  ptg_frame_if report_frame ();
  ptg_template_if report_templates ();
  ptg_session_if report_session ();
  ptg_record_if report_record ();

  ptg_commit_if commit ();
  ptg_result_if book_result ();
  ptg_result_if exposure_result ();
  ptg_result_if position_result ();
  ptg_book_if book_state ();
  ptg_prefetch_if prefetch ();
  ptg_list_if list_change ();
  ptg_kill_if kill_pipeline ();
  ptg_kill_host_if kill_host ();
  ptg_report_event_if report_event ();

  ptg_session_if throttle_session ();
  ptg_result_if throttle_result ();
  ptg_account_read_if account_read ();
  ptg_table_if throttle_table ();
  ptg_ctrl_if throttle_ctrl ();

  ptg_walk_kill_if walk_kill ();
  ptg_walk_list_if walk_list ();
  ptg_walk_order_if walk_order ();
  ptg_cancel_order_if cancel_order ();
  ptg_cancel_layout_if cancel_layout ();
  ptg_cancel_if cancel ();
  ptg_cancel_record_if cancel_record ();
  ptg_pass_status_if pass_status ();
  ptg_drain_if drain ();

  // order ingress
  ptg_framer #(
      .ORDER_SIDE(1'b1)
  ) u_order_framer (
      .clk     (clk),
      .rst_n   (rst_n),
      .s_tvalid(s_order_tvalid),
      .s_tready(s_order_tready),
      .s_tdata (s_order_tdata),
      .s_tkeep (s_order_tkeep),
      .s_tlast (s_order_tlast),
      .s_tuser (s_order_tuser),
      .time_ns (time_ns),
      .status  (status),
      .credit  (credit),
      .beat    (order_beat),
      .frame   (order_frame)
  );

  ptg_hold_line u_hold_line (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_beat (order_beat),
      .out_beat(held_beat)
  );

  ptg_extractor #(
      .ORDER_SIDE     (1'b1),
      .NUM_ACCOUNTS   (NUM_ACCOUNTS),
      .NUM_INSTRUMENTS(NUM_INSTRUMENTS)
  ) u_order_extractor (
      .clk      (clk),
      .rst_n    (rst_n),
      .beat     (order_beat),
      .frame    (order_frame),
      .templates(order_templates),
      .session  (order_session),
      .record   (order_record)
  );

  // config tables and reference prices
  ptg_lookup #(
      .NUM_ACCOUNTS   (NUM_ACCOUNTS),
      .NUM_INSTRUMENTS(NUM_INSTRUMENTS)
  ) u_lookup (
      .clk             (clk),
      .rst_n           (rst_n),
      .record          (order_record),
      .config_out      (order_config),
      .s_ref_valid     (s_ref_valid),
      .s_ref_ready     (s_ref_ready),
      .s_ref_instrument(s_ref_instrument),
      .s_ref_price     (s_ref_price),
      .status          (status),
      .ctrl            (lookup_ctrl),
      .table_access    (lookup_table),
      .account_read    (account_read)
  );

  ptg_checks u_checks (
      .clk      (clk),
      .rst_n    (rst_n),
      .record   (order_record),
      .config_in(order_config),
      .frame    (order_frame),
      .kill     (kill_pipeline),
      .parity   (check_parity),
      .check    (order_check)
  );

  ptg_kill #(
      .NUM_ACCOUNTS  (NUM_ACCOUNTS),
      .MASS_CANCEL_EN(MASS_CANCEL_EN)
  ) u_kill (
      .clk        (clk),
      .rst_n      (rst_n),
      .pipeline   (kill_pipeline),
      .host       (kill_host),
      .order_frame(order_frame),
      .drain      (drain),
      .walk       (walk_kill),
      .pass_status(pass_status)
  );

  // state core
  ptg_sequencer #(
      .RATIO_EN(RATIO_EN)
  ) u_sequencer (
      .clk            (clk),
      .rst_n          (rst_n),
      .order_frame    (order_frame),
      .report_frame   (report_frame),
      .exposure_table (exposure_table),
      .position_table (position_table),
      .throttle_table (throttle_table),
      .verdict        (verdict),
      .book_result    (book_result),
      .exposure_result(exposure_result),
      .position_result(position_result),
      .throttle_result(throttle_result),
      .commit         (commit),
      .report_event   (report_event),
      .report_parity  (report_parity),
      .kill_raise     (kill_host)
  );

  ptg_book #(
      .NUM_ACCOUNTS    (NUM_ACCOUNTS),
      .NUM_INSTRUMENTS (NUM_INSTRUMENTS),
      .NUM_ORDERS      (NUM_ORDERS),
      .NUM_BOOK_BUCKETS(NUM_BOOK_BUCKETS),
      .MASS_CANCEL_EN  (MASS_CANCEL_EN)
  ) u_book (
      .clk          (clk),
      .rst_n        (rst_n),
      .order_record (order_record),
      .check        (order_check),
      .report_record(report_record),
      .commit       (commit),
      .book_out     (book_state),
      .prefetch     (prefetch),
      .list         (list_change),
      .result       (book_result),
      .table_access (book_table),
      .free_parity  (free_parity),
      .ctrl         (book_ctrl),
      .walk         (walk_order)
  );

  ptg_exposure #(
      .NUM_ACCOUNTS(NUM_ACCOUNTS)
  ) u_exposure (
      .clk         (clk),
      .rst_n       (rst_n),
      .order_record(order_record),
      .config_in   (order_config),
      .check       (order_check),
      .prefetch    (prefetch),
      .commit      (commit),
      .book        (book_state),
      .result      (exposure_result),
      .table_access(exposure_table),
      .ctrl        (exposure_ctrl)
  );

  ptg_position #(
      .NUM_ACCOUNTS        (NUM_ACCOUNTS),
      .NUM_INSTRUMENTS     (NUM_INSTRUMENTS),
      .NUM_POSITION_BUCKETS(NUM_POSITION_BUCKETS)
  ) u_position (
      .clk         (clk),
      .rst_n       (rst_n),
      .order_record(order_record),
      .check       (order_check),
      .prefetch    (prefetch),
      .commit      (commit),
      .book        (book_state),
      .result      (position_result),
      .table_access(position_table),
      .ctrl        (position_ctrl)
  );

  ptg_scope_lists #(
      .NUM_ACCOUNTS  (NUM_ACCOUNTS),
      .NUM_ORDERS    (NUM_ORDERS),
      .MASS_CANCEL_EN(MASS_CANCEL_EN)
  ) u_scope_lists (
      .clk         (clk),
      .rst_n       (rst_n),
      .list        (list_change),
      .table_access(lists_table),
      .parity      (list_parity),
      .ctrl        (lists_ctrl),
      .walk        (walk_list)
  );

  ptg_throttle #(
      .NUM_ACCOUNTS(NUM_ACCOUNTS),
      .RATIO_EN    (RATIO_EN)
  ) u_throttle (
      .clk             (clk),
      .rst_n           (rst_n),
      .order_record    (order_record),
      .config_in       (order_config),
      .check           (order_check),
      .throttle_session(throttle_session),
      .report_record   (report_record),
      .prefetch        (prefetch),
      .account_read    (account_read),
      .commit          (commit),
      .result          (throttle_result),
      .table_access    (throttle_table),
      .ctrl            (throttle_ctrl)
  );

  // mass cancel
  if (MASS_CANCEL_EN) begin : g_mass_cancel
    ptg_cancel_gen #(
        .NUM_ACCOUNTS(NUM_ACCOUNTS),
        .NUM_ORDERS  (NUM_ORDERS)
    ) u_cancel_gen (
        .clk   (clk),
        .rst_n (rst_n),
        .pass  (walk_kill),
        .list  (walk_list),
        .store (walk_order),
        .cancel(cancel_order)
    );

    ptg_cancel_builder u_cancel_builder (
        .clk    (clk),
        .rst_n  (rst_n),
        .time_ns(time_ns),
        .visit  (cancel_order),
        .layout (cancel_layout),
        .cancel (cancel),
        .record (cancel_record)
    );
  end else begin : g_no_mass_cancel
    assign walk_kill.pass_take = 1'b0;
    assign walk_kill.visit_session = '0;
    assign walk_kill.visit_account = '0;
    assign walk_kill.pass_active = 1'b0;
    assign walk_kill.pass_done = 1'b0;
    assign walk_kill.cancel_built = 1'b0;
    assign walk_list.read = 1'b0;
    assign walk_list.read_head = 1'b0;
    assign walk_list.read_account = 1'b0;
    assign walk_list.read_index = '0;
    assign walk_list.head_session = '0;
    assign walk_list.parity_event = 1'b0;
    assign walk_list.parity_table = TABLE_ORDER_STORE;
    assign walk_list.parity_index = '0;
    assign walk_order.read = 1'b0;
    assign walk_order.slot = '0;
    assign cancel_order.pass_start = 1'b0;
    assign cancel_order.valid = 1'b0;
    assign cancel_order.ready = 1'b0;
    assign cancel_order.order = '0;
    assign cancel_layout.request = 1'b0;
    assign cancel_layout.session = '0;
    assign cancel.valid = 1'b0;
    assign cancel.data = '0;
    assign cancel.keep = '0;
    assign cancel.last = 1'b0;
    assign cancel.session = '0;
    assign cancel.due = 1'b0;
    assign cancel.waiting_beats = '0;
    assign cancel_record.valid = 1'b0;
    assign cancel_record.session = '0;
    assign cancel_record.template_index = '0;
    assign cancel_record.kind = '0;
    assign cancel_record.byte_count = '0;
    assign cancel_record.clordid = '0;
    assign cancel_record.account = '0;
    assign cancel_record.instrument = '0;
    assign cancel_record.quantity = '0;
    assign cancel_record.price = '0;
    assign cancel_record.timestamp = '0;
    assign cancel_record.pending = '0;
  end

  // verdict and outputs
  ptg_verdict u_verdict (
      .clk            (clk),
      .rst_n          (rst_n),
      .check          (order_check),
      .check_parity   (check_parity),
      .book_result    (book_result),
      .exposure_result(exposure_result),
      .position_result(position_result),
      .throttle_result(throttle_result),
      .verdict        (verdict),
      .order_parity   (order_parity)
  );

  ptg_egress u_egress (
      .clk     (clk),
      .rst_n   (rst_n),
      .held    (held_beat),
      .verdict (verdict),
      .credit  (credit),
      .cancel  (cancel),
      .drain   (drain),
      .m_tvalid(m_egress_tvalid),
      .m_tready(m_egress_tready),
      .m_tdata (m_egress_tdata),
      .m_tkeep (m_egress_tkeep),
      .m_tlast (m_egress_tlast),
      .m_tuser (m_egress_tuser)
  );

  ptg_notice u_notice (
      .clk     (clk),
      .rst_n   (rst_n),
      .frame   (order_frame),
      .verdict (verdict),
      .credit  (credit),
      .m_tvalid(m_notice_tvalid),
      .m_tready(m_notice_tready),
      .m_tdata (m_notice_tdata),
      .m_tkeep (m_notice_tkeep),
      .m_tlast (m_notice_tlast),
      .m_tuser (m_notice_tuser)
  );

  ptg_audit #(
      .ENABLE(AUDIT_EN)
  ) u_audit (
      .clk          (clk),
      .rst_n        (rst_n),
      .frame        (order_frame),
      .verdict      (verdict),
      .credit       (credit),
      .cancel_record(cancel_record),
      .m_tvalid     (m_audit_tvalid),
      .m_tready     (m_audit_tready),
      .m_tdata      (m_audit_tdata),
      .m_tkeep      (m_audit_tkeep),
      .m_tlast      (m_audit_tlast)
  );

  // report ingress
  ptg_framer #(
      .ORDER_SIDE(1'b0)
  ) u_report_framer (
      .clk     (clk),
      .rst_n   (rst_n),
      .s_tvalid(s_report_tvalid),
      .s_tready(s_report_tready),
      .s_tdata (s_report_tdata),
      .s_tkeep (s_report_tkeep),
      .s_tlast (s_report_tlast),
      .s_tuser (s_report_tuser),
      .time_ns (time_ns),
      .status  (status),
      .credit  (credit),
      .beat    (report_beat),
      .frame   (report_frame)
  );

  ptg_extractor #(
      .ORDER_SIDE     (1'b0),
      .NUM_ACCOUNTS   (NUM_ACCOUNTS),
      .NUM_INSTRUMENTS(NUM_INSTRUMENTS)
  ) u_report_extractor (
      .clk      (clk),
      .rst_n    (rst_n),
      .beat     (report_beat),
      .frame    (report_frame),
      .templates(report_templates),
      .session  (report_session),
      .record   (report_record)
  );

  // registers and tables
  ptg_control #(
      .MASS_CANCEL_EN      (MASS_CANCEL_EN),
      .AUDIT_EN            (AUDIT_EN),
      .RATIO_EN            (RATIO_EN),
      .NUM_ACCOUNTS        (NUM_ACCOUNTS),
      .NUM_INSTRUMENTS     (NUM_INSTRUMENTS),
      .NUM_ORDERS          (NUM_ORDERS),
      .NUM_POSITION_BUCKETS(NUM_POSITION_BUCKETS),
      .NUM_BOOK_BUCKETS    (NUM_BOOK_BUCKETS)
  ) u_control (
      .clk             (clk),
      .rst_n           (rst_n),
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
      .irq             (irq),
      .status          (status),
      .order_templates (order_templates),
      .report_templates(report_templates),
      .order_session   (order_session),
      .report_session  (report_session),
      .throttle_session(throttle_session),
      .cancel_layout   (cancel_layout),
      .lookup_ctrl     (lookup_ctrl),
      .book_ctrl       (book_ctrl),
      .exposure_ctrl   (exposure_ctrl),
      .position_ctrl   (position_ctrl),
      .lists_ctrl      (lists_ctrl),
      .throttle_ctrl   (throttle_ctrl),
      .lookup_table    (lookup_table),
      .exposure_table  (exposure_table),
      .position_table  (position_table),
      .book_table      (book_table),
      .lists_table     (lists_table),
      .throttle_table  (throttle_table),
      .order_parity    (order_parity),
      .report_parity   (report_parity),
      .list_parity     (list_parity),
      .free_parity     (free_parity),
      .report_event    (report_event),
      .kill            (kill_host),
      .pass_status     (pass_status),
      .verdict         (verdict),
      .report_record   (report_record),
      .report_frame    (report_frame)
  );

endmodule
