module tb_ptg_sequencer;
  import ptg_pkg::*;

  localparam int OrderLead = 24;
  localparam int ReportLead = 23;
  localparam int HostLead = 2;
  localparam int MaxDelay = 8;
  localparam int FailPrintLimit = 30;
  localparam int unsigned DefaultSeed = 32'd1;
  localparam int DefaultCycles = 40_000;
  localparam int ResetCycles = 3;

  logic clk;
  logic rst_n;
  int   cycle;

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
  ptg_kill_host_if kill_raise ();

  ptg_sequencer u_dut (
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

  initial clk = 1'b0;
  always #1.28 clk = ~clk;

  // results
  int unsigned passed;
  int unsigned failed;

  function automatic void check(input logic condition, input string text);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      if (failed <= FailPrintLimit) $display("FAIL cycle %0d: %s", cycle, text);
    end
  endfunction

  // stimulus settings
  int unsigned order_gap_max;
  int unsigned report_gap_percent;
  int unsigned report_gap_max;
  int unsigned host_gap_max;
  int unsigned host_read_percent;

  // what the testbench drives for a future cycle, keyed by cycle
  logic order_start_at[int];
  logic report_done_at[int];
  logic verdict_at[int];
  logic verdict_release_at[int];

  typedef struct {
    source_e                        source;
    logic [2:0]                     kind;
    logic                           invalid;
    logic                           unknown;
    logic                           book_bad;
    logic                           exposure_bad;
    logic                           position_bad;
    table_e                         book_table;
    int                             book_index;
    int                             exposure_index;
    int                             position_index;
    int                             account;
    logic [REASON_VECTOR_WIDTH-1:0] book_fail;
  } results_t;

  results_t results_at[int];
  results_t results_due[int];
  table_e host_ready_at[int];

  // reference schedule
  typedef struct {
    int     ready;
    logic   host;
    table_e host_table;
  } pending_t;

  pending_t pending[$];
  int last_served;
  int expected_source_at[int];
  table_e expected_table_at[int];

  int order_commits;
  int report_commits;
  int host_commits;
  int host_table_commits[4];
  int longest_wait;
  int ready_ties;
  int unknown_state_bad;
  int reports_applied;
  int reports_unknown;
  int reports_bad;
  int orders_applied;

  function automatic logic order_commit_in(input int t);
    return order_start_at.exists(t - OrderLead);
  endfunction

  // host owner and stimulus
  typedef enum int {
    HOST_IDLE,
    HOST_REQUEST,
    HOST_APPLIED,
    HOST_GAP
  } host_state_e;

  host_state_e host_state;
  int host_count;
  logic host_write;
  int host_target;
  int host_requests;
  int host_reads;
  logic host_applied;

  // results of the current cycle, for the checks
  results_t current;
  logic current_valid;

  task automatic drive_idle();
    order_frame.start <= 1'b0;
    order_frame.done <= 1'b0;
    order_frame.start_session <= '0;
    order_frame.start_time <= '0;
    order_frame.start_bank <= 1'b0;
    order_frame.byte_count <= '0;
    order_frame.fault <= 1'b0;
    report_frame.start <= 1'b0;
    report_frame.done <= 1'b0;
    report_frame.start_session <= '0;
    report_frame.start_time <= '0;
    report_frame.start_bank <= 1'b0;
    report_frame.byte_count <= '0;
    report_frame.fault <= 1'b0;
    verdict.valid <= 1'b0;
    verdict.release_message <= 1'b0;
    verdict.reason <= REASON_NONE;
    verdict.session <= '0;
    verdict.timestamp <= '0;
    verdict.matched <= 1'b0;
    verdict.template_index <= '0;
    verdict.kind <= '0;
    verdict.byte_count <= '0;
    verdict.clordid <= '0;
    verdict.account <= '0;
    verdict.instrument <= '0;
    verdict.side <= SIDE_BUY;
    verdict.quantity <= '0;
    verdict.price <= '0;
    exposure_table.request <= 1'b0;
    exposure_table.write <= 1'b0;
    exposure_table.inject <= 1'b0;
    exposure_table.bank <= 1'b0;
    exposure_table.table_id <= TABLE_ACCOUNT_EXPOSURE;
    exposure_table.index <= '0;
    exposure_table.write_data <= '0;
    exposure_table.ack <= 1'b0;
    exposure_table.read_data <= '0;
    exposure_table.parity_error <= 1'b0;
    position_table.request <= 1'b0;
    position_table.write <= 1'b0;
    position_table.inject <= 1'b0;
    position_table.bank <= 1'b0;
    position_table.table_id <= TABLE_POSITION;
    position_table.index <= '0;
    position_table.write_data <= '0;
    position_table.ack <= 1'b0;
    position_table.read_data <= '0;
    position_table.parity_error <= 1'b0;
    throttle_table.request <= 1'b0;
    throttle_table.write <= 1'b0;
    throttle_table.inject <= 1'b0;
    throttle_table.bank <= 1'b0;
    throttle_table.table_id <= TABLE_ACCOUNT_THROTTLE;
    throttle_table.index <= '0;
    throttle_table.write_data <= '0;
    throttle_table.ack <= 1'b0;
    throttle_table.read_data <= '0;
    throttle_table.parity_error <= 1'b0;
  endtask

  // host tables in target order: exposure, position, account throttle, session throttle
  function automatic table_e target_table(input int target);
    case (target)
      0: return TABLE_ACCOUNT_EXPOSURE;
      1: return TABLE_POSITION;
      2: return TABLE_ACCOUNT_THROTTLE;
      default: return TABLE_SESSION_THROTTLE;
    endcase
  endfunction

  task automatic host_ack();
    case (host_target)
      0: exposure_table.ack <= 1'b1;
      1: position_table.ack <= 1'b1;
      default: throttle_table.ack <= 1'b1;
    endcase
  endtask

  function automatic results_t random_results(input source_e source);
    results_t r;
    r.source = source;
    r.kind = 3'($urandom_range(NUM_REPORT_KINDS - 1, 0));
    r.invalid = $urandom_range(99, 0) < 15;
    r.unknown = $urandom_range(99, 0) < 20;
    r.book_bad = $urandom_range(99, 0) < 8;
    r.exposure_bad = $urandom_range(99, 0) < 8;
    r.position_bad = $urandom_range(99, 0) < 8;
    r.book_table = $urandom_range(1, 0) == 0 ? TABLE_ORDER_STORE : TABLE_BOOK_INDEX;
    r.book_index = $urandom_range(32'hFFFFF, 0);
    r.exposure_index = $urandom_range(4095, 0);
    r.position_index = $urandom_range(16383, 0);
    r.account = $urandom_range(65535, 0);
    r.book_fail = REASON_VECTOR_WIDTH'($urandom);
    return r;
  endfunction

  task automatic drive_results(input logic valid, input results_t r);
    book_result.valid <= valid;
    exposure_result.valid <= valid;
    position_result.valid <= valid;
    throttle_result.valid <= valid;
    throttle_result.source <= r.source;
    throttle_result.fail <= '0;
    throttle_result.parity_error <= 1'b0;
    book_result.source <= r.source;
    exposure_result.source <= r.source;
    position_result.source <= r.source;
    book_result.fail <= r.book_fail;
    exposure_result.fail <= '0;
    position_result.fail <= '0;
    book_result.parity_error <= r.book_bad;
    book_result.parity_table <= r.book_table;
    book_result.parity_index <= TABLE_INDEX_WIDTH'(r.book_index);
    exposure_result.parity_error <= r.exposure_bad;
    exposure_result.parity_table <= TABLE_ACCOUNT_EXPOSURE;
    exposure_result.parity_index <= TABLE_INDEX_WIDTH'(r.exposure_index);
    position_result.parity_error <= r.position_bad;
    position_result.parity_table <= TABLE_POSITION;
    position_result.parity_index <= TABLE_INDEX_WIDTH'(r.position_index);
    book_result.kind <= r.kind;
    book_result.invalid <= r.invalid;
    book_result.unknown <= r.unknown;
    book_result.account <= ACCOUNT_ID_WIDTH'(r.account);
    exposure_result.kind <= 3'($urandom);
    exposure_result.invalid <= 1'($urandom);
    exposure_result.unknown <= 1'($urandom);
    exposure_result.account <= ACCOUNT_ID_WIDTH'($urandom);
    position_result.kind <= 3'($urandom);
    position_result.invalid <= 1'($urandom);
    position_result.unknown <= 1'($urandom);
    position_result.account <= ACCOUNT_ID_WIDTH'($urandom);
  endtask

  // reference: commit of cycle t
  task automatic reference_commit(input int t, output logic expect_c0, output source_e source,
                                  output table_e host_table);
    expect_c0 = 1'b0;
    source = SOURCE_ORDER;
    host_table = TABLE_ACCOUNT_EXPOSURE;
    if (order_commit_in(t)) begin
      expect_c0 = 1'b1;
      return;
    end
    if (pending.size() != 0 && pending[0].ready <= t && !order_commit_in(
            t - 1
        ) && !order_commit_in(
            t + 1
        ) && t - last_served >= COMMIT_SPACING) begin
      pending_t head;
      head = pending.pop_front();
      expect_c0 = 1'b1;
      source = head.host ? SOURCE_HOST : SOURCE_REPORT;
      host_table = head.host_table;
      last_served = t;
      if (t - head.ready > longest_wait) longest_wait = t - head.ready;
    end
    if (pending.size() != 0) begin
      check(t - pending[0].ready < MaxDelay, $sformatf(
            "reference: an operation ready in %0d still waits in %0d", pending[0].ready, t));
    end
  endtask

  // one process for the whole bench, so that every input is driven once per cycle
  int next_order;
  int reset_at;
  int resets;
  int next_report;
  int stop_cycle;
  int run_cycles;

  initial begin
    int unsigned seed;
    logic expect_c0;
    source_e expect_source;
    table_e expect_table;
    logic expect_apply;
    results_t r;

    seed = DefaultSeed;
    run_cycles = DefaultCycles;
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("cycles=%d", run_cycles));
    void'($urandom(seed));
    $display("sequencer: seed %0d, %0d cycles", seed, run_cycles);

    order_gap_max = 3;
    report_gap_percent = 30;
    report_gap_max = 6;
    host_gap_max = 12;
    host_read_percent = 30;
    if (seed % 2 == 0) begin
      report_gap_percent = 10;
      host_gap_max = 2;
      host_read_percent = 10;
    end

    cycle = 0;
    rst_n = 1'b0;
    drive_idle();
    drive_results(1'b0, random_results(SOURCE_ORDER));
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    last_served = -100;
    next_order  = 3;
    next_report = 5;
    host_state  = HOST_GAP;
    host_count  = 10;
    stop_cycle  = run_cycles;
    reset_at    = run_cycles / 2 + int'($urandom_range(20, 0));

    // cycle numbering of the bench: cycle t is the cycle that ends at the edge the loop wakes on
    forever begin
      @(posedge clk);
      cycle++;

      // a reset in the middle of the traffic drops every operation in flight
      if (cycle == reset_at - 1) begin
        rst_n <= 1'b0;
        drive_idle();
        drive_results(1'b0, random_results(SOURCE_ORDER));
        order_start_at.delete();
        report_done_at.delete();
        verdict_at.delete();
        verdict_release_at.delete();
        results_at.delete();
        results_due.delete();
        host_ready_at.delete();
        expected_source_at.delete();
        pending.delete();
        last_served = -100;
        host_state  = HOST_GAP;
        host_count  = 8;
        next_order  = reset_at + ResetCycles + 2;
        next_report = reset_at + ResetCycles + 4;
        resets++;
        continue;
      end
      if (cycle >= reset_at && cycle < reset_at + ResetCycles) begin
        if (cycle == reset_at + ResetCycles - 1) rst_n <= 1'b1;
        continue;
      end

      // enter ready operations in ready order, a report first on a tie
      if (report_done_at.exists(cycle - ReportLead)) begin
        pending.push_back('{ready: cycle, host: 1'b0, host_table: TABLE_ACCOUNT_EXPOSURE});
      end
      if (host_ready_at.exists(cycle)) begin
        pending.push_back('{ready: cycle, host: 1'b1, host_table: host_ready_at[cycle]});
        if (report_done_at.exists(cycle - ReportLead)) ready_ties++;
      end

      // outputs of this cycle against the reference
      reference_commit(cycle, expect_c0, expect_source, expect_table);
      check(commit.c0 === expect_c0, $sformatf("c0 %0d, expected %0d", commit.c0, expect_c0));
      if (expect_c0 && commit.c0 === 1'b1) begin
        check(commit.source === expect_source, $sformatf(
              "commit source %0d, expected %0d", commit.source, expect_source));
        if (expect_source == SOURCE_HOST) begin
          check(commit.host_table === expect_table, $sformatf(
                "commit host table %0d, expected %0d", commit.host_table, expect_table));
        end
        expected_source_at[cycle+2] = int'(expect_source);
        case (expect_source)
          SOURCE_ORDER:  order_commits++;
          SOURCE_REPORT: report_commits++;
          default: begin
            host_commits++;
            case (expect_table)
              TABLE_ACCOUNT_EXPOSURE: host_table_commits[0]++;
              TABLE_POSITION: host_table_commits[1]++;
              TABLE_ACCOUNT_THROTTLE: host_table_commits[2]++;
              default: host_table_commits[3]++;
            endcase
          end
        endcase
      end

      // apply and report events in C0 + 2
      current_valid = expected_source_at.exists(cycle);
      check(commit.apply_valid === current_valid, $sformatf(
            "apply_valid %0d, expected %0d", commit.apply_valid, current_valid));
      expect_apply = 1'b0;
      if (current_valid) begin
        current = results_at[cycle];
        case (source_e'(expected_source_at[cycle]))
          SOURCE_ORDER: begin
            expect_apply = verdict_release_at[cycle];
            if (expect_apply) orders_applied++;
          end
          SOURCE_REPORT: begin
            logic bad;
            bad = !current.invalid && (current.book_bad
                || (!current.unknown && (current.exposure_bad || current.position_bad)));
            expect_apply = !current.invalid && !current.unknown && !bad;
            if (expect_apply) reports_applied++;
            if (bad) reports_bad++;
            if (!current.invalid && current.unknown && !bad) reports_unknown++;
          end
          default: expect_apply = 1'b1;
        endcase
      end
      if (current_valid) begin
        check(commit.apply === expect_apply, $sformatf(
              "apply %0d, expected %0d (source %0d)",
              commit.apply,
              expect_apply,
              expected_source_at[cycle]
              ));
      end
      begin
        logic is_report;
        logic bad;
        logic expect_unknown;
        logic expect_extracted;
        logic expect_invalid;
        table_e expect_parity_table;
        int expect_parity_index;
        is_report = current_valid && source_e'(expected_source_at[cycle]) == SOURCE_REPORT;
        bad = is_report && !current.invalid && (current.book_bad
            || (!current.unknown && (current.exposure_bad || current.position_bad)));
        if (is_report && !current.invalid && current.unknown && !current.book_bad
            && (current.exposure_bad || current.position_bad)) begin
          unknown_state_bad++;
        end
        expect_unknown   = is_report && !current.invalid && current.unknown && !bad;
        expect_extracted = is_report && !current.invalid;
        expect_invalid   = is_report && (current.invalid || bad);
        check(report_event.extracted === expect_extracted, $sformatf(
              "report_event.extracted %0d, expected %0d", report_event.extracted, expect_extracted
              ));
        if (expect_extracted) begin
          check(report_event.kind === current.kind, $sformatf(
                "report_event.kind %0d, expected %0d", report_event.kind, current.kind));
        end
        check(report_event.unknown === expect_unknown, $sformatf(
              "report_event.unknown %0d, expected %0d", report_event.unknown, expect_unknown));
        check(report_event.invalid === expect_invalid, $sformatf(
              "report_event.invalid %0d, expected %0d", report_event.invalid, expect_invalid));
        check(report_parity.event_valid === bad, $sformatf(
              "report parity event %0d, expected %0d", report_parity.event_valid, bad));
        check(kill_raise.raise === bad, $sformatf(
              "kill raise %0d, expected %0d", kill_raise.raise, bad));
        if (bad) begin
          if (current.exposure_bad && !current.unknown) begin
            expect_parity_table = TABLE_ACCOUNT_EXPOSURE;
            expect_parity_index = current.exposure_index;
          end else if (current.position_bad && !current.unknown) begin
            expect_parity_table = TABLE_POSITION;
            expect_parity_index = current.position_index;
          end else begin
            expect_parity_table = current.book_table;
            expect_parity_index = current.book_index;
          end
          check(
              report_parity.table_id === expect_parity_table
                && report_parity.index === TABLE_INDEX_WIDTH'(expect_parity_index),
              $sformatf(
              "report parity table %0d index %0d, expected %0d %0d",
              report_parity.table_id,
              report_parity.index,
              expect_parity_table,
              expect_parity_index
              ));
          check(kill_raise.raise_global === current.book_bad, $sformatf(
                "kill raise global %0d, expected %0d", kill_raise.raise_global, current.book_bad));
          if (!current.book_bad) begin
            check(kill_raise.raise_account === ACCOUNT_ID_WIDTH'(current.account), $sformatf(
                  "kill raise account %0d, expected %0d", kill_raise.raise_account, current.account
                  ));
          end
        end
      end

      // host owner: ack a write after its apply, a read after a short wait
      host_applied = current_valid && source_e'(expected_source_at[cycle]) == SOURCE_HOST;
      exposure_table.ack <= 1'b0;
      position_table.ack <= 1'b0;
      throttle_table.ack <= 1'b0;
      case (host_state)
        HOST_REQUEST: begin
          if (host_write && host_applied) begin
            host_state = HOST_APPLIED;
            host_count = $urandom_range(2, 0);
          end else if (!host_write) begin
            if (host_count == 0) begin
              host_ack();
              host_state = HOST_GAP;
              host_count = $urandom_range(host_gap_max, 1);
            end else begin
              host_count--;
            end
          end
        end
        HOST_APPLIED: begin
          if (host_count == 0) begin
            host_ack();
            host_state = HOST_GAP;
            host_count = $urandom_range(host_gap_max, 1);
          end else begin
            host_count--;
          end
        end
        HOST_GAP: begin
          // the request drops in the cycle after the ack
          exposure_table.request <= 1'b0;
          position_table.request <= 1'b0;
          throttle_table.request <= 1'b0;
          if (host_count == 0 && cycle < stop_cycle) begin
            host_write  = $urandom_range(99, 0) >= host_read_percent;
            host_target = $urandom_range(3, 0);
            host_state  = HOST_REQUEST;
            host_count  = $urandom_range(20, 1);
            host_requests++;
            if (!host_write) host_reads++;
            case (host_target)
              0: begin
                exposure_table.request <= 1'b1;
                exposure_table.write   <= host_write;
                exposure_table.index   <= TABLE_INDEX_WIDTH'($urandom);
              end
              1: begin
                position_table.request <= 1'b1;
                position_table.write   <= host_write;
                position_table.index   <= TABLE_INDEX_WIDTH'($urandom);
              end
              default: begin
                throttle_table.request  <= 1'b1;
                throttle_table.write    <= host_write;
                throttle_table.table_id <= target_table(host_target);
                throttle_table.index    <= TABLE_INDEX_WIDTH'($urandom);
              end
            endcase
            if (host_write) begin
              host_ready_at[cycle+1+HostLead] = target_table(host_target);
            end
          end else if (host_count != 0) begin
            host_count--;
          end
        end
        default: ;
      endcase

      // next cycle's frame strobes
      order_frame.start <= 1'b0;
      if (cycle + 1 == next_order && cycle < stop_cycle) begin
        order_frame.start <= 1'b1;
        order_start_at[cycle+1] = 1'b1;
        verdict_at[cycle+1+OrderLead+2] = 1'b1;
        verdict_release_at[cycle+1+OrderLead+2] = 1'($urandom_range(3, 0) != 0);
        next_order = cycle + 1 + MSG_SPACING + $urandom_range(order_gap_max, 0);
      end
      report_frame.done <= 1'b0;
      if (cycle + 1 == next_report && cycle < stop_cycle) begin
        report_frame.done <= 1'b1;
        report_done_at[cycle+1] = 1'b1;
        next_report = cycle + 1 + MSG_SPACING;
        if ($urandom_range(99, 0) < report_gap_percent) begin
          next_report += $urandom_range(report_gap_max, 1);
        end
      end

      // next cycle's verdict and results
      if (verdict_at.exists(cycle + 1)) begin
        verdict.valid <= 1'b1;
        verdict.release_message <= verdict_release_at[cycle+1];
        verdict.reason <= verdict_release_at[cycle+1] ? REASON_NONE : REASON_DUPLICATE;
      end else begin
        verdict.valid <= 1'b0;
        verdict.release_message <= 1'($urandom);
      end
      if (commit.c0 === 1'b1) begin
        // results of this cycle's commit are due in C0 + 2
        results_due[cycle+2] = random_results(commit.source);
      end
      if (results_due.exists(cycle + 1)) begin
        r = results_due[cycle+1];
        results_at[cycle+1] = r;
        drive_results(1'b1, r);
      end else begin
        drive_results(1'b0, random_results(source_e'($urandom_range(2, 0))));
      end

      if (cycle >= stop_cycle + 200) break;
    end

    check(order_commits > 1000, $sformatf("only %0d order commits", order_commits));
    check(report_commits > 1000, $sformatf("only %0d report commits", report_commits));
    check(host_commits > 100, $sformatf("only %0d host commits", host_commits));
    foreach (host_table_commits[target]) begin
      check(host_table_commits[target] > 20, $sformatf(
            "only %0d host commits of table %0d", host_table_commits[target], target_table(target)
            ));
    end
    check(pending.size() == 0, "operations left in the reference queue");
    check(resets == 1, "no reset in the traffic");
    check(unknown_state_bad > 10, $sformatf(
          "only %0d unknown reports with a bad exposure or position entry", unknown_state_bad));
    check(ready_ties > 10, $sformatf(
          "only %0d reports and host writes ready in one cycle", ready_ties));
    $display("sequencer: %0d orders (%0d applied), %0d reports (%0d applied, %0d unknown, %0d bad)",
             order_commits, orders_applied, report_commits, reports_applied, reports_unknown,
             reports_bad);
    $display("sequencer: %0d host commits, %0d host reads, %0d ready ties, longest wait %0d cycles",
             host_commits, host_reads, ready_ties, longest_wait);
    $display("sequencer: host commits of tables 7, 8, 10, 11: %0d %0d %0d %0d",
             host_table_commits[0], host_table_commits[1], host_table_commits[2],
             host_table_commits[3]);
    $display("sequencer: %0d unknown reports with a bad exposure or position entry",
             unknown_state_bad);
    $display("sequencer: %0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $display("TEST FAILED");
      $fatal(1);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
