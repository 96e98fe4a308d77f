module tb_ptg_book
  import ptg_pkg::*;
  import ptg_book_tb_pkg::*;
#(
    parameter int NUM_ACCOUNTS     = DEFAULT_ACCOUNTS,
    parameter int NUM_INSTRUMENTS  = DEFAULT_INSTRUMENTS,
    parameter int NUM_ORDERS       = DEFAULT_ORDERS,
    parameter int NUM_BOOK_BUCKETS = DEFAULT_BOOK_BUCKETS
);

  localparam int unsigned DefaultSeed = 32'd31_337;
  localparam int DefaultMessages = 20_000;
  localparam int FailPrintLimit = 10;
  localparam longint unsigned InitLimit = 2 * 65_536;
  localparam longint unsigned HostLimit = 50;
  localparam longint unsigned PrefetchDeadline = 16;
  localparam longint unsigned ReportKeyOffset = 7;
  localparam longint unsigned ReportPriceOffset = 12;
  localparam longint unsigned ReportReady = 64'(T_R);
  localparam longint unsigned HostReady = 64'(T_H);
  localparam longint unsigned CommitDelayLimit = 8;
  localparam longint unsigned RaceWindow = 32;
  localparam int QuietCycles = 80;
  localparam longint unsigned KeyOffset = 64'(C_KEYS);
  localparam longint unsigned PriceOffset = 64'(C_PRICE);
  localparam longint unsigned CommitOffset = 64'(C_COMMIT);
  localparam longint unsigned Spacing = 64'(COMMIT_SPACING);
  localparam int WayEntries = 2 * NUM_BOOK_BUCKETS * BOOK_WAYS;
  localparam int NumSessionsUsed = 4;
  localparam int NumAccountsUsed = 6;
  localparam int NumInstrumentsUsed = 6;
  localparam int HotKeysPerGroup = 16;
  localparam int SampleReads = 2000;
  localparam int AimedReplacePercent = 25;
  localparam int AimedInsertPercent = 3;
  localparam int HotInsertPercent = 30;
  localparam int EndedKeyPercent = 4;

  logic clk;
  logic rst_n;

  ptg_record_if order_record ();
  ptg_check_if check ();
  ptg_record_if report_record ();
  ptg_commit_if commit ();
  ptg_book_if book_out ();
  ptg_prefetch_if prefetch ();
  ptg_list_if list ();
  ptg_result_if result ();
  ptg_table_if table_access ();
  ptg_parity_if free_parity ();
  ptg_ctrl_if ctrl ();
  ptg_walk_order_if walk ();

  // no walker here
  assign walk.read = 1'b0;
  assign walk.slot = '0;

  ptg_book #(
      .NUM_ACCOUNTS    (NUM_ACCOUNTS),
      .NUM_INSTRUMENTS (NUM_INSTRUMENTS),
      .NUM_ORDERS      (NUM_ORDERS),
      .NUM_BOOK_BUCKETS(NUM_BOOK_BUCKETS)
  ) u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .order_record (order_record),
      .check        (check),
      .report_record(report_record),
      .commit       (commit),
      .book_out     (book_out),
      .prefetch     (prefetch),
      .list         (list),
      .result       (result),
      .table_access (table_access),
      .free_parity  (free_parity),
      .ctrl         (ctrl),
      .walk         (walk)
  );

  initial clk = 1'b0;
  always #1.28 clk = ~clk;

  // run state
  longint unsigned cycle;
  int failed;
  int seed;
  int message_target;
  bit full_size;
  bit traffic_on;

  book_model_c model;
  key_solver_c solver;

  message_c messages[$];
  report_c reports[$];
  report_c prefetch_wait[$];
  outcome_c operations[$];
  int message_count;
  int report_count;
  int host_commit_count;
  longint unsigned next_start;
  longint unsigned next_sched;
  longint unsigned last_start;
  longint unsigned last_sched;
  longint unsigned next_host_commit;
  longint unsigned last_order_commit;
  longint unsigned last_served_commit;
  longint unsigned last_commit;

  // reports and host state writes waiting for their commit, in ready order
  typedef struct {
    longint unsigned ready;
    bit              host;
    table_e          host_table;
    report_c         report;
  } pending_t;
  pending_t ready_queue[$];

  // key pool with the race bookkeeping
  key_t pool[$];
  longint unsigned pool_changed[$];
  longint unsigned pool_blocked[$];
  int hot_keys;
  logic [SESSION_WIDTH-1:0] sessions[NumSessionsUsed];
  logic [ACCOUNT_ID_WIDTH-1:0] accounts[NumAccountsUsed];
  logic [INSTRUMENT_ID_WIDTH-1:0] instruments[NumInstrumentsUsed];

  // inserts and replaces of the last few messages
  typedef struct {
    int              key_index;
    longint unsigned start;
    bit              replace;
  } change_t;
  change_t recent_changes[$];

  // traffic phases and parity targets
  typedef enum int {
    PhaseMixed,
    PhaseFill,
    PhaseDrain
  } phase_e;
  phase_e phase;
  int parity_keys[$];

  // stimulus and outcome bins
  int events[string];

  function automatic bit chance(int percent);
    return $urandom_range(99, 0) < percent;
  endfunction

  // printing is limited per check, so that one frequent fault does not hide the others
  int printed[string];

  function automatic void fail_message(string text, string category = "other");
    // the text without its numbers
    for (int position = 0; position < text.len() && position < 120; position++)
    if (text[position] < "0" || text[position] > "9")
      category = {category, text.substr(position, position)};
    failed++;
    if (!printed.exists(category)) printed[category] = 0;
    if (printed[category]++ < FailPrintLimit) $display("FAIL cycle %0d: %s", cycle, text);
  endfunction

  function automatic void note(string name);
    if (events.exists(name)) events[name]++;
    else events[name] = 1;
  endfunction

  // key pool

  function automatic void add_key(key_t key);
    foreach (pool[index]) if (pool[index] == key) return;
    pool.push_back(key);
    pool_changed.push_back(0);
    pool_blocked.push_back(0);
  endfunction

  function automatic void build_pool();
    int left[2];
    int right[2];
    int cold_keys;
    for (int index = 0; index < NumSessionsUsed; index++)
    sessions[index] = 6'($urandom_range(63, 0));
    for (int index = 0; index < NumAccountsUsed; index++)
    accounts[index] = 16'($urandom_range(NUM_ACCOUNTS - 1, 0));
    for (int index = 0; index < NumInstrumentsUsed; index++)
    instruments[index] = 16'($urandom_range(NUM_INSTRUMENTS - 1, 0));

    // three groups on two left and two right buckets, more keys than the buckets hold
    left[0]  = $urandom_range(NUM_BOOK_BUCKETS - 1, 0);
    left[1]  = (left[0] + 1) % NUM_BOOK_BUCKETS;
    right[0] = $urandom_range(NUM_BOOK_BUCKETS - 1, 0);
    right[1] = (right[0] + 3) % NUM_BOOK_BUCKETS;
    for (int group = 0; group < 3; group++) begin
      for (int count = 0; count < HotKeysPerGroup; count++) begin
        logic [SESSION_WIDTH-1:0] session = sessions[$urandom_range(NumSessionsUsed-1, 0)];
        logic [CLORDID_WIDTH-1:0] clordid;
        key_t key;
        clordid =
            solver.place(model, session, {$urandom, $urandom}, left[group==2], right[group==1]);
        key = make_key(session, clordid);
        if (model.bucket_of(key, 0) != left[group==2] || model.bucket_of(key, 1) != right[group==1])
          fail_message($sformatf(
                       "key solver missed buckets %0d %0d", left[group==2], right[group==1]));
        add_key(key);
      end
    end
    hot_keys  = pool.size();

    cold_keys = full_size ? 600 : 2 * NUM_ORDERS;
    for (int count = 0; count < cold_keys; count++) begin
      logic [SESSION_WIDTH-1:0] session = sessions[$urandom_range(NumSessionsUsed-1, 0)];
      logic [CLORDID_WIDTH-1:0] clordid = chance(
          50
      ) ? 64'($urandom_range(
          9999, 1
      )) : {$urandom, $urandom};
      add_key(make_key(session, clordid));
    end
  endfunction

  function automatic int pick_key();
    if (parity_keys.size() != 0 && chance(15))
      return parity_keys[$urandom_range(parity_keys.size()-1, 0)];
    if (chance(35)) return $urandom_range(hot_keys - 1, 0);
    return $urandom_range(pool.size() - 1, 0);
  endfunction

  function automatic bit held(int key_index);
    order_entry_t entry;
    return model.held_key(pool[key_index], entry);
  endfunction

  function automatic int any_of(int candidates[$]);
    if (candidates.size() == 0) return -1;
    return candidates[$urandom_range(candidates.size() - 1, 0)];
  endfunction

  function automatic int free_hot_key(longint unsigned start);
    int candidates[$];
    for (int key_index = 0; key_index < hot_keys; key_index++)
      if (!held(key_index) && pool_blocked[key_index] <= start) candidates.push_back(key_index);
    return any_of(candidates);
  endfunction

  // a key held for its pending replace after its order ended
  function automatic int ended_key(longint unsigned start, bit insert);
    int candidates[$];
    foreach (pool[key_index]) begin
      order_entry_t entry;
      if (!model.held_key(pool[key_index], entry) || entry.live) continue;
      if (insert && pool_blocked[key_index] > start) continue;
      candidates.push_back(key_index);
    end
    return any_of(candidates);
  endfunction

  // order-side messages

  function automatic logic signed [PRICE_WIDTH-1:0] random_price();
    logic signed [PRICE_WIDTH-1:0] price;
    if (chance(5)) price = $signed({1'b0, 31'($urandom), $urandom});
    else price = PRICE_WIDTH'($urandom_range(100_000, 1));
    if (chance(20)) price = -price;
    return price;
  endfunction

  function automatic logic [QUANTITY_WIDTH-1:0] random_quantity();
    if (chance(15)) return QUANTITY_WIDTH'($urandom_range(32'hffff_ffff, 1));
    return QUANTITY_WIDTH'($urandom_range(1000, 1));
  endfunction

  function automatic side_e random_side();
    return side_e'($urandom_range(2, 0));
  endfunction

  function automatic void new_message(longint unsigned start);
    message_c message = new();
    int key_index = -1;
    int roll;
    order_entry_t entry;
    message.id = message_count++;
    message.start = start;
    if (message.id != 0 && start < last_start + 64'(MSG_SPACING))
      fail_message($sformatf("stimulus: messages %0d cycles apart", start - last_start));
    last_start = start;
    message.matched = 1'b1;
    message.clordid_present = 1'b1;
    message.stateless_pass = chance(85);
    message.stateless_reason = REASON_NONE;

    roll = $urandom_range(99, 0);
    case (phase)
      PhaseFill: message.kind = roll < 65 ? ORDER_NEW : roll < 85 ? ORDER_REPLACE : ORDER_CANCEL;
      PhaseDrain: message.kind = roll < 25 ? ORDER_NEW : roll < 60 ? ORDER_REPLACE : ORDER_CANCEL;
      default: message.kind = roll < 45 ? ORDER_NEW : roll < 75 ? ORDER_REPLACE : ORDER_CANCEL;
    endcase

    // At the default sizes few other keys share the hot buckets, so a share of the new orders
    // in fill phases goes to free hot keys until their buckets are full. Ended keys are few
    // there too and get a share of their own.
    if (chance(EndedKeyPercent)) key_index = ended_key(start, message.kind == ORDER_NEW);
    else if (message.kind == ORDER_NEW && phase == PhaseFill && chance(HotInsertPercent))
      key_index = free_hot_key(start);

    // the key, mostly kept clear of reports that would race a new order
    for (int attempt = 0; attempt < 12 && key_index < 0; attempt++) begin
      int candidate = pick_key();
      bit want_held = message.kind == ORDER_NEW ? chance(20) : chance(85);
      if (attempt < 8 && held(candidate) != want_held) continue;
      if (message.kind == ORDER_NEW && pool_blocked[candidate] > start && !chance(10)) continue;
      key_index = candidate;
      break;
    end
    if (key_index < 0) begin
      message.kind = ORDER_CANCEL;
      key_index = pick_key();
    end
    message.session = pool[key_index][CLORDID_WIDTH+:SESSION_WIDTH];
    message.clordid = pool[key_index][CLORDID_WIDTH-1:0];
    if (message.kind == ORDER_NEW) pool_changed[key_index] = start + CommitOffset;

    // fields, mostly those of the live order for a replace
    message.account = accounts[$urandom_range(NumAccountsUsed-1, 0)];
    message.instrument = instruments[$urandom_range(NumInstrumentsUsed-1, 0)];
    message.side = random_side();
    if (message.kind == ORDER_REPLACE && model.held_key(pool[key_index], entry) && chance(80)) begin
      message.account = entry.account;
      message.instrument = entry.instrument;
      message.side = entry.side;
      case ($urandom_range(
          5, 0
      ))
        0: message.account = accounts[$urandom_range(NumAccountsUsed-1, 0)];
        1: message.instrument = instruments[$urandom_range(NumInstrumentsUsed-1, 0)];
        2: message.side = random_side();
        default: ;
      endcase
    end
    message.quantity = random_quantity();
    message.price = random_price();
    message.notional = notional_of(message.quantity, message.price);

    roll = $urandom_range(99, 0);
    if (roll < 3) begin
      message.framing = 1'b1;
      message.matched = chance(50);
      message.stateless_pass = 1'b0;
      message.stateless_reason = REASON_FRAMING;
    end else if (roll < 6) begin
      message.matched = 1'b0;
      message.stateless_pass = 1'b0;
      message.stateless_reason = REASON_TEMPLATE;
    end else if (roll < 8) begin
      message.clordid_present = 1'b0;
      message.field_fault = 1'b1;
      message.stateless_pass = 1'b0;
      message.stateless_reason = REASON_FIELD;
    end else if (roll < 10) begin
      message.field_fault = 1'b1;
      message.stateless_pass = 1'b0;
      message.stateless_reason = REASON_FIELD;
    end else if (!message.stateless_pass) begin
      reason_e choices[7] = '{
          REASON_SESSION,
          REASON_ACCOUNT,
          REASON_INSTRUMENT,
          REASON_RESTRICTED,
          REASON_MAX_QUANTITY,
          REASON_COLLAR,
          REASON_SHORT_LOCATE
      };
      message.stateless_reason = choices[$urandom_range(6, 0)];
    end

    if (message.stateless_pass) begin
      bit held_now = model.held_key(pool[key_index], entry);
      if (message.kind == ORDER_NEW && !held_now)
        recent_changes.push_back('{key_index: key_index, start: start, replace: 1'b0});
      if (message.kind == ORDER_REPLACE && held_now && entry.live && !entry.pending_valid)
        recent_changes.push_back('{key_index: key_index, start: start, replace: 1'b1});
    end
    messages.push_back(message);
  endfunction

  task automatic drive_order_record(message_c message);
    order_record.key_valid = 1'b1;
    order_record.session = message.session;
    order_record.timestamp = 64'(message.start);
    order_record.bank = 1'b0;
    order_record.matched = message.matched;
    order_record.template_index = message.matched ? 4'(message.kind) : '0;
    order_record.kind = message.matched ? 3'(message.kind) : '0;
    order_record.template_parity_error = 1'b0;
    order_record.session_parity_error = 1'b0;
    order_record.session_enable = 1'b1;
    order_record.layout = '0;
    order_record.truncated = 1'b0;
    order_record.min_length = 8'd1;
    order_record.max_length = 8'd192;
    order_record.length_present = 1'b0;
    order_record.length_value = '0;
    order_record.present = message.clordid_present ? 8'h3f : 8'h3b;
    order_record.account = message.account;
    order_record.account_in_range = !message.field_fault || !message.clordid_present;
    order_record.instrument = message.instrument;
    order_record.instrument_in_range = 1'b1;
    order_record.clordid = message.clordid_present ? message.clordid : '0;
    order_record.side = message.side;
    order_record.side_valid = 1'b1;
    order_record.quantity = message.quantity;
    order_record.quantity_valid = 1'b1;
    order_record.locate = 1'b0;
  endtask

  task automatic drive_check(message_c message);
    check.valid = 1'b1;
    check.fail  = '0;
    if (message.stateless_reason != REASON_NONE) check.fail[int'(message.stateless_reason)] = 1'b1;
    check.session = message.session;
    check.timestamp = 64'(message.start);
    check.matched = message.matched;
    check.template_index = message.matched ? 4'(message.kind) : '0;
    check.kind = message.matched ? 3'(message.kind) : '0;
    check.byte_count = 8'd48;
    check.clordid = message.clordid_present ? message.clordid : '0;
    check.account = message.account;
    check.instrument = message.instrument;
    check.side = message.side;
    check.quantity = message.quantity;
    check.price = message.price;
    check.notional = message.notional;
  endtask

  // reports

  function automatic report_kind_e live_report_kind(order_entry_t entry);
    int roll = $urandom_range(99, 0);
    if (!entry.live) begin
      if (roll < 45) return REPORT_REPLACE_ACK;
      if (roll < 80) return REPORT_REPLACE_REJ;
      return report_kind_e'($urandom_range(3, 0));
    end
    if (entry.pending_valid && roll < 50)
      return roll < 30 ? REPORT_REPLACE_ACK : REPORT_REPLACE_REJ;
    roll = $urandom_range(99, 0);
    case (phase)
      PhaseFill: begin
        if (roll < 30) return REPORT_FILL;
        if (roll < 35) return REPORT_CANCEL;
        if (roll < 60) return REPORT_NEW_ACK;
        if (roll < 75) return REPORT_CANCEL_REJ;
        return roll < 88 ? REPORT_REPLACE_ACK : REPORT_REPLACE_REJ;
      end
      PhaseDrain: begin
        if (roll < 45) return REPORT_FILL;
        if (roll < 80) return REPORT_CANCEL;
        if (roll < 90) return REPORT_REJECT;
        return REPORT_NEW_ACK;
      end
      default: begin
        if (roll < 35) return REPORT_FILL;
        if (roll < 50) return REPORT_CANCEL;
        if (roll < 56) return REPORT_REJECT;
        if (roll < 70) return REPORT_NEW_ACK;
        if (roll < 78) return REPORT_CANCEL_REJ;
        return roll < 90 ? REPORT_REPLACE_ACK : REPORT_REPLACE_REJ;
      end
    endcase
  endfunction

  // A report commits from sched + ReportReady to CommitDelayLimit cycles later. The model shows
  // an insert or a replace from two cycles after its commit, and a report counts as racing it or
  // as recent until RaceCycles after that commit, so the message start must lie in this span
  // before sched.
  localparam longint unsigned AimFrom = CommitOffset + 2 - ReportReady;
  localparam longint unsigned AimTo =
      CommitOffset + RaceCycles - ReportReady - CommitDelayLimit - 1;

  function automatic int aimed_key(longint unsigned sched, bit replace);
    int candidates[$];
    while (recent_changes.size() != 0 && recent_changes[0].start + AimTo < sched)
      void'(recent_changes.pop_front());
    foreach (recent_changes[position]) begin
      int key_index = recent_changes[position].key_index;
      if (recent_changes[position].replace != replace) continue;
      if (recent_changes[position].start + AimFrom > sched) continue;
      if (replace && pool_changed[key_index] + RaceWindow > sched + ReportReady) continue;
      candidates.push_back(key_index);
    end
    return any_of(candidates);
  endfunction

  function automatic void new_report(longint unsigned sched);
    report_c report = new();
    int key_index = -1;
    order_entry_t entry;
    bit found = 1'b0;
    bit aimed_replace = 1'b0;
    int roll = $urandom_range(99, 0);
    report.id = report_count++;
    report.sched = sched;
    if (report.id != 0 && sched < last_sched + 64'(MSG_SPACING))
      fail_message($sformatf("stimulus: reports %0d cycles apart", sched - last_sched));
    last_sched = sched;
    report.exposure_parity = chance(3);

    // shares of the reports go to keys shortly after their replace or their insert commits
    if (roll >= 12 && chance(AimedReplacePercent)) begin
      key_index = aimed_key(sched, 1'b1);
      aimed_replace = key_index >= 0;
    end else if (roll >= 5 && chance(AimedInsertPercent)) begin
      key_index = aimed_key(sched, 1'b0);
    end

    // a key whose new order mostly committed long enough before the report
    for (int attempt = 0; attempt < 30 && key_index < 0; attempt++) begin
      int candidate = pick_key();
      bit want_held = roll >= 12;
      if (attempt < 24 && held(candidate) != want_held) continue;
      if (pool_changed[candidate] + RaceWindow > sched + ReportReady && !chance(10)) continue;
      key_index = candidate;
      break;
    end

    if (key_index < 0) begin
      // a fresh key that no message uses
      report.session = sessions[$urandom_range(NumSessionsUsed-1, 0)];
      report.clordid = {$urandom, $urandom} | 64'h8000_0000_0000_0000;
    end else begin
      report.session = pool[key_index][CLORDID_WIDTH+:SESSION_WIDTH];
      report.clordid = pool[key_index][CLORDID_WIDTH-1:0];
      pool_blocked[key_index] = sched + (ReportReady + CommitDelayLimit - CommitOffset) + 1;
      found = model.held_key(pool[key_index], entry);
    end

    if (aimed_replace && found && entry.live && chance(50)) report.kind = REPORT_FILL;
    else report.kind = found ? live_report_kind(entry) : report_kind_e'($urandom_range(6, 0));
    report.quantity = random_quantity();
    if (report.kind == REPORT_FILL && found && entry.live) begin
      if (chance(50)) report.quantity = entry.open_quantity + QUANTITY_WIDTH'($urandom_range(3, 0));
      else if (entry.open_quantity > 1)
        report.quantity = QUANTITY_WIDTH'($urandom_range(int'(entry.open_quantity) - 1, 1));
      if (report.quantity == 0) report.quantity = 1;
    end
    report.invalid = roll < 5;
    reports.push_back(report);
    prefetch_wait.push_back(report);
    insert_ready('{ready: sched + ReportReady, host: 1'b0, host_table: TABLE_ORDER_STORE,
                 report: report});
  endfunction

  function automatic void insert_ready(pending_t item);
    int position = ready_queue.size();
    while (position > 0 && (ready_queue[position-1].ready > item.ready
                            || (ready_queue[position-1].ready == item.ready
                                && ready_queue[position-1].host && !item.host)))
    position--;
    ready_queue.insert(position, item);
  endfunction

  task automatic drive_report_keys(report_c report);
    report_record.key_valid = 1'b1;
    report_record.session = report.session;
    report_record.timestamp = 64'(report.sched);
    report_record.bank = 1'b0;
    report_record.matched = !report.invalid || chance(50);
    report_record.template_index = 4'(report.kind);
    report_record.kind = 3'(report.kind);
    report_record.template_parity_error = 1'b0;
    report_record.session_parity_error = 1'b0;
    report_record.session_enable = 1'b1;
    report_record.layout = '0;
    report_record.truncated = 1'b0;
    report_record.min_length = 8'd1;
    report_record.max_length = 8'd192;
    report_record.length_present = 1'b0;
    report_record.length_value = '0;
    report_record.present = report.kind == REPORT_FILL ? 8'h14 : 8'h04;
    report_record.account = '0;
    report_record.account_in_range = 1'b1;
    report_record.instrument = '0;
    report_record.instrument_in_range = 1'b1;
    report_record.clordid = report.clordid;
    report_record.side = SIDE_BUY;
    report_record.side_valid = 1'b0;
    report_record.quantity = report.quantity;
    report_record.quantity_valid = 1'b1;
    report_record.locate = 1'b0;
  endtask

  // host reads of tables 9 and 12

  typedef struct {
    longint unsigned          tag;
    bit                       parity;
    logic [STAGING_WIDTH-1:0] data;
    bit                       loose;
    bit                       written;
  } snapshot_t;

  bit host_active;
  bit host_acked;
  bit host_checked;
  longint unsigned host_request;
  longint unsigned host_ack;
  table_e host_table;
  int host_index;
  logic [STAGING_WIDTH-1:0] host_data;
  bit host_parity;
  snapshot_t host_snapshots[$];
  int host_reads;
  int host_idle;

  function automatic snapshot_t take_snapshot(table_e table_id, int index);
    snapshot_t snapshot;
    snapshot.tag = cycle;
    if (table_id == TABLE_ORDER_STORE) begin
      snapshot.data = STAGING_WIDTH'(model.store[index]);
      snapshot.parity = model.store_bad[index];
      snapshot.loose = model.store_loose[index];
      snapshot.written = model.store_written[index];
    end else begin
      snapshot.data = STAGING_WIDTH'(model.ways[index]);
      snapshot.parity = model.way_bad[index];
      snapshot.loose = 1'b0;
      snapshot.written = model.way_written[index];
    end
    return snapshot;
  endfunction

  // an ended order's quantities and pending values are not fixed by the entry layouts
  function automatic bit store_matches(order_entry_t actual, order_entry_t expected, bit loose);
    if (actual.live !== expected.live || actual.ended !== expected.ended) return 1'b0;
    if (actual.session !== expected.session || actual.clordid !== expected.clordid
        || actual.account !== expected.account || actual.instrument !== expected.instrument
        || actual.side !== expected.side || actual.price !== expected.price)
      return 1'b0;
    if (loose) return 1'b1;
    if (actual.open_quantity !== expected.open_quantity
        || actual.open_notional !== expected.open_notional
        || actual.pending_valid !== expected.pending_valid)
      return 1'b0;
    if (!expected.pending_valid) return 1'b1;
    return actual.pending_quantity === expected.pending_quantity
        && actual.pending_price === expected.pending_price
        && actual.pending_notional === expected.pending_notional;
  endfunction

  function automatic bit snapshot_matches(table_e table_id, snapshot_t snapshot,
                                          logic [STAGING_WIDTH-1:0] data, bit parity);
    if (parity !== snapshot.parity) return 1'b0;
    if (!snapshot.written) return data === '0;
    if (table_id == TABLE_ORDER_STORE) begin
      if (data[STAGING_WIDTH-1:ORDER_ENTRY_WIDTH] !== '0) return 1'b0;
      return store_matches(
          order_entry_t'(data[ORDER_ENTRY_WIDTH-1:0]),
          order_entry_t'(snapshot.data[ORDER_ENTRY_WIDTH-1:0]),
          snapshot.loose
      );
    end
    return data === snapshot.data;
  endfunction

  function automatic string entry_text(table_e table_id, logic [STAGING_WIDTH-1:0] data);
    if (table_id == TABLE_ORDER_STORE)
      return store_text(order_entry_t'(data[ORDER_ENTRY_WIDTH-1:0]));
    return way_text(book_way_t'(data[BOOK_WAY_WIDTH-1:0]));
  endfunction

  function automatic void mismatch(string source, table_e table_id, int index,
                                    logic [STAGING_WIDTH-1:0] data, bit parity,
                                    snapshot_t expected, string category);
    fail_message($sformatf(
                 "%s of table %0d entry %0d: got %s parity %0b, expected %s parity %0b written %0b loose %0b",
                 source,
                 int'(table_id),
                 index,
                 entry_text(table_id, data),
                 parity,
                 entry_text(table_id, expected.data),
                 expected.parity,
                 expected.written,
                 expected.loose
                 ), category);
  endfunction

  task automatic host_begin(table_e table_id, int index);
    host_active  = 1'b1;
    host_acked   = 1'b0;
    host_checked = 1'b0;
    host_request = cycle;
    host_table   = table_id;
    host_index   = index;
    host_snapshots.delete();
    table_access.request = 1'b1;
    table_access.write = 1'b0;
    table_access.inject = 1'b0;
    table_access.bank = 1'b0;
    table_access.table_id = table_id;
    table_access.index = TABLE_INDEX_WIDTH'(index);
    table_access.write_data = '0;
  endtask

  // after the model step of this cycle
  task automatic host_track();
    snapshot_t snapshot;
    if (!host_active || host_checked) return;
    snapshot = take_snapshot(host_table, host_index);
    if (host_snapshots.size() == 0 || snapshot.data != host_snapshots[$].data
        || snapshot.parity != host_snapshots[$].parity || snapshot.loose != host_snapshots[$].loose
        || snapshot.written != host_snapshots[$].written)
      host_snapshots.push_back(snapshot);
    if (host_acked && cycle >= host_request + 1) host_compare();
  endtask

  task automatic host_compare();
    bit matched = 1'b0;
    int baseline = 0;
    foreach (host_snapshots[position])
      if (host_snapshots[position].tag <= host_request + 1) baseline = position;
    foreach (host_snapshots[position]) begin
      if (position < baseline) continue;
      if (position > baseline && host_snapshots[position].tag + 1 > host_ack) continue;
      if (snapshot_matches(host_table, host_snapshots[position], host_data, host_parity))
        matched = 1'b1;
    end
    host_checked = 1'b1;
    host_reads++;
    if (host_parity)
      note(host_table == TABLE_ORDER_STORE ? "host_parity_store" : "host_parity_index");
    if (traffic_on) note("host_read_in_traffic");
    if (!matched)
      mismatch($sformatf("host read (request %0d, ack %0d)", host_request, host_ack), host_table,
               host_index, host_data, host_parity, host_snapshots[baseline], "host_compare");
  endtask

  // monitor part, before the model step
  task automatic host_monitor();
    if (table_access.ack === 1'b1) begin
      if (!host_active || host_acked)
        fail_message("table access ack without a request", "host_monitor");
      else begin
        host_acked = 1'b1;
        host_ack = cycle;
        host_data = table_access.read_data;
        host_parity = table_access.parity_error;
        if (cycle - host_request > HostLimit)
          fail_message($sformatf("host read took %0d cycles", cycle - host_request),
                       "host_monitor");
      end
    end else if (table_access.ack !== 1'b0) begin
      fail_message("table access ack unknown", "host_monitor");
    end
    if (host_active && !host_acked && cycle - host_request > 4 * HostLimit) begin
      fail_message($sformatf(
                   "host read of table %0d entry %0d never acknowledged", host_table, host_index),
                   "host_monitor");
      host_active = 1'b0;
      table_access.request = 1'b0;
    end
  endtask

  // the request falls in the cycle after the ack, as from a register
  task automatic host_drive();
    if (host_active && host_acked && host_checked && cycle > host_ack) begin
      host_active = 1'b0;
      table_access.request = 1'b0;
      host_idle = 0;
    end else if (!host_active) begin
      host_idle++;
    end
  endtask

  function automatic int interesting_index(table_e table_id);
    int key_index = pick_key();
    int way;
    int slot;
    if (chance(30))
      return table_id == TABLE_ORDER_STORE ? $urandom_range(
          NUM_ORDERS - 1, 0
      ) : $urandom_range(
          WayEntries - 1, 0
      );
    if (model.lookup(pool[key_index], way, slot)) return table_id == TABLE_ORDER_STORE ? slot : way;
    return table_id == TABLE_ORDER_STORE ? (model.free_list.size() != 0 ? int'(model.free_list[0]) : 0)
                                         : model.way_index(
        $urandom_range(1, 0), model.bucket_of(pool[key_index], 0), $urandom_range(7, 0)
    );
  endfunction

  // parity errors, forced by inverting the parity bit of a RAM word through a hierarchical path
  // into the wrapper's memory array, because tables 9 and 12 have no host write

  `include "tb_ptg_book_parity.svh"

  function automatic void mark_bad(table_e table_id, int index);
    if (table_id == TABLE_ORDER_STORE) model.store_bad[index] = 1'b1;
    else model.way_bad[index] = 1'b1;
  endfunction

  task automatic inject_parity();
    int targets = 0;
    parity_keys.delete();
    for (int attempt = 0; attempt < 200 && targets < 4; attempt++) begin
      int key_index = pick_key();
      int way;
      int slot;
      if (!model.lookup(pool[key_index], way, slot)) continue;
      if (targets % 2 == 0) begin
        if (model.store_bad[slot]) continue;
        invert_parity(TABLE_ORDER_STORE, slot);
        mark_bad(TABLE_ORDER_STORE, slot);
        note("inject_store");
      end else begin
        // an empty or a foreign way of one of the key's buckets
        int half = $urandom_range(1, 0);
        int index = model.way_index(
            half, model.bucket_of(pool[key_index], half), $urandom_range(7, 0)
        );
        if (model.way_bad[index]) continue;
        invert_parity(TABLE_BOOK_INDEX, index);
        mark_bad(TABLE_BOOK_INDEX, index);
        note("inject_index");
      end
      parity_keys.push_back(key_index);
      targets++;
    end
    // a free slot heals when a new order takes it
    if (model.free_list.size() > 1) begin
      int slot = int'(model.free_list[model.free_list.size()-1]);
      if (!model.store_bad[slot]) begin
        invert_parity(TABLE_ORDER_STORE, slot);
        mark_bad(TABLE_ORDER_STORE, slot);
        note("inject_free_slot");
      end
    end
  endtask

  // a slot whose free-list word was made bad, and the pops left before the book reaches it
  typedef struct {
    slot_t slot;
    int    pops_left;
  } lost_slot_t;
  lost_slot_t lost_slots[$];
  int free_events;

  task automatic inject_free_list();
    int position;
    int words;
    slot_t slot;
    if (model.free_list.size() < 40) return;
    position =
        $urandom_range(model.free_list.size() - 16 < 200 ? model.free_list.size() - 16 : 200, 16);
    slot = model.free_list[position];
    words = invert_free_slot(slot);
    if (words == 0) begin
      fail_message($sformatf("no free-list word holds free slot %0d", slot));
      return;
    end
    model.free_list.delete(position);
    lost_slots.push_back('{slot: slot, pops_left: position});
    note("inject_free_list");
  endtask

  // host reads of every bad entry, and after the repair of the entries just repaired
  int bad_store[$];
  int bad_ways [$];

  task automatic read_bad_entries();
    int store_now[$];
    int ways_now [$];
    foreach (model.store_bad[slot]) if (model.store_bad[slot]) store_now.push_back(slot);
    foreach (model.way_bad[index]) if (model.way_bad[index]) ways_now.push_back(index);
    if (store_now.size() != 0 || ways_now.size() != 0) begin
      bad_store = store_now;
      bad_ways  = ways_now;
    end
    foreach (bad_store[position]) read_entry(TABLE_ORDER_STORE, bad_store[position]);
    foreach (bad_ways[position]) read_entry(TABLE_BOOK_INDEX, bad_ways[position]);
  endtask

  // a directed read of one bad entry, so that every run reads one whatever the rounds hit
  task automatic read_forced_bad(table_e table_id, int index);
    invert_parity(table_id, index);
    mark_bad(table_id, index);
    read_entry(table_id, index);
    restore_parity(table_id, index);
    if (table_id == TABLE_ORDER_STORE) model.store_bad[index] = 1'b0;
    else model.way_bad[index] = 1'b0;
  endtask

  task automatic repair_parity();
    foreach (model.store_bad[slot]) begin
      if (model.store_bad[slot]) begin
        restore_parity(TABLE_ORDER_STORE, slot);
        model.store_bad[slot] = 1'b0;
      end
    end
    foreach (model.way_bad[index]) begin
      if (model.way_bad[index]) begin
        restore_parity(TABLE_BOOK_INDEX, index);
        model.way_bad[index] = 1'b0;
      end
    end
    parity_keys.delete();
  endtask

  // monitors of the book ports

  function automatic outcome_c operation_at(longint unsigned commit_cycle);
    foreach (operations[position])
    if (operations[position].commit == commit_cycle) return operations[position];
    return null;
  endfunction

  function automatic string describe(outcome_c operation);
    return $sformatf(
        "%s %0d kind %0d (C0 %0d, %s)",
        operation.source.name(),
        operation.id,
        operation.kind,
        operation.commit,
        operation.event_name
    );
  endfunction

  function automatic reason_e lowest_state_reason(reason_vector_t fail);
    for (int code = int'(REASON_DUPLICATE); code <= int'(REASON_BOOK_FULL); code++)
    if (fail[code]) return reason_e'(code);
    return REASON_NONE;
  endfunction

  task automatic check_result(outcome_c operation);
    reason_vector_t others;
    bit parity_listed = 1'b0;
    if (result.valid !== 1'b1) begin
      fail_message($sformatf("%s: no result", describe(operation)), "check_result");
      return;
    end
    if (result.source !== operation.source)
      fail_message($sformatf("%s: result source %0d", describe(operation), result.source),
                   "check_result");
    if (operation.source == SOURCE_HOST) begin
      if (result.fail !== '0 || result.parity_error !== 1'b0)
        fail_message($sformatf(
                     "%s: host commit with fail %h parity %b",
                     describe(
                         operation
                     ),
                     result.fail,
                     result.parity_error
                     ), "check_result");
      return;
    end
    if (!operation.check_result) return;

    // parity, then the state codes
    if (operation.source == SOURCE_ORDER || !operation.invalid) begin
      if (result.parity_error !== operation.parity)
        fail_message($sformatf(
                     "%s: parity error %b, expected %b",
                     describe(
                         operation
                     ),
                     result.parity_error,
                     operation.parity
                     ), "check_result");
      else if (operation.parity) begin
        string source_name = operation.source == SOURCE_ORDER ? "order" : "report";
        note($sformatf("%s_parity_%0d", source_name, int'(operation.parity_table)));
        foreach (operation.parity_indices[position])
        if (result.parity_index === TABLE_INDEX_WIDTH'(operation.parity_indices[position]))
          parity_listed = 1'b1;
        if (result.parity_table !== operation.parity_table || !parity_listed)
          fail_message($sformatf(
                       "%s: parity table %0d index %0d, expected table %0d index %p",
                       describe(
                           operation
                       ),
                       result.parity_table,
                       result.parity_index,
                       operation.parity_table,
                       operation.parity_indices
                       ), "check_result");
      end
    end

    if (operation.source == SOURCE_ORDER) begin
      if (result.fail[int'(REASON_PARITY)] !== operation.parity)
        fail_message($sformatf(
                     "%s: PARITY bit %b, expected %b",
                     describe(
                         operation
                     ),
                     result.fail[int'(REASON_PARITY)],
                     operation.parity
                     ), "check_result");
      others = result.fail;
      others[int'(REASON_PARITY)] = 1'b0;
      others[int'(REASON_BOOK_FULL):int'(REASON_DUPLICATE)] = '0;
      if (others !== '0)
        fail_message($sformatf(
                     "%s: fail bits %h outside the book's codes", describe(operation), result.fail),
                     "check_result");
      if ($isunknown(result.fail[int'(REASON_BOOK_FULL):int'(REASON_DUPLICATE)]))
        fail_message($sformatf("%s: unknown fail bits %h", describe(operation), result.fail),
                     "check_result");
      else if (operation.check_reason && lowest_state_reason(result.fail) != operation.reason)
        fail_message($sformatf(
                     "%s: state reason %s (fail %h), expected %s",
                     describe(
                         operation
                     ),
                     lowest_state_reason(
                         result.fail
                     ).name(),
                     result.fail,
                     operation.reason.name()
                     ), "check_result");
      if (operation.check_reason && operation.reason != REASON_NONE)
        note($sformatf("reason_%s", operation.reason.name()));
      return;
    end

    if (result.invalid !== operation.invalid)
      fail_message(
          $sformatf(
          "%s: invalid %b, expected %b", describe(operation), result.invalid, operation.invalid),
          "check_result");
    if (operation.invalid) return;
    if (result.kind !== operation.kind)
      fail_message($sformatf(
                   "%s: kind %0d, expected %0d", describe(operation), result.kind, operation.kind),
                   "check_result");
    if (operation.racy && !operation.unknown) begin
      if (result.unknown === 1'b1) begin
        note("race_unknown");
        operation.apply = 1'b0;
        return;
      end
      note("race_applied");
      check_book(operation, operation.book_sample);
    end
    if (!operation.apply && !operation.parity && !operation.unknown) note("report_exposure_parity");
    if (result.unknown !== operation.unknown)
      fail_message(
          $sformatf(
          "%s: unknown %b, expected %b", describe(operation), result.unknown, operation.unknown),
          "check_result");
    else if (!operation.unknown && result.account !== operation.account)
      fail_message(
          $sformatf(
          "%s: account %0d, expected %0d", describe(operation), result.account, operation.account),
          "check_result");
  endtask

  function automatic book_sample_t sample_book();
    book_sample_t sample;
    sample.valid = book_out.valid;
    sample.source = book_out.source;
    sample.kind = book_out.kind;
    sample.effective = book_out.effective;
    sample.account = book_out.account;
    sample.instrument = book_out.instrument;
    sample.side = book_out.side;
    sample.reserve_quantity_old = book_out.reserve_quantity_old;
    sample.reserve_quantity_new = book_out.reserve_quantity_new;
    sample.reserve_notional_old = book_out.reserve_notional_old;
    sample.reserve_notional_new = book_out.reserve_notional_new;
    sample.inserts = book_out.inserts;
    sample.ends = book_out.ends;
    sample.filled = book_out.filled;
    return sample;
  endfunction

  task automatic check_book(outcome_c operation, book_sample_t book_out);
    if (book_out.valid !== 1'b1) begin
      fail_message($sformatf("%s: no book port output in C1", describe(operation)), "check_book");
      return;
    end
    if (book_out.source !== operation.source)
      fail_message($sformatf("%s: book port source %0d", describe(operation), book_out.source),
                   "check_book");
    if (operation.source == SOURCE_HOST) begin
      if (book_out.effective !== 1'b0 || book_out.inserts !== 1'b0 || book_out.ends !== 1'b0)
        fail_message($sformatf("%s: host commit effective on the book port", describe(operation)),
                     "check_book");
      return;
    end
    if (book_out.kind !== operation.kind)
      fail_message($sformatf("%s: book port kind %0d", describe(operation), book_out.kind),
                   "check_book");
    if (!operation.check_book) return;
    if (book_out.effective !== operation.effective || book_out.inserts !== operation.inserts
        || book_out.ends !== operation.ends) begin
      fail_message($sformatf(
                   "%s: effective %b inserts %b ends %b, expected %b %b %b",
                   describe(
                       operation
                   ),
                   book_out.effective,
                   book_out.inserts,
                   book_out.ends,
                   operation.effective,
                   operation.inserts,
                   operation.ends
                   ), "check_book");
      return;
    end
    if (!operation.effective) return;
    if (book_out.account !== operation.book_account
        || book_out.instrument !== operation.book_instrument
        || book_out.side !== operation.book_side)
      fail_message($sformatf(
                   "%s: account %0d instrument %0d side %0d, expected %0d %0d %0d",
                   describe(
                       operation
                   ),
                   book_out.account,
                   book_out.instrument,
                   book_out.side,
                   operation.book_account,
                   operation.book_instrument,
                   operation.book_side
                   ), "check_book");
    if (book_out.reserve_quantity_old !== operation.quantity_old
        || book_out.reserve_quantity_new !== operation.quantity_new
        || book_out.reserve_notional_old !== operation.notional_old
        || book_out.reserve_notional_new !== operation.notional_new)
      fail_message($sformatf(
                   "%s: reservation %0d/%0d -> %0d/%0d, expected %0d/%0d -> %0d/%0d",
                   describe(
                       operation
                   ),
                   book_out.reserve_quantity_old,
                   book_out.reserve_notional_old,
                   book_out.reserve_quantity_new,
                   book_out.reserve_notional_new,
                   operation.quantity_old,
                   operation.notional_old,
                   operation.quantity_new,
                   operation.notional_new
                   ), "check_book");
    if (operation.check_filled && book_out.filled !== operation.filled)
      fail_message(
          $sformatf(
          "%s: filled %0d, expected %0d", describe(operation), book_out.filled, operation.filled),
          "check_book");
  endtask

  task automatic check_list(outcome_c operation);
    bit insert = operation != null && operation.apply && operation.list_insert;
    bit remove = operation != null && operation.apply && operation.list_remove;
    if (list.insert !== insert || list.remove !== remove) begin
      if (operation == null)
        fail_message(
            $sformatf(
            "list insert %b remove %b without an applied operation", list.insert, list.remove),
            "check_list");
      else
        fail_message($sformatf(
                     "%s: list insert %b remove %b, expected %b %b",
                     describe(
                         operation
                     ),
                     list.insert,
                     list.remove,
                     insert,
                     remove
                     ), "check_list");
      return;
    end
    if (!insert && !remove) return;
    if (list.slot !== operation.list_slot || list.session !== operation.list_session
        || list.account !== operation.list_account)
      fail_message($sformatf(
                   "%s: list slot %0d session %0d account %0d, expected %0d %0d %0d",
                   describe(
                       operation
                   ),
                   list.slot,
                   list.session,
                   list.account,
                   operation.list_slot,
                   operation.list_session,
                   operation.list_account
                   ), "check_list");
  endtask

  task automatic check_prefetch();
    if (prefetch.valid === 1'b1) begin
      report_c report;
      bit matched = 1'b0;
      if (prefetch_wait.size() == 0) begin
        fail_message("prefetch strobe without a report", "check_prefetch");
        return;
      end
      report = prefetch_wait.pop_front();
      report.prefetch_seen = 1'b1;
      if (cycle < report.sched + ReportKeyOffset)
        fail_message($sformatf(
                     "report %0d: prefetch in r_sched + %0d", report.id, cycle - report.sched),
                     "check_prefetch");
      if (report.invalid) return;
      foreach (report.prefetch_allowed[position]) begin
        prefetch_t allowed = report.prefetch_allowed[position];
        if (prefetch.found !== allowed.found) continue;
        if (allowed.found && (prefetch.account !== allowed.account
                              || prefetch.instrument !== allowed.instrument
                              || prefetch.side !== allowed.side))
          continue;
        matched = 1'b1;
      end
      if (report.prefetch_allowed.size() > 1) note("prefetch_changing");
      if (!matched)
        fail_message($sformatf(
                     "report %0d (r_sched %0d, key %0d/%h): prefetch found %b account %0d instrument %0d side %0d, allowed %p",
                     report.id,
                     report.sched,
                     report.session,
                     report.clordid,
                     prefetch.found,
                     prefetch.account,
                     prefetch.instrument,
                     prefetch.side,
                     report.prefetch_allowed
                     ), "check_prefetch");
    end else if (prefetch.valid !== 1'b0) begin
      fail_message("prefetch valid unknown", "check_prefetch");
    end
    if (prefetch_wait.size() != 0 && cycle > prefetch_wait[0].sched + PrefetchDeadline) begin
      report_c report = prefetch_wait.pop_front();
      report.prefetch_seen = 1'b1;
      fail_message($sformatf(
                   "report %0d (r_sched %0d): no prefetch by r_sched + %0d",
                   report.id,
                   report.sched,
                   PrefetchDeadline
                   ), "check_prefetch");
    end
  endtask

  task automatic monitor();
    outcome_c at_c1 = operation_at(cycle - 1);
    outcome_c at_c2 = operation_at(cycle - 2);
    if (at_c1 != null && at_c1.racy) at_c1.book_sample = sample_book();
    else if (at_c1 != null) check_book(at_c1, sample_book());
    else if (book_out.valid !== 1'b0) fail_message("book port valid outside C1", "monitor");
    if (at_c2 != null) check_result(at_c2);
    else if (result.valid !== 1'b0) fail_message("result valid outside C0 + 2", "monitor");
    check_prefetch();
    host_monitor();

    // one event per dropped free-list word
    if (free_parity.event_valid === 1'b1) begin
      free_events++;
      if (free_parity.table_id !== TABLE_FREE_LIST || free_parity.index !== '0)
        fail_message($sformatf(
                     "free-list parity event with table %0d index %0d",
                     free_parity.table_id,
                     free_parity.index
                     ), "monitor");
      if (free_events > lost_slots.size())
        fail_message("free-list parity event without a bad free-list word", "monitor");
    end else if (free_parity.event_valid !== 1'b0) begin
      fail_message("free-list parity event unknown", "monitor");
    end
  endtask

  // sequencer: commit schedule and apply

  function automatic bit order_commit_at(longint unsigned at);
    foreach (messages[position]) if (messages[position].start + CommitOffset == at) return 1'b1;
    return 1'b0;
  endfunction

  longint unsigned trace_from;
  longint unsigned trace_to;

  function automatic void trace(outcome_c operation, string key_text);
    if (cycle < trace_from || cycle > trace_to) return;
    $display("TRACE C0 %0d %s key %s reason %s parity %0b apply %0b", operation.commit, describe(
             operation), key_text, operation.reason.name(), operation.parity, operation.apply);
  endfunction

  task automatic model_step();
    outcome_c applied = operation_at(cycle - 2);
    message_c message = null;
    int queued;

    commit.c0 = 1'b0;
    commit.source = SOURCE_ORDER;
    commit.host_table = TABLE_ORDER_STORE;
    commit.apply_valid = 1'b0;
    commit.apply = 1'b0;

    // apply of the operation two cycles back
    if (applied != null) begin
      commit.apply_valid = 1'b1;
      commit.apply = applied.apply;
      model.commit(applied);
      if (applied.apply && applied.pop_free)
        foreach (lost_slots[position]) lost_slots[position].pops_left--;
      note(applied.event_name);
      if (applied.extra_event != "") note(applied.extra_event);
      operations.pop_front();
      foreach (reports[position]) begin
        report_c report = reports[position];
        if (!report.prefetch_seen && cycle >= report.sched + ReportKeyOffset - 1)
          model.prefetch_answers(report);
      end
    end
    foreach (reports[position]) begin
      report_c report = reports[position];
      if (cycle == report.sched + ReportKeyOffset - 1) model.prefetch_answers(report);
    end

    // commit of this cycle
    queued = operations.size();
    foreach (messages[position])
      if (messages[position].start + CommitOffset == cycle) message = messages[position];
    if (message != null) begin
      operations.push_back(model.evaluate_order(message, cycle));
      trace(operations[$], $sformatf("%0d/%h", message.session, message.clordid));
      commit.c0 = 1'b1;
      commit.source = SOURCE_ORDER;
      last_order_commit = cycle;
    end else if (ready_queue.size() != 0 && ready_queue[0].ready <= cycle
                 && cycle >= last_served_commit + Spacing
                 && cycle >= last_order_commit + Spacing && !order_commit_at(
            cycle + 1
        )) begin
      pending_t item = ready_queue.pop_front();
      if (cycle - item.ready > CommitDelayLimit) begin
        fail_message($sformatf("stimulus: commit %0d cycles after ready", cycle - item.ready));
      end
      last_served_commit = cycle;
      commit.c0 = 1'b1;
      if (item.host) begin
        outcome_c outcome = new(SOURCE_HOST, 3'd0, cycle, host_commit_count++);
        outcome.apply = 1'b1;
        outcome.event_name = "host_commit";
        operations.push_back(outcome);
        commit.source = SOURCE_HOST;
        commit.host_table = item.host_table;
      end else begin
        item.report.commit = cycle;
        item.report.committed = 1'b1;
        if (item.report.sched + ReportReady != item.ready) fail_message("ready queue out of order");
        operations.push_back(model.evaluate_report(item.report, cycle));
        trace(operations[$], $sformatf(
              "%0d/%h r_sched %0d", item.report.session, item.report.clordid, item.report.sched));
        commit.source = SOURCE_REPORT;
      end
    end

    if (operations.size() > queued) begin
      if (cycle - last_commit <= 3) note($sformatf("commit_gap_%0d", cycle - last_commit));
      last_commit = cycle;
    end
  endtask

  // stimulus of one cycle

  task automatic drive();
    order_record.key_valid = 1'b0;
    order_record.price_valid = 1'b0;
    check.valid = 1'b0;
    report_record.key_valid = 1'b0;
    report_record.price_valid = 1'b0;

    foreach (messages[position]) begin
      message_c message = messages[position];
      if (message.start + KeyOffset == cycle) drive_order_record(message);
      if (message.start + PriceOffset == cycle) begin
        order_record.price_valid = 1'b1;
        order_record.price = message.price;
        order_record.price_saturated = 1'b0;
        order_record.report_invalid = 1'b0;
      end
      if (message.start + CommitOffset == cycle) drive_check(message);
    end
    foreach (reports[position]) begin
      report_c report = reports[position];
      if (report.sched + ReportKeyOffset == cycle) drive_report_keys(report);
      if (report.sched + ReportPriceOffset == cycle) begin
        report_record.price_valid = 1'b1;
        report_record.price = random_price();
        report_record.price_saturated = 1'b0;
        report_record.report_invalid = report.invalid;
      end
    end

    // retire finished messages and reports
    while (messages.size() != 0 && messages[0].start + CommitOffset < cycle)
      void'(messages.pop_front());
    while (reports.size() != 0 && reports[0].committed && reports[0].prefetch_seen
           && reports[0].commit < cycle)
      void'(reports.pop_front());

    // new traffic
    if (traffic_on && cycle >= next_start) begin
      new_message(cycle);
      next_start = cycle +
          64'(chance(50) ? MSG_SPACING : $urandom_range(MSG_SPACING + 4, MSG_SPACING));
      if (chance(2)) next_start += 64'($urandom_range(60, 10));
    end
    if (traffic_on && cycle >= next_sched) begin
      new_report(cycle);
      next_sched = cycle +
          64'(chance(40) ? MSG_SPACING : $urandom_range(MSG_SPACING + 6, MSG_SPACING));
    end
    if (traffic_on && cycle >= next_host_commit) begin
      insert_ready('{ready: cycle + HostReady, host: 1'b1,
                   host_table: chance(50) ? TABLE_ACCOUNT_EXPOSURE : TABLE_POSITION, report: null
                   });
      next_host_commit = cycle + 64'($urandom_range(900, 300));
    end

    // host reads during traffic
    if (traffic_on && !host_active && host_idle > 0 && chance(3)) begin
      table_e table_id = chance(50) ? TABLE_ORDER_STORE : TABLE_BOOK_INDEX;
      host_begin(table_id, interesting_index(table_id));
    end
  endtask

  // the list change may follow commit.apply through logic, so it is sampled after this cycle's
  // apply has been driven and has settled
  localparam realtime ListSettle = 0.5ns;

  // The work of a cycle is written once, in this process, and the sequence below only waits for
  // it, because each call of a task is inlined by the simulator.
  bit stepping;
  event cycle_done;

  always @(negedge clk) begin : p_cycle
    outcome_c at_c2;
    if (stepping) begin
      cycle++;
      at_c2 = operation_at(cycle - 2);
      monitor();
      model_step();
      host_track();
      drive();
      host_drive();
      #(ListSettle);
      check_list(at_c2);
      ->cycle_done;
    end
  end

  task automatic step();
    @(cycle_done);
  endtask

  function automatic bit idle();
    return messages.size() == 0 && reports.size() == 0 && operations.size() == 0
        && ready_queue.size() == 0 && prefetch_wait.size() == 0 && !host_active;
  endfunction

  task automatic quiesce();
    traffic_on = 1'b0;
    while (!idle()) step();
    repeat (QuietCycles) step();
  endtask

  task automatic read_entry(table_e table_id, int index);
    while (host_active || host_idle == 0) step();
    host_begin(table_id, index);
    while (host_active) step();
  endtask

  task automatic read_all(string label);
    int failed_before = failed;
    for (int slot = 0; slot < NUM_ORDERS; slot++) read_entry(TABLE_ORDER_STORE, slot);
    for (int index = 0; index < WayEntries; index++) read_entry(TABLE_BOOK_INDEX, index);
    $display("book: %s read of tables 9 and 12, %0d entries, %0d mismatches", label,
             NUM_ORDERS + WayEntries, failed - failed_before);
  endtask

  // At default sizes a host read of every entry would take most of the run, so the host port
  // reads every entry the model wrote and a random sample, and the RAM compare covers the rest.
  task automatic read_sample(string label);
    int failed_before = failed;
    int written = 0;
    foreach (model.store_written[slot]) begin
      if (model.store_written[slot]) begin
        read_entry(TABLE_ORDER_STORE, slot);
        written++;
      end
    end
    foreach (model.way_written[index]) begin
      if (model.way_written[index]) begin
        read_entry(TABLE_BOOK_INDEX, index);
        written++;
      end
    end
    for (int count = 0; count < SampleReads; count++) begin
      read_entry(TABLE_ORDER_STORE, $urandom_range(NUM_ORDERS - 1, 0));
      read_entry(TABLE_BOOK_INDEX, $urandom_range(WayEntries - 1, 0));
    end
    $display("book: %s read of tables 9 and 12, %0d written and %0d random entries, %0d mismatches",
             label, written, 2 * SampleReads, failed - failed_before);
  endtask

  // every entry of tables 9 and 12 straight from the RAM arrays, with no write left in a queue
  task automatic compare_rams(string label);
    int failed_before = failed;
    if (u_dut.u_store.queue_count !== '0 || u_dut.u_index.queue_count !== '0)
      fail_message($sformatf("%s RAM compare with writes still queued", label), "compare_rams");
    for (int slot = 0; slot < NUM_ORDERS; slot++) begin
      logic [StoreWordWidth-1:0] word = u_dut.u_store.u_ram.g_flop.mem[slot];
      logic [STAGING_WIDTH-1:0] data = STAGING_WIDTH'(word[StoreWordWidth-2:0]);
      snapshot_t expected = take_snapshot(TABLE_ORDER_STORE, slot);
      if (!snapshot_matches(TABLE_ORDER_STORE, expected, data, ^word))
        mismatch("RAM compare", TABLE_ORDER_STORE, slot, data, ^word, expected, "compare_rams");
    end
    for (int index = 0; index < WayEntries; index++) begin
      logic [WayWordWidth-1:0] word = read_way_ram(index);
      logic [STAGING_WIDTH-1:0] data = STAGING_WIDTH'(word[WayWordWidth-2:0]);
      snapshot_t expected = take_snapshot(TABLE_BOOK_INDEX, index);
      if (!snapshot_matches(TABLE_BOOK_INDEX, expected, data, ^word))
        mismatch("RAM compare", TABLE_BOOK_INDEX, index, data, ^word, expected, "compare_rams");
    end
    $display("book: %s RAM compare of tables 9 and 12, %0d entries, %0d mismatches", label,
             NUM_ORDERS + WayEntries, failed - failed_before);
  endtask

  task automatic run_traffic(int count, phase_e new_phase);
    int stop = message_count + count;
    phase = new_phase;
    traffic_on = 1'b1;
    if (next_start < cycle + 2) next_start = cycle + 2;
    if (next_sched < cycle + 5) next_sched = cycle + 5;
    while (message_count < stop) step();
    traffic_on = 1'b0;
  endtask

  task automatic idle_interfaces();
    order_record.key_valid = 1'b0;
    order_record.price_valid = 1'b0;
    report_record.key_valid = 1'b0;
    report_record.price_valid = 1'b0;
    check.valid = 1'b0;
    check.fail = '0;
    commit.c0 = 1'b0;
    commit.source = SOURCE_ORDER;
    commit.host_table = TABLE_ORDER_STORE;
    commit.apply_valid = 1'b0;
    commit.apply = 1'b0;
    table_access.request = 1'b0;
    table_access.write = 1'b0;
    table_access.inject = 1'b0;
    table_access.bank = 1'b0;
    table_access.table_id = TABLE_ORDER_STORE;
    table_access.index = '0;
    table_access.write_data = '0;
    ctrl.init_start = 1'b0;
  endtask

  initial begin
    string must_hit[$];
    longint unsigned init_cycles;
    int rounds;
    int per_round;

    seed = DefaultSeed;
    message_target = DefaultMessages;
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("messages=%d", message_target));
    trace_from = 0;
    trace_to   = 0;
    void'($value$plusargs("trace_from=%d", trace_from));
    void'($value$plusargs("trace_to=%d", trace_to));
    void'($urandom(seed));
    full_size = NUM_ORDERS > 4096;
    $display("book: seed %0d, %0d orders, %0d buckets per half, %0d messages", seed, NUM_ORDERS,
             NUM_BOOK_BUCKETS, message_target);

    model  = new(NUM_ORDERS, NUM_BOOK_BUCKETS);
    solver = new(model.hash_bits);
    if (!solver.solvable) fail_message("hash rows not independent");
    build_pool();

    // reset and init sweep
    idle_interfaces();
    rst_n = 1'b0;
    cycle = 0;
    repeat (8) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    ctrl.init_start = 1'b1;
    @(negedge clk);
    ctrl.init_start = 1'b0;
    init_cycles = 0;
    while (ctrl.init_done !== 1'b1 && init_cycles <= InitLimit) begin
      // the free list may not claim its ring ready before every slot has been written
      if (u_dut.u_free_list.init_done === 1'b1 && init_cycles < longint'(NUM_ORDERS)) begin
        fail_message($sformatf("free list ready after %0d cycles of a %0d-slot sweep",
                               init_cycles, NUM_ORDERS));
      end
      @(negedge clk);
      init_cycles++;
    end
    if (ctrl.init_done !== 1'b1) begin
      fail_message($sformatf("init sweep not done within %0d cycles", InitLimit));
      $display("TEST FAILED");
      $fatal(1);
    end
    $display("book: init sweep done after %0d cycles", init_cycles);
    host_idle = 1;

    // enabled between edges, so that the cycle process first runs at the next falling edge
    #(ListSettle);
    stepping = 1'b1;

    // every entry reads as zero after the sweep
    if (!full_size) read_all("initial");
    else read_sample("initial");
    compare_rams("initial");

    // traffic rounds, each with a parity episode in the middle
    rounds = full_size ? 2 : 4;
    per_round = message_target / rounds;
    next_host_commit = cycle + 200;
    for (int round = 0; round < rounds; round++) begin
      quiesce();
      inject_free_list();
      run_traffic(per_round / 4, round % 3 == 0 ? PhaseFill : PhaseMixed);
      run_traffic(per_round / 4, round % 2 == 0 ? PhaseFill : PhaseMixed);
      quiesce();
      inject_parity();
      read_bad_entries();
      run_traffic(per_round / 4, PhaseMixed);
      quiesce();
      read_bad_entries();
      repair_parity();
      read_bad_entries();
      run_traffic(per_round / 4, round == rounds - 1 ? PhaseDrain : PhaseMixed);
      $display(
          "book: round %0d, cycle %0d, %0d messages, %0d reports, %0d live orders, %0d failures",
          round, cycle, message_count, report_count, model.live_orders(), failed);
    end
    quiesce();
    read_forced_bad(TABLE_BOOK_INDEX, $urandom_range(WayEntries - 1, 0));
    read_forced_bad(TABLE_ORDER_STORE, $urandom_range(NUM_ORDERS - 1, 0));
    compare_rams("final");
    if (!full_size) read_all("final");
    else read_sample("final");

    // every bad free-list word the queue has passed was dropped with one event
    begin
      automatic int passed = 0;
      automatic int near = 0;
      foreach (lost_slots[position]) begin
        if (lost_slots[position].pops_left < 0) passed++;
        if (lost_slots[position].pops_left < 4) near++;
      end
      if (free_events < passed || free_events > near)
        fail_message($sformatf(
                     "%0d free-list parity events, %0d bad words passed, %0d near the head",
                     free_events,
                     passed,
                     near
                     ));
      if (passed != 0) note("free_list_dropped");
      $display("book: %0d free-list words made bad, %0d passed, %0d events", lost_slots.size(),
               passed, free_events);
    end

    // stimulus bins
    must_hit = '{
        "insert_left",
        "insert_right",
        "duplicate_live_rejected",
        "duplicate_ended_rejected",
        "full_buckets_rejected",
        "cancel_live",
        "cancel_unknown_rejected",
        "cancel_ended_rejected",
        "replace",
        "replace_pending_rejected",
        "replace_mismatch_rejected",
        "replace_unknown_rejected",
        "replace_ended_rejected",
        "framing",
        "unmatched",
        "no_clordid",
        "report_invalid",
        "report_unknown",
        "report_ended",
        "report_delete_ended",
        "fill_part",
        "fill_part_pending",
        "fill_end",
        "fill_end_pending",
        "end",
        "end_pending",
        "replace_ack",
        "replace_reject",
        "replace_ack_idle",
        "replace_reject_idle",
        "report_no_effect",
        "report_exposure_parity",
        "host_commit",
        "order_parity_9",
        "order_parity_12",
        "report_parity_9",
        "report_parity_12",
        "inject_store",
        "inject_index",
        "host_parity_store",
        "host_parity_index",
        "host_read_in_traffic",
        "prefetch_changing",
        "race_applied",
        "commit_gap_2",
        "commit_gap_3",
        "inject_free_list",
        "free_list_dropped",
        "fill_after_recent_replace",
        "report_after_recent_replace",
        "reason_REASON_DUPLICATE",
        "reason_REASON_UNKNOWN_ORDER",
        "reason_REASON_REPLACE_PENDING",
        "reason_REASON_REPLACE_MISMATCH",
        "reason_REASON_BOOK_FULL",
        "insert_left_rejected",
        "replace_rejected"
    };
    if (!full_size) must_hit.push_back("full_free_list_rejected");
    foreach (must_hit[position]) begin
      if (!events.exists(must_hit[position])) begin
        failed++;
        $display("FAIL stimulus %s never occurred", must_hit[position]);
      end
    end
    foreach (events[name]) $display("book: %-32s %0d", name, events[name]);

    $display("book: %0d messages, %0d reports, %0d host reads, %0d cycles, %0d failures",
             message_count, report_count, host_reads, cycle, failed);
    if (failed != 0) begin
      $display("TEST FAILED");
      $fatal(1);
    end
    $display("TEST PASSED");
    $finish(0);
  end

endmodule
