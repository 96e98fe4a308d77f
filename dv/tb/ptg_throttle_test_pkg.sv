package ptg_throttle_test_pkg;
  import ptg_pkg::*;
  import ptg_model_pkg::*;
  import ptg_book_model_pkg::*;
  import ptg_throttle_model_pkg::*;
  import ptg_tb_pkg::*;
  import ptg_exchange_pkg::*;
  import ptg_test_pkg::*;
  import ptg_state_test_pkg::*;

  localparam int AccountThrottleWords = 6;
  localparam int SessionThrottleWords = 2;
  localparam int BoundarySpacing = 25;
  localparam int HoldPollLimit = 400;
  localparam int SaturationFills = 65540;

  // an order or report planned for an exact first-beat cycle
  typedef struct {
    ptg_stimulus message;
    longint      cycle;
    string       name;
  } planned_t;

  typedef struct {
    int messages;
    int sessions;
    int accounts;
    bit base_zero;
    int config_changes;
  } random_plan_t;

  class ptg_throttle_tests extends ptg_state_tests;
    bit [63:0] time_offset;
    bit writes_busy;
    int throttle_written;
    planned_t planned[$];
    int throttle_sessions[$];
    int throttle_accounts[$];

    function new(virtual ptg_tb_if vif, ptg_model model, ptg_scoreboard sb, bit [63:0] seed);
      super.new(vif, model, sb, seed);
    endfunction

    static function bit owns(string name);
      case (name)
        "throttle_random", "throttle_buckets", "ratio_window", "ratio_saturation",
        "shadow_hold_report", "throttle_off", "ratio_commit_order", "throttle_reset",
        "throttle_tables", "report_hold_commit", "report_hold_two_commits", "held_write_staging",
        "held_write_staging_two_commits", "held_write_order_hold", "held_write_hold_edge",
        "shadow_hold_status", "held_write_commit_race", "held_write_inject":
        return 1'b1;
        default: return 1'b0;
      endcase
    endfunction

    // config entries with throttles, written to the shadow bank and logged for the other one
    task throttle_session(input int session, input bit [31:0] interval, input bit [31:0] tolerance);
      int layout = traffic.session_layout(session);
      config_write(TableSessionConfig, session, '{{29'b0, 2'(layout), 1'b1}, interval, tolerance});
    endtask

    // every limit open, so that only the throttle fields decide
    function void account_words(output bit [31:0] words[$], input bit ratio_enable, input int shift,
                                input bit [31:0] interval, input bit [31:0] tolerance,
                                input bit [15:0] base, input bit [15:0] fill_ratio);
      words = '{{18'b0, 6'(shift), 6'b0, ratio_enable, 1'b1}, 32'hffff_ffff, 32'hffff_ffff,
                32'hffff_ffff, 32'hffff_ffff, 32'hffff_ffff, 32'hffff_ffff, 32'hffff_ffff,
                32'hffff_ffff, interval, tolerance, {fill_ratio, base}};
    endfunction

    task throttle_account(input int account, input bit ratio_enable, input int shift,
                          input bit [31:0] interval, input bit [31:0] tolerance,
                          input bit [15:0] base, input bit [15:0] fill_ratio);
      bit [31:0] words[$];
      account_words(words, ratio_enable, shift, interval, tolerance, base, fill_ratio);
      config_write(TableAccountConfig, account, words);
    endtask

    // time_ns advances 2.56 ns a cycle from a base taken from any checked message
    task calibrate(input int session, input int account, input int instrument);
      ptg_stimulus s = make_order(session, ORDER_NEW, account, instrument, SideBuy, 64'd1,
                                  order_ticks(session, instrument), new_clordid(session));
      s.label = "time calibration order";
      send(s);
      settle();
      if (model.throttle.last_c0 < 0) begin
        ptg_log::error("no checked order to take the time base from");
        finish();
      end
      time_offset = model.throttle.last_now - 64'(model.throttle.last_c0 * 256 / 100);
    endtask

    function bit [63:0] time_at(longint cycle);
      return time_offset + 64'(cycle * 256 / 100);
    endfunction

    // first cycle at or after a given one whose window differs from the window of that cycle
    function longint window_start(longint after, int shift);
      bit [63:0] first = time_at(after) >> shift;
      longint c = after;
      while ((time_at(c) >> shift) == first) c++;
      return c;
    endfunction

    function void plan(ptg_stimulus s, longint cycle, reason_e reason, string name);
      planned_t p;
      s.start_cycle = cycle;
      s.idle_before = 0;
      s.expect_reason = reason;
      s.label = name;
      p.message = s;
      p.cycle = cycle;
      p.name = name;
      planned.push_back(p);
    endfunction

    task plan_order(input ptg_stimulus s, input longint cycle, input reason_e reason,
                    input string name);
      plan(s, cycle, reason, name);
      orders.queue.push_back(s);
    endtask

    task plan_report(input ptg_stimulus s, input longint cycle, input string name);
      plan(s, cycle, REASON_NONE, name);
      reports.queue.push_back(s);
    endtask

    // a planned message that started late tests nothing at its boundary
    task check_plan();
      foreach (planned[i])
        if (planned[i].message.c0 != planned[i].cycle)
          ptg_log::error($sformatf("%s: first beat in cycle %0d, planned %0d", planned[i].name,
                                   planned[i].message.c0, planned[i].cycle));
      planned.delete();
    endtask

    task check_throttle(input int table_id, input int index);
      words_t data;
      check_entry(table_id, index,
                  table_id == TableAccountThrottle ? AccountThrottleWords : SessionThrottleWords, data);
    endtask

    // every entry of tables 10 and 11 against the model
    task readback_throttle();
      int mismatches = readback_mismatches;
      int first_read = entries_read;
      for (int a = 0; a < num_accounts; a++) check_throttle(TableAccountThrottle, a);
      for (int s = 0; s < NUM_SESSIONS; s++) check_throttle(TableSessionThrottle, s);
      $display("read back %0d throttle entries, %0d differ from the model",
               entries_read - first_read, readback_mismatches - mismatches);
    endtask

    task run_summary();
      $display("%s", model.throttle.summary());
      $display("STATUS reads decided by reports in flight: %0d held, %0d released",
               model.report_hold.held_reads, model.report_hold.released_reads);
    endtask

    function ptg_stimulus order_on(int session, int account, int instrument, int kind = ORDER_NEW,
                                   bit [63:0] clordid = 0, bit [63:0] quantity = 100);
      return make_order(session, kind, account, instrument, SideBuy, quantity,
                        order_ticks(session, instrument),
                        clordid == 0 ? new_clordid(session) : clordid);
    endfunction

    // random traffic over throttled sessions and accounts, answered by the exchange
    task throttle_setup(input random_plan_t p);
      int pool[$];
      throttle_sessions.delete();
      throttle_accounts.delete();
      for (int s = 0; s < NUM_SESSIONS; s++) pool.push_back(s);
      pool.shuffle();
      for (int i = 0; i < p.sessions; i++) throttle_sessions.push_back(pool[i]);
      for (int i = 0; i < p.accounts - 1; i++) throttle_accounts.push_back(account_pool[i]);
      throttle_accounts.push_back(num_accounts - 1);
      foreach (throttle_sessions[i]) random_session_throttle(throttle_sessions[i]);
      foreach (throttle_accounts[i]) random_account_throttle(throttle_accounts[i], p.base_zero);
      settle_both_banks(p.sessions + p.accounts);
    endtask

    // now + L and TAT + I are unsigned, so a value with bit 31 set must not act as negative
    function bit [31:0] wide_value();
      return 32'h8000_0000 | 32'(rng.next());
    endfunction

    task random_session_throttle(input int session);
      bit [31:0] interval = rng.chance(25) ? 32'h0 : 32'(rng.range(8, 90));
      bit [31:0] tolerance = rng.chance(20) ? 32'h0 : 32'(rng.range(1, 200));
      if (rng.chance(3)) interval = wide_value();
      if (rng.chance(6)) tolerance = wide_value();
      throttle_session(session, interval, tolerance);
    endtask

    task random_account_throttle(input int account, input bit base_zero);
      bit [31:0] interval = rng.chance(25) ? 32'h0 : 32'(rng.range(5, 60));
      bit [31:0] tolerance = rng.chance(20) ? 32'h0 : 32'(rng.range(1, 250));
      bit ratio = base_zero || rng.chance(70);
      int shift = rng.chance(10) ? (rng.chance(50) ? 0 : 63) : rng.range(7, 10);
      bit [15:0] base = base_zero ? 16'h0 : 16'(rng.range(1, 8));
      bit [15:0] fill_ratio = base_zero ? 16'h0 : 16'(rng.range(0, 4));
      if (rng.chance(3)) interval = wide_value();
      if (rng.chance(6)) tolerance = wide_value();
      throttle_account(account, ratio, shift, interval, tolerance, base, fill_ratio);
    endtask

    // new settings for a few buckets, committed while the traffic runs and while a gapped report
    // is open, then copied to the other bank
    task throttle_changes(input int count, input bit base_zero);
      config_busy = 1'b1;
      for (int c = 0; c < count && background; c++) begin
        longint accept;
        bit [1:0] response;
        ptg_stimulus report;
        repeat (rng.range(2000, 5000)) @(posedge vif.clk);
        if (!background) break;
        random_session_throttle(throttle_sessions[rng.below(throttle_sessions.size())]);
        random_session_throttle(throttle_sessions[rng.below(throttle_sessions.size())]);
        random_account_throttle(throttle_accounts[rng.below(throttle_accounts.size())], base_zero);
        random_account_throttle(throttle_accounts[rng.below(throttle_accounts.size())], base_zero);
        wait_idle_status(vif.cycle, TableAccessLimit + ShadowHoldCycles);
        do report = traffic.report(rng.below(NUM_SESSIONS)); while (report.beats() < 3);
        report.gaps[2] = rng.range(20, 60);
        report.idle_before = 0;
        reports.queue.push_back(report);
        while (report.c0 < 0) @(posedge vif.clk);
        write(RegCommit, 32'h1, response, accept);
        if (response != RespOkay) ptg_log::error("COMMIT answered SLVERR");
        wait_idle_status(accept, HoldPollLimit);
        for (int i = config_log.size() - 4; i < config_log.size(); i++)
          table_write(config_log[i].table_id, config_log[i].index, config_log[i].words);
      end
      config_busy = 1'b0;
    endtask

    function int pick_session();
      return throttle_sessions[rng.below(throttle_sessions.size())];
    endfunction

    function int pick_account();
      return throttle_accounts[rng.below(throttle_accounts.size())];
    endfunction

    function int pick_instrument();
      return instrument_pool[rng.below(8)];
    endfunction

    task send_random_order(input int session, input int account, input int idle);
      int slot = live_slot();
      int choice = rng.below(100);
      ptg_stimulus s = null;
      if (slot >= 0 && choice < 15) begin
        book_order_t o = model.book.store[slot];
        s = make_order(o.session, ORDER_CANCEL, o.account, o.instrument, o.side,
                       64'(o.open_quantity), o.price, o.clordid);
      end else if (slot >= 0 && choice < 32 && exchange.key_quiet(model.book.store[slot].session,
                                                                  model.book.store[slot].clordid)) begin
        book_order_t o = model.book.store[slot];
        s = make_order(o.session, ORDER_REPLACE, o.account, o.instrument, o.side,
                       64'(rng.range(1, 3000)), order_ticks(o.session, o.instrument), o.clordid);
        exchange.note_order(s, o.session, o.clordid);
      end else if (choice >= 95) begin
        s = traffic.order(session);
      end else begin
        int side = rng.chance(80) ? SideBuy : rng.chance(75) ? SideShort : SideSell;
        int instrument = pick_instrument();
        s = make_order(session, ORDER_NEW, account, instrument, side, 64'(rng.range(1, 3000)),
                       order_ticks(session, instrument), new_clordid(session));
      end
      s.idle_before = idle;
      send(s);
    endtask

    task throttle_traffic(input random_plan_t p);
      configure(1'b1, 1'b0);
      throttle_setup(p);
      throttle_load(p);
      check_counters();
      readback_throttle();
    endtask

    task throttle_load(input random_plan_t p);
      int sent = 0;
      int bursts[2] = '{0, 0};
      egress.ready_percent = 70;
      notices.ready_percent = 70;
      audits.ready_percent = 70;
      exchange.max_delay = 300;
      traffic.cancel_percent = 0;
      traffic.replace_percent = 0;
      background = 1'b1;
      start_exchange(1'b0);
      fork
        throttle_changes(p.config_changes, p.base_zero);
      join_none
      $display("traffic from cycle %0d", vif.cycle);

      while (sent < p.messages) begin
        int choice = rng.below(100);
        if (choice < 8) begin
          // a burst on one session at the six-cycle spacing
          int session = pick_session();
          int count = rng.range(4, 10);
          for (int k = 0; k < count; k++) send_random_order(session, pick_account(), 0);
          sent += count;
          bursts[0]++;
        end else if (choice < 16) begin
          // a burst on one account from several sessions
          int account = pick_account();
          int count = rng.range(4, 10);
          for (int k = 0; k < count; k++) send_random_order(pick_session(), account, 0);
          sent += count;
          bursts[1]++;
        end else begin
          send_random_order(pick_session(), pick_account(), rng.chance(60) ? 0 : rng.range(1, 12));
          sent++;
        end
      end
      background = 1'b0;
      stop_exchange(0);
      while (config_busy) @(posedge vif.clk);
      drain();
      $display("traffic drained in cycle %0d", vif.cycle);
      $display("%s", exchange.summary());
      $display("orders sent %0d, session bursts %0d, account bursts %0d", sent, bursts[0], bursts[1]);
      run_summary();
      if (model.racy_reports != 0)
        ptg_log::error($sformatf("%0d reports committed within 32 cycles of their order's insert or replace, the first a %s",
                                 model.racy_reports, model.racy_first));
    endtask

    // each bucket kind the run must have reached, so that the comparison means something
    function void require(bit reached, string what);
      if (!reached) ptg_log::error($sformatf("the run never reached %s", what));
    endfunction

    // Random traffic can miss a failing account bucket. The run then ends with orders on one
    // account whose interval outlasts the run, sent from a session without a throttle, until one
    // of them fails the account bucket.
    task account_throttle_phase();
      int session = pick_session();
      int account = pick_account();
      int instrument = pick_instrument();
      $display("no account bucket failed in the random traffic, orders follow on account %0d", account);
      throttle_session(session, 0, 0);
      throttle_account(account, 1'b0, 0, 32'd1_000_000, 0, 0, 0);
      settle_both_banks(2);
      for (int k = 0; k < 8 && (model.throttle.bucket_fails[BucketAccount] == 0
                                || model.verdict_count[REASON_ACCOUNT_THROTTLE] == 0); k++) begin
        send(order_on(session, account, instrument));
        settle();
      end
      check_throttle(TableAccountThrottle, account);
      check_counters();
    endtask

    task test_throttle_random(input int messages);
      random_plan_t p = '{messages, 10, 6, 1'b0, 2};
      throttle_traffic(p);
      if (model.throttle.bucket_fails[BucketAccount] == 0
          || model.verdict_count[REASON_ACCOUNT_THROTTLE] == 0)
        account_throttle_phase();
      require(model.throttle.bucket_fails[BucketSession] > 0, "a session bucket that does not conform");
      require(model.throttle.bucket_fails[BucketAccount] > 0, "an account bucket that does not conform");
      require(model.verdict_count[REASON_SESSION_THROTTLE] > 0, "a SESSION_THROTTLE reject");
      require(model.verdict_count[REASON_ACCOUNT_THROTTLE] > 0, "an ACCOUNT_THROTTLE reject");
      require(model.verdict_count[REASON_RATIO] > 0, "a RATIO reject");
      require(model.throttle.new_windows > 0, "a new ratio window");
      require(model.throttle.fills > 0, "a fill that adds credits");
      require(model.verdict_count[REASON_NONE] > 0, "a released order");
      require(model.report_hold.held_reads > 0, "a STATUS read held by a report that straddles a commit");
      if ($test$plusargs("TIME_BASE")) require(model.throttle.wrapped > 0, "a sum that wraps");
    endtask

    // RATIO_EN = 0: accounts with RATIO_ENABLE and no allowance still release orders
    task test_throttle_off(input int messages);
      random_plan_t p = '{messages, 10, 6, 1'b1, 1};
      if (model.ratio_en) begin
        ptg_log::error("throttle_off needs a build with RATIO_EN = 0");
        return;
      end
      throttle_traffic(p);
      fill_config_parity(0, account_pool[10], instrument_pool[2]);
      write_account_throttle(account_pool[11], 64'h1234, 64'h55, 32'd7, 1'b1);
      check_throttle(TableAccountThrottle, account_pool[11]);
      check_counters();
      require(model.verdict_count[REASON_NONE] > 0, "a released order");
      require(model.throttle.bucket_fails[BucketSession] > 0, "a session bucket that does not conform");
      if (model.verdict_count[REASON_RATIO] != 0 || model.throttle.ratio_checked != 0)
        ptg_log::error("the model checked the ratio window with RATIO_EN = 0");
    endtask

    // interval zero, the tolerance boundary, rejects that change nothing, replaces and cancels
    task test_throttle_buckets();
      int instrument;
      int plain;
      int equal_account;
      int past_account;
      int strict_account;
      int ratio_account;
      longint a;
      bit [1:0] response;
      longint accept;
      configure(1'b1, 1'b0);
      instrument = instrument_pool[2];
      plain = account_pool[1];
      equal_account = account_pool[2];
      past_account = account_pool[3];
      strict_account = account_pool[4];
      ratio_account = account_pool[5];
      egress.ready_percent = 100;
      notices.ready_percent = 100;
      audits.ready_percent = 100;

      // TAT == now + L at a spacing of 25 cycles (64 ns) when I - L = 64
      throttle_session(2, 0, 0);
      throttle_session(4, 104, 40);
      throttle_session(6, 105, 40);
      throttle_session(8, 200, 0);
      throttle_session(10, 100, 1000);
      throttle_session(12, 200, 0);
      throttle_session(16, 500, 0);
      throttle_account(account_pool[0], 1'b0, 0, 0, 0, 0, 0);
      throttle_account(equal_account, 1'b0, 0, 104, 40, 0, 0);
      throttle_account(past_account, 1'b0, 0, 105, 40, 0, 0);
      throttle_account(strict_account, 1'b0, 0, 200, 0, 0, 0);
      throttle_account(ratio_account, 1'b1, 40, 300, 0, 2, 0);
      settle_both_banks(12);
      calibrate(20, plain, instrument);

      // interval zero leaves the bucket alone
      a = vif.cycle + 40;
      for (int k = 0; k < 8; k++)
        plan_order(order_on(2, account_pool[0], instrument), a + 6 * k, REASON_NONE,
                   $sformatf("interval zero, order %0d of a burst", k));
      settle();
      check_plan();
      check_throttle(TableSessionThrottle, 2);
      check_throttle(TableAccountThrottle, account_pool[0]);

      // session tolerance: at the limit conforms, one past it does not, and the reject leaves
      // the TAT for the next order
      a = vif.cycle + 40;
      plan_order(order_on(4, plain, instrument), a, REASON_NONE, "session I - L = 64, first");
      plan_order(order_on(6, plain, instrument), a + 6, REASON_NONE, "session I - L = 65, first");
      plan_order(order_on(4, plain, instrument), a + BoundarySpacing, REASON_NONE,
                 "session TAT == now + L");
      plan_order(order_on(6, plain, instrument), a + 6 + BoundarySpacing, REASON_SESSION_THROTTLE,
                 "session TAT == now + L + 1");
      plan_order(order_on(6, plain, instrument), a + 6 + 2 * BoundarySpacing, REASON_NONE,
                 "session order after the reject, conforms only if the reject left the TAT");
      settle();
      check_plan();
      check_throttle(TableSessionThrottle, 4);
      check_throttle(TableSessionThrottle, 6);

      // the same on the account bucket, from sessions without a throttle
      a = vif.cycle + 40;
      plan_order(order_on(14, equal_account, instrument), a, REASON_NONE, "account I - L = 64, first");
      plan_order(order_on(18, past_account, instrument), a + 6, REASON_NONE, "account I - L = 65, first");
      plan_order(order_on(20, equal_account, instrument), a + BoundarySpacing, REASON_NONE,
                 "account TAT == now + L");
      plan_order(order_on(22, past_account, instrument), a + 6 + BoundarySpacing,
                 REASON_ACCOUNT_THROTTLE, "account TAT == now + L + 1");
      plan_order(order_on(24, past_account, instrument), a + 6 + 2 * BoundarySpacing, REASON_NONE,
                 "account order after the reject, conforms only if the reject left the TAT");
      settle();
      check_plan();
      check_throttle(TableAccountThrottle, equal_account);
      check_throttle(TableAccountThrottle, past_account);

      // a DUPLICATE that would conform leaves the session TAT, so the order after it conforms
      begin
        bit [63:0] clordid = new_clordid(8);
        a = vif.cycle + 40;
        plan_order(order_on(8, plain, instrument, ORDER_NEW, clordid), a, REASON_NONE,
                   "session I = 200, first");
        plan_order(order_on(8, plain, instrument, ORDER_NEW, clordid), a + 79, REASON_DUPLICATE,
                   "duplicate 202 ns later, conforms to the session bucket");
        plan_order(order_on(8, plain, instrument), a + 85, REASON_NONE,
                   "order after the duplicate, conforms only if the duplicate left the TAT");
        settle();
        check_plan();
        check_throttle(TableSessionThrottle, 8);
      end

      // conforms to the session bucket, fails the account bucket: both TATs unchanged
      a = vif.cycle + 40;
      plan_order(order_on(10, strict_account, instrument), a, REASON_NONE, "account I = 200, first");
      plan_order(order_on(10, strict_account, instrument), a + BoundarySpacing, REASON_ACCOUNT_THROTTLE,
                 "session conforms, account does not");
      settle();
      check_plan();
      check_throttle(TableSessionThrottle, 10);
      check_throttle(TableAccountThrottle, strict_account);

      // a throttle reject keeps the ratio credit, and the priority of codes 24 to 26
      a = vif.cycle + 40;
      plan_order(order_on(20, ratio_account, instrument), a, REASON_NONE, "ratio account, credit 2 to 1");
      plan_order(order_on(20, ratio_account, instrument), a + BoundarySpacing, REASON_ACCOUNT_THROTTLE,
                 "ratio account inside its interval, credit kept");
      plan_order(order_on(20, ratio_account, instrument), a + 150, REASON_NONE,
                 "ratio account after its interval, credit 1 to 0");
      plan_order(order_on(16, plain, instrument), a + 156, REASON_NONE, "session I = 500, first");
      plan_order(order_on(16, ratio_account, instrument), a + 181, REASON_SESSION_THROTTLE,
                 "session, account and ratio all fail");
      plan_order(order_on(20, ratio_account, instrument), a + 250, REASON_ACCOUNT_THROTTLE,
                 "account and ratio fail");
      plan_order(order_on(20, ratio_account, instrument), a + 300, REASON_RATIO,
                 "account conforms, no credit");
      settle();
      check_plan();
      check_throttle(TableSessionThrottle, 16);
      check_throttle(TableAccountThrottle, ratio_account);

      // replaces use the buckets, cancels neither use nor change them
      begin
        bit [63:0] clordid = new_clordid(12);
        a = vif.cycle + 40;
        plan_order(order_on(12, plain, instrument, ORDER_NEW, clordid), a, REASON_NONE,
                   "session I = 200, new order");
        plan_order(order_on(12, plain, instrument, ORDER_CANCEL, clordid), a + 25, REASON_NONE,
                   "cancel inside the interval");
        plan_order(order_on(12, plain, instrument, ORDER_REPLACE, clordid, 150), a + 50,
                   REASON_SESSION_THROTTLE, "replace inside the interval");
        plan_order(order_on(12, plain, instrument, ORDER_REPLACE, clordid, 150), a + 100, REASON_NONE,
                   "replace after the interval");
        plan_order(order_on(12, plain, instrument, ORDER_CANCEL, clordid), a + 106, REASON_NONE,
                   "cancel right after the replace");
        plan_order(order_on(12, plain, instrument), a + 112, REASON_SESSION_THROTTLE,
                   "new order inside the replace's interval");
        settle();
        check_plan();
        check_throttle(TableSessionThrottle, 12);
      end

      // indexes beyond the throttle tables
      for (int write_access = 0; write_access < 2; write_access++) begin
        reg_write(RegTableIndex, 32'(num_accounts));
        write(RegTableControl, {19'b0, 5'(TableAccountThrottle), 7'b0, 1'(write_access)}, response, accept);
        if (response != RespSlverr)
          ptg_log::error($sformatf("access %0d of account throttle entry NUM_ACCOUNTS answered OKAY",
                                   write_access));
        reg_write(RegTableIndex, 32'(NUM_SESSIONS));
        write(RegTableControl, {19'b0, 5'(TableSessionThrottle), 7'b0, 1'(write_access)}, response, accept);
        if (response != RespSlverr)
          ptg_log::error($sformatf("access %0d of session throttle entry 64 answered OKAY", write_access));
      end

      run_summary();
      require(model.throttle.at_limit[BucketSession] >= 1, "TAT == now + L on a session bucket");
      require(model.throttle.past_limit[BucketSession] >= 1, "TAT == now + L + 1 on a session bucket");
      require(model.throttle.at_limit[BucketAccount] >= 1, "TAT == now + L on an account bucket");
      require(model.throttle.past_limit[BucketAccount] >= 1, "TAT == now + L + 1 on an account bucket");
      check_counters();
      readback_throttle();
    endtask

    function ptg_stimulus fill_of(int session, bit [63:0] clordid, bit [63:0] quantity = 1,
                                  int gap = 0);
      ptg_stimulus s = report_for(session, REPORT_FILL, clordid, quantity);
      if (gap > 0) s.gaps[2] = gap;
      return s;
    endfunction

    // credits across window boundaries, fills on both sides of a rollover, a fill committed after
    // an order of a later window, RATIO_VALID clear and RATIO_ENABLE off
    task test_ratio_window();
      int instrument;
      int ratio_account;
      int empty_account;
      int plain_account;
      int late_account;
      int shift = 8;
      bit [63:0] keys[$];
      longint b;
      configure(1'b1, 1'b0);
      instrument = instrument_pool[2];
      plain_account = account_pool[1];
      ratio_account = account_pool[2];
      empty_account = account_pool[3];
      late_account = account_pool[4];
      egress.ready_percent = 100;
      notices.ready_percent = 100;
      audits.ready_percent = 100;
      throttle_account(ratio_account, 1'b1, shift, 0, 0, 2, 3);
      throttle_account(empty_account, 1'b1, shift, 0, 0, 0, 0);
      throttle_account(late_account, 1'b0, 40, 0, 0, 1, 2);
      settle_both_banks(3);
      calibrate(0, plain_account, instrument);

      // two credits, then none; a fill in the old window is lost to the new window's allowance,
      // a fill in the new window adds to what is left
      b = window_start(vif.cycle + 60, shift);
      for (int k = 0; k < 9; k++) keys.push_back(new_clordid(0));
      for (int k = 0; k < 3; k++)
        plan_order(order_on(0, ratio_account, instrument, ORDER_NEW, keys[k], 1000), b + 2 + 6 * k,
                   k < 2 ? REASON_NONE : REASON_RATIO,
                   $sformatf("window 0, order %0d of an allowance of 2", k));
      begin
        longint next = window_start(b, shift);
        plan_report(fill_of(0, keys[0]), next - 10, "fill in window 0, committed in window 1");
        plan_order(order_on(0, ratio_account, instrument, ORDER_NEW, keys[3], 1000), next + 20,
                   REASON_NONE, "window 1, new allowance of 2");
        plan_report(fill_of(0, keys[1]), next + 30, "fill in window 1, adds 3 to 1");
        for (int k = 0; k < 5; k++)
          plan_order(order_on(0, ratio_account, instrument, ORDER_NEW, keys[4+k], 1000),
                     next + 64 + 6 * k, k < 4 ? REASON_NONE : REASON_RATIO,
                     $sformatf("window 1, order %0d of 4 credits", k));
        if (window_start(next, shift) <= next + 64 + 24)
          ptg_log::error("window 1 too short for its orders, the plan is wrong");
      end
      settle();
      check_plan();
      check_throttle(TableAccountThrottle, ratio_account);

      // a gapped fill of an older window commits after the first order of a new window
      b = window_start(vif.cycle + 60, shift);
      begin
        plan_report(fill_of(0, keys[3], 1, 30), b - 8, "gapped fill of the older window");
        plan_order(order_on(0, ratio_account, instrument, ORDER_NEW, 0, 1000), b + 4, REASON_NONE,
                   "new window, allowance 2 to 1, before the fill commits");
        for (int k = 0; k < 5; k++)
          plan_order(order_on(0, ratio_account, instrument, ORDER_NEW, 0, 1000), b + 60 + 6 * k,
                     k < 4 ? REASON_NONE : REASON_RATIO,
                     $sformatf("after the older fill, order %0d of 4 credits", k));
      end
      settle();
      check_plan();
      check_throttle(TableAccountThrottle, ratio_account);

      // a fill several windows later starts a new window with allowance plus fill ratio
      b = window_start(window_start(vif.cycle + 60, shift), shift);
      plan_report(fill_of(0, keys[4]), b + 10, "fill in a new window");
      for (int k = 0; k < 6; k++)
        plan_order(order_on(0, ratio_account, instrument, ORDER_NEW, 0, 1000), b + 50 + 6 * k,
                   k < 5 ? REASON_NONE : REASON_RATIO,
                   $sformatf("after the new-window fill, order %0d of 5 credits", k));
      settle();
      check_plan();
      check_throttle(TableAccountThrottle, ratio_account);

      // no allowance and no fill ratio
      plan_order(order_on(2, empty_account, instrument), vif.cycle + 40, REASON_RATIO,
                 "allowance 0");
      settle();
      check_plan();

      // an order placed while RATIO_ENABLE is off, then a fill once it is on: RATIO_VALID is
      // clear, so the fill gives allowance plus fill ratio
      begin
        bit [63:0] key = new_clordid(4);
        plan_order(order_on(4, late_account, instrument, ORDER_NEW, key, 1000), vif.cycle + 40,
                   REASON_NONE, "order with RATIO_ENABLE off");
        settle();
        check_plan();
        check_throttle(TableAccountThrottle, late_account);
        throttle_account(late_account, 1'b1, 40, 0, 0, 1, 2);
        settle_both_banks(1);
        plan_report(fill_of(4, key), vif.cycle + 40, "fill with RATIO_VALID clear");
        settle();
        check_plan();
        check_throttle(TableAccountThrottle, late_account);
        for (int k = 0; k < 4; k++)
          plan_order(order_on(4, late_account, instrument), vif.cycle + 40 + 6 * k,
                     k < 3 ? REASON_NONE : REASON_RATIO, $sformatf("order %0d of 3 credits", k));
        settle();
        check_plan();
      end

      // a change of WINDOW_SHIFT starts a new window at the next order, to a larger window number
      // and back to a smaller one
      throttle_account(late_account, 1'b1, shift, 0, 0, 1, 0);
      settle_both_banks(1);
      b = window_start(vif.cycle + 40, shift);
      plan_order(order_on(4, late_account, instrument), b + 2, REASON_NONE,
                 "WINDOW_SHIFT 40 to 8, a new window");
      plan_order(order_on(4, late_account, instrument), b + 8, REASON_RATIO,
                 "same window, allowance used");
      settle();
      check_plan();
      throttle_account(late_account, 1'b1, 40, 0, 0, 1, 0);
      settle_both_banks(1);
      plan_order(order_on(4, late_account, instrument), vif.cycle + 40, REASON_NONE,
                 "WINDOW_SHIFT 8 to 40, the smaller window number is a new window");
      settle();
      check_plan();
      check_throttle(TableAccountThrottle, late_account);

      run_summary();
      require(model.throttle.stale_windows >= 1, "an order whose window is below the stored one");
      require(model.throttle.fill_new_windows >= 2, "fills that start a new window");
      require(model.throttle.fill_stale_windows >= 1, "a fill of a window older than the stored one");
      check_counters();
      readback_throttle();
    endtask

    // the credit count saturates at 2^32 - 1 after 65,537 fills of one order
    task test_ratio_saturation();
      int instrument;
      int account;
      bit [63:0] key;
      int fills;
      configure(1'b1, 1'b0);
      instrument = instrument_pool[2];
      account = account_pool[2];
      egress.ready_percent = 100;
      notices.ready_percent = 100;
      audits.ready_percent = 100;
      throttle_account(account, 1'b1, 50, 0, 0, 16'hffff, 16'hffff);
      settle_both_banks(1);
      key = new_clordid(0);
      send(expecting(order_on(0, account, instrument, ORDER_NEW, key, 1_000_000), REASON_NONE,
                     "order taking 65,540 fills"));
      settle();

      // the order leaves 65,534 credits, and fill 65,537 is the first to saturate
      for (fills = 0; fills < SaturationFills; fills++) send_report(fill_of(0, key), 8);
      settle();
      $display("fills sent %0d", fills);
      check_throttle(TableAccountThrottle, account);
      send(expecting(order_on(0, account, instrument), REASON_NONE, "order after saturation"));
      settle();
      check_throttle(TableAccountThrottle, account);
      run_summary();
      require(model.throttle.saturated >= 2, "two saturating fills");
      if (model.throttle.accounts[account].credits != 32'hffff_fffe)
        ptg_log::error($sformatf("model credits %0d after saturation and one order",
                                 model.throttle.accounts[account].credits));
      check_counters();
    endtask

    // fills committed two cycles before and after an order of the same account, and a fill that
    // straddles a commit reading the account config of its first beat's bank
    task test_ratio_commit_order();
      int instrument;
      int account;
      int bank_account;
      bit [63:0] key;
      bit [63:0] bank_key;
      longint a;
      longint accept;
      bit [1:0] response;
      configure(1'b1, 1'b0);
      instrument = instrument_pool[2];
      account = account_pool[2];
      bank_account = account_pool[3];
      egress.ready_percent = 100;
      notices.ready_percent = 100;
      audits.ready_percent = 100;
      throttle_account(account, 1'b1, 40, 0, 0, 1, 1);
      throttle_account(bank_account, 1'b1, 40, 0, 0, 1, 4);
      settle_both_banks(2);
      key = new_clordid(0);
      bank_key = new_clordid(2);
      send(expecting(order_on(0, account, instrument, ORDER_NEW, key, 1000), REASON_NONE,
                     "order taking the only credit"));
      send(expecting(order_on(2, bank_account, instrument, ORDER_NEW, bank_key, 1000), REASON_NONE,
                     "order taking the only credit of the bank account"));
      settle();

      // a five-beat fill whose last beat is in c0 - 1 is ready and commits in c0 + 23
      a = vif.cycle + 40;
      plan_report(fill_of(0, key), a - 5, "fill committed two cycles before the order");
      plan_order(order_on(0, account, instrument), a, REASON_NONE, "order using the fill's credit");
      settle();
      check_plan();
      check_throttle(TableAccountThrottle, account);

      // a fill ready in c0 + 26 moves to c0 + 27, after the order
      a = vif.cycle + 40;
      plan_report(fill_of(0, key), a - 2, "fill committed two cycles after a rejected order");
      plan_order(order_on(0, account, instrument), a, REASON_RATIO, "order before the fill");
      plan_order(order_on(0, account, instrument), a + 6, REASON_NONE, "order after the fill");
      settle();
      check_plan();
      check_throttle(TableAccountThrottle, account);

      a = vif.cycle + 80;
      plan_report(fill_of(0, key), a - 40, "fill giving one credit");
      plan_order(order_on(0, account, instrument), a, REASON_NONE, "order taking that credit");
      plan_report(fill_of(0, key), a - 2, "fill committed two cycles after a released order");
      plan_order(order_on(0, account, instrument), a + 12, REASON_NONE, "order after the second fill");
      plan_order(order_on(0, account, instrument), a + 18, REASON_RATIO, "no credit left");
      settle();
      check_plan();
      check_throttle(TableAccountThrottle, account);

      // the shadow bank gives the account no fill ratio; a gapped fill that started before the
      // commit still adds 4 from the old bank, although a write of fill ratio 9 to the old bank
      // follows the order-side hold, and a fill after the commit adds nothing
      throttle_account(bank_account, 1'b1, 40, 0, 0, 1, 0);
      begin
        ptg_stimulus fill = fill_of(2, bank_key, 1, 30);
        bit [31:0] words[$];
        longint write_accept;
        account_words(words, 1'b1, 40, 0, 0, 1, 9);
        foreach (words[w]) reg_write(RegData0 + 12'(4 * w), words[w]);
        reg_write(RegTableIndex, 32'(bank_account));
        plan_report(fill, vif.cycle + 40, "gapped fill across the commit");
        while (fill.c0 < 0) @(posedge vif.clk);
        write(RegCommit, 32'h1, response, accept);
        if (response != RespOkay) ptg_log::error("COMMIT answered SLVERR");
        write(RegTableControl, {19'b0, 5'(TableAccountConfig), 8'h01}, response, write_accept, 4'hf,
              accept + ShadowHoldCycles + 2);
        if (response != RespOkay) ptg_log::error("account config write after the commit answered SLVERR");
        settle(60);
        check_plan();
        if (fill.c0 >= accept)
          ptg_log::error($sformatf("fill first beat %0d not before the commit in %0d", fill.c0, accept));
      end
      check_throttle(TableAccountThrottle, bank_account);
      for (int k = 0; k < 5; k++)
        plan_order(order_on(2, bank_account, instrument), vif.cycle + 40 + 6 * k,
                   k < 4 ? REASON_NONE : REASON_RATIO, $sformatf("order %0d of the old bank's 4 credits", k));
      settle();
      check_plan();
      plan_report(fill_of(2, bank_key), vif.cycle + 40, "fill in the new bank, fill ratio 0");
      plan_order(order_on(2, bank_account, instrument), vif.cycle + 120, REASON_RATIO,
                 "order after a fill that added nothing");
      settle();
      check_plan();
      fill_config_parity(4, account_pool[4], instrument);
      run_summary();
      check_counters();
      readback_throttle();
    endtask

    // with RATIO_EN an applied fill reads its order's account config entry, so a bad entry makes
    // the fill invalid and kills the account; without RATIO_EN the fill applies
    task fill_config_parity(input int session, input int account, input int instrument);
      bit [63:0] key = new_clordid(session);
      version_t entry = model.tables.host_entry(TableAccountConfig, account, LongintMax, 1'b1);
      bit [31:0] words[$];
      longint accept;
      for (int w = 0; w < ptg_tables::words(TableAccountConfig); w++)
        words.push_back(entry.image[32*w+:32]);
      send(expecting(order_on(session, account, instrument, ORDER_NEW, key, 1000), REASON_NONE,
                     "order before its account config entry goes bad"));
      settle();
      reg_write(RegParityLog, 32'h0);
      reg_write(RegParityInject, {23'b0, 1'b1, 3'b0, 5'(TableAccountConfig)});
      table_write(TableAccountConfig, account, words);
      commit_and_settle();
      send_report(expecting(fill_of(session, key, 10), REASON_NONE,
                            "fill whose order's account config entry is bad"));
      settle();
      reg_check(RegReportsInvalid, model.reports_invalid, "REPORTS_INVALID after the fill");
      reg_check(RegParityCount, model.parity_count, "PARITY_COUNT after the fill");
      reg_check(RegParityLog, model.parity_log(), "PARITY_LOG after the fill");
      reg_write(RegAccountKillIndex, 32'(account));
      reg_check(RegAccountKillState, {31'b0, model.kill_latest(KILL_ACCOUNT, account)},
                "ACCOUNT_KILL_STATE after the fill");
      check_order_state(session, key, account, instrument);
      check_throttle(TableAccountThrottle, account);

      // repair both banks and clear the kill
      table_write(TableAccountConfig, account, words);
      commit_and_settle();
      table_write(TableAccountConfig, account, words);
      kill_write(KILL_ACCOUNT, account, 1'b0, accept);
      reg_write(RegParityLog, 32'h0);
      reg_write(RegIrqStatus, 32'h7);
      settle();
    endtask

    // reset and the init sweep empty every bucket and ratio window
    task test_throttle_reset();
      int instrument;
      int account;
      for (int round = 0; round < 2; round++) begin
        configure(1'b1, 1'b0);
        instrument = instrument_pool[2];
        account = account_pool[2];
        throttle_session(6, 32'hffff_0000, 0);
        throttle_account(account, 1'b1, 40, 32'h7fff_0000, 0, 1, 0);
        settle_both_banks(2);
        send(expecting(order_on(6, account, instrument), REASON_NONE,
                       $sformatf("round %0d, first order on empty buckets", round)));
        send(expecting(order_on(6, account, instrument), REASON_SESSION_THROTTLE,
                       $sformatf("round %0d, second order", round)));
        settle();
        check_throttle(TableSessionThrottle, 6);
        check_throttle(TableAccountThrottle, account);
        check_counters();
        if (round == 0) begin
          reset_dut(8);
          wait_init();
          readback_throttle();
        end
      end
      run_summary();
    endtask

    // host writes of tables 10 and 11, a commit of their own at w + T_H
    task write_session_tat(input int session, input bit [63:0] tat);
      longint accept;
      write_state(TableSessionThrottle, session, '{tat[31:0], tat[63:32]}, accept);
    endtask

    task write_account_throttle(input int account, input bit [63:0] tat, input bit [63:0] window,
                                input bit [31:0] credits, input bit ratio_valid);
      longint accept;
      write_state(TableAccountThrottle, account, '{tat[31:0], tat[63:32], window[31:0], window[63:32],
                                                   credits, {31'b0, ratio_valid}}, accept);
    endtask

    task arm_inject(input int table_id);
      reg_write(RegParityInject, {23'b0, 1'b1, 3'b0, 5'(table_id)});
    endtask

    // random entries written while the traffic runs, for the buckets the traffic uses
    task throttle_writes(input int count);
      writes_busy = 1'b1;
      for (int k = 0; k < count && background; k++) begin
        repeat (rng.range(80, 300)) @(posedge vif.clk);
        if (!background) break;
        if (rng.chance(50)) begin
          int session = pick_session();
          write_session_tat(session, random_tat());
        end else begin
          int account = pick_account();
          throttle_entry_t e = model.throttle.accounts[account];
          bit [63:0] window = e.window + 64'(rng.range(-1, 1));
          write_account_throttle(account, random_tat(), window, 32'(rng.range(0, 4)), rng.chance(70));
        end
        throttle_written++;
      end
      writes_busy = 1'b0;
    endtask

    // around the time of the next orders, now and then far ahead or zero
    function bit [63:0] random_tat();
      bit [63:0] now = model.throttle.last_now + 64'((vif.cycle - model.throttle.last_c0) * 256 / 100);
      case (rng.below(8))
        0: return 64'h0;
        1: return now + 64'(rng.range(100000, 1000000));
        default: return now + 64'(rng.range(-200, 400));
      endcase
    endfunction

    // written entries decide the next orders, a bad entry rejects and drops until it is rewritten
    task test_throttle_tables();
      int instrument;
      int ratio_account;
      int bad_account;
      bit [63:0] key;
      bit [63:0] window;
      random_plan_t p = '{800, 8, 5, 1'b0, 0};
      configure(1'b1, 1'b0);
      instrument = instrument_pool[2];
      ratio_account = account_pool[7];
      bad_account = account_pool[8];
      egress.ready_percent = 100;
      notices.ready_percent = 100;
      audits.ready_percent = 100;
      throttle_session(30, 50, 0);
      throttle_account(ratio_account, 1'b1, 40, 0, 0, 2, 0);
      settle_both_banks(2);
      calibrate(31, account_pool[9], instrument);

      // a TAT far ahead rejects, a TAT of zero lets the next order through
      write_session_tat(30, time_at(vif.cycle) + 64'd1_000_000);
      check_throttle(TableSessionThrottle, 30);
      plan_order(order_on(30, account_pool[9], instrument), vif.cycle + 40, REASON_SESSION_THROTTLE,
                 "session TAT written far ahead");
      settle();
      write_session_tat(30, 64'h0);
      plan_order(order_on(30, account_pool[9], instrument), vif.cycle + 40, REASON_NONE,
                 "session TAT written to zero");
      settle();
      check_plan();
      check_throttle(TableSessionThrottle, 30);

      // three credits written into the current window, then RATIO_VALID cleared
      window = time_at(vif.cycle + 40) >> 40;
      write_account_throttle(ratio_account, 64'h0, window, 32'd3, 1'b1);
      check_throttle(TableAccountThrottle, ratio_account);
      for (int k = 0; k < 4; k++)
        plan_order(order_on(32, ratio_account, instrument), vif.cycle + 40 + 6 * k,
                   k < 3 ? REASON_NONE : REASON_RATIO, $sformatf("order %0d of 3 written credits", k));
      settle();
      write_account_throttle(ratio_account, 64'h0, window, 32'd0, 1'b0);
      plan_order(order_on(32, ratio_account, instrument), vif.cycle + 40, REASON_NONE,
                 "RATIO_VALID written clear, a new window");
      settle();
      check_plan();
      check_throttle(TableAccountThrottle, ratio_account);

      // a bad session entry rejects with PARITY until a write repairs it
      reg_write(RegParityLog, 32'h0);
      arm_inject(TableSessionThrottle);
      write_session_tat(34, 64'h0);
      send(expecting(order_on(34, account_pool[9], instrument), REASON_PARITY,
                     "order on a bad session throttle entry"));
      send(expecting(order_on(34, account_pool[9], instrument, ORDER_CANCEL), REASON_UNKNOWN_ORDER,
                     "cancel on a bad session throttle entry"));
      settle();
      reg_check(RegParityLog, model.parity_log(),
                "PARITY_LOG after an order on a bad session throttle entry");
      check_throttle(TableSessionThrottle, 34);
      reg_check(RegParityCount, model.parity_count, "PARITY_COUNT after a host read of the bad entry");
      write_session_tat(34, 64'h0);
      send(expecting(order_on(34, account_pool[9], instrument), REASON_NONE, "order after the repair"));
      settle();

      // a bad account entry rejects orders and drops fills, which kill the account
      key = new_clordid(36);
      send(expecting(order_on(36, bad_account, instrument, ORDER_NEW, key, 1000), REASON_NONE,
                     "order before its account throttle entry goes bad"));
      settle();
      reg_write(RegParityLog, 32'h0);
      arm_inject(TableAccountThrottle);
      write_account_throttle(bad_account, 64'h0, 64'h0, 32'h0, 1'b0);
      send(expecting(order_on(36, bad_account, instrument), REASON_PARITY,
                     "order on a bad account throttle entry"));
      settle();
      send_report(expecting(fill_of(36, key, 10), REASON_NONE, "fill on a bad account throttle entry"));
      settle();
      reg_check(RegReportsInvalid, model.reports_invalid, "REPORTS_INVALID after the fill");
      reg_check(RegParityLog, model.parity_log(), "PARITY_LOG after the fill");
      reg_write(RegAccountKillIndex, 32'(bad_account));
      reg_check(RegAccountKillState, {31'b0, model.kill_latest(KILL_ACCOUNT, bad_account)},
                "ACCOUNT_KILL_STATE after the fill");
      check_order_state(36, key, bad_account, instrument);
      begin
        longint accept;
        write_account_throttle(bad_account, 64'h0, 64'h0, 32'h0, 1'b0);
        kill_write(KILL_ACCOUNT, bad_account, 1'b0, accept);
      end
      reg_write(RegParityLog, 32'h0);
      reg_write(RegIrqStatus, 32'h7);
      settle();
      send_report(expecting(fill_of(36, key, 10), REASON_NONE, "fill after the repair"));
      send(expecting(order_on(36, bad_account, instrument), REASON_NONE, "order after the repair"));
      settle();
      check_order_state(36, key, bad_account, instrument);
      check_counters();

      // writes while orders and fills run
      throttle_setup(p);
      throttle_written = 0;
      background = 1'b1;
      fork
        throttle_writes(40);
      join_none
      throttle_load(p);
      while (writes_busy) @(posedge vif.clk);
      settle();
      $display("throttle entries written under load: %0d", throttle_written);
      require(throttle_written >= 10, "ten throttle writes under load");
      run_summary();
      check_counters();
      readback_throttle();
    endtask

    // a report of a given template, for a type whose template the active bank has changed
    function ptg_stimulus report_with(template_t t, int session, bit [63:0] clordid,
                                      bit [63:0] quantity);
      ptg_stimulus s = new(session);
      bit [63:0] value[8];
      int length = int'(t.min_length);
      if (length < ptg_builder::fields_end(t)) length = ptg_builder::fields_end(t);
      value[FIELD_ACCOUNT] = 64'(account_pool[0]);
      value[FIELD_INSTRUMENT] = 64'(instrument_pool[0]);
      value[FIELD_CLORDID] = clordid;
      value[FIELD_SIDE] = 64'(t.side_buy);
      value[FIELD_QUANTITY] = quantity;
      value[FIELD_PRICE] = 64'(rng.range(1, 100000));
      value[FIELD_LENGTH] = 64'(length);
      value[FIELD_LOCATE] = 64'h0;
      s.bytes = ptg_builder::build(t, length, value, rng);
      s.filler = rng.next();
      s.label = $sformatf("report of template kind %0d session %0d clordid %016h", t.kind, session,
                          clordid);
      return s;
    endfunction

    // table accesses during the hold before any banked write waits, none of which waits for it
    task hold_table_accesses(input int index);
      words_t data;
      bit [31:0] words[$];
      bit [1:0] response;
      longint accept;
      int account = account_pool[7];
      repeat (40) @(posedge vif.clk);
      during_hold = 1'b1;
      check_entry(TableAccountExposure, account_pool[2], ExposureWords, data);
      for (int w = 0; w < ExposureWords; w++)
        words.push_back(w % 2 == 0 ? 32'(rng.range(1, 5000)) : 32'h0);
      write_state(TableAccountExposure, account, words, accept);
      check_entry(TableAccountExposure, account, ExposureWords, data);
      for (int active = 0; active < 2; active++) begin
        reg_write(RegTableIndex, 32'(index));
        write(RegTableControl, {19'b0, 5'(TableReportTemplate), 6'b0, 1'(active), 1'b0}, response,
              accept);
        if (response != RespOkay) ptg_log::error("template read during the hold answered SLVERR");
        wait_access(accept, TableAccessLimit);
        for (int w = 0; w < 8; w++) reg_read(RegData0 + 12'(4 * w), data[w]);
      end
      reg_write(RegData0, 32'h1);
      reg_write(RegData0 + 12'h4, 32'(rng.range(100, 90000)));
      reg_write(RegData0 + 12'h8, 32'h0);
      reg_write(RegTableIndex, 32'(num_instruments - 2));
      write(RegTableControl, {19'b0, 5'(TableReferencePrice), 8'h01}, response, accept);
      if (response != RespOkay) ptg_log::error("reference price write during the hold answered SLVERR");
      wait_access(accept, TableAccessLimit);
      during_hold = 1'b0;
    endtask

    // host accesses while a banked write waits on the hold: table commands are refused, while
    // registers, counters, kills and orders on the new bank go on
    task hold_accesses(input bit second_commit);
      longint accept;
      bit [1:0] response;
      repeat (200) @(posedge vif.clk);
      reg_write(RegTableControl, {19'b0, 5'(TableAccountExposure), 8'h00}, RespSlverr);
      reg_write(RegTableControl, {19'b0, 5'(TableAccountExposure), 8'h01}, RespSlverr);
      reg_write(RegTableControl, {19'b0, 5'(TableReportTemplate), 8'h02}, RespSlverr);
      reg_write(RegIrqMask, 32'h0);
      reg_check(RegIrqMask, 32'h0, "IRQ_MASK during the hold");
      reg_write(RegAccountKillIndex, 32'(account_pool[6]));
      kill_write(KILL_SESSION, 40, 1'b1, accept);
      repeat (8) @(posedge vif.clk);
      reg_check(RegSessionKillHigh, 32'h100, "SESSION_KILL_HI during the hold");
      kill_write(KILL_SESSION, 40, 1'b0, accept);
      for (int i = 0; i < 12; i++)
        send(expecting(order_on(2, account_pool[5], instrument_pool[5], ORDER_NEW, 0, 64'(10 + i)),
                       REASON_NONE, "order on the new bank during the hold"));
      while (orders.busy()) @(posedge vif.clk);
      repeat (60) @(posedge vif.clk);
      check_counters();
      reg_write(RegControl, 32'h1);
      check_counters();
      if (second_commit) begin
        write(RegCommit, 32'h1, response, accept);
        if (response != RespOkay) ptg_log::error("second COMMIT during the hold answered SLVERR");
        repeat (40) @(posedge vif.clk);
        reg_write(RegTableControl, {19'b0, 5'(TableSessionConfig), 8'h00}, RespSlverr);
      end
    endtask

    // a gapped fill straddles a commit, and a write to its template lands only once the fill is
    // ready; with a long gap the host goes on with other accesses meanwhile, and a second COMMIT
    // during the hold moves the write to the bank that is the shadow bank when the hold ends
    task test_shadow_hold_report(input int gap, input bit busy_host, input bit second_commit);
      int session = 0;
      int instrument;
      int account;
      int index;
      template_t old_template;
      template_t new_template;
      bit [63:0] key;
      ptg_stimulus report;
      longint commit_accept;
      longint write_accept;
      longint ready;
      longint sched;
      bit [1:0] response;
      bit [31:0] status;
      longint last_held = -1;
      longint first_clear = -1;
      longint idle_read = -1;
      int held_reads = 0;
      int busy_gaps = 0;
      int bank_wrong = 0;
      bit [31:0] data[STAGING_WORDS];
      configure(1'b1, 1'b0);
      instrument = instrument_pool[2];
      account = account_pool[2];
      egress.ready_percent = 100;
      notices.ready_percent = 100;
      audits.ready_percent = 100;
      index = traffic.find_template(TableReportTemplate, traffic.session_layout(session), REPORT_FILL);
      old_template = traffic.template_at(TableReportTemplate, index);
      new_template = old_template;
      new_template.kind = 3'(REPORT_NEW_ACK);

      key = new_clordid(session);
      send(expecting(order_on(session, account, instrument, ORDER_NEW, key, 1000), REASON_NONE,
                     "order for the gapped fill"));
      settle();

      // the new template waits in the staging window
      for (int w = 0; w < 8; w++) reg_write(RegData0 + 12'(4 * w), template_word(new_template, w));
      reg_write(RegTableIndex, 32'(index));

      report = fill_of(session, key, 5, gap);
      plan_report(report, vif.cycle + 30, "gapped fill straddling a commit");
      write(RegCommit, 32'h1, response, commit_accept, 4'hf, report.start_cycle + 4);
      if (response != RespOkay) ptg_log::error("COMMIT answered SLVERR");
      if (busy_host) begin
        hold_table_accesses(index);
        for (int w = 0; w < 8; w++) reg_write(RegData0 + 12'(4 * w), template_word(new_template, w));
        reg_write(RegTableIndex, 32'(index));
      end
      write(RegTableControl, {19'b0, 5'(TableReportTemplate), 8'h01}, response, write_accept, 4'hf,
            commit_accept + ShadowHoldCycles + 2);
      if (response != RespOkay) ptg_log::error("template write after the commit answered SLVERR");
      if (busy_host) hold_accesses(second_commit);

      // SHADOW_HOLD and TABLE_BUSY stay set until the report's ready cycle
      do begin
        bit [1:0] read_response;
        longint read_cycle = vif.cycle;
        read(RegStatus, status, read_response);
        if (status[StatusShadowHold]) begin
          last_held = read_cycle;
          if (read_cycle > commit_accept + ShadowHoldCycles + BankSwitchDelay) held_reads++;
          if (!status[StatusTableBusy]) busy_gaps++;
          if (status[StatusActiveBank] != 1'(model.tables.host_bank(read_cycle, 1'b1))) bank_wrong++;
        end else if (first_clear < 0) begin
          first_clear = read_cycle;
        end
        idle_read = read_cycle;
      end while ((status[StatusShadowHold] || status[StatusTableBusy]) &&
                 vif.cycle - commit_accept < gap + HoldPollLimit);
      settle();
      check_plan();
      ready = model.report_hold.reports.size() > 0 ? model.report_hold.reports[$].ready : -1;
      sched = ready - ReportReady;
      $display("report first beat %0d, gap %0d, commit %0d, template write %0d, r_sched %0d, ready %0d, hold read set last in %0d, clear first in %0d, busy clear in %0d",
               report.c0, gap, commit_accept, write_accept, sched, ready, last_held, first_clear,
               idle_read);
      if (!(report.c0 < commit_accept && commit_accept + BankSwitchDelay < sched))
        ptg_log::error($sformatf("commit in %0d not inside the report from %0d to r_sched %0d",
                                 commit_accept, report.c0, sched));
      if (held_reads == 0)
        ptg_log::error("SHADOW_HOLD never read set after the order-side hold of the commit");
      if (last_held < sched)
        ptg_log::error($sformatf("SHADOW_HOLD last read set in cycle %0d, before r_sched %0d",
                                 last_held, sched));
      if (first_clear < 0 || first_clear > ready + TableAccessLimit)
        ptg_log::error($sformatf("SHADOW_HOLD not clear by cycle %0d", ready + TableAccessLimit));
      if (status[StatusTableBusy] || idle_read > ready + TableAccessLimit + 4)
        ptg_log::error($sformatf("TABLE_BUSY read clear first in cycle %0d, the hold ends in cycle %0d",
                                 idle_read, ready));
      if (busy_gaps != 0)
        ptg_log::error($sformatf("%0d reads with SHADOW_HOLD set and TABLE_BUSY clear while the write waits",
                                 busy_gaps));
      if (bank_wrong != 0)
        ptg_log::error($sformatf("%0d reads of STATUS.ACTIVE_BANK during the hold differ from the model",
                                 bank_wrong));

      // the fill was applied with the old template, and the shadow bank holds the new one
      check_order_state(session, key, account, instrument);
      check_counters();
      table_read(TableReportTemplate, index, 1'b0, data);
      table_read(TableReportTemplate, index, 1'b1, data);

      // after the next commit the same report type extracts as a new ack
      commit_and_settle();
      send_report(expecting(report_with(old_template, session, key, 5), REASON_NONE,
                            "fill type under the new template"));
      settle();
      write_template(TableReportTemplate, index, old_template);
      commit_and_settle();
      write_template(TableReportTemplate, index, old_template);
      send_report(expecting(fill_of(session, key, 5), REASON_NONE, "fill type with the template restored"));
      settle();
      check_order_state(session, key, account, instrument);
      run_summary();
      check_counters();
    endtask

    // a banked entry read back, and the model's entry against the one the test means
    task check_banked(input int table_id, input int index, input bit active, input bit [31:0] meant[$],
                      input string what);
      words_t data;
      image_t mask = ptg_tables::mask(table_id);
      image_t expected;
      table_read(table_id, index, active, data);
      expected = model.tables.host_entry(table_id, index, vif.cycle, active).image;
      for (int w = 0; w < ptg_tables::words(table_id); w++) begin
        if (((data[w] ^ expected[32*w+:32]) & mask[32*w+:32]) != 0)
          ptg_log::error($sformatf("%s: DATA%0d reads %08h, the model gives %08h", what, w, data[w],
                                   expected[32*w+:32]));
        if (((meant[w] ^ expected[32*w+:32]) & mask[32*w+:32]) != 0)
          ptg_log::error($sformatf("%s: the model gives %08h in word %0d, the test means %08h", what,
                                   expected[32*w+:32], w, meant[w]));
      end
    endtask

    task require_held(input string when);
      bit [31:0] status;
      reg_read(RegStatus, status);
      @(posedge vif.clk);
      if (!status[StatusTableBusy] || !status[StatusShadowHold] || !model.held_write_valid)
        ptg_log::error($sformatf("the banked write no longer waits %s (STATUS 0x%08h)", when, status));
    endtask

    // instrument orders whose verdicts tell the old, the staged and the rewritten entry apart
    task quantity_orders(input int session, input int account, input int instrument,
                         input bit [31:0] limit, input reason_e above, input string bank);
      send(expecting(order_on(session, account, instrument, ORDER_NEW, 0, 64'(limit)), REASON_NONE,
                     $sformatf("quantity %0d on instrument %0d, %s", limit, instrument, bank)));
      send(expecting(order_on(session, account, instrument, ORDER_NEW, 0, 64'(limit) + 1), above,
                     $sformatf("quantity %0d on instrument %0d, %s", limit + 1, instrument, bank)));
      settle();
    endtask

    task configure_unstalled();
      configure(1'b1, 1'b0);
      egress.ready_percent = 100;
      notices.ready_percent = 100;
      audits.ready_percent = 100;
    endtask

    // the first STATUS read with TABLE_BUSY clear, or -1, once the hold and the access have ended
    task wait_busy_clear(input longint since, input int limit, output longint busy_clear);
      bit [31:0] status;
      busy_clear = -1;
      do begin
        longint read_cycle = vif.cycle;
        reg_read(RegStatus, status);
        if (!status[StatusTableBusy] && busy_clear < 0) busy_clear = read_cycle;
      end while ((status[StatusShadowHold] || status[StatusTableBusy]) &&
                 vif.cycle - since < limit);
    endtask

    // TABLE_BUSY must read clear within the access limit after the hold that ends in hold_end
    function void check_busy_clear(longint busy_clear, longint hold_end);
      if (hold_end < 0 || busy_clear < 0 || busy_clear > hold_end + TableAccessLimit + 4)
        ptg_log::error($sformatf("TABLE_BUSY read clear first in cycle %0d, the hold ends in cycle %0d",
                                 busy_clear, hold_end));
    endfunction

    task commit_during_hold(output longint accept);
      bit [1:0] response;
      write(RegCommit, 32'h1, response, accept);
      if (response != RespOkay) ptg_log::error("second COMMIT during the hold answered SLVERR");
      require_held("after the second COMMIT");
    endtask

    // a banked write held by a gapped report, or with no gap by the order-side hold alone, keeps
    // the entry staged when its command was accepted, while the staging window and TABLE_INDEX
    // are rewritten and every other table command is refused; with a second COMMIT during the
    // hold it lands in the other bank
    task test_held_write_staging(input int gap, input bit second_commit);
      int session = 0;
      int order_session = 3;
      int account;
      int instrument;
      int other;
      int fill_account;
      bit [31:0] limit;
      bit [31:0] old_words[$];
      bit [31:0] other_words[$];
      bit [31:0] staged[$];
      bit [31:0] rewritten[$];
      bit [31:0] data;
      bit [63:0] key;
      ptg_stimulus report;
      longint commit_accept;
      longint last_commit;
      longint write_accept;
      longint start = 0;
      longint hold_end;
      longint busy_clear;
      bit [1:0] response;
      words_t entry;
      configure_unstalled();
      fill_account = account_pool[2];
      account = account_pool[4];
      instrument = instrument_pool[5];
      other = instrument_pool[6];
      limit = 32'(rng.range(100, 900));
      for (int w = 0; w < 2; w++) begin
        old_words.push_back(model.tables.host_entry(TableInstrumentConfig, instrument, vif.cycle,
                                                    1'b1).image[32*w+:32]);
        other_words.push_back(model.tables.host_entry(TableInstrumentConfig, other, vif.cycle,
                                                      1'b1).image[32*w+:32]);
      end
      staged = '{old_words[0], limit};
      rewritten = '{instrument_word0(1'b0, 1'b1, rng.range(1, 9999)), limit * 8};

      key = new_clordid(session);
      if (gap > 0) begin
        send(expecting(order_on(session, fill_account, instrument_pool[2], ORDER_NEW, key, 1000),
                       REASON_NONE, "order for the gapped fill"));
        settle();
      end

      // stage the entry, then COMMIT, inside the fill when there is one, and write at once
      reg_write(RegData0, staged[0]);
      reg_write(RegData0 + 12'h4, staged[1]);
      reg_write(RegTableIndex, 32'(instrument));
      if (gap > 0) begin
        report = fill_of(session, key, 5, gap);
        plan_report(report, vif.cycle + 30, "gapped fill straddling a commit");
        start = report.start_cycle + 4;
      end
      write(RegCommit, 32'h1, response, commit_accept, 4'hf, start);
      if (response != RespOkay) ptg_log::error("COMMIT answered SLVERR");
      last_commit = commit_accept;
      write(RegTableControl, {19'b0, 5'(TableInstrumentConfig), 8'h01}, response, write_accept);
      if (response != RespOkay) ptg_log::error("instrument write in the hold answered SLVERR");

      // rewrite the staging window and the index while the write waits. Without a report the
      // second COMMIT goes between the DATA writes, to meet the 24 cycles of the order-side hold.
      reg_write(RegData0, rewritten[0]);
      reg_write(RegData0 + 12'h4, rewritten[1]);
      if (second_commit && gap == 0) commit_during_hold(last_commit);
      reg_write(RegData0 + 12'h8, 32'(rng.next()));
      reg_write(RegTableIndex, 32'(other));
      require_held("after the staging window and the index were rewritten");

      // every other table command is refused and leaves the window alone
      if (gap > 0) begin
        reg_write(RegTableIndex, 32'(instrument));
        for (int active = 0; active < 2; active++)
          reg_write(RegTableControl, {19'b0, 5'(TableInstrumentConfig), 6'b0, 1'(active), 1'b0},
                    RespSlverr);
        reg_write(RegTableIndex, 32'(account));
        reg_write(RegTableControl, {19'b0, 5'(TableAccountExposure), 8'h01}, RespSlverr);
        reg_write(RegTableControl, {19'b0, 5'(TableAccountExposure), 8'h00}, RespSlverr);
        reg_write(RegTableControl, {19'b0, 5'(TableOrderStore), 8'h00}, RespSlverr);
        reg_write(RegTableIndex, 32'(other));
        reg_write(RegTableControl, {19'b0, 5'(TableInstrumentConfig), 8'h01}, RespSlverr);
        reg_write(RegTableControl, {19'b0, 5'(TableReferencePrice), 8'h01}, RespSlverr);
        for (int w = 0; w < 2; w++) begin
          reg_read(RegData0 + 12'(4 * w), data);
          if (data != rewritten[w])
            ptg_log::error($sformatf("DATA%0d reads %08h during the hold, %08h was written", w,
                                     data, rewritten[w]));
        end
        require_held("after the refused table commands");
        if (second_commit) commit_during_hold(last_commit);
      end

      // the hold ends, and TABLE_BUSY clears within the access limit
      wait_busy_clear(commit_accept, gap + HoldPollLimit, busy_clear);
      settle();
      check_plan();
      hold_end = last_commit + ShadowHoldCycles;
      if (gap > 0)
        hold_end = model.report_hold.reports.size() > 0 ? model.report_hold.reports[$].ready : -1;
      $display("gap %0d, commit %0d, write %0d, last commit %0d, hold end %0d, TABLE_BUSY read clear in %0d",
               gap, commit_accept, write_accept, last_commit, hold_end, busy_clear);
      check_busy_clear(busy_clear, hold_end);

      // the staged entry waits in the shadow bank, the active bank keeps the old one
      check_banked(TableInstrumentConfig, instrument, 1'b0, staged, "held entry in the shadow bank");
      if (model.held_write_valid) ptg_log::error("the model still holds the banked write");
      check_banked(TableInstrumentConfig, instrument, 1'b1, old_words, "entry in the active bank");
      for (int active = 0; active < 2; active++)
        check_banked(TableInstrumentConfig, other, 1'(active), other_words, "entry of the refused write");
      quantity_orders(order_session, account, instrument, limit, REASON_NONE, "old entry active");

      // the next COMMIT makes it active
      commit_and_settle();
      check_banked(TableInstrumentConfig, instrument, 1'b1, staged, "held entry after the next COMMIT");
      quantity_orders(order_session, account, instrument, limit, REASON_MAX_QUANTITY, "held entry active");
      send(expecting(order_on(order_session, account, other, ORDER_NEW, 0, 64'(limit) + 1), REASON_NONE,
                     "order on the instrument of the refused write"));
      settle();
      table_read(TableReferencePrice, other, 1'b0, entry);
      check_entry(TableAccountExposure, account, ExposureWords, entry);
      if (gap > 0) check_order_state(session, key, fill_account, instrument_pool[2]);
      check_counters();
    endtask

    function bit [63:0] instrument_in_bank(int instrument, int bank);
      return model.tables.find(TableInstrumentConfig, bank, instrument, LongintMax).image[63:0];
    endfunction

    task check_both_banks(input int instrument, input bit [63:0] entry[2], input string what);
      int active = model.tables.host_bank(vif.cycle, 1'b1);
      for (int bank = 0; bank < 2; bank++)
        check_banked(TableInstrumentConfig, instrument, 1'(bank == active),
                     '{entry[bank][31:0], entry[bank][63:32]}, $sformatf("%s, bank %0d", what, bank));
    endtask

    // a COMMIT in cycle w, a second one in w + second when that is not zero, and a STATUS read
    // in w + offset, each placed in its own cycle
    task status_after_commits(input int second, input int offset);
      ptg_host_request commits[$];
      ptg_host_request request = new();
      int planned[$];
      longint start;
      bit expected;
      bit rule = 1'b0;
      wait_idle_status(vif.cycle, TableAccessLimit + ShadowHoldCycles);
      start = vif.cycle + 4;
      planned.push_back(0);
      if (second > 0) planned.push_back(second);
      foreach (planned[i]) begin
        ptg_host_request write_request = new();
        write_request.write = 1'b1;
        write_request.address = RegCommit;
        write_request.data = 32'h1;
        write_request.strobe = 4'hf;
        write_request.start_cycle = start + planned[i];
        host.writes.push_back(write_request);
        commits.push_back(write_request);
      end
      request.address = RegStatus;
      request.start_cycle = start + offset;
      host.reads.push_back(request);
      while (!request.done || !commits[$].done) @(posedge vif.clk);
      repeat (2) @(posedge vif.clk);

      foreach (commits[i]) begin
        if (commits[i].response != RespOkay)
          ptg_log::error($sformatf("COMMIT in w + %0d answered %0d", planned[i], commits[i].response));
        if (commits[i].accept != start + planned[i])
          ptg_log::error($sformatf("COMMIT accepted in cycle %0d, planned for %0d", commits[i].accept,
                                   start + planned[i]));
        if (request.accept > commits[i].accept &&
            request.accept - commits[i].accept <= ShadowHoldCycles)
          rule = 1'b1;
      end
      if (request.accept != start + offset)
        ptg_log::error($sformatf("STATUS read accepted in cycle %0d, w + %0d is %0d", request.accept,
                                 offset, start + offset));
      expected = model.write_held(request.accept);
      $display("COMMIT %0d, second COMMIT %0s, STATUS read %0d reads 0x%08h", commits[0].accept,
               second > 0 ? $sformatf("%0d", commits[$].accept) : "none", request.accept,
               request.data);
      if (expected != rule)
        ptg_log::error($sformatf("the model gives SHADOW_HOLD %0d in w + %0d with a second COMMIT in w + %0d",
                                 expected, offset, second));
      if (request.data[StatusShadowHold] != expected)
        ptg_log::error($sformatf("STATUS read in w + %0d shows SHADOW_HOLD %0d, the model gives %0d (second COMMIT in w + %0d)",
                                 offset, request.data[StatusShadowHold], expected, second));
    endtask

    // SHADOW_HOLD read in every cycle of the order-side hold of one COMMIT and around its end, and
    // around a second COMMIT written early in the hold, in its last cycle and just after it
    task test_shadow_hold_status();
      int seconds[4] = '{2, 12, ShadowHoldCycles, ShadowHoldCycles + 1};
      int around[6] = '{-1, 0, 1, ShadowHoldCycles - 1, ShadowHoldCycles, ShadowHoldCycles + 1};
      configure_unstalled();
      for (int offset = 0; offset <= ShadowHoldCycles + BankSwitchDelay + 1; offset++)
        status_after_commits(0, offset);
      foreach (seconds[i])
        foreach (around[j]) status_after_commits(seconds[i], seconds[i] + around[j]);
      check_counters();
    endtask

    function bit same_instrument_entry(words_t data, bit [63:0] entry);
      image_t mask = ptg_tables::mask(TableInstrumentConfig);
      return ((data[0] ^ entry[31:0]) & mask[31:0]) == 0 &&
          ((data[1] ^ entry[63:32]) & mask[63:32]) == 0;
    endfunction

    // COMMIT in cycle w, a banked write held by its order-side hold alone, and a second COMMIT in
    // w + commit_offset. The write is released in h = w + 25. A second COMMIT before h holds it
    // again and it lands in the shadow bank after that flip, while one in h or later finds it in
    // the bank that this COMMIT makes active. An order starting at the flip reads the entry from
    // that bank, also while the write is still busy.
    task commit_after_hold(input int session, input int account, input int instrument,
                           input int commit_offset, input bit [31:0] limit, output bit early);
      bit [63:0] entry[2];
      bit [63:0] staged;
      bit holds[2];
      bit keeps[2];
      words_t data;
      longint commit_accept;
      longint write_accept;
      longint second_accept;
      longint release_cycle;
      longint busy_clear;
      int first_bank;
      int landed_bank;
      int active;
      ptg_stimulus flip_order;
      bit [1:0] response;
      for (int bank = 0; bank < 2; bank++) entry[bank] = instrument_in_bank(instrument, bank);
      staged = {limit, entry[model.tables.host_bank(vif.cycle, 1'b1)][31:0]};
      if (staged == entry[0] || staged == entry[1])
        ptg_log::error($sformatf("limit %0d of instrument %0d is already in a bank", limit,
                                 instrument));

      reg_write(RegData0, staged[31:0]);
      reg_write(RegData0 + 12'h4, staged[63:32]);
      reg_write(RegTableIndex, 32'(instrument));
      commit(commit_accept);
      write(RegTableControl, {19'b0, 5'(TableInstrumentConfig), 8'h01}, response, write_accept);
      if (response != RespOkay) ptg_log::error("instrument write after the COMMIT answered SLVERR");
      repeat (2) @(posedge vif.clk);
      if (!model.held_write_valid)
        ptg_log::error($sformatf("the model does not hold the write in w + %0d",
                                 write_accept - commit_accept));
      first_bank = model.tables.host_bank(vif.cycle, 1'b0);
      early = commit_offset > ShadowHoldCycles;
      flip_order = expecting(order_on(session, account, instrument, ORDER_NEW, 0, 64'(limit) + 1),
                             early ? REASON_MAX_QUANTITY : REASON_NONE,
                             $sformatf("quantity %0d at the flip of a COMMIT in w + %0d", limit + 1,
                                       commit_offset));
      flip_order.start_cycle = commit_accept + commit_offset + BankSwitchDelay;
      orders.queue.push_back(flip_order);
      write(RegCommit, 32'h1, response, second_accept, 4'hf, commit_accept + commit_offset);
      if (response != RespOkay) ptg_log::error("second COMMIT answered SLVERR");
      if (second_accept != commit_accept + commit_offset)
        ptg_log::error($sformatf("second COMMIT accepted in cycle %0d, w + %0d is %0d",
                                 second_accept, commit_offset, commit_accept + commit_offset));

      // the outcome by the release rule alone
      release_cycle = commit_accept + ShadowHoldCycles + 1;
      early = second_accept >= release_cycle;
      if (!early) release_cycle = second_accept + ShadowHoldCycles + 1;
      landed_bank = early ? first_bank : 1 - first_bank;

      wait_busy_clear(commit_accept, HoldPollLimit, busy_clear);
      settle();
      $display("COMMIT %0d, write %0d, second COMMIT %0d, release %0d, TABLE_BUSY read clear in %0d, order at the flip %0d",
               commit_accept, write_accept, second_accept, release_cycle, busy_clear, flip_order.c0);
      check_busy_clear(busy_clear, release_cycle);
      if (flip_order.c0 != second_accept + BankSwitchDelay)
        ptg_log::error($sformatf("COMMIT in w + %0d: the order planned for the flip in cycle %0d started in %0d",
                                 commit_offset, second_accept + BankSwitchDelay, flip_order.c0));
      if (model.held_write_valid || model.held_write_landed != release_cycle)
        ptg_log::error($sformatf("COMMIT in w + %0d: the model releases the write in cycle %0d, the rule gives %0d",
                                 commit_offset, model.held_write_landed, release_cycle));

      // the entry is in the predicted bank, and the other keeps its old one
      active = model.tables.host_bank(vif.cycle, 1'b1);
      for (int bank = 0; bank < 2; bank++) begin
        table_read(TableInstrumentConfig, instrument, 1'(bank == active), data);
        holds[bank] = same_instrument_entry(data, staged);
        keeps[bank] = same_instrument_entry(data, entry[bank]);
        $display("bank %0d reads %08h %08h", bank, data[0], data[1]);
      end
      if (!holds[landed_bank] || !keeps[1 - landed_bank])
        ptg_log::error($sformatf("COMMIT in w + %0d: the write belongs in bank %0d, the entry reads in bank 0 %0d and bank 1 %0d, the old entry in bank 0 %0d and bank 1 %0d",
                                 commit_offset, landed_bank, holds[0], holds[1], keeps[0], keeps[1]));
      $display("COMMIT in w + %0d: the write %s the flip, in bank %0d", commit_offset,
               early ? string'("precedes") : string'("follows"), landed_bank);
      entry[landed_bank] = staged;
      check_both_banks(instrument, entry, $sformatf("COMMIT in w + %0d", commit_offset));
    endtask

    // second COMMITs in the last cycle of the order-side hold, in the release cycle and after
    // it while the write may still be busy, with the verdicts of each entry once its bank is
    // active
    task test_held_write_commit_race();
      int session = 3;
      int account;
      int offsets[5] = '{ShadowHoldCycles, ShadowHoldCycles + 1, ShadowHoldCycles + 2,
                         ShadowHoldCycles + 5, ShadowHoldCycles + 16};
      int instruments[5];
      bit [31:0] limits[5];
      bit early[5];
      int outcomes[2] = '{0, 0};
      configure_unstalled();
      account = account_pool[4];
      foreach (instruments[i]) begin
        instruments[i] = instrument_pool[5 + i];
        limits[i] = 32'(rng.range(100, 900));
      end

      foreach (offsets[i]) begin
        commit_after_hold(session, account, instruments[i], offsets[i], limits[i], early[i]);
        outcomes[early[i]]++;
        if (early[i])
          quantity_orders(session, account, instruments[i], limits[i], REASON_MAX_QUANTITY,
                          "entry active with the second COMMIT");
      end
      $display("writes released before the second COMMIT %0d, held by it %0d", outcomes[1],
               outcomes[0]);

      // the entries that the second COMMIT held are active after one more COMMIT
      commit_and_settle();
      foreach (offsets[i])
        if (!early[i])
          quantity_orders(session, account, instruments[i], limits[i], REASON_MAX_QUANTITY,
                          "entry active after one more COMMIT");
      check_counters();
    endtask

    // PARITY_INJECT armed for the table of a banked write in w + arm_offset, after the COMMIT in
    // w and the write held by its order-side hold. The write is released in h = w + 25 and takes
    // the injection only when ARM is set in h. With rewrite at 0 or 1 a second PARITY_INJECT
    // write in h sets ARM to that value, which stays whatever the held write took.
    task inject_during_hold(input int instrument, input int arm_offset, input int rewrite,
                            input bit [31:0] limit);
      bit [31:0] staged[$];
      bit [31:0] inject;
      bit [31:0] status;
      longint commit_accept;
      longint write_accept;
      longint arm_accept;
      longint rewrite_accept;
      longint release_cycle;
      longint busy_clear;
      bit taken;
      bit armed_after;
      bit [1:0] response;
      staged = '{instrument_in_bank(instrument, model.tables.host_bank(vif.cycle, 1'b1))[31:0],
                 limit};
      reg_write(RegData0, staged[0]);
      reg_write(RegData0 + 12'h4, staged[1]);
      reg_write(RegTableIndex, 32'(instrument));
      commit(commit_accept);
      write(RegTableControl, {19'b0, 5'(TableInstrumentConfig), 8'h01}, response, write_accept);
      if (response != RespOkay) ptg_log::error("instrument write after the COMMIT answered SLVERR");
      release_cycle = commit_accept + ShadowHoldCycles + 1;
      if (write_accept >= release_cycle - 1)
        ptg_log::error($sformatf("instrument write in cycle %0d does not wait for the hold that ends in %0d",
                                 write_accept, release_cycle));
      write(RegParityInject, {23'b0, 1'b1, 3'b0, 5'(TableInstrumentConfig)}, response, arm_accept,
            4'hf, commit_accept + arm_offset);
      if (response != RespOkay) ptg_log::error("PARITY_INJECT write answered SLVERR");
      if (arm_accept <= write_accept ||
          (arm_offset > 0 && arm_accept != commit_accept + arm_offset))
        ptg_log::error($sformatf("PARITY_INJECT armed in cycle %0d, planned for w + %0d after the write in %0d",
                                 arm_accept, arm_offset, write_accept));
      if (arm_offset < ShadowHoldCycles) require_held("after PARITY_INJECT was armed");
      if (rewrite >= 0) begin
        write(RegParityInject, {23'b0, 1'(rewrite), 3'b0, 5'(TableInstrumentConfig)}, response,
              rewrite_accept, 4'hf, release_cycle);
        if (response != RespOkay) ptg_log::error("second PARITY_INJECT write answered SLVERR");
        if (rewrite_accept != release_cycle)
          ptg_log::error($sformatf("second PARITY_INJECT write accepted in cycle %0d, the release is in %0d",
                                   rewrite_accept, release_cycle));
      end

      // the outcome by the release rule alone
      taken = arm_accept < release_cycle;
      armed_after = rewrite >= 0 ? rewrite[0] : !taken;

      wait_busy_clear(commit_accept, HoldPollLimit, busy_clear);
      check_busy_clear(busy_clear, release_cycle);
      reg_read(RegParityInject, inject);
      $display("COMMIT %0d, write %0d, armed %0d, release %0d, TABLE_BUSY read clear in %0d, PARITY_INJECT reads 0x%08h",
               commit_accept, write_accept, arm_accept, release_cycle, busy_clear, inject);
      if (inject[4:0] != 5'(TableInstrumentConfig))
        ptg_log::error($sformatf("PARITY_INJECT reads 0x%08h, table %0d was written", inject,
                                 TableInstrumentConfig));
      if (inject[8] != armed_after)
        ptg_log::error($sformatf("ARM armed in w + %0d reads %0d after the release in w + %0d, the rule gives %0d",
                                 arm_offset, inject[8], release_cycle - commit_accept, armed_after));
      if (model.held_write_valid || model.held_write_landed != release_cycle ||
          model.inject_armed != armed_after ||
          model.tables.host_entry(TableInstrumentConfig, instrument, vif.cycle, 1'b0).bad != taken)
        ptg_log::error($sformatf("ARM in w + %0d: the model releases the write in cycle %0d with injection %0d and ARM %0d, the rule gives %0d, %0d and %0d",
                                 arm_offset, model.held_write_landed,
                                 model.tables.host_entry(TableInstrumentConfig, instrument,
                                                         vif.cycle, 1'b0).bad,
                                 model.inject_armed, release_cycle, taken, armed_after));

      // the entry lands with inverted parity or not, and the next write takes any ARM left
      check_banked(TableInstrumentConfig, instrument, 1'b0, staged, "entry written in the hold");
      reg_read(RegStatus, status);
      if (status[StatusTableParity] != taken)
        ptg_log::error($sformatf("the held write should %s the injection, and TABLE_PARITY reads %0d",
                                 taken ? string'("take") : string'("leave"), status[StatusTableParity]));
      if (armed_after) begin
        table_write(TableInstrumentConfig, instrument, staged);
        reg_read(RegParityInject, inject);
        if (inject[8]) ptg_log::error("ARM still set after the write that follows the held one");
        check_banked(TableInstrumentConfig, instrument, 1'b0, staged, "entry written after the hold");
        reg_read(RegStatus, status);
        if (!status[StatusTableParity])
          ptg_log::error("the write after the hold stores good parity with ARM set");
      end
      table_write(TableInstrumentConfig, instrument, staged);
      check_banked(TableInstrumentConfig, instrument, 1'b0, staged, "entry rewritten");
      reg_read(RegStatus, status);
      if (status[StatusTableParity])
        ptg_log::error("the entry keeps inverted parity after a write without an injection");
      $display("ARM in w + %0d%s: %s by the held write", arm_offset,
               rewrite >= 0 ? $sformatf(", PARITY_INJECT ARM %0d in the release cycle", rewrite) : "",
               taken ? string'("taken") : string'("left"));
    endtask

    // injections armed just after a held write, in the last cycle of its hold and in its release
    // cycle, and ARM written again in the release cycle after an early one
    task test_held_write_inject();
      int offsets[5] = '{0, ShadowHoldCycles, ShadowHoldCycles + 1, 0, 0};
      int rewrites[5] = '{-1, -1, -1, 1, 0};
      configure_unstalled();
      foreach (offsets[i])
        inject_during_hold(instrument_pool[5 + i], offsets[i], rewrites[i], 32'(rng.range(100, 900)));
      check_counters();
    endtask

    // COMMIT in cycle w and a banked write of a new entry in w + write_offset. A held write gets
    // its staging window and TABLE_INDEX rewritten, and a second COMMIT in w + commit_offset when
    // that is not zero.
    task write_at_hold_edge(input int instrument, input int other, input int write_offset,
                            input int commit_offset, input bit [31:0] limit);
      bit [63:0] entry[2];
      bit [63:0] other_entry[2];
      bit [31:0] staged[$];
      longint commit_accept;
      longint write_accept;
      longint last_commit;
      longint hold_end;
      longint busy_clear;
      bit held;
      bit [1:0] response;
      for (int bank = 0; bank < 2; bank++) begin
        entry[bank] = instrument_in_bank(instrument, bank);
        other_entry[bank] = instrument_in_bank(other, bank);
      end
      staged = '{entry[model.tables.host_bank(vif.cycle, 1'b1)][31:0], limit};

      reg_write(RegData0, staged[0]);
      reg_write(RegData0 + 12'h4, staged[1]);
      reg_write(RegTableIndex, 32'(instrument));
      commit(commit_accept);
      last_commit = commit_accept;
      write(RegTableControl, {19'b0, 5'(TableInstrumentConfig), 8'h01}, response, write_accept,
            4'hf, commit_accept + write_offset);
      if (response != RespOkay) ptg_log::error("instrument write after the COMMIT answered SLVERR");
      @(posedge vif.clk);
      held = model.held_write_valid;
      if (commit_offset == 0 && write_accept != commit_accept + write_offset)
        ptg_log::error($sformatf("instrument write accepted in cycle %0d, w + %0d is %0d",
                                 write_accept, write_offset, commit_accept + write_offset));
      if (held != (write_accept - commit_accept <= ShadowHoldCycles))
        ptg_log::error($sformatf("the model %s the write in w + %0d", held ? "holds" : "does not hold",
                                 write_accept - commit_accept));

      if (held) begin
        reg_write(RegData0, instrument_word0(1'b0, 1'b1, rng.range(1, 9999)));
        reg_write(RegData0 + 12'h4, limit * 8);
        reg_write(RegTableIndex, 32'(other));
      end
      if (commit_offset > 0) begin
        write(RegCommit, 32'h1, response, last_commit, 4'hf, commit_accept + commit_offset);
        if (last_commit != commit_accept + commit_offset)
          ptg_log::error($sformatf("second COMMIT accepted in cycle %0d, w + %0d is %0d", last_commit,
                                   commit_offset, commit_accept + commit_offset));
        require_held("after the second COMMIT");
      end

      wait_busy_clear(write_accept, HoldPollLimit, busy_clear);
      hold_end = last_commit + ShadowHoldCycles > write_accept ? last_commit + ShadowHoldCycles :
          write_accept;
      $display("COMMIT %0d, write %0d, last COMMIT %0d, TABLE_BUSY read clear in %0d",
               commit_accept, write_accept, last_commit, busy_clear);
      check_busy_clear(busy_clear, hold_end);

      // the entry lands in the shadow bank of the last COMMIT
      entry[model.tables.host_bank(vif.cycle, 1'b0)] = {staged[1], staged[0]};
      check_both_banks(instrument, entry, $sformatf("write in w + %0d", write_offset));
      check_both_banks(other, other_entry, "entry at the rewritten index");
    endtask

    // banked writes in the last cycle of the order-side hold and in the first after it, and a
    // second COMMIT in the last cycle while a write waits
    task test_held_write_hold_edge();
      int session = 3;
      int account;
      int instruments[3];
      int other;
      bit [31:0] limits[3];
      configure_unstalled();
      account = account_pool[4];
      other = instrument_pool[8];
      foreach (instruments[i]) begin
        instruments[i] = instrument_pool[5 + i];
        limits[i] = 32'(rng.range(100, 900));
      end

      status_after_commits(0, ShadowHoldCycles);
      status_after_commits(0, ShadowHoldCycles + 1);
      write_at_hold_edge(instruments[0], other, ShadowHoldCycles, 0, limits[0]);
      write_at_hold_edge(instruments[1], other, ShadowHoldCycles + 1, 0, limits[1]);
      write_at_hold_edge(instruments[2], other, 1, ShadowHoldCycles, limits[2]);

      // the last two entries share a bank, and the first is in the other one
      commit_and_settle();
      for (int i = 1; i < 3; i++)
        quantity_orders(session, account, instruments[i], limits[i], REASON_MAX_QUANTITY, "new entry active");
      commit_and_settle();
      quantity_orders(session, account, instruments[0], limits[0], REASON_MAX_QUANTITY, "new entry active");
      check_counters();
    endtask

    virtual task run_state(input string name, output bit found);
      found = 1'b1;
      case (name)
        "throttle_random": test_throttle_random(2500);
        "throttle_buckets": test_throttle_buckets();
        "ratio_window": test_ratio_window();
        "ratio_saturation": test_ratio_saturation();
        "shadow_hold_report": test_shadow_hold_report(60, 1'b0, 1'b0);
        "throttle_off": test_throttle_off(1500);
        "ratio_commit_order": test_ratio_commit_order();
        "throttle_reset": test_throttle_reset();
        "throttle_tables": test_throttle_tables();
        "report_hold_commit": test_shadow_hold_report(3000 + rng.below(3000), 1'b1, 1'b0);
        "report_hold_two_commits": test_shadow_hold_report(3000 + rng.below(3000), 1'b1, 1'b1);
        "held_write_staging": test_held_write_staging(2000 + rng.below(1000), 1'b0);
        "held_write_staging_two_commits": test_held_write_staging(2000 + rng.below(1000), 1'b1);
        "held_write_order_hold": test_held_write_staging(0, 1'b1);
        "held_write_hold_edge": test_held_write_hold_edge();
        "shadow_hold_status": test_shadow_hold_status();
        "held_write_commit_race": test_held_write_commit_race();
        "held_write_inject": test_held_write_inject();
        default: super.run_state(name, found);
      endcase
    endtask
  endclass

endpackage
