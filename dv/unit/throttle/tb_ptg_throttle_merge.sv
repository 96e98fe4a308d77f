module tb_ptg_throttle_merge;
  import ptg_pkg::*;

  parameter bit RATIO_EN = 1'b1;

  localparam int DefaultCycles = 40000;
  localparam int FailPrintLimit = 30;

  // results of one operation as the four state units return them in C0 + 2
  typedef struct {
    source_e                     source;
    reason_vector_t              check_fail;
    logic                        check_event;
    table_e                      check_table;
    int                          check_index;
    reason_vector_t              book_fail;
    logic                        book_bad;
    table_e                      book_table;
    int                          book_index;
    logic [2:0]                  kind;
    logic                        invalid;
    logic                        unknown;
    logic [ACCOUNT_ID_WIDTH-1:0] account;
    logic                        exposure_bad;
    logic                        position_bad;
    reason_vector_t              throttle_fail;
    logic                        throttle_bad;
    table_e                      throttle_table;
    int                          throttle_index;
  } operation_t;

  logic clk;
  logic rst_n;
  int   cycle;
  int   errors;

  initial clk = 1'b0;
  always #1.28 clk = ~clk;

  ptg_frame_if order_frame ();
  ptg_frame_if report_frame ();
  ptg_table_if exposure_table ();
  ptg_table_if position_table ();
  ptg_table_if throttle_table ();
  ptg_verdict_if verdict ();
  ptg_result_if book_result ();
  ptg_result_if exposure_result ();
  ptg_result_if position_result ();
  ptg_result_if throttle_result ();
  ptg_commit_if commit ();
  ptg_report_event_if report_event ();
  ptg_parity_if report_parity ();
  ptg_parity_if check_parity ();
  ptg_parity_if order_parity ();
  ptg_kill_host_if kill_raise ();
  ptg_check_if check ();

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
      .kill_raise     (kill_raise)
  );

  ptg_verdict u_verdict (
      .clk            (clk),
      .rst_n          (rst_n),
      .check          (check),
      .check_parity   (check_parity),
      .book_result    (book_result),
      .exposure_result(exposure_result),
      .position_result(position_result),
      .throttle_result(throttle_result),
      .verdict        (verdict),
      .order_parity   (order_parity)
  );

  // bins
  int order_rejects_by_throttle;
  int order_events_by_table[16];
  int report_events_by_table[16];
  int reports_unapplied_by_throttle;
  int throttle_ignored_unknown;

  function automatic logic percent(int chance);
    return $urandom_range(99, 0) < chance;
  endfunction

  task automatic fail(string message);
    errors++;
    if (errors <= FailPrintLimit) $display("ERROR cycle %0d: %s", cycle, message);
  endtask

  function automatic reason_vector_t bit_of(reason_e reason);
    return reason_vector_t'(1) << int'(reason);
  endfunction

  function automatic operation_t random_operation(source_e source);
    operation_t op;
    op.source = source;
    op.check_fail = '0;
    if (percent(15)) op.check_fail = bit_of(reason_e'($urandom_range(15, 1)));
    op.check_event = percent(5);
    op.check_table = percent(50) ? TABLE_ACCOUNT_CONFIG : TABLE_SESSION_CONFIG;
    op.check_index = $urandom_range(4095, 0);
    op.book_fail = percent(15) ? bit_of(reason_e'($urandom_range(20, 16))) : '0;
    op.book_bad = percent(10);
    op.book_table = percent(50) ? TABLE_ORDER_STORE : TABLE_BOOK_INDEX;
    op.book_index = $urandom_range(65535, 0);
    op.kind = 3'($urandom_range(NUM_REPORT_KINDS - 1, 0));
    op.invalid = source == SOURCE_REPORT && percent(10);
    op.unknown = source == SOURCE_REPORT && percent(20);
    op.account = ACCOUNT_ID_WIDTH'($urandom);
    op.exposure_bad = percent(8);
    op.position_bad = percent(8);
    op.throttle_fail = '0;
    if (source == SOURCE_ORDER) begin
      op.throttle_fail[int'(REASON_SESSION_THROTTLE)] = percent(15);
      op.throttle_fail[int'(REASON_ACCOUNT_THROTTLE)] = percent(15);
      op.throttle_fail[int'(REASON_RATIO)] = percent(15);
    end
    op.throttle_bad = percent(25);
    if (source == SOURCE_REPORT) begin
      op.throttle_table = percent(40) ? TABLE_ACCOUNT_CONFIG : TABLE_ACCOUNT_THROTTLE;
    end else begin
      op.throttle_table = percent(50) ? TABLE_ACCOUNT_THROTTLE : TABLE_SESSION_THROTTLE;
    end
    op.throttle_index = $urandom_range(4095, 0);
    if (source == SOURCE_ORDER && op.throttle_bad) op.throttle_fail[int'(REASON_PARITY)] = 1'b1;
    return op;
  endfunction

  // schedule
  operation_t orders      [int];
  operation_t reports     [$];
  operation_t committed   [int];
  int         next_order;
  int         next_report;

  // expected decision of a report, after the apply rule for reports
  task automatic expect_report(operation_t op, output logic apply, output logic bad,
                               output logic unknown_event, output table_e table_id,
                               output int index);
    logic valid;
    logic state_bad;
    logic exposure_bad;
    logic position_bad;
    logic throttle_bad;
    valid = !op.invalid;
    exposure_bad = op.exposure_bad && !op.unknown;
    position_bad = op.position_bad && !op.unknown;
    throttle_bad = RATIO_EN && op.throttle_bad && !op.unknown;
    state_bad = exposure_bad || position_bad || throttle_bad;
    bad = valid && (op.book_bad || state_bad);
    apply = valid && !op.unknown && !op.book_bad && !state_bad;
    unknown_event = valid && op.unknown && !op.book_bad && !state_bad;
    // lowest table among the entries that count
    table_id = TABLE_FREE_LIST;
    index = 0;
    if (op.book_bad && op.book_table < table_id) begin
      table_id = op.book_table;
      index = op.book_index;
    end
    if (throttle_bad && op.throttle_table < table_id) begin
      table_id = op.throttle_table;
      index = op.throttle_index;
    end
    if (position_bad) begin
      table_id = TABLE_POSITION;
      index = 2;
    end
    if (exposure_bad) begin
      table_id = TABLE_ACCOUNT_EXPOSURE;
      index = 1;
    end
    if (throttle_bad && op.throttle_table == TABLE_ACCOUNT_CONFIG) begin
      table_id = op.throttle_table;
      index = op.throttle_index;
    end
    if (bad && throttle_bad && !op.book_bad && !exposure_bad && !position_bad) begin
      reports_unapplied_by_throttle++;
    end
    if (RATIO_EN && op.throttle_bad && op.unknown && !op.invalid) throttle_ignored_unknown++;
    if (!RATIO_EN && op.throttle_bad && !op.unknown && !op.invalid) throttle_ignored_unknown++;
  endtask

  // expected reason and parity event of an order
  function automatic reason_e lowest(reason_vector_t fail_bits);
    for (int code = 1; code < NUM_REASONS; code++) begin
      if (fail_bits[code]) return reason_e'(code);
    end
    return REASON_NONE;
  endfunction

  task automatic expect_order(operation_t op, output reason_e reason, output logic event_valid,
                              output table_e table_id, output int index);
    reason = lowest(op.check_fail | op.book_fail | op.throttle_fail);
    event_valid = op.check_event || op.book_bad || op.exposure_bad || op.position_bad
        || op.throttle_bad;
    table_id = TABLE_FREE_LIST;
    index = 0;
    if (op.book_bad) begin
      table_id = op.book_table;
      index = op.book_index;
    end
    if (op.throttle_bad && op.throttle_table < table_id) begin
      table_id = op.throttle_table;
      index = op.throttle_index;
    end
    if (op.position_bad) begin
      table_id = TABLE_POSITION;
      index = 2;
    end
    if (op.exposure_bad) begin
      table_id = TABLE_ACCOUNT_EXPOSURE;
      index = 1;
    end
    if (op.check_event) begin
      table_id = op.check_table;
      index = op.check_index;
    end
  endtask

  // per cycle: check C0 + 2, then drive the next cycle
  logic   order_event_due;
  table_e order_event_table;
  int     order_event_index;
  int     cycles;

  always @(posedge clk) begin
    operation_t op;
    reason_e reason;
    logic event_valid;
    logic apply;
    logic bad;
    logic unknown_event;
    table_e table_id;
    int index;

    if (rst_n && cycle >= 0) begin
      // parity event of the order whose verdict was in the last cycle
      if (order_parity.event_valid != order_event_due) begin
        fail("order parity event missing or unexpected");
      end else if (order_event_due && (order_parity.table_id != order_event_table
                   || int'(order_parity.index) != order_event_index)) begin
        fail($sformatf(
             "order parity event table %0d index %0d, expected %0d %0d",
             order_parity.table_id,
             order_parity.index,
             order_event_table,
             order_event_index
             ));
      end
      if (order_event_due) order_events_by_table[int'(order_event_table)]++;
      order_event_due = 1'b0;

      // commit of C0 + 2
      if (committed.exists(cycle - 2)) begin
        op = committed[cycle-2];
        if (op.source == SOURCE_ORDER) begin
          expect_order(op, reason, event_valid, table_id, index);
          if (!verdict.valid || verdict.reason != reason) begin
            fail($sformatf("verdict %0d, expected %0d", verdict.reason, reason));
          end
          if (commit.apply != (reason == REASON_NONE)) fail("order apply wrong");
          if (reason >= REASON_SESSION_THROTTLE && reason <= REASON_RATIO) begin
            order_rejects_by_throttle++;
          end
          order_event_due   = event_valid;
          order_event_table = table_id;
          order_event_index = index;
          if (report_event.extracted || report_event.unknown || report_event.invalid
              || report_parity.event_valid || kill_raise.raise) begin
            fail("report event for an order");
          end
        end else begin
          expect_report(op, apply, bad, unknown_event, table_id, index);
          if (commit.apply != apply)
            fail($sformatf("report apply %0b, expected %0b", commit.apply, apply));
          if (report_event.extracted == op.invalid || report_event.invalid != (op.invalid || bad)
              || report_event.unknown != unknown_event
              || (!op.invalid && report_event.kind != op.kind)) begin
            fail("report counter strobes wrong");
          end
          if (report_parity.event_valid != bad || kill_raise.raise != bad) begin
            fail("report parity event or kill raise wrong");
          end
          if (bad) begin
            report_events_by_table[int'(table_id)]++;
            if (report_parity.table_id != table_id || int'(report_parity.index) != index) begin
              fail($sformatf(
                   "report parity table %0d index %0d, expected %0d %0d",
                   report_parity.table_id,
                   report_parity.index,
                   table_id,
                   index
                   ));
            end
            if (kill_raise.raise_global != op.book_bad || kill_raise.raise_account != op.account)
            begin
              fail("kill raise scope wrong");
            end
          end
        end
      end

      // the C0 the sequencer announces in this cycle
      if (commit.c0) begin
        if (commit.source == SOURCE_ORDER) begin
          if (!orders.exists(cycle)) fail("order commit without an order");
          else committed[cycle] = orders[cycle];
        end else if (commit.source == SOURCE_REPORT) begin
          if (reports.size() == 0) fail("report commit without a report");
          else committed[cycle] = reports.pop_front();
        end else begin
          fail("host commit without a host write");
        end
      end

      cycle++;
      drive(cycle);
    end
  end

  task automatic drive(int at);
    operation_t op;
    order_frame.start <= 1'b0;
    report_frame.done <= 1'b0;
    if (at < cycles && at >= next_order && percent(85)) begin
      // start in c1, commit in c25
      orders[at+C_COMMIT-1] = random_operation(SOURCE_ORDER);
      order_frame.start <= 1'b1;
      next_order = at + MSG_SPACING;
    end
    if (at < cycles && at >= next_report && percent(80)) begin
      reports.push_back(random_operation(SOURCE_REPORT));
      report_frame.done <= 1'b1;
      next_report = at + MSG_SPACING;
    end

    // stateless pass bits in the order's C0
    check.valid <= orders.exists(at);
    check.fail <= '0;
    check_parity.event_valid <= 1'b0;
    if (orders.exists(at)) begin
      check.fail <= orders[at].check_fail;
      check_parity.event_valid <= orders[at].check_event;
      check_parity.table_id <= orders[at].check_table;
      check_parity.index <= TABLE_INDEX_WIDTH'(orders[at].check_index);
    end

    // unit results in C0 + 2
    book_result.valid <= committed.exists(at - 2);
    exposure_result.valid <= committed.exists(at - 2);
    position_result.valid <= committed.exists(at - 2);
    throttle_result.valid <= committed.exists(at - 2);
    if (committed.exists(at - 2)) begin
      op = committed[at-2];
      book_result.source <= op.source;
      exposure_result.source <= op.source;
      position_result.source <= op.source;
      throttle_result.source <= op.source;
      book_result.fail <= op.source == SOURCE_ORDER ? op.book_fail : '0;
      exposure_result.fail <= '0;
      position_result.fail <= '0;
      throttle_result.fail <= op.throttle_fail;
      book_result.parity_error <= op.book_bad;
      book_result.parity_table <= op.book_table;
      book_result.parity_index <= TABLE_INDEX_WIDTH'(op.book_index);
      book_result.kind <= op.kind;
      book_result.invalid <= op.invalid;
      book_result.unknown <= op.unknown;
      book_result.account <= op.account;
      exposure_result.parity_error <= op.exposure_bad;
      exposure_result.parity_table <= TABLE_ACCOUNT_EXPOSURE;
      exposure_result.parity_index <= TABLE_INDEX_WIDTH'(1);
      position_result.parity_error <= op.position_bad;
      position_result.parity_table <= TABLE_POSITION;
      position_result.parity_index <= TABLE_INDEX_WIDTH'(2);
      throttle_result.parity_error <= op.throttle_bad;
      throttle_result.parity_table <= op.throttle_table;
      throttle_result.parity_index <= TABLE_INDEX_WIDTH'(op.throttle_index);
    end
  endtask

  initial begin
    int unsigned seed;
    seed = 1;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(signed'(seed)));
    cycles = DefaultCycles;
    void'($value$plusargs("cycles=%d", cycles));
    $display("throttle merge: seed %0d, %0d cycles", seed, cycles);
    errors = 0;
    cycle = -1;
    next_order = 0;
    next_report = 0;
    order_event_due = 1'b0;
    foreach (order_events_by_table[index]) begin
      order_events_by_table[index]  = 0;
      report_events_by_table[index] = 0;
    end
    order_rejects_by_throttle = 0;
    reports_unapplied_by_throttle = 0;
    throttle_ignored_unknown = 0;

    rst_n = 1'b0;
    order_frame.start = 1'b0;
    report_frame.done = 1'b0;
    exposure_table.request = 1'b0;
    exposure_table.ack = 1'b0;
    position_table.request = 1'b0;
    position_table.ack = 1'b0;
    throttle_table.request = 1'b0;
    throttle_table.ack = 1'b0;
    check.valid = 1'b0;
    check_parity.event_valid = 1'b0;
    book_result.valid = 1'b0;
    exposure_result.valid = 1'b0;
    position_result.valid = 1'b0;
    throttle_result.valid = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    cycle <= 0;
    while (cycle < cycles + 80) @(posedge clk);

    $display(
        "throttle merge: orders rejected by a throttle code %0d, reports left unapplied by the throttle alone %0d, throttle report errors ignored %0d",
        order_rejects_by_throttle, reports_unapplied_by_throttle, throttle_ignored_unknown);
    $display("throttle merge: order events in tables 5 7 8 9 10 11 12: %0d %0d %0d %0d %0d %0d %0d",
             order_events_by_table[5], order_events_by_table[7], order_events_by_table[8],
             order_events_by_table[9], order_events_by_table[10], order_events_by_table[11],
             order_events_by_table[12]);
    $display("throttle merge: report events in tables 5 7 8 9 10 12: %0d %0d %0d %0d %0d %0d",
             report_events_by_table[5], report_events_by_table[7], report_events_by_table[8],
             report_events_by_table[9], report_events_by_table[10], report_events_by_table[12]);
    if (order_rejects_by_throttle == 0 || throttle_ignored_unknown == 0
        || order_events_by_table[10] == 0 || order_events_by_table[11] == 0
        || report_events_by_table[9] == 0 || report_events_by_table[12] == 0
        || order_events_by_table[9] == 0 || order_events_by_table[12] == 0) begin
      fail("a stimulus bin was never reached");
    end
    // without RATIO_EN a throttle parity error never decides a report
    if (RATIO_EN && (reports_unapplied_by_throttle == 0 || report_events_by_table[5] == 0
        || report_events_by_table[10] == 0)) begin
      fail("a report stimulus bin was never reached");
    end
    if (!RATIO_EN && (reports_unapplied_by_throttle != 0 || report_events_by_table[5] != 0
        || report_events_by_table[10] != 0)) begin
      fail("a throttle parity error decided a report without RATIO_EN");
    end
    if (errors != 0) begin
      $display("%0d errors", errors);
      $display("TEST FAILED");
      $fatal(1);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
