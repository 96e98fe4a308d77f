module tb_ptg_exposure;
  import ptg_pkg::*;

  parameter int NUM_ACCOUNTS = 64;
  parameter int NUM_INSTRUMENTS = 1024;
  parameter int NUM_POSITION_BUCKETS = 16;

  localparam int AccountIndexWidth = $clog2(NUM_ACCOUNTS);
  localparam int BucketWidth = $clog2(NUM_POSITION_BUCKETS);
  localparam int PositionEntries = NUM_POSITION_BUCKETS * POSITION_WAYS;
  localparam int KeyAccountWidth = ptg_hash_pkg::POSITION_KEY_BITS - INSTRUMENT_ID_WIDTH;
  localparam int HotAccounts = 4;
  localparam int CrowdedPairs = 11;
  localparam int LoosePairs = 5;
  localparam int HotPairs = CrowdedPairs + LoosePairs;
  localparam int HostAccessLimit = 50;
  localparam int CommitDelayLimit = 8;
  localparam int FailPrintLimit = 30;
  localparam int DrainCycles = 80;
  localparam int unsigned DefaultSeed = 32'd1;
  localparam int DefaultOperations = 6000;
  localparam int ParityCases = 12;
  localparam int DirectedCases = ParityCases + 3;
  localparam int DirectedGap = 20;
  localparam int DirectedStart = 121;
  localparam int RandomStart = DirectedStart + DirectedCases * DirectedGap + 30;

  typedef struct packed {
    source_e                        source;
    logic                           matched;
    logic [2:0]                     kind;
    logic                           account_present;
    logic                           account_in_range;
    logic                           instrument_present;
    logic                           instrument_in_range;
    logic [ACCOUNT_ID_WIDTH-1:0]    account;
    logic [INSTRUMENT_ID_WIDTH-1:0] instrument;
    side_e                          side;
    logic                           framing;
    logic                           other_fail;
    logic                           found;
    account_config_t                limits;
    logic                           effective;
    logic                           inserts;
    logic                           ends;
    logic [QUANTITY_WIDTH-1:0]      old_quantity;
    logic [QUANTITY_WIDTH-1:0]      new_quantity;
    logic [NOTIONAL_WIDTH-1:0]      old_notional;
    logic [NOTIONAL_WIDTH-1:0]      new_notional;
    logic [QUANTITY_WIDTH-1:0]      filled;
    logic                           host_write;
    table_e                         host_table;
    logic [TABLE_INDEX_WIDTH-1:0]   index;
    logic [STAGING_WIDTH-1:0]       data;
    logic                           inject;
    int                             ready;
    int                             commit_cycle;
    logic                           apply;
    reason_vector_t                 exposure_fail;
    logic                           exposure_parity;
    logic [TABLE_INDEX_WIDTH-1:0]   exposure_index;
    reason_vector_t                 position_fail;
    logic                           position_parity;
    logic [TABLE_INDEX_WIDTH-1:0]   position_index;
  } operation_t;

  logic clk;
  logic rst_n;
  int   cycle;
  int   errors;

  initial clk = 1'b0;
  always #1.28 clk = ~clk;

  // interfaces
  ptg_record_if order_record ();
  ptg_config_if config_bus ();
  ptg_check_if check ();
  ptg_prefetch_if prefetch ();
  ptg_commit_if commit ();
  ptg_book_if book ();
  ptg_result_if exposure_result ();
  ptg_result_if position_result ();
  ptg_table_if exposure_table ();
  ptg_table_if position_table ();
  ptg_ctrl_if exposure_ctrl ();
  ptg_ctrl_if position_ctrl ();

  ptg_exposure #(
      .NUM_ACCOUNTS(NUM_ACCOUNTS)
  ) u_exposure (
      .clk         (clk),
      .rst_n       (rst_n),
      .order_record(order_record),
      .config_in   (config_bus),
      .check       (check),
      .prefetch    (prefetch),
      .commit      (commit),
      .book        (book),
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
      .check       (check),
      .prefetch    (prefetch),
      .commit      (commit),
      .book        (book),
      .result      (position_result),
      .table_access(position_table),
      .ctrl        (position_ctrl)
  );

  // coverage of the hazards the test is meant to reach
  int                last_account_commit[        NUM_ACCOUNTS];
  int                last_bucket_commit [NUM_POSITION_BUCKETS];
  source_e           last_account_source[        NUM_ACCOUNTS];
  int                account_spacing    [                   9];
  int                bucket_spacing     [                   9];
  int                report_then_order;
  int                order_then_report;
  int                exposure_fails;
  int                short_sell_fails;
  int                full_fails;
  int                parity_events;
  int                freed_entries;
  int                host_reads;
  int                host_writes;
  int                limit_case_seen;
  int                host_latency_max;
  int                host_account_cycle [        NUM_ACCOUNTS];
  int                host_account_kind  [        NUM_ACCOUNTS];
  int                host_bucket_cycle  [NUM_POSITION_BUCKETS];
  int                host_bucket_kind   [NUM_POSITION_BUCKETS];
  int                inject_followers   [                   2] [9];
  int                repair_followers   [                   2] [9];

  // reference model of both tables, with the parity state of every entry
  account_exposure_t model_exposure     [        NUM_ACCOUNTS];
  logic              model_exposure_bad [        NUM_ACCOUNTS];
  position_t         model_position     [     PositionEntries];
  logic              model_position_bad [     PositionEntries];

  function automatic logic [BucketWidth-1:0] bucket_of(logic [ACCOUNT_ID_WIDTH-1:0] account,
                                                       logic [INSTRUMENT_ID_WIDTH-1:0] instrument);
    logic [ptg_hash_pkg::POSITION_KEY_BITS-1:0] key;
    logic [BucketWidth-1:0] bucket;
    key = {account[KeyAccountWidth-1:0], instrument};
    for (int row = 0; row < BucketWidth; row++) begin
      bucket[row] = ^(key & ptg_hash_pkg::POSITION_ROWS[row]);
    end
    return bucket;
  endfunction

  function automatic logic uses_state(operation_t op);
    if (op.source == SOURCE_REPORT) begin
      return op.found;
    end
    return op.source == SOURCE_ORDER && op.matched
        && (op.kind == 3'(ORDER_NEW) || op.kind == 3'(ORDER_REPLACE)) && op.account_present
        && op.account_in_range && op.instrument_present && op.instrument_in_range && !op.framing;
  endfunction

  function automatic logic is_sell_side(side_e side);
    return side != SIDE_BUY;
  endfunction

  // exposure: checks and the entry left by an applied operation
  task automatic model_exposure_operation(inout operation_t op, input logic commit_now);
    int                                          account;
    account_exposure_t                           entry;
    logic              [OPEN_QUANTITY_WIDTH-1:0] open_quantity;
    logic              [     NOTIONAL_WIDTH-1:0] open_notional;
    logic              [     QUANTITY_WIDTH-1:0] quantity_limit;
    logic              [     NOTIONAL_WIDTH-1:0] notional_limit;
    logic signed       [                   80:0] quantity_after;
    logic signed       [                   80:0] notional_after;
    logic                                        use_entry;
    logic                                        bad;

    op.exposure_fail   = '0;
    op.exposure_parity = 1'b0;
    op.exposure_index  = '0;
    if (op.source == SOURCE_HOST) begin
      if (commit_now && op.host_table == TABLE_ACCOUNT_EXPOSURE) begin
        model_exposure[int'(op.index)] = op.data[ACCOUNT_EXPOSURE_WIDTH-1:0];
        model_exposure_bad[int'(op.index)] = op.inject;
      end
      return;
    end
    use_entry = uses_state(op);
    if (!use_entry) begin
      return;
    end
    account = int'(op.account[AccountIndexWidth-1:0]);
    entry = model_exposure[account];
    bad = model_exposure_bad[account];
    open_quantity = is_sell_side(op.side) ? entry.open_quantity_sell : entry.open_quantity_buy;
    open_notional = is_sell_side(op.side) ? entry.open_notional_sell : entry.open_notional_buy;
    quantity_limit = is_sell_side(op.side) ? op.limits.open_quantity_limit_sell :
        op.limits.open_quantity_limit_buy;
    notional_limit = is_sell_side(op.side) ? op.limits.open_notional_limit_sell :
        op.limits.open_notional_limit_buy;
    op.exposure_parity = bad;
    op.exposure_index = TABLE_INDEX_WIDTH'(unsigned'(account));
    if (op.source == SOURCE_ORDER) begin
      quantity_after = signed'(81'(open_quantity) + 81'(op.new_quantity) - 81'(op.old_quantity));
      notional_after = signed'(81'(open_notional) + 81'(op.new_notional) - 81'(op.old_notional));
      op.exposure_fail[int'(REASON_PARITY)] = bad;
      op.exposure_fail[int'(REASON_EXPOSURE)] =
          (op.new_quantity > op.old_quantity && quantity_after > $signed(81'(quantity_limit))) ||
          (op.new_notional > op.old_notional && notional_after > $signed(81'(notional_limit)));
    end
    if (commit_now && op.effective && !bad) begin
      open_quantity = open_quantity - OPEN_QUANTITY_WIDTH'(op.old_quantity)
          + OPEN_QUANTITY_WIDTH'(op.new_quantity);
      open_notional = open_notional - op.old_notional + op.new_notional;
      if (is_sell_side(op.side)) begin
        entry.open_quantity_sell = open_quantity;
        entry.open_notional_sell = open_notional;
      end else begin
        entry.open_quantity_buy = open_quantity;
        entry.open_notional_buy = open_notional;
      end
      model_exposure[account] = entry;
    end
  endtask

  // position: checks and the entry left by an applied operation
  task automatic model_position_operation(inout operation_t op, input logic commit_now);
    int                 base;
    int                 found_way;
    int                 empty_way;
    int                 bad_way;
    int                 way;
    position_t          entry;
    logic signed [80:0] room;
    logic signed [80:0] increase;
    logic               use_entry;
    logic               new_order_kind;

    op.position_fail   = '0;
    op.position_parity = 1'b0;
    op.position_index  = '0;
    if (op.source == SOURCE_HOST) begin
      if (commit_now && op.host_table == TABLE_POSITION) begin
        model_position[int'(op.index)] = op.data[POSITION_ENTRY_WIDTH-1:0];
        model_position_bad[int'(op.index)] = op.inject;
      end
      return;
    end
    use_entry = uses_state(op);
    if (!use_entry) begin
      return;
    end
    base = int'(bucket_of(op.account, op.instrument)) * POSITION_WAYS;
    found_way = -1;
    empty_way = -1;
    bad_way = -1;
    for (int index = POSITION_WAYS - 1; index >= 0; index--) begin
      entry = model_position[base+index];
      if (entry.valid && entry.account == op.account && entry.instrument == op.instrument) begin
        found_way = index;
      end
      if (!entry.valid) begin
        empty_way = index;
      end
      if (model_position_bad[base+index]) begin
        bad_way = index;
      end
    end
    op.position_parity = bad_way >= 0;
    op.position_index = TABLE_INDEX_WIDTH'(unsigned'(base + (bad_way >= 0 ? bad_way : 0)));
    new_order_kind = op.source == SOURCE_ORDER && op.kind == 3'(ORDER_NEW);
    if (found_way >= 0) begin
      entry = model_position[base+found_way];
    end else begin
      entry = '0;
      entry.valid = 1'b1;
      entry.account = op.account;
      entry.instrument = op.instrument;
    end
    if (op.source == SOURCE_ORDER) begin
      op.position_fail[int'(REASON_PARITY)] = bad_way >= 0;
      op.position_fail[int'(REASON_POSITION_FULL)] = new_order_kind && found_way < 0
          && empty_way < 0;
      room = 81'(entry.net_position) - signed'(81'(entry.open_sell_quantity));
      increase = signed'(81'(op.new_quantity)) - signed'(81'(op.old_quantity));
      op.position_fail[int'(REASON_SHORT_SELL)] = op.side == SIDE_SELL && increase > 0
          && increase > room;
    end
    if (!commit_now || !op.effective || bad_way >= 0) begin
      return;
    end
    if (found_way >= 0) begin
      way = found_way;
    end else if (new_order_kind && empty_way >= 0) begin
      way = empty_way;
    end else begin
      return;
    end
    if (is_sell_side(op.side)) begin
      entry.open_sell_quantity = entry.open_sell_quantity
          - OPEN_QUANTITY_WIDTH'(op.old_quantity) + OPEN_QUANTITY_WIDTH'(op.new_quantity);
    end
    if (op.source == SOURCE_REPORT) begin
      if (op.side == SIDE_BUY) begin
        entry.net_position = entry.net_position + signed'(64'(op.filled));
      end else begin
        entry.net_position = entry.net_position - signed'(64'(op.filled));
      end
      if (op.ends) begin
        entry.live_count = entry.live_count - 1'b1;
      end
    end else if (op.inserts) begin
      entry.live_count = entry.live_count + 1'b1;
    end
    if (op.source == SOURCE_REPORT && op.ends && entry.live_count == '0
        && entry.net_position == '0) begin
      entry = '0;
      freed_entries++;
    end
    model_position[base+way] = entry;
  endtask

  // traffic
  operation_t                                operations      [           $];
  int                                        key_at          [int];
  int                                        config_at       [int];
  int                                        order_commit_at [int];
  int                                        prefetch_at     [int];
  int                                        report_ready_at [int];
  int                                        host_ready_at   [int];
  int                                        forced_commit_at[int];
  int                                        wrap_orders     [           $];
  int                                        directed_rise_at[int];
  int                                        committed_at    [int];
  int                                        ready_queue     [           $];

  logic            [   ACCOUNT_ID_WIDTH-1:0] hot_account     [ HotAccounts];
  logic            [   ACCOUNT_ID_WIDTH-1:0] pair_account    [    HotPairs];
  logic            [INSTRUMENT_ID_WIDTH-1:0] pair_instrument [    HotPairs];
  account_config_t                           account_limits  [NUM_ACCOUNTS];

  function automatic logic percent(int chance);
    return int'($urandom_range(99, 0)) < chance;
  endfunction

  function automatic logic [63:0] random64();
    return {$urandom, $urandom};
  endfunction

  function automatic account_config_t random_limits();
    account_config_t limits;
    limits = '0;
    limits.fill_ratio = 16'($urandom);
    limits.max_notional = random64();
    limits.open_quantity_limit_buy = $urandom_range(40, 0);
    limits.open_quantity_limit_sell = $urandom_range(40, 0);
    limits.open_notional_limit_buy = 64'($urandom_range(4000, 0));
    limits.open_notional_limit_sell = 64'($urandom_range(4000, 0));
    if (percent(10)) begin
      limits.open_quantity_limit_buy  = $urandom;
      limits.open_notional_limit_sell = random64();
    end
    if (percent(10)) begin
      limits.open_quantity_limit_sell = '1;
      limits.open_notional_limit_buy  = '1;
    end
    return limits;
  endfunction

  function automatic void pick_pair(output logic [ACCOUNT_ID_WIDTH-1:0] account,
                                    output logic [INSTRUMENT_ID_WIDTH-1:0] instrument);
    int pair;
    if (percent(85)) begin
      pair = int'($urandom_range(HotPairs - 1, 0));
      account = pair_account[pair];
      instrument = pair_instrument[pair];
    end else begin
      account = hot_account[$urandom_range(HotAccounts-1, 0)];
      instrument = INSTRUMENT_ID_WIDTH'($urandom_range(NUM_INSTRUMENTS - 1, 0));
    end
  endfunction

  function automatic void random_reservation(inout operation_t op);
    int unsigned price;
    price = $urandom_range(60, 1);
    op.old_quantity = $urandom_range(6, 0);
    op.new_quantity = $urandom_range(6, 0);
    op.old_notional = 64'(op.old_quantity) * 64'(price);
    op.new_notional = 64'(op.new_quantity) * 64'(price);
    if (percent(8)) begin
      op.old_quantity = $urandom;
      op.new_quantity = $urandom;
      op.old_notional = random64() >> 1;
      op.new_notional = random64() >> 1;
    end
  endfunction

  function automatic operation_t new_order(int number);
    operation_t op;
    op = '0;
    op.source = SOURCE_ORDER;
    op.matched = percent(96);
    op.kind = percent(55) ? 3'(ORDER_NEW) :
        percent(70) ? 3'(ORDER_REPLACE) : percent(85) ? 3'(ORDER_CANCEL) : 3'($urandom_range(7, 3));
    op.account_present = percent(97);
    op.account_in_range = percent(97);
    op.instrument_present = percent(97);
    op.instrument_in_range = percent(97);
    pick_pair(op.account, op.instrument);
    if (!op.account_in_range) begin
      op.account = ACCOUNT_ID_WIDTH'($urandom_range(65535, NUM_ACCOUNTS));
    end
    op.side = percent(40) ? SIDE_BUY : percent(65) ? SIDE_SELL : SIDE_SHORT;
    op.framing = percent(3);
    op.other_fail = percent(10);
    op.limits = account_limits[op.account[AccountIndexWidth-1:0]];
    op.effective = percent(92);
    random_reservation(op);
    if (op.kind == 3'(ORDER_NEW)) begin
      op.old_quantity = '0;
      op.old_notional = '0;
      op.inserts = op.effective;
    end else if (op.kind == 3'(ORDER_REPLACE)) begin
      if (op.new_quantity < op.old_quantity) op.new_quantity = op.old_quantity;
      if (op.new_notional < op.old_notional) op.new_notional = op.old_notional;
    end
    // the limit case of the requirements: the first order fills the buy limit and the second,
    // six cycles later on the same account, must fail
    if (number < 2) begin
      op.matched = 1'b1;
      op.kind = 3'(ORDER_NEW);
      op.account_present = 1'b1;
      op.account_in_range = 1'b1;
      op.instrument_present = 1'b1;
      op.instrument_in_range = 1'b1;
      op.account = hot_account[0];
      op.instrument = pair_instrument[HotPairs-1];
      op.side = SIDE_BUY;
      op.framing = 1'b0;
      op.other_fail = 1'b0;
      op.effective = 1'b1;
      op.inserts = 1'b1;
      op.limits = account_limits[hot_account[0][AccountIndexWidth-1:0]];
      op.old_quantity = '0;
      op.old_notional = '0;
      op.new_quantity = number == 0 ? op.limits.open_quantity_limit_buy : 32'd1;
      op.new_notional = 64'd1;
    end
    return op;
  endfunction

  function automatic operation_t new_report();
    operation_t  op;
    int unsigned filled;
    op = '0;
    op.source = SOURCE_REPORT;
    op.found = percent(90);
    pick_pair(op.account, op.instrument);
    op.side = percent(45) ? SIDE_BUY : percent(70) ? SIDE_SELL : SIDE_SHORT;
    op.other_fail = percent(8);
    op.effective = percent(88);
    random_reservation(op);
    filled = $urandom_range(4, 0);
    case ($urandom_range(
        3, 0
    ))
      0: begin
        op.filled = filled < op.old_quantity ? filled : op.old_quantity;
        op.ends = filled >= op.old_quantity;
        op.new_quantity = op.old_quantity - op.filled;
        op.new_notional = op.ends ? '0 : op.new_notional;
      end
      1: begin
        op.new_quantity = '0;
        op.new_notional = '0;
        op.ends = 1'b1;
      end
      2: begin
        op.ends   = percent(50);
        op.filled = '0;
      end
      default: begin
        op.ends   = percent(10);
        op.filled = percent(20) ? filled : '0;
      end
    endcase
    if (percent(3)) begin
      op.filled = $urandom;
    end
    return op;
  endfunction

  function automatic operation_t new_host_write();
    operation_t op;
    position_t entry;
    account_exposure_t exposure;
    logic [ACCOUNT_ID_WIDTH-1:0] account;
    logic [INSTRUMENT_ID_WIDTH-1:0] instrument;
    int repair;
    logic targeted;
    op = '0;
    op.source = SOURCE_HOST;
    op.host_write = 1'b1;
    op.data = {
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom
    };
    // Half of the writes land just ahead of an order on the same entry. Such a write repairs the
    // entry when it is bad and injects a parity error in a third of the other cases.
    pick_pair(account, instrument);
    targeted = 1'b0;
    repair   = -1;
    if (percent(50)) begin
      int ahead;
      ahead = int'($urandom_range(12, 3));
      if (order_commit_at.exists(cycle + ahead)) begin
        account = operations[order_commit_at[cycle+ahead]].account;
        instrument = operations[order_commit_at[cycle+ahead]].instrument;
        targeted = int'(account) < NUM_ACCOUNTS;
      end
      if (!targeted) begin
        pick_pair(account, instrument);
      end
    end
    op.inject = targeted ? percent(35) : percent(4);
    if (targeted && percent(50)) begin
      if (model_exposure_bad[account[AccountIndexWidth-1:0]]) begin
        repair = int'(account[AccountIndexWidth-1:0]);
      end
    end else if (targeted) begin
      for (int way = 0; way < POSITION_WAYS; way++) begin
        if (model_position_bad[int'(bucket_of(account, instrument))*POSITION_WAYS+way]) begin
          repair = 100000 + int'(bucket_of(account, instrument)) * POSITION_WAYS + way;
        end
      end
    end else if (percent(45)) begin
      foreach (model_exposure_bad[index]) begin
        if (model_exposure_bad[index] && percent(50)) repair = index;
      end
      foreach (model_position_bad[index]) begin
        if (model_position_bad[index] && percent(50)) repair = 100000 + index;
      end
    end
    if (repair >= 0) begin
      op.inject = 1'b0;
    end
    if (repair >= 100000) begin
      op.host_table = TABLE_POSITION;
      op.index = TABLE_INDEX_WIDTH'(unsigned'(repair - 100000));
      entry = op.data[POSITION_ENTRY_WIDTH-1:0];
      entry = model_position[repair-100000];
      op.data[POSITION_ENTRY_WIDTH-1:0] = entry;
    end else if (repair >= 0) begin
      op.host_table = TABLE_ACCOUNT_EXPOSURE;
      op.index = TABLE_INDEX_WIDTH'(unsigned'(repair));
      op.data[ACCOUNT_EXPOSURE_WIDTH-1:0] = model_exposure[repair];
    end else if (percent(50)) begin
      op.host_table = TABLE_ACCOUNT_EXPOSURE;
      op.index = TABLE_INDEX_WIDTH
          '(percent(80) ? account[AccountIndexWidth-1:0] : $urandom_range(NUM_ACCOUNTS - 1, 0));
      exposure = op.data[ACCOUNT_EXPOSURE_WIDTH-1:0];
      if (percent(70)) begin
        exposure.open_quantity_buy  = 48'($urandom_range(30, 0));
        exposure.open_quantity_sell = 48'($urandom_range(30, 0));
        exposure.open_notional_buy  = 64'($urandom_range(3000, 0));
        exposure.open_notional_sell = 64'($urandom_range(3000, 0));
      end
      op.data[ACCOUNT_EXPOSURE_WIDTH-1:0] = exposure;
    end else begin
      op.host_table = TABLE_POSITION;
      op.index = TABLE_INDEX_WIDTH'(unsigned'(int'(bucket_of(account, instrument)) * POSITION_WAYS +
                                              int'($urandom_range(POSITION_WAYS - 1, 0))));
      if (percent(15)) begin
        op.index = TABLE_INDEX_WIDTH'($urandom_range(PositionEntries - 1, 0));
      end
      entry = op.data[POSITION_ENTRY_WIDTH-1:0];
      if (percent(75)) begin
        entry.valid = percent(80);
        entry.account = account;
        entry.instrument = instrument;
        entry.net_position = 64'(signed'($urandom_range(8, 0)) - 4);
        entry.open_sell_quantity = 48'($urandom_range(8, 0));
        entry.live_count = 16'($urandom_range(3, 0));
        // one live order and a flat position, so that the next end frees the entry
        if (percent(40)) begin
          entry.net_position = '0;
          entry.live_count   = 16'd1;
        end
      end
      op.data[POSITION_ENTRY_WIDTH-1:0] = entry;
    end
    return op;
  endfunction

  // a directed host write: case k injects (k even) or repairs (k odd) the entry of an order
  function automatic operation_t directed_host_write(int case_number,
                                                     logic [ACCOUNT_ID_WIDTH-1:0] account,
                                                     logic [INSTRUMENT_ID_WIDTH-1:0] instrument);
    operation_t op;
    int base;
    int way;
    op = '0;
    op.source = SOURCE_HOST;
    op.host_write = 1'b1;
    op.inject = case_number % 2 == 0;
    op.data = {
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom
    };
    // cases after the parity cases: open values next to the wrap, then an empty entry again
    if (case_number >= ParityCases) begin
      account_exposure_t entry;
      entry = '0;
      if (case_number == ParityCases) entry.open_notional_buy = 64'hFFFF_FFFF_FFFF_FFFE;
      if (case_number == ParityCases + 1) entry.open_quantity_buy = 48'hFFFF_FFFF_FFFE;
      op.inject = 1'b0;
      op.host_table = TABLE_ACCOUNT_EXPOSURE;
      op.index = TABLE_INDEX_WIDTH'(account[AccountIndexWidth-1:0]);
      op.data[ACCOUNT_EXPOSURE_WIDTH-1:0] = entry;
    end else if (case_number < ParityCases / 2) begin
      op.host_table = TABLE_ACCOUNT_EXPOSURE;
      op.index = TABLE_INDEX_WIDTH'(account[AccountIndexWidth-1:0]);
      op.data[ACCOUNT_EXPOSURE_WIDTH-1:0] = model_exposure[int'(op.index)];
    end else begin
      base = int'(bucket_of(account, instrument)) * POSITION_WAYS;
      way  = 0;
      for (int index = POSITION_WAYS - 1; index >= 0; index--) begin
        if (model_position[base+index].valid && model_position[base+index].account == account
            && model_position[base+index].instrument == instrument) begin
          way = index;
        end
      end
      op.host_table = TABLE_POSITION;
      op.index = TABLE_INDEX_WIDTH'(unsigned'(base + way));
      op.data[POSITION_ENTRY_WIDTH-1:0] = model_position[base+way];
    end
    return op;
  endfunction

  // host read targets, mostly the entries in use
  function automatic int random_account_index();
    if (percent(80)) begin
      return int'(hot_account[$urandom_range(HotAccounts-1, 0)][AccountIndexWidth-1:0]);
    end
    return int'($urandom_range(NUM_ACCOUNTS - 1, 0));
  endfunction

  function automatic int random_position_index();
    int pair;
    pair = int'($urandom_range(HotPairs - 1, 0));
    if (percent(80)) begin
      return int'(bucket_of(pair_account[pair], pair_instrument[pair])) * POSITION_WAYS +
          int'($urandom_range(POSITION_WAYS - 1, 0));
    end
    return int'($urandom_range(PositionEntries - 1, 0));
  endfunction

  // host access state
  logic                         host_active;
  logic                         host_release;
  logic                         host_drop;
  int                           host_operation;
  int                           host_rise;
  logic                         host_read_table_exposure;
  logic [TABLE_INDEX_WIDTH-1:0] host_read_index;
  logic [    STAGING_WIDTH-1:0] host_versions            [$];
  logic                         host_version_bad         [$];

  task automatic add_host_version();
    if (!host_active || host_operation >= 0) begin
      return;
    end
    if (host_read_table_exposure) begin
      host_versions.push_back(STAGING_WIDTH'(model_exposure[int'(host_read_index)]));
      host_version_bad.push_back(model_exposure_bad[int'(host_read_index)]);
    end else begin
      host_versions.push_back(STAGING_WIDTH'(model_position[int'(host_read_index)]));
      host_version_bad.push_back(model_position_bad[int'(host_read_index)]);
    end
  endtask

  task automatic fail(string message);
    errors++;
    if (errors <= FailPrintLimit) begin
      $display("ERROR cycle %0d: %s", cycle, message);
    end
  endtask

  // distances from an injected or a repairing host write to the next operation on its entry
  task automatic note_host_followers(operation_t op);
    int account;
    int bucket;
    int kind;
    if (op.source == SOURCE_HOST) begin
      if (op.host_table == TABLE_ACCOUNT_EXPOSURE) begin
        kind = op.inject ? 1 : model_exposure_bad[int'(op.index)] ? 2 : 0;
        host_account_cycle[int'(op.index)] = cycle;
        host_account_kind[int'(op.index)] = kind;
      end else begin
        kind = op.inject ? 1 : model_position_bad[int'(op.index)] ? 2 : 0;
        host_bucket_cycle[int'(op.index)/POSITION_WAYS] = cycle;
        host_bucket_kind[int'(op.index)/POSITION_WAYS] = kind;
      end
      return;
    end
    if (!uses_state(op)) begin
      return;
    end
    account = int'(op.account[AccountIndexWidth-1:0]);
    bucket  = int'(bucket_of(op.account, op.instrument));
    if (cycle - host_account_cycle[account] <= 8) begin
      if (host_account_kind[account] == 1) inject_followers[0][cycle-host_account_cycle[account]]++;
      if (host_account_kind[account] == 2) repair_followers[0][cycle-host_account_cycle[account]]++;
    end
    if (cycle - host_bucket_cycle[bucket] <= 8) begin
      if (host_bucket_kind[bucket] == 1) inject_followers[1][cycle-host_bucket_cycle[bucket]]++;
      if (host_bucket_kind[bucket] == 2) repair_followers[1][cycle-host_bucket_cycle[bucket]]++;
    end
  endtask

  // commit of one operation: expected results from the model, the apply decision, the model update
  task automatic commit_operation(int id);
    operation_t op;
    operation_t probe;
    logic apply;
    int account;
    int bucket;

    op = operations[id];
    op.commit_cycle = cycle;
    probe = op;
    model_exposure_operation(probe, 1'b0);
    model_position_operation(probe, 1'b0);
    op.exposure_fail   = probe.exposure_fail;
    op.exposure_parity = probe.exposure_parity;
    op.exposure_index  = probe.exposure_index;
    op.position_fail   = probe.position_fail;
    op.position_parity = probe.position_parity;
    op.position_index  = probe.position_index;
    case (op.source)
      SOURCE_ORDER:
      apply = !op.framing && !op.other_fail && op.exposure_fail == '0 && op.position_fail == '0
          && percent(90);
      SOURCE_REPORT:
      apply = op.found && !op.exposure_parity && !op.position_parity && !op.other_fail;
      SOURCE_HOST: apply = 1'b1;
      default: apply = 1'b0;
    endcase
    if (id == 0) begin
      apply = op.exposure_fail == '0 && op.position_fail == '0;
    end
    op.apply = apply;
    note_host_followers(op);
    if (apply) begin
      probe = op;
      model_exposure_operation(probe, 1'b1);
      model_position_operation(probe, 1'b1);
    end
    operations[id] = op;
    committed_at[cycle] = id;
    add_host_version();

    // statistics
    if (op.exposure_fail[int'(REASON_EXPOSURE)]) exposure_fails++;
    if (op.position_fail[int'(REASON_SHORT_SELL)]) short_sell_fails++;
    if (op.position_fail[int'(REASON_POSITION_FULL)]) full_fails++;
    if (op.exposure_parity || op.position_parity) parity_events++;
    if (id == 1 && op.exposure_fail[int'(REASON_EXPOSURE)]) limit_case_seen++;
    if (id == 0 && (!apply || op.exposure_fail != '0)) begin
      fail("the first order of the limit case was not released");
    end
    account = -1;
    bucket  = -1;
    if (uses_state(op)) begin
      account = int'(op.account[AccountIndexWidth-1:0]);
      bucket  = int'(bucket_of(op.account, op.instrument));
    end else if (op.source == SOURCE_HOST && op.host_table == TABLE_ACCOUNT_EXPOSURE) begin
      account = int'(op.index);
    end else if (op.source == SOURCE_HOST) begin
      bucket = int'(op.index) / POSITION_WAYS;
    end
    // distance to the last applied operation on the same entry
    if (account >= 0) begin
      if (cycle - last_account_commit[account] <= 8) begin
        account_spacing[cycle-last_account_commit[account]]++;
        if (cycle - last_account_commit[account] == 2) begin
          if (last_account_source[account] == SOURCE_REPORT && op.source == SOURCE_ORDER) begin
            report_then_order++;
          end
          if (last_account_source[account] == SOURCE_ORDER && op.source == SOURCE_REPORT) begin
            order_then_report++;
          end
        end
      end
      if (apply) begin
        last_account_commit[account] = cycle;
        last_account_source[account] = op.source;
      end
    end
    if (bucket >= 0) begin
      if (cycle - last_bucket_commit[bucket] <= 8) begin
        bucket_spacing[cycle-last_bucket_commit[bucket]]++;
      end
      if (apply) begin
        last_bucket_commit[bucket] = cycle;
      end
    end
  endtask

  // result of one unit in C0 + 2
  task automatic check_result(string unit, logic valid, source_e source, reason_vector_t fail_bits,
                              logic parity_error, table_e parity_table,
                              logic [TABLE_INDEX_WIDTH-1:0] parity_index);
    operation_t op;
    reason_vector_t expected_fail;
    logic expected_parity;
    logic [TABLE_INDEX_WIDTH-1:0] expected_index;
    table_e expected_table;

    if (!committed_at.exists(cycle - 2)) begin
      if (valid) begin
        fail($sformatf("%s result without an operation", unit));
      end
      return;
    end
    op = operations[committed_at[cycle-2]];
    if (unit == "exposure") begin
      expected_fail   = op.exposure_fail;
      expected_parity = op.exposure_parity;
      expected_index  = op.exposure_index;
      expected_table  = TABLE_ACCOUNT_EXPOSURE;
    end else begin
      expected_fail   = op.position_fail;
      expected_parity = op.position_parity;
      expected_index  = op.position_index;
      expected_table  = TABLE_POSITION;
    end
    if (!valid || source != op.source) begin
      fail($sformatf(
           "%s result missing or of the wrong source for operation %0d", unit, committed_at[cycle-2]
           ));
      return;
    end
    if (fail_bits != expected_fail || parity_error != expected_parity
        || (expected_parity && (parity_table != expected_table || parity_index != expected_index)))
    begin
      fail($sformatf(
           "%s result of operation %0d (source %0d): fail %h parity %0b index %0d, %s %h %0b %0d",
           unit,
           committed_at[cycle-2],
           op.source,
           fail_bits,
           parity_error,
           parity_index,
           "expected",
           expected_fail,
           expected_parity,
           expected_index
           ));
    end
  endtask

  // host acks
  task automatic check_host();
    logic exposure_ack;
    logic position_ack;
    operation_t op;
    logic [STAGING_WIDTH-1:0] data;
    logic parity_error;
    logic matched;

    exposure_ack = exposure_table.ack;
    position_ack = position_table.ack;
    if (!host_active) begin
      if (exposure_ack || position_ack) begin
        fail("host ack without a request");
      end
      return;
    end
    if (host_read_table_exposure ? position_ack : exposure_ack) begin
      fail("host ack from the wrong table");
    end
    if (!(host_read_table_exposure ? exposure_ack : position_ack)) begin
      if (cycle - host_rise > HostAccessLimit) begin
        fail("host access did not complete in time");
        host_active  = 1'b0;
        host_release = 1'b1;
      end
      return;
    end
    if (cycle - host_rise > host_latency_max) begin
      host_latency_max = cycle - host_rise;
    end
    if (host_operation >= 0) begin
      op = operations[host_operation];
      if (op.commit_cycle < 0 || cycle < op.commit_cycle + 3) begin
        fail("host write acknowledged before it was applied");
      end
    end else begin
      data = host_read_table_exposure ? exposure_table.read_data : position_table.read_data;
      parity_error = host_read_table_exposure ? exposure_table.parity_error
          : position_table.parity_error;
      matched = 1'b0;
      foreach (host_versions[version]) begin
        if (data == host_versions[version] && parity_error == host_version_bad[version]) begin
          matched = 1'b1;
        end
      end
      if (!matched) begin
        fail($sformatf(
             "host read of table %0d entry %0d returned %h parity %0b, expected %h %0b",
             host_read_table_exposure ? 7 : 8,
             host_read_index,
             data,
             parity_error,
             host_versions[0],
             host_version_bad[0]
             ));
      end
    end
    host_active  = 1'b0;
    host_release = 1'b1;
  endtask

  task automatic start_host_read(logic exposure_table_read, int index);
    host_active = 1'b1;
    host_operation = -1;
    host_rise = cycle;
    host_read_table_exposure = exposure_table_read;
    host_read_index = TABLE_INDEX_WIDTH'(unsigned'(index));
    host_versions.delete();
    host_version_bad.delete();
    add_host_version();
    host_reads++;
  endtask

  task automatic start_host_write(int id, int forced_commit);
    host_active = 1'b1;
    host_operation = id;
    host_rise = cycle;
    host_read_table_exposure = operations[id].host_table == TABLE_ACCOUNT_EXPOSURE;
    operations[id].ready = cycle + HOST_COMMIT_AFTER_REQUEST;
    operations[id].commit_cycle = -1;
    if (forced_commit >= 0) begin
      forced_commit_at[forced_commit] = id;
    end else begin
      host_ready_at[operations[id].ready] = id;
    end
    host_writes++;
  endtask

  // table port drive
  task automatic drive_host();
    operation_t op;
    logic [STAGING_WIDTH-1:0] junk;
    junk = {
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom
    };
    // the request stays up in the cycle of its ack, then drops for at least a cycle
    if (host_release) begin
      host_release = 1'b0;
      host_drop = 1'b1;
      return;
    end
    exposure_table.request <= 1'b0;
    position_table.request <= 1'b0;
    exposure_table.bank <= 1'($urandom);
    position_table.bank <= 1'($urandom);
    if (!host_active) begin
      exposure_table.write <= 1'($urandom);
      position_table.write <= 1'($urandom);
      exposure_table.index <= TABLE_INDEX_WIDTH'($urandom);
      position_table.index <= TABLE_INDEX_WIDTH'($urandom);
      exposure_table.write_data <= junk;
      position_table.write_data <= junk;
      exposure_table.inject <= 1'($urandom);
      position_table.inject <= 1'($urandom);
      return;
    end
    if (host_operation >= 0) begin
      op = operations[host_operation];
    end else begin
      op = '0;
      op.index = host_read_index;
      op.data = junk;
      op.inject = 1'($urandom);
    end
    if (host_read_table_exposure) begin
      exposure_table.request <= 1'b1;
      exposure_table.write <= host_operation >= 0;
      exposure_table.table_id <= TABLE_ACCOUNT_EXPOSURE;
      exposure_table.index <= op.index;
      exposure_table.write_data <= op.data;
      exposure_table.inject <= op.inject;
    end else begin
      position_table.request <= 1'b1;
      position_table.write <= host_operation >= 0;
      position_table.table_id <= TABLE_POSITION;
      position_table.index <= op.index;
      position_table.write_data <= op.data;
      position_table.inject <= op.inject;
    end
  endtask

  // drive of the pipeline inputs for this cycle
  task automatic drive_pipeline();
    operation_t op;
    logic [NUM_FIELDS-1:0] present;

    // order keys in c14, junk in other cycles
    order_record.key_valid <= key_at.exists(cycle);
    if (key_at.exists(cycle)) begin
      op = operations[key_at[cycle]];
      present = NUM_FIELDS'($urandom);
      present[int'(FIELD_ACCOUNT)] = op.account_present;
      present[int'(FIELD_INSTRUMENT)] = op.instrument_present;
      order_record.matched <= op.matched;
      order_record.kind <= op.kind;
      order_record.present <= present;
      order_record.account_in_range <= op.account_in_range;
      order_record.instrument_in_range <= op.instrument_in_range;
      order_record.account <= op.account;
      order_record.instrument <= op.instrument;
      order_record.side <= op.side;
    end else begin
      order_record.matched <= 1'($urandom);
      order_record.kind <= 3'($urandom);
      order_record.present <= 8'($urandom);
      order_record.account_in_range <= 1'($urandom);
      order_record.instrument_in_range <= 1'($urandom);
      order_record.account <= 16'($urandom);
      order_record.instrument <= 16'($urandom);
      order_record.side <= side_e'($urandom_range(2, 0));
    end

    // account limits in c18
    config_bus.valid <= config_at.exists(cycle);
    if (config_at.exists(cycle)) begin
      config_bus.account <= operations[config_at[cycle]].limits;
    end else begin
      config_bus.account <= random_limits();
    end

    // commit strobe, stateless pass bits of an order
    commit.c0 <= committed_at.exists(cycle);
    commit.source <= source_e'($urandom_range(2, 0));
    commit.host_table <= table_e'($urandom_range(14, 0));
    check.valid <= 1'b0;
    check.fail <= reason_vector_t'($urandom);
    if (committed_at.exists(cycle)) begin
      op = operations[committed_at[cycle]];
      commit.source <= op.source;
      if (op.source == SOURCE_HOST) begin
        commit.host_table <= op.host_table;
      end
      if (op.source == SOURCE_ORDER) begin
        check.valid <= 1'b1;
        check.fail[int'(REASON_FRAMING)] <= op.framing;
      end
    end

    // book in C1
    book.valid <= committed_at.exists(cycle - 1);
    book.kind <= 3'($urandom);
    book.source <= source_e'($urandom_range(2, 0));
    book.account <= 16'($urandom);
    book.instrument <= 16'($urandom);
    book.side <= side_e'($urandom_range(2, 0));
    book.effective <= 1'($urandom);
    book.reserve_quantity_old <= $urandom;
    book.reserve_quantity_new <= $urandom;
    book.reserve_notional_old <= random64();
    book.reserve_notional_new <= random64();
    book.inserts <= 1'($urandom);
    book.ends <= 1'($urandom);
    book.filled <= $urandom;
    if (committed_at.exists(cycle - 1)) begin
      op = operations[committed_at[cycle-1]];
      book.source <= op.source;
      book.account <= op.account;
      book.instrument <= op.instrument;
      book.side <= op.side;
      book.effective <= op.source != SOURCE_HOST && op.effective;
      if (op.source != SOURCE_HOST) begin
        book.reserve_quantity_old <= op.old_quantity;
        book.reserve_quantity_new <= op.new_quantity;
        book.reserve_notional_old <= op.old_notional;
        book.reserve_notional_new <= op.new_notional;
        book.inserts <= op.inserts;
        book.ends <= op.ends;
        book.filled <= op.filled;
      end
    end

    // apply decision in C0 + 2
    commit.apply_valid <= committed_at.exists(cycle - 2);
    commit.apply <= 1'($urandom);
    if (committed_at.exists(cycle - 2)) begin
      commit.apply <= operations[committed_at[cycle-2]].apply;
    end

    // report prefetch
    prefetch.valid <= prefetch_at.exists(cycle);
    prefetch.found <= 1'($urandom);
    prefetch.account <= 16'($urandom);
    prefetch.instrument <= 16'($urandom);
    prefetch.side <= side_e'($urandom_range(2, 0));
    if (prefetch_at.exists(cycle)) begin
      op = operations[prefetch_at[cycle]];
      prefetch.found <= op.found;
      prefetch.account <= op.account;
      prefetch.instrument <= op.instrument;
      prefetch.side <= op.side;
    end
  endtask

  // main
  initial begin
    int unsigned seed;
    int operation_budget;
    int load;
    logic order_due;
    logic report_due;
    logic covered;
    logic host_due;
    int started;
    int next_order;
    int next_report;
    int last_prefetch;
    int last_commit;
    int traffic_end;
    int id;
    int search;
    logic [BucketWidth-1:0] crowded_bucket;
    logic final_phase;
    int final_index;
    int pair;

    seed = DefaultSeed;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(signed'(seed)));
    operation_budget = DefaultOperations;
    void'($value$plusargs("operations=%d", operation_budget));
    load = 70;
    void'($value$plusargs("load=%d", load));
    $display("exposure: seed %0d, %0d operations, load %0d, %0d accounts, %0d buckets", seed,
             operation_budget, load, NUM_ACCOUNTS, NUM_POSITION_BUCKETS);

    // hot accounts, eleven pairs in one bucket and a few others
    for (int index = 0; index < HotAccounts; index++) begin
      hot_account[index] = ACCOUNT_ID_WIDTH'($urandom_range(NUM_ACCOUNTS - 1, 0));
    end
    pair_account[0] = hot_account[0];
    pair_instrument[0] = INSTRUMENT_ID_WIDTH'($urandom_range(NUM_INSTRUMENTS - 1, 0));
    crowded_bucket = bucket_of(pair_account[0], pair_instrument[0]);
    pair = 1;
    search = 0;
    while (pair < CrowdedPairs && search < 1000000) begin
      logic [ACCOUNT_ID_WIDTH-1:0] account;
      logic [INSTRUMENT_ID_WIDTH-1:0] instrument;
      logic fresh;
      account = hot_account[$urandom_range(HotAccounts-1, 0)];
      instrument = INSTRUMENT_ID_WIDTH'($urandom_range(NUM_INSTRUMENTS - 1, 0));
      fresh = bucket_of(account, instrument) == crowded_bucket;
      for (int other = 0; other < pair; other++) begin
        if (pair_account[other] == account && pair_instrument[other] == instrument) fresh = 1'b0;
      end
      if (fresh) begin
        pair_account[pair] = account;
        pair_instrument[pair] = instrument;
        pair++;
      end
      search++;
    end
    if (pair < CrowdedPairs) begin
      $display("ERROR: no %0d pairs share a bucket", CrowdedPairs);
      $display("TEST FAILED");
      $fatal(1);
    end
    for (int index = CrowdedPairs; index < HotPairs; index++) begin
      pair_account[index] = hot_account[$urandom_range(HotAccounts-1, 0)];
      pair_instrument[index] = INSTRUMENT_ID_WIDTH'($urandom_range(NUM_INSTRUMENTS - 1, 0));
    end
    foreach (account_limits[account]) begin
      account_limits[account] = random_limits();
    end
    account_limits[hot_account[0][AccountIndexWidth-1:0]].open_quantity_limit_buy = 32'd10;
    account_limits[hot_account[0][AccountIndexWidth-1:0]].open_notional_limit_buy = '1;

    foreach (model_exposure[index]) begin
      model_exposure[index] = '0;
      model_exposure_bad[index] = 1'b0;
      last_account_commit[index] = -100;
      last_account_source[index] = SOURCE_HOST;
    end
    foreach (model_position[index]) begin
      model_position[index] = '0;
      model_position_bad[index] = 1'b0;
    end
    foreach (last_bucket_commit[index]) last_bucket_commit[index] = -100;
    foreach (host_account_cycle[index]) host_account_cycle[index] = -100;
    foreach (host_bucket_cycle[index]) host_bucket_cycle[index] = -100;
    foreach (inject_followers[table_index, spacing]) begin
      inject_followers[table_index][spacing] = 0;
      repair_followers[table_index][spacing] = 0;
    end
    foreach (account_spacing[index]) begin
      account_spacing[index] = 0;
      bucket_spacing[index]  = 0;
    end
    errors = 0;
    report_then_order = 0;
    order_then_report = 0;
    exposure_fails = 0;
    short_sell_fails = 0;
    full_fails = 0;
    parity_events = 0;
    freed_entries = 0;
    host_reads = 0;
    host_writes = 0;
    limit_case_seen = 0;
    host_latency_max = 0;

    // reset and init sweep
    cycle = 0;
    rst_n = 1'b0;
    exposure_ctrl.init_start = 1'b0;
    position_ctrl.init_start = 1'b0;
    host_active = 1'b0;
    host_release = 1'b0;
    host_drop = 1'b0;
    drive_host();
    drive_pipeline();
    repeat (4) @(posedge clk);
    #0.1 rst_n = 1'b1;
    @(posedge clk);
    #0.1 exposure_ctrl.init_start = 1'b1;
    position_ctrl.init_start = 1'b1;
    @(posedge clk);
    #0.1 exposure_ctrl.init_start = 1'b0;
    position_ctrl.init_start = 1'b0;
    while (!(exposure_ctrl.init_done && position_ctrl.init_done)) begin
      @(posedge clk);
      #0.1;
    end

    // traffic, then a drain, then the read-back of every entry
    cycle = 100;
    started = 0;
    next_order = cycle;
    next_report = cycle + 8;
    last_prefetch = 0;
    last_commit = 0;
    traffic_end = 0;
    final_phase = 1'b0;
    final_index = 0;
    forever begin
      @(posedge clk);
      #0.1;
      cycle++;

      // outputs of this cycle
      check_result("exposure", exposure_result.valid, exposure_result.source, exposure_result.fail,
                   exposure_result.parity_error, exposure_result.parity_table,
                   exposure_result.parity_index);
      check_result("position", position_result.valid, position_result.source, position_result.fail,
                   position_result.parity_error, position_result.parity_table,
                   position_result.parity_index);
      check_host();

      // directed cases: an order with a host write on its entry 2, 3 or 6 cycles before its C0
      if (cycle >= DirectedStart && cycle < DirectedStart + DirectedCases * DirectedGap
          && (cycle - DirectedStart) % DirectedGap == 0) begin
        int case_number;
        int distance;
        case_number = (cycle - DirectedStart) / DirectedGap;
        distance = case_number / 2 % 3 == 0 ? 2 : case_number / 2 % 3 == 1 ? 3 : 6;
        if (case_number >= ParityCases) begin
          distance = 2;
        end
        id = operations.size();
        operations.push_back(new_order(id));
        operations[id].matched = 1'b1;
        operations[id].kind = 3'(ORDER_NEW);
        operations[id].account_present = 1'b1;
        operations[id].account_in_range = 1'b1;
        operations[id].instrument_present = 1'b1;
        operations[id].instrument_in_range = 1'b1;
        operations[id].account = pair_account[1];
        operations[id].instrument = pair_instrument[1];
        operations[id].limits = account_limits[pair_account[1][AccountIndexWidth-1:0]];
        operations[id].framing = 1'b0;
        operations[id].other_fail = 1'b0;
        operations[id].effective = 1'b1;
        operations[id].inserts = 1'b1;
        if (case_number >= ParityCases) begin
          operations[id].side = SIDE_BUY;
          operations[id].limits.open_quantity_limit_buy = '1;
          operations[id].limits.open_notional_limit_buy = '1;
          operations[id].old_quantity = '0;
          operations[id].old_notional = '0;
          operations[id].new_quantity = 32'd5;
          operations[id].new_notional = 64'd5;
        end
        if (case_number == ParityCases || case_number == ParityCases + 1) begin
          wrap_orders.push_back(id);
        end
        key_at[cycle+C_KEYS] = id;
        config_at[cycle+C_CONFIG] = id;
        order_commit_at[cycle+C_COMMIT] = id;
        directed_rise_at[cycle+C_COMMIT-distance-HOST_COMMIT_AFTER_REQUEST] = case_number;
      end

      // new orders, c0 now
      order_due = cycle >= RandomStart && percent(load);
      if (started < operation_budget && cycle >= next_order && (started < 2 || order_due)) begin
        id = operations.size();
        operations.push_back(new_order(id));
        key_at[cycle+C_KEYS] = id;
        config_at[cycle+C_CONFIG] = id;
        order_commit_at[cycle+C_COMMIT] = id;
        next_order = cycle + MSG_SPACING +
            (started < 2 || percent(load + 10) ? 0 : int'($urandom_range(6, 0)));
        started++;
      end

      // new reports, r_sched now
      report_due = cycle >= RandomStart && percent(load);
      if (started < operation_budget && cycle >= next_report && report_due) begin
        int first;
        int prefetch_cycle;
        id = operations.size();
        operations.push_back(new_report());
        first = cycle + 8 > last_prefetch + 1 ? cycle + 8 : last_prefetch + 1;
        prefetch_cycle = first + int'($urandom_range(unsigned'(cycle + 16 - first), 0));
        prefetch_at[prefetch_cycle] = id;
        last_prefetch = prefetch_cycle;
        report_ready_at[cycle+T_R] = id;
        operations[id].ready = cycle + T_R;
        // a report now and then comes late even at full load, so that reports and orders drift
        // against each other
        next_report = cycle + MSG_SPACING;
        if (!percent(load + 10) || percent(4)) begin
          next_report += int'($urandom_range(5, 1));
        end
        started++;
      end
      if (report_ready_at.exists(cycle)) begin
        ready_queue.push_back(report_ready_at[cycle]);
      end
      if (host_ready_at.exists(cycle)) begin
        ready_queue.push_back(host_ready_at[cycle]);
      end

      // host accesses
      host_due = !host_active && !host_release && !host_drop && !final_phase
          && started < operation_budget && cycle >= RandomStart && percent(10);
      if (directed_rise_at.exists(cycle)) begin
        if (host_active || host_release) begin
          fail("a directed host write found the host port busy");
        end
        id = operations.size();
        operations.push_back(directed_host_write(
                             directed_rise_at[cycle], pair_account[1], pair_instrument[1]));
        start_host_write(id, cycle + HOST_COMMIT_AFTER_REQUEST);
      end else if (host_drop) begin
        host_drop = 1'b0;
      end else if (host_due && percent(60)) begin
        id = operations.size();
        operations.push_back(new_host_write());
        start_host_write(id, -1);
        started++;
      end else if (host_due) begin
        if (percent(50)) begin
          start_host_read(1'b1, random_account_index());
        end else begin
          start_host_read(1'b0, random_position_index());
        end
      end else if (final_phase && !host_active && !host_release) begin
        if (final_index == NUM_ACCOUNTS + PositionEntries) begin
          break;
        end
        if (final_index < NUM_ACCOUNTS) begin
          start_host_read(1'b1, final_index);
        end else begin
          start_host_read(1'b0, final_index - NUM_ACCOUNTS);
        end
        final_index++;
      end

      // sequencer: orders at c25, then reports and host writes in ready order
      if (order_commit_at.exists(cycle)) begin
        commit_operation(order_commit_at[cycle]);
        last_commit = cycle;
      end else if (forced_commit_at.exists(cycle)) begin
        commit_operation(forced_commit_at[cycle]);
        last_commit = cycle;
      end else if (cycle >= last_commit + COMMIT_SPACING && !order_commit_at.exists(
              cycle + 1
          ) && ready_queue.size() > 0 && operations[ready_queue[0]].ready <= cycle) begin
        id = ready_queue.pop_front();
        if (cycle - operations[id].ready > CommitDelayLimit) begin
          fail($sformatf(
               "testbench sequencer held operation %0d for %0d cycles",
               id,
               cycle - operations[id].ready
               ));
        end
        commit_operation(id);
        last_commit = cycle;
      end

      drive_pipeline();
      drive_host();

      // the end of the traffic
      if (started >= operation_budget && traffic_end == 0) begin
        traffic_end = cycle;
      end
      if (traffic_end != 0 && !final_phase && cycle > traffic_end + DrainCycles && !host_active
          && !host_release && !host_drop) begin
        final_phase = 1'b1;
      end
      if (cycle > 100 + 40 * operation_budget + 20 * (NUM_ACCOUNTS + PositionEntries)) begin
        fail("time-out");
        break;
      end
    end

    // coverage of the intended hazards
    $display("exposure: %0d operations, %0d host reads, %0d host writes, longest access %0d cycles",
             operations.size(), host_reads, host_writes, host_latency_max);
    $display(
        "exposure: %0d exposure, %0d short-sell, %0d position-full fails, %0d parity, %0d freed",
        exposure_fails, short_sell_fails, full_fails, parity_events, freed_entries);
    for (int spacing = 2; spacing <= 8; spacing++) begin
      $display(
          "exposure: %0d cycles after an applied operation: %0d on its account, %0d on its bucket",
          spacing, account_spacing[spacing], bucket_spacing[spacing]);
      if (account_spacing[spacing] == 0 || bucket_spacing[spacing] == 0) begin
        fail($sformatf("no two operations on one entry %0d cycles apart", spacing));
      end
    end
    $display("exposure: report then order 2 cycles apart %0d, order then report %0d",
             report_then_order, order_then_report);
    if (report_then_order == 0 || order_then_report == 0) begin
      fail("no report and order on one account two cycles apart");
    end
    foreach (inject_followers[table_index]) begin
      $display(
          "exposure: table %0d, operations 2, 3 and 6 cycles after an injected write %0d %0d %0d",
          table_index + 7, inject_followers[table_index][2], inject_followers[table_index][3],
          inject_followers[table_index][6]);
      $display(
          "exposure: table %0d, operations 2, 3 and 6 cycles after a repairing write %0d %0d %0d",
          table_index + 7, repair_followers[table_index][2], repair_followers[table_index][3],
          repair_followers[table_index][6]);
      for (int spacing = 2; spacing <= 6; spacing++) begin
        covered = inject_followers[table_index][spacing] != 0
            && repair_followers[table_index][spacing] != 0;
        if ((spacing == 2 || spacing == 3 || spacing == 6) && !covered) begin
          fail($sformatf(
               "table %0d: no operation %0d cycles after an injected or repairing write",
               table_index + 7,
               spacing
               ));
        end
      end
    end
    foreach (wrap_orders[index]) begin
      if (!operations[wrap_orders[index]].exposure_fail[int'(REASON_EXPOSURE)]) begin
        fail("an order over an all-ones limit was not expected to fail EXPOSURE");
      end
    end
    if (limit_case_seen != 1) begin
      fail("the second order of the limit case did not fail EXPOSURE");
    end
    if (exposure_fails == 0 || short_sell_fails == 0 || full_fails == 0 || parity_events == 0
        || freed_entries == 0) begin
      fail("a check or a free was never reached");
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
