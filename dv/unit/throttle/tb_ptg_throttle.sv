module tb_ptg_throttle;
  import ptg_pkg::*;

  parameter int NUM_ACCOUNTS = 16;
  parameter bit RATIO_EN = 1'b1;

  localparam int NumInstruments = 64;
  localparam int AccountIndexWidth = $clog2(NUM_ACCOUNTS);
  localparam int HotSessions = 3;
  localparam int HotAccounts = 3;
  localparam int HostAccessLimit = 50;
  localparam int FailPrintLimit = 30;
  localparam int DefaultCycles = 40000;
  localparam int TimeStep = 3;
  localparam int PokeGap = 150;

  typedef struct {
    source_e                     source;
    int                          start;
    int                          key;
    int                          commit;
    // orders
    logic [SESSION_WIDTH-1:0]    session;
    logic [ACCOUNT_ID_WIDTH-1:0] account;
    logic                        account_present;
    logic                        account_in_range;
    logic                        matched;
    logic [2:0]                  kind;
    logic                        framing;
    logic                        other_fail;
    logic                        bank;
    logic [TIME_WIDTH-1:0]       now;
    // host writes of tables 10 and 11
    logic                        host_write;
    table_e                      host_table;
    int                          host_index;
    account_throttle_t           host_entry;
    logic                        host_bad;
    // reports
    logic                        fill;
    logic                        found;
    logic                        unknown;
    // results
    logic                        apply;
    reason_vector_t              fail;
    logic                        parity;
    table_e                      parity_table;
    int                          parity_index;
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
  ptg_session_if throttle_session ();
  ptg_record_if report_record ();
  ptg_prefetch_if prefetch ();
  ptg_account_read_if account_read ();
  ptg_commit_if commit ();
  ptg_result_if result ();
  ptg_table_if throttle_table ();
  ptg_ctrl_if throttle_ctrl ();
  ptg_status_if status ();
  ptg_ctrl_if lookup_ctrl ();
  ptg_table_if lookup_table ();

  logic s_ref_ready;

  ptg_throttle #(
      .NUM_ACCOUNTS(NUM_ACCOUNTS),
      .RATIO_EN    (RATIO_EN)
  ) u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .order_record    (order_record),
      .config_in       (config_bus),
      .check           (check),
      .throttle_session(throttle_session),
      .report_record   (report_record),
      .prefetch        (prefetch),
      .account_read    (account_read),
      .commit          (commit),
      .result          (result),
      .table_access    (throttle_table),
      .ctrl            (throttle_ctrl)
  );

  // the lookup holds the account config of both banks and answers the report reads
  ptg_lookup #(
      .NUM_ACCOUNTS   (NUM_ACCOUNTS),
      .NUM_INSTRUMENTS(NumInstruments)
  ) u_lookup (
      .clk             (clk),
      .rst_n           (rst_n),
      .record          (order_record),
      .config_out      (config_bus),
      .s_ref_valid     (1'b0),
      .s_ref_ready     (s_ref_ready),
      .s_ref_instrument('0),
      .s_ref_price     ('0),
      .status          (status),
      .ctrl            (lookup_ctrl),
      .table_access    (lookup_table),
      .account_read    (account_read)
  );

  // reference model
  session_config_t          session_config    [           2] [NUM_SESSIONS];
  account_config_t          account_config    [           2] [NUM_ACCOUNTS];
  logic                     account_config_bad[           2] [NUM_ACCOUNTS];
  logic              [63:0] model_session_tat [NUM_SESSIONS];
  logic                     model_session_bad [NUM_SESSIONS];
  account_throttle_t        model_account     [NUM_ACCOUNTS];
  logic                     model_account_bad [NUM_ACCOUNTS];

  assign throttle_session.entry  = session_config[throttle_session.bank][throttle_session.session];
  assign throttle_session.parity = 1'b0;

  // stimulus bins
  int session_fails;
  int account_fails;
  int ratio_fails;
  int zero_interval_releases;
  int window_rollovers;
  int fill_credits;
  int saturations;
  int releases;
  int random_holds;
  int parity_order_account;
  int parity_order_session;
  int parity_report_config;
  int parity_report_entry;
  int session_pairs;
  int account_spacing[9];
  int last_session_apply[NUM_SESSIONS];
  int last_account_apply[NUM_ACCOUNTS];
  int host_reads[2];
  int host_latency_max;
  int host_writes[2];
  int host_write_injects;
  int host_write_repairs;
  int session_forwards;
  int account_forwards;
  int window_downs;
  int shift_downs;
  int shift_turnovers;
  int fills_behind;
  int last_host_write_commit;
  table_e last_host_write_table;
  int last_host_write_index;

  function automatic logic percent(int chance);
    return $urandom_range(99, 0) < chance;
  endfunction

  function automatic logic [63:0] random64();
    return {$urandom, $urandom};
  endfunction

  task automatic fail(string message);
    errors++;
    if (errors <= FailPrintLimit) begin
      $display("ERROR cycle %0d: %s", cycle, message);
    end
  endtask

  // time of a first beat
  logic [63:0] time_base;

  function automatic logic [63:0] time_at(int at);
    return time_base + 64'(TimeStep) * 64'(at);
  endfunction

  // operations and their schedule
  operation_t                        operations     [int];
  int                                next_id;
  int                                key_at         [int];
  int                                report_key_at  [int];
  int                                prefetch_at    [int];
  int                                commit_at      [int];
  int                                order_commit_at[int];
  int                                report_ready   [          $];
  int                                last_commit;
  int                                last_prefetch;

  logic       [   SESSION_WIDTH-1:0] hot_session    [HotSessions];
  logic       [ACCOUNT_ID_WIDTH-1:0] hot_account    [HotAccounts];

  function automatic logic [SESSION_WIDTH-1:0] pick_session();
    if (percent(85)) return hot_session[$urandom_range(HotSessions-1, 0)];
    return SESSION_WIDTH'($urandom);
  endfunction

  function automatic logic [ACCOUNT_ID_WIDTH-1:0] pick_account();
    if (percent(85)) return hot_account[$urandom_range(HotAccounts-1, 0)];
    return ACCOUNT_ID_WIDTH'($urandom_range(NUM_ACCOUNTS - 1, 0));
  endfunction

  function automatic session_config_t random_session_config();
    session_config_t entry;
    entry = '0;
    entry.enable = 1'b1;
    entry.layout = LAYOUT_WIDTH'($urandom);
    entry.gcra_interval = percent(25) ? 32'd0 : 32'($urandom_range(120, 10));
    entry.gcra_tolerance = 32'($urandom_range(60, 0));
    if (percent(5)) entry.gcra_tolerance = $urandom;
    return entry;
  endfunction

  function automatic account_config_t random_account_config();
    account_config_t entry;
    entry = ACCOUNT_CONFIG_WIDTH'({
      random64(), random64(), random64(), random64(), random64(), random64()
    });
    entry.gcra_interval = percent(25) ? 32'd0 : 32'($urandom_range(150, 10));
    entry.gcra_tolerance = 32'($urandom_range(80, 0));
    entry.ratio_enable = percent(75);
    entry.window_shift = 6'($urandom_range(7, 3));
    if (percent(5)) entry.window_shift = 6'($urandom_range(63, 40));
    entry.base_allowance = percent(10) ? 16'd0 : 16'($urandom_range(6, 1));
    entry.fill_ratio = percent(10) ? 16'hFFFF : 16'($urandom_range(3, 0));
    return entry;
  endfunction

  function automatic operation_t blank_operation();
    operation_t op;
    op.source = SOURCE_ORDER;
    op.start = 0;
    op.key = 0;
    op.commit = 0;
    op.session = '0;
    op.account = '0;
    op.account_present = 1'b0;
    op.account_in_range = 1'b0;
    op.matched = 1'b0;
    op.kind = '0;
    op.framing = 1'b0;
    op.other_fail = 1'b0;
    op.bank = 1'b0;
    op.now = '0;
    op.host_write = 1'b0;
    op.host_table = TABLE_ACCOUNT_EXPOSURE;
    op.host_index = 0;
    op.host_entry = '0;
    op.host_bad = 1'b0;
    op.fill = 1'b0;
    op.found = 1'b0;
    op.unknown = 1'b0;
    op.apply = 1'b0;
    op.fail = '0;
    op.parity = 1'b0;
    op.parity_table = TABLE_SESSION_THROTTLE;
    op.parity_index = 0;
    return op;
  endfunction

  // model of one commit: results, and the new state when it is applied
  task automatic model_commit(inout operation_t op);
    logic                   uses;
    logic                   account_uses;
    logic                   session_active;
    logic                   account_active;
    logic                   ratio_active;
    logic                   new_window;
    logic            [31:0] credits;
    logic            [63:0] window;
    logic            [32:0] sum;
    account_config_t        config_entry;
    session_config_t        session_entry;
    int                     account;
    int                     session;
    logic            [63:0] tat;
    logic                   config_bad;

    op.fail = '0;
    op.parity = 1'b0;
    op.parity_table = TABLE_SESSION_THROTTLE;
    op.parity_index = 0;
    op.apply = 1'b0;
    account = int'(op.account[AccountIndexWidth-1:0]);
    session = int'(op.session);

    if (op.source == SOURCE_HOST) begin
      op.apply = 1'b1;
      if (op.host_write && op.host_table == TABLE_SESSION_THROTTLE) begin
        if (model_session_bad[op.host_index] && !op.host_bad) host_write_repairs++;
        model_session_tat[op.host_index]  = op.host_entry.gcra_tat;
        model_session_bad[op.host_index]  = op.host_bad;
        last_session_apply[op.host_index] = cycle;
      end else if (op.host_write) begin
        if (model_account_bad[op.host_index] && !op.host_bad) host_write_repairs++;
        model_account[op.host_index] = op.host_entry;
        if (!RATIO_EN) begin
          model_account[op.host_index].ratio_valid   = 1'b0;
          model_account[op.host_index].ratio_window  = '0;
          model_account[op.host_index].ratio_credits = '0;
        end
        model_account_bad[op.host_index]  = op.host_bad;
        last_account_apply[op.host_index] = cycle;
      end
      if (op.host_write) begin
        host_writes[op.host_table==TABLE_SESSION_THROTTLE]++;
        if (op.host_bad) host_write_injects++;
        last_host_write_commit = cycle;
        last_host_write_table  = op.host_table;
        last_host_write_index  = op.host_index;
      end
      return;
    end

    if (op.source == SOURCE_REPORT) begin
      config_entry = account_config[op.bank][account];
      config_bad = account_config_bad[op.bank][account];
      uses = RATIO_EN && op.found && op.fill;
      if (uses && (config_bad || model_account_bad[account])) begin
        op.parity = 1'b1;
        op.parity_table = config_bad ? TABLE_ACCOUNT_CONFIG : TABLE_ACCOUNT_THROTTLE;
        op.parity_index = account;
        if (config_bad) parity_report_config++;
        else parity_report_entry++;
      end
      op.apply = op.found && !op.unknown && !op.other_fail && !op.parity;
      if (op.apply && uses && config_entry.ratio_enable) begin
        window = op.now >> config_entry.window_shift;
        new_window = !model_account[account].ratio_valid
            || window > model_account[account].ratio_window;
        if (new_window && model_account[account].ratio_valid) window_rollovers++;
        if (model_account[account].ratio_valid && window < model_account[account].ratio_window) begin
          fills_behind++;
        end
        if (new_window) begin
          credits = 32'(config_entry.base_allowance) + 32'(config_entry.fill_ratio);
        end else begin
          sum = 33'(model_account[account].ratio_credits) + 33'(config_entry.fill_ratio);
          credits = sum[32] ? 32'hFFFF_FFFF : sum[31:0];
          if (sum[32]) saturations++;
        end
        if (window > model_account[account].ratio_window) begin
          model_account[account].ratio_window = window;
        end
        model_account[account].ratio_credits = credits;
        model_account[account].ratio_valid   = 1'b1;
        fill_credits++;
        last_account_apply[account] = cycle;
      end
      return;
    end

    // order
    session_entry = session_config[op.bank][session];
    config_entry = account_config[op.bank][account];
    config_bad = account_config_bad[op.bank][account];
    uses = op.matched && (op.kind == 3'(ORDER_NEW) || op.kind == 3'(ORDER_REPLACE)) && !op.framing;
    account_uses = uses && op.account_present && op.account_in_range;
    session_active = uses && session_entry.gcra_interval != 0;
    account_active = account_uses && config_entry.gcra_interval != 0;
    ratio_active = RATIO_EN && account_uses && config_entry.ratio_enable;

    if (session_active
        && !(model_session_tat[session] <= op.now + 64'(session_entry.gcra_tolerance))) begin
      op.fail[int'(REASON_SESSION_THROTTLE)] = 1'b1;
    end
    if (account_active
        && !(model_account[account].gcra_tat <= op.now + 64'(config_entry.gcra_tolerance))) begin
      op.fail[int'(REASON_ACCOUNT_THROTTLE)] = 1'b1;
    end
    window = op.now >> config_entry.window_shift;
    new_window = !model_account[account].ratio_valid
        || window != model_account[account].ratio_window;
    credits = new_window ? 32'(config_entry.base_allowance) : model_account[account].ratio_credits;
    if (ratio_active && credits == 0) begin
      op.fail[int'(REASON_RATIO)] = 1'b1;
    end
    if (account_uses && model_account_bad[account]) begin
      op.parity = 1'b1;
      op.parity_table = TABLE_ACCOUNT_THROTTLE;
      op.parity_index = account;
      parity_order_account++;
    end else if (uses && model_session_bad[session]) begin
      op.parity = 1'b1;
      op.parity_table = TABLE_SESSION_THROTTLE;
      op.parity_index = session;
      parity_order_session++;
    end
    if (uses && model_session_bad[session]) op.parity = 1'b1;
    op.fail[int'(REASON_PARITY)] = op.parity;
    if (cycle - last_host_write_commit == 2) begin
      if (uses && last_host_write_table == TABLE_SESSION_THROTTLE
          && last_host_write_index == session) begin
        session_forwards++;
      end
      if (account_uses && last_host_write_table == TABLE_ACCOUNT_THROTTLE
          && last_host_write_index == account) begin
        account_forwards++;
      end
    end

    if (op.fail[int'(REASON_SESSION_THROTTLE)]) session_fails++;
    if (op.fail[int'(REASON_ACCOUNT_THROTTLE)]) account_fails++;
    if (op.fail[int'(REASON_RATIO)]) ratio_fails++;

    // the gate releases only a message that fails nothing, and some of those are held back
    op.apply = op.fail == '0 && !op.other_fail && !op.framing && !(account_uses && config_bad);
    if (op.apply && uses && percent(8)) begin
      op.apply = 1'b0;
      random_holds++;
    end
    if (!op.apply || !uses) begin
      return;
    end

    releases++;
    if (!session_active || (account_uses && !account_active)) zero_interval_releases++;
    if (session_active) begin
      if (cycle - last_session_apply[session] == MSG_SPACING) session_pairs++;
      tat = model_session_tat[session];
      model_session_tat[session] = (tat > op.now ? tat : op.now) + 64'(session_entry.gcra_interval);
      last_session_apply[session] = cycle;
    end
    if (account_uses && (account_active || ratio_active)) begin
      if (cycle - last_account_apply[account] <= 8) begin
        account_spacing[cycle-last_account_apply[account]]++;
      end
      last_account_apply[account] = cycle;
    end
    if (account_active) begin
      tat = model_account[account].gcra_tat;
      model_account[account].gcra_tat = (tat > op.now ? tat : op.now)
          + 64'(config_entry.gcra_interval);
    end
    if (ratio_active) begin
      if (new_window && model_account[account].ratio_valid) window_rollovers++;
      if (model_account[account].ratio_valid && window < model_account[account].ratio_window) begin
        window_downs++;
        if (cycle > shift_change_at && cycle < shift_change_at + BurstGap / 4
            && account == int'(hot_account[0][AccountIndexWidth-1:0])) begin
          shift_downs++;
        end
      end
      if (shift_downs != 0 && account == int'(hot_account[0][AccountIndexWidth-1:0])
          && model_account[account].ratio_valid && window > model_account[account].ratio_window) begin
        shift_turnovers++;
      end
      model_account[account].ratio_window  = window;
      model_account[account].ratio_credits = credits - 1;
      model_account[account].ratio_valid   = 1'b1;
    end
  endtask

  // host reads of tables 10 and 11, any version left by the commits since the request
  logic                                  host_active;
  logic                                  host_release;
  logic                                  host_session_table;
  int                                    host_index;
  int                                    host_rise;
  logic              [STAGING_WIDTH-1:0] host_versions      [$];
  logic                                  host_version_bad   [$];
  logic                                  host_write;
  logic                                  host_write_waiting;
  int                                    host_write_ack_at;
  account_throttle_t                     host_write_entry;
  logic                                  host_write_bad;

  task automatic add_host_version();
    if (!host_active) return;
    if (host_session_table) begin
      host_versions.push_back(STAGING_WIDTH'(model_session_tat[host_index]));
      host_version_bad.push_back(model_session_bad[host_index]);
    end else begin
      host_versions.push_back(STAGING_WIDTH'(model_account[host_index]));
      host_version_bad.push_back(model_account_bad[host_index]);
    end
  endtask

  task automatic check_host();
    logic matched;
    if (!host_active) begin
      if (throttle_table.ack) fail("host ack without a request");
      return;
    end
    if (host_write) begin
      if (throttle_table.ack != (!host_write_waiting && cycle == host_write_ack_at)) begin
        fail($sformatf(
             "host write of table %0d entry %0d: ack %0b, expected in cycle %0d",
             host_session_table ? 11 : 10,
             host_index,
             throttle_table.ack,
             host_write_ack_at
             ));
      end
      if (throttle_table.ack || cycle - host_rise > HostAccessLimit) begin
        if (!throttle_table.ack) fail("host write did not complete within 50 cycles");
        host_active   = 1'b0;
        host_release  = 1'b1;
        // the next access mostly reads the entry back
        host_readback = percent(70);
      end
      return;
    end
    if (!throttle_table.ack) begin
      if (cycle - host_rise > HostAccessLimit) begin
        fail("host read did not complete within 50 cycles");
        host_active  = 1'b0;
        host_release = 1'b1;
      end
      return;
    end
    if (cycle - host_rise > host_latency_max) host_latency_max = cycle - host_rise;
    matched = 1'b0;
    foreach (host_versions[version]) begin
      if (throttle_table.read_data == host_versions[version]
          && throttle_table.parity_error == host_version_bad[version]) begin
        matched = 1'b1;
      end
    end
    if (!matched) begin
      fail($sformatf(
           "host read of table %0d entry %0d returned %h parity %0b, expected %h %0b",
           host_session_table ? 11 : 10,
           host_index,
           throttle_table.read_data,
           throttle_table.parity_error,
           host_versions[0],
           host_version_bad[0]
           ));
    end
    host_reads[host_session_table]++;
    host_active  = 1'b0;
    host_release = 1'b1;
  endtask

  logic host_readback;

  // RAM and flop pokes on entries that no operation in flight has read
  function automatic logic account_quiet(int account, int at);
    foreach (operations[id]) begin
      if (operations[id].source != SOURCE_HOST
          && int'(operations[id].account[AccountIndexWidth-1:0]) == account
          && operations[id].key <= at + 1 && operations[id].commit + 6 >= at) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function automatic logic session_quiet(int session, int at);
    foreach (operations[id]) begin
      if (operations[id].source == SOURCE_ORDER && int'(operations[id].session) == session
          && operations[id].key <= at + 1 && operations[id].commit + 6 >= at) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  localparam int AccountWordWidth = (RATIO_EN ? ACCOUNT_THROTTLE_WIDTH : TIME_WIDTH) + 1;

  task automatic poke_account(int account, account_throttle_t entry, logic bad);
    logic [AccountWordWidth-2:0] data;
    data = (AccountWordWidth - 1)'(entry);
    u_dut.u_store.g_way[0].u_ram.g_flop.mem[account] = {(^data) ^ bad, data};
    model_account[account] = entry;
    if (!RATIO_EN) begin
      model_account[account].ratio_valid   = 1'b0;
      model_account[account].ratio_window  = '0;
      model_account[account].ratio_credits = '0;
    end
    model_account_bad[account] = bad;
    if (host_active && !host_session_table && host_index == account) add_host_version();
  endtask

  task automatic poke_session(int session, logic bad);
    u_dut.session_parity[session] = (^model_session_tat[session]) ^ bad;
    model_session_bad[session] = bad;
    if (host_active && host_session_table && host_index == session) add_host_version();
  endtask

  task automatic do_poke(int at);
    int account;
    int session;
    account_throttle_t entry;
    // a host write in flight would overwrite the poke after the model has taken it
    if ((host_active && host_write) || at - last_host_write_commit < 8) return;
    if (near_shift_change(at)) return;
    // a bad entry is mostly repaired by the next poke of its kind
    case ($urandom_range(
        3, 0
    ))
      0: begin
        account = int'(hot_account[$urandom_range(HotAccounts-1, 0)][AccountIndexWidth-1:0]);
        foreach (hot_account[index]) begin
          if (model_account_bad[hot_account[index][AccountIndexWidth-1:0]] && percent(80)) begin
            account = int'(hot_account[index][AccountIndexWidth-1:0]);
          end
        end
        if (account_quiet(account, at)) begin
          poke_account(account, model_account[account], !model_account_bad[account]);
        end
      end
      1: begin
        session = int'(hot_session[$urandom_range(HotSessions-1, 0)]);
        foreach (hot_session[index]) begin
          if (model_session_bad[hot_session[index]] && percent(80)) begin
            session = int'(hot_session[index]);
          end
        end
        if (session_quiet(session, at)) poke_session(session, !model_session_bad[session]);
      end
      default: begin
        // credits near the top of their range, in a window ahead of the time
        account = int'(hot_account[$urandom_range(HotAccounts-1, 0)][AccountIndexWidth-1:0]);
        if (account_quiet(account, at)) begin
          entry = model_account[account];
          entry.ratio_valid = 1'b1;
          entry.ratio_window = (time_at(at) >> account_config[0][account].window_shift) + 64'd50;
          entry.ratio_credits = 32'hFFFF_FFFF - 32'($urandom_range(4, 0));
          poke_account(account, entry, model_account_bad[account]);
        end
      end
    endcase
  endtask

  // results in C0 + 2
  task automatic check_result();
    operation_t op;
    if (!commit_at.exists(cycle - 2)) begin
      if (result.valid) fail("result without a commit");
      return;
    end
    op = operations[commit_at[cycle-2]];
    if (!result.valid || result.source != op.source) begin
      fail($sformatf("result missing or of the wrong source for operation %0d", commit_at[cycle-2]
           ));
      return;
    end
    if (result.fail != op.fail || result.parity_error != op.parity
        || (op.parity && (result.parity_table != op.parity_table
                          || int'(result.parity_index) != op.parity_index))) begin
      fail($sformatf(
           "operation %0d (source %0d): fail %h parity %0b table %0d index %0d, %s %h %0b %0d %0d",
           commit_at[cycle-2],
           op.source,
           result.fail,
           result.parity_error,
           result.parity_table,
           result.parity_index,
           "expected",
           op.fail,
           op.parity,
           op.parity_table,
           op.parity_index
           ));
    end
  endtask

  // stimulus for the cycle being driven
  int next_order;
  int next_report;
  int order_load;
  int report_load;

  // Every BurstGap cycles, orders on one session and one account follow each other 6 cycles
  // apart for BurstLength cycles, with fills of that account between them.
  localparam int BurstGap = 2000;
  localparam int BurstLength = 300;

  function automatic logic in_burst(int at);
    return at % BurstGap < BurstLength;
  endfunction

  // No operation starts in the quiet interval, so that the window shift of the burst account can
  // be raised with nothing in flight. The burst right after it sees its window go down.
  localparam int QuietLength = 120;

  int shift_change_at;

  function automatic logic in_quiet(int at);
    return at >= shift_change_at - QuietLength / 2 && at < shift_change_at + QuietLength / 2;
  endfunction

  // no pokes or host writes from the quiet interval to the end of the burst after it
  function automatic logic near_shift_change(int at);
    return at >= shift_change_at - QuietLength && at < shift_change_at + BurstGap / 4;
  endfunction

  task automatic start_operations(int at);
    operation_t op;
    if (in_quiet(at)) return;
    if (at >= next_order && (percent(order_load) || in_burst(at))) begin
      op = blank_operation();
      op.source = SOURCE_ORDER;
      op.start = at;
      op.key = at + C_KEYS;
      op.commit = at + C_COMMIT;
      op.session = pick_session();
      op.account = pick_account();
      op.account_present = percent(96);
      op.account_in_range = percent(96);
      if (!op.account_in_range) op.account = ACCOUNT_ID_WIDTH'($urandom_range(65535, NUM_ACCOUNTS));
      op.matched = percent(96);
      op.kind = percent(60) ? 3'(ORDER_NEW) : percent(65) ? 3'(ORDER_REPLACE) :
          percent(80) ? 3'(ORDER_CANCEL) : 3'($urandom_range(7, 3));
      op.framing = percent(3);
      op.other_fail = percent(8);
      op.bank = percent(70) ? 1'b0 : 1'b1;
      op.now = time_at(at);
      if (in_burst(at)) begin
        op.session = hot_session[0];
        op.account = hot_account[0];
        op.account_present = 1'b1;
        op.account_in_range = 1'b1;
        op.matched = 1'b1;
        op.kind = percent(80) ? 3'(ORDER_NEW) : 3'(ORDER_REPLACE);
        op.framing = 1'b0;
        op.other_fail = 1'b0;
        op.bank = 1'b0;
      end
      operations[next_id] = op;
      key_at[op.key] = next_id;
      order_commit_at[op.commit] = next_id;
      next_id++;
      next_order = at + MSG_SPACING;
    end
    if (at >= next_report && percent(report_load)) begin
      op = blank_operation();
      op.source = SOURCE_REPORT;
      op.start = at;
      // one prefetch strobe per report, in report order, by r_sched + 16
      op.key = at + int'($urandom_range(16, 9));
      if (op.key < last_prefetch + 2) op.key = last_prefetch + 2;
      last_prefetch = op.key;
      op.commit = at + T_R;
      op.account = ACCOUNT_ID_WIDTH'(pick_account() % NUM_ACCOUNTS);
      op.fill = percent(65);
      op.found = percent(88);
      op.unknown = percent(4);
      op.other_fail = percent(4);
      op.bank = percent(70) ? 1'b0 : 1'b1;
      op.now = time_at(at - int'($urandom_range(12, 2)));
      if (in_burst(at)) begin
        op.account = hot_account[0];
        op.fill = percent(80);
        op.found = 1'b1;
        op.bank = 1'b0;
      end
      operations[next_id] = op;
      report_key_at[at+7] = next_id;
      prefetch_at[op.key] = next_id;
      report_ready.push_back(next_id);
      next_id++;
      next_report = at + MSG_SPACING;
    end
  endtask

  // commit of the cycle being driven, after the sequencer's rule
  task automatic schedule_commit(int at);
    int id;
    if (order_commit_at.exists(at)) begin
      id = order_commit_at[at];
    end else if (last_commit < at - 1 && !order_commit_at.exists(
            at - 1
        ) && !order_commit_at.exists(
            at + 1
        ) && report_ready.size() != 0 && operations[report_ready[0]].commit <= at) begin
      id = report_ready.pop_front();
    end else if (last_commit < at - 1 && !order_commit_at.exists(
            at - 1
        ) && !order_commit_at.exists(
            at + 1
        ) && host_active && host_write && host_write_waiting &&
            at >= host_rise + HOST_COMMIT_AFTER_REQUEST && (order_commit_at.exists(
            at + 2
        ) || at > host_rise + 8 || percent(
            30
        ))) begin
      operation_t op;
      op = blank_operation();
      op.source = SOURCE_HOST;
      op.start = at;
      op.key = at;
      op.host_write = 1'b1;
      op.host_table = host_session_table ? TABLE_SESSION_THROTTLE : TABLE_ACCOUNT_THROTTLE;
      op.host_index = host_index;
      op.host_entry = host_write_entry;
      op.host_bad = host_write_bad;
      id = next_id;
      next_id++;
      operations[id] = op;
      host_write_waiting = 1'b0;
      host_write_ack_at = at + 3;
    end else if (last_commit < at - 1 && !order_commit_at.exists(
            at - 1
        ) && !order_commit_at.exists(
            at + 1
        ) && percent(
            3
        )) begin
      operation_t op;
      op = blank_operation();
      op.source = SOURCE_HOST;
      op.start = at;
      op.key = at;
      id = next_id;
      next_id++;
      operations[id] = op;
    end else begin
      return;
    end
    operations[id].commit = at;
    if (operations[id].source == SOURCE_REPORT && at - operations[id].start > T_R + 8) begin
      fail($sformatf("report %0d waited more than 8 cycles for its commit", id));
    end
    begin
      operation_t op;
      op = operations[id];
      model_commit(op);
      operations[id] = op;
    end
    commit_at[at] = id;
    last_commit   = at;
    add_host_version();
  endtask

  task automatic drive(int at);
    operation_t op;

    order_record.key_valid <= key_at.exists(at);
    order_record.matched <= 1'($urandom);
    order_record.kind <= 3'($urandom);
    order_record.present <= NUM_FIELDS'($urandom);
    order_record.account_in_range <= 1'($urandom);
    order_record.account <= 16'($urandom);
    order_record.session <= 6'($urandom);
    order_record.bank <= 1'($urandom);
    order_record.timestamp <= random64();
    order_record.instrument <= '0;
    if (key_at.exists(at)) begin
      op = operations[key_at[at]];
      order_record.matched <= op.matched;
      order_record.kind <= op.kind;
      order_record.present[int'(FIELD_ACCOUNT)] <= op.account_present;
      order_record.account_in_range <= op.account_in_range;
      order_record.account <= op.account;
      order_record.session <= op.session;
      order_record.bank <= op.bank;
      order_record.timestamp <= op.now;
    end

    report_record.key_valid <= report_key_at.exists(at);
    report_record.kind <= 3'($urandom);
    report_record.bank <= 1'($urandom);
    report_record.timestamp <= random64();
    if (report_key_at.exists(at)) begin
      op = operations[report_key_at[at]];
      report_record.kind <= op.fill ? 3'(REPORT_FILL) : 3'($urandom_range(6, 2));
      report_record.bank <= op.bank;
      report_record.timestamp <= op.now;
    end

    prefetch.valid <= prefetch_at.exists(at);
    prefetch.found <= 1'($urandom);
    prefetch.account <= 16'($urandom);
    prefetch.instrument <= 16'($urandom);
    prefetch.side <= side_e'($urandom_range(2, 0));
    if (prefetch_at.exists(at)) begin
      op = operations[prefetch_at[at]];
      prefetch.found   <= op.found;
      prefetch.account <= op.account;
    end

    commit.c0 <= commit_at.exists(at);
    commit.source <= source_e'($urandom_range(2, 0));
    commit.host_table <= table_e'($urandom_range(14, 0));
    check.valid <= 1'b0;
    check.fail <= reason_vector_t'($urandom);
    if (commit_at.exists(at)) begin
      op = operations[commit_at[at]];
      commit.source <= op.source;
      if (op.source == SOURCE_HOST) begin
        commit.host_table <= percent(50) ? TABLE_ACCOUNT_EXPOSURE : TABLE_POSITION;
        if (op.host_write) commit.host_table <= op.host_table;
      end
      if (op.source == SOURCE_ORDER) begin
        check.valid <= 1'b1;
        check.fail[int'(REASON_FRAMING)] <= op.framing;
      end
    end

    commit.apply_valid <= commit_at.exists(at - 2);
    commit.apply <= 1'($urandom);
    if (commit_at.exists(at - 2)) begin
      commit.apply <= operations[commit_at[at-2]].apply;
    end

  endtask

  // host port: the request stays up in the cycle of its ack, then drops for a cycle. A read
  // starts before the commit of its first cycle is modelled, because that commit may or may not
  // be seen.
  task automatic drive_host(int at);
    if (host_release) begin
      host_release = 1'b0;
      throttle_table.request <= 1'b0;
      throttle_table.write <= 1'b0;
      throttle_table.inject <= 1'b0;
      throttle_table.write_data <= STAGING_WIDTH'(random64());
    end else if (!host_active && (percent(6) || host_readback)) begin
      host_active = 1'b1;
      host_rise   = at;
      if (host_readback) begin
        host_write = 1'b0;
        host_readback = 1'b0;
      end else begin
        host_write = percent(35) && !near_shift_change(at);
        host_session_table = percent(40);
        host_index = host_session_table ? int'(pick_session())
            : int'(pick_account()) % NUM_ACCOUNTS;
      end
      host_versions.delete();
      host_version_bad.delete();
      if (host_write) begin
        pick_host_write(at);
      end else begin
        add_host_version();
      end
      throttle_table.request <= 1'b1;
      throttle_table.write <= host_write;
      throttle_table.inject <= host_write && host_write_bad;
      throttle_table.write_data <= host_write ? STAGING_WIDTH'(host_write_entry)
          : STAGING_WIDTH'(random64());
      throttle_table.table_id <= host_session_table ? TABLE_SESSION_THROTTLE
          : TABLE_ACCOUNT_THROTTLE;
      throttle_table.index <= TABLE_INDEX_WIDTH'(host_index);
    end
  endtask

  // A write mostly goes to a bad entry and repairs it. The new TAT lies around the time, and the
  // ratio window around the current one, so that later orders see both.
  task automatic pick_host_write(int at);
    account_throttle_t entry;
    logic [5:0] shift;
    if (host_session_table) begin
      foreach (hot_session[index]) begin
        if (model_session_bad[hot_session[index]] && percent(80))
          host_index = int'(hot_session[index]);
      end
    end else begin
      foreach (hot_account[index]) begin
        if (model_account_bad[hot_account[index][AccountIndexWidth-1:0]] && percent(80)) begin
          host_index = int'(hot_account[index][AccountIndexWidth-1:0]);
        end
      end
    end
    shift = account_config[0][host_index%NUM_ACCOUNTS].window_shift;
    entry = '0;
    entry.gcra_tat = time_at(at) + 64'($urandom_range(150, 0)) - 64'd40;
    if (percent(10)) entry.gcra_tat = random64();
    entry.ratio_valid  = percent(80);
    entry.ratio_window = (time_at(at) >> shift) + 64'($urandom_range(2, 0)) - 64'd1;
    if (percent(10)) entry.ratio_window = random64();
    entry.ratio_credits = 32'($urandom_range(3, 0));
    if (host_session_table) entry = '{gcra_tat: entry.gcra_tat, default: '0};
    host_write_entry = entry;
    host_write_bad = percent(12);
    host_write_waiting = 1'b1;
    host_write_ack_at = 0;
  endtask

  // lookup host writes of the account config
  task automatic write_account_config(logic bank, int account, account_config_t entry,
                                      logic inject);
    @(posedge clk);
    lookup_table.request <= 1'b1;
    lookup_table.write <= 1'b1;
    lookup_table.inject <= inject;
    lookup_table.bank <= bank;
    lookup_table.table_id <= TABLE_ACCOUNT_CONFIG;
    lookup_table.index <= TABLE_INDEX_WIDTH'(account);
    lookup_table.write_data <= STAGING_WIDTH'(entry);
    do @(posedge clk); while (!lookup_table.ack);
    lookup_table.request <= 1'b0;
    account_config[bank][account] = entry;
    account_config_bad[bank][account] = inject;
  endtask

  // main
  int cycles;
  int drain_end;
  int oldest;

  always @(posedge clk) begin
    if (rst_n && cycle >= 0) begin
      check_result();
      check_host();
      cycle++;
      if (cycle < cycles) begin
        start_operations(cycle);
        if (cycle % PokeGap == 0) do_poke(cycle);
      end
      drive_host(cycle);
      schedule_commit(cycle);
      drive(cycle);
      while (oldest < next_id && (!operations.exists(
          oldest
      ) || (operations[oldest].commit + 8 < cycle && operations[oldest].start + 40 < cycle))) begin
        if (operations.exists(oldest)) operations.delete(oldest);
        oldest++;
      end
    end
  end

  initial begin
    int unsigned seed;
    logic wrap;

    seed = 1;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(signed'(seed)));
    cycles = DefaultCycles;
    void'($value$plusargs("cycles=%d", cycles));
    order_load  = 90;
    report_load = 70;
    void'($value$plusargs("order_load=%d", order_load));
    void'($value$plusargs("report_load=%d", report_load));
    wrap = 1'b0;
    void'($value$plusargs("wrap=%b", wrap));
    // with wrap=1 the time passes 2^64 halfway through the run
    time_base = wrap ? 64'hFFFF_FFFF_FFFF_FFFF - 64'(TimeStep) * 64'(cycles / 2) : random64() >> 8;
    $display("throttle: seed %0d, %0d cycles, %0d accounts, RATIO_EN %0d, time base %h", seed,
             cycles, NUM_ACCOUNTS, RATIO_EN, time_base);

    errors = 0;
    cycle = -1;
    next_id = 0;
    oldest = 0;
    next_order = 0;
    next_report = 0;
    last_commit = -10;
    last_prefetch = -10;
    host_active = 1'b0;
    host_release = 1'b0;
    host_latency_max = 0;
    host_reads = '{0, 0};
    host_writes = '{0, 0};
    host_write = 1'b0;
    host_write_waiting = 1'b0;
    host_readback = 1'b0;
    host_write_injects = 0;
    host_write_repairs = 0;
    session_forwards = 0;
    account_forwards = 0;
    window_downs = 0;
    shift_downs = 0;
    shift_turnovers = 0;
    shift_change_at = (cycles / 2 / BurstGap) * BurstGap - QuietLength;
    fills_behind = 0;
    last_host_write_commit = -100;
    last_host_write_table = TABLE_ACCOUNT_EXPOSURE;
    last_host_write_index = 0;
    foreach (account_spacing[index]) account_spacing[index] = 0;
    for (int index = 0; index < HotSessions; index++) hot_session[index] = SESSION_WIDTH'($urandom);
    for (int index = 0; index < HotAccounts; index++) begin
      hot_account[index] = ACCOUNT_ID_WIDTH'($urandom_range(NUM_ACCOUNTS - 1, 0));
    end
    for (int bank = 0; bank < 2; bank++) begin
      for (int session = 0; session < NUM_SESSIONS; session++) begin
        session_config[bank][session] = random_session_config();
      end
      for (int account = 0; account < NUM_ACCOUNTS; account++) begin
        account_config[bank][account] = '0;
        account_config_bad[bank][account] = 1'b0;
      end
    end
    foreach (model_session_tat[session]) begin
      model_session_tat[session]  = '0;
      model_session_bad[session]  = 1'b0;
      last_session_apply[session] = -100;
    end
    foreach (model_account[account]) begin
      model_account[account] = '0;
      model_account_bad[account] = 1'b0;
      last_account_apply[account] = -100;
    end

    // reset and init
    rst_n = 1'b0;
    throttle_ctrl.init_start = 1'b0;
    lookup_ctrl.init_start = 1'b0;
    status.ports_ready = 1'b0;
    status.ports_ready_next = 1'b0;
    status.active_bank = 1'b0;
    lookup_table.request = 1'b0;
    lookup_table.write = 1'b0;
    lookup_table.inject = 1'b0;
    lookup_table.bank = 1'b0;
    lookup_table.table_id = TABLE_ACCOUNT_CONFIG;
    lookup_table.index = '0;
    lookup_table.write_data = '0;
    throttle_table.request = 1'b0;
    throttle_table.write = 1'b0;
    throttle_table.inject = 1'b0;
    throttle_table.bank = 1'b0;
    throttle_table.table_id = TABLE_ACCOUNT_THROTTLE;
    throttle_table.index = '0;
    throttle_table.write_data = '0;
    order_record.key_valid = 1'b0;
    report_record.key_valid = 1'b0;
    prefetch.valid = 1'b0;
    commit.c0 = 1'b0;
    commit.apply_valid = 1'b0;
    commit.apply = 1'b0;
    check.valid = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    throttle_ctrl.init_start <= 1'b1;
    lookup_ctrl.init_start   <= 1'b1;
    @(posedge clk);
    throttle_ctrl.init_start <= 1'b0;
    lookup_ctrl.init_start   <= 1'b0;
    while (!(throttle_ctrl.init_done && lookup_ctrl.init_done)) @(posedge clk);

    // the throttle table reads as zero after the sweep
    for (int account = 0; account < NUM_ACCOUNTS; account++) begin
      logic [AccountWordWidth-1:0] word;
      word = u_dut.u_store.g_way[0].u_ram.g_flop.mem[account];
      if (word != '0) fail($sformatf("account throttle entry %0d not cleared by init", account));
    end

    // account config of both banks, one entry of each bank with bad parity
    for (int bank = 0; bank < 2; bank++) begin
      for (int account = 0; account < NUM_ACCOUNTS; account++) begin
        write_account_config(
            1'(bank), account, random_account_config(),
            account == int'(hot_account[bank][AccountIndexWidth-1:0]) && bank == 1);
      end
    end
    // the burst session and account conform for a few orders in a row, then fail
    session_config[0][hot_session[0]].gcra_interval  = 32'd25;
    session_config[0][hot_session[0]].gcra_tolerance = 32'd20;
    begin
      account_config_t entry;
      entry = account_config[0][hot_account[0][AccountIndexWidth-1:0]];
      entry.gcra_interval = 32'd20;
      entry.gcra_tolerance = 32'd12;
      entry.ratio_enable = 1'b1;
      entry.window_shift = 6'd6;
      entry.base_allowance = 16'd2;
      entry.fill_ratio = 16'd1;
      write_account_config(1'b0, int'(hot_account[0]), entry, 1'b0);
    end
    status.ports_ready_next <= 1'b1;
    @(posedge clk);
    status.ports_ready <= 1'b1;
    @(posedge clk);
    cycle <= 0;

    drain_end = cycles + 80;

    // a larger window shift for the burst account, between two bursts, with its throttle entries
    // repaired so that the next burst is released
    while (cycle < shift_change_at || (host_active && host_write)
           || cycle - last_host_write_commit < 8) begin
      @(posedge clk);
    end
    poke_account(int'(hot_account[0][AccountIndexWidth-1:0]),
                 model_account[hot_account[0][AccountIndexWidth-1:0]], 1'b0);
    poke_session(int'(hot_session[0]), 1'b0);
    begin
      account_config_t entry;
      entry = account_config[0][hot_account[0][AccountIndexWidth-1:0]];
      entry.window_shift = entry.window_shift + 6'd4;
      write_account_config(1'b0, int'(hot_account[0]), entry, 1'b0);
    end
    if (in_quiet(cycle) == 1'b0) fail("the window shift was raised after the quiet interval");

    while (cycle < drain_end) @(posedge clk);

    $display("throttle: %0d releases, fails session %0d account %0d ratio %0d, %0d held", releases,
             session_fails, account_fails, ratio_fails, random_holds);
    $display(
        "throttle: %0d releases with a zero interval, %0d window rollovers, %0d fills, %0d saturated",
        zero_interval_releases, window_rollovers, fill_credits, saturations);
    $display("throttle: parity order account %0d session %0d, report config %0d entry %0d",
             parity_order_account, parity_order_session, parity_report_config, parity_report_entry);
    $display(
        "throttle: session orders 6 apart %0d, account updates 2, 3, 4, 6 apart %0d %0d %0d %0d",
        session_pairs, account_spacing[2], account_spacing[3], account_spacing[4],
        account_spacing[6]);
    $display("throttle: host reads %0d account %0d session, longest %0d cycles", host_reads[0],
             host_reads[1], host_latency_max);
    $display("throttle: host writes %0d account %0d session, %0d injected, %0d repairs",
             host_writes[0], host_writes[1], host_write_injects, host_write_repairs);
    $display("throttle: orders 2 after a write of their entry, session %0d account %0d",
             session_forwards, account_forwards);
    $display("throttle: windows that went down %0d, fills behind the window %0d", window_downs,
             fills_behind);
    if (host_writes[0] == 0 || host_writes[1] == 0 || host_write_injects == 0
        || host_write_repairs == 0 || session_forwards == 0 || account_forwards == 0) begin
      fail("a host write stimulus bin was never reached");
    end
    $display("throttle: after the larger shift %0d windows went down, %0d turned over",
             shift_downs, shift_turnovers);
    if (RATIO_EN && (window_downs == 0 || fills_behind == 0 || shift_downs == 0
        || shift_turnovers == 0)) begin
      fail("a window stimulus bin was never reached");
    end

    if (session_fails == 0 || account_fails == 0 || releases == 0 || random_holds == 0
        || zero_interval_releases == 0 || session_pairs == 0 || account_spacing[6] == 0
        || host_reads[0] == 0
        || host_reads[1] == 0 || parity_order_account == 0 || parity_order_session == 0) begin
      fail("a stimulus bin was never reached");
    end
    if (RATIO_EN && (ratio_fails == 0 || window_rollovers == 0 || fill_credits == 0
        || account_spacing[2] == 0 || account_spacing[3] == 0
        || saturations == 0 || parity_report_config == 0 || parity_report_entry == 0)) begin
      fail("a ratio stimulus bin was never reached");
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
