module ptg_throttle
  import ptg_pkg::*;
#(
    parameter int NUM_ACCOUNTS = DEFAULT_ACCOUNTS,
    parameter bit RATIO_EN     = 1'b1
) (
    input logic clk,
    input logic rst_n,

    ptg_record_if.sink            order_record,
    ptg_config_if.sink            config_in,
    ptg_check_if.sink             check,
    ptg_session_if.reader         throttle_session,
    ptg_record_if.sink            report_record,
    ptg_prefetch_if.sink          prefetch,
    ptg_account_read_if.requester account_read,
    ptg_commit_if.unit            commit,
    ptg_result_if.unit            result,
    ptg_table_if.owner            table_access,
    ptg_ctrl_if.unit              ctrl
);

  localparam int AccountIndexWidth = $clog2(NUM_ACCOUNTS);
  localparam int EntryWidth = RATIO_EN ? ACCOUNT_THROTTLE_WIDTH : TIME_WIDTH;
  localparam int ReportSlots = REPORT_QUEUE_DEPTH;
  localparam int ReportPointerWidth = $clog2(ReportSlots);
  localparam int ShiftWidth = 6;
  localparam int AllowanceWidth = 16;
  localparam int HostSettle = 2;

  if (NUM_ACCOUNTS < 2 || NUM_ACCOUNTS > 2 ** ACCOUNT_ID_WIDTH
      || NUM_ACCOUNTS != 2 ** AccountIndexWidth) begin : g_bad_accounts
    $error("NUM_ACCOUNTS must be a power of two from 2 to 2^ACCOUNT_ID_WIDTH");
  end

  // bucket parameters of one operation, the sums formed ahead of C0
  typedef struct packed {
    logic                  interval_zero;
    logic [TIME_WIDTH-1:0] interval;
    logic [TIME_WIDTH-1:0] limit;
    logic [TIME_WIDTH-1:0] next;
  } bucket_t;

  typedef struct packed {
    logic                      enable;
    logic [TIME_WIDTH-1:0]     window;
    logic [AllowanceWidth-1:0] base;
    logic [AllowanceWidth-1:0] fill_ratio;
    logic [AllowanceWidth:0]   base_plus_fill;
  } ratio_t;

  // reports carry no account rate check
  localparam bucket_t ReportBucket = '{interval_zero: 1'b1, default: '0};

  // order keys in c14
  logic order_uses;
  logic order_account_uses;
  logic order_push;
  logic order_pop;
  logic report_pop;

  assign order_uses = order_record.matched
      && (order_record.kind == 3'(ORDER_NEW) || order_record.kind == 3'(ORDER_REPLACE));
  assign order_account_uses = order_uses && order_record.present[FIELD_ACCOUNT]
      && order_record.account_in_range;
  assign order_push = order_record.key_valid;
  assign order_pop = commit.c0 && commit.source == SOURCE_ORDER;
  assign report_pop = commit.c0 && commit.source == SOURCE_REPORT;

  assign throttle_session.bank = order_record.bank;
  assign throttle_session.session = order_record.session;

  // order ring, two orders between c14 and C0
  logic                        order_tail;
  logic                        order_head;
  logic    [              1:0] order_count;
  logic                        key_stage;
  logic                        config_stage;
  logic                        order_used             [2];
  logic    [SESSION_WIDTH-1:0] order_session          [2];
  logic    [   TIME_WIDTH-1:0] order_now              [2];
  logic    [             31:0] order_session_interval [2];
  logic    [             31:0] order_session_tolerance[2];
  bucket_t                     order_session_bucket   [2];
  logic    [             31:0] order_account_interval [2];
  logic    [             31:0] order_account_tolerance[2];
  logic    [   ShiftWidth-1:0] order_shift            [2];
  bucket_t                     order_account_bucket   [2];
  ratio_t                      order_ratio            [2];
  logic                        newest;

  assign newest = !order_tail;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      order_tail   <= 1'b0;
      order_head   <= 1'b0;
      order_count  <= '0;
      key_stage    <= 1'b0;
      config_stage <= 1'b0;
    end else begin
      if (order_push) begin
        order_tail <= !order_tail;
      end
      if (order_pop) begin
        order_head <= !order_head;
      end
      order_count  <= order_count + 2'(order_push) - 2'(order_pop);
      key_stage    <= order_push;
      config_stage <= config_in.valid;
    end
  end

  // keys and the session config in c14, the account config of the newest order in c18
  always_ff @(posedge clk) begin
    if (order_push) begin
      order_used[order_tail] <= order_uses;
      order_session[order_tail] <= order_record.session;
      order_now[order_tail] <= order_record.timestamp;
      order_session_interval[order_tail] <= throttle_session.entry.gcra_interval;
      order_session_tolerance[order_tail] <= throttle_session.entry.gcra_tolerance;
    end
    if (key_stage) begin
      order_session_bucket[newest].interval_zero <= order_session_interval[newest] == '0;
      order_session_bucket[newest].interval <= TIME_WIDTH'(order_session_interval[newest]);
      order_session_bucket[newest].limit <= order_now[newest]
          + TIME_WIDTH'(order_session_tolerance[newest]);
      order_session_bucket[newest].next <= order_now[newest]
          + TIME_WIDTH'(order_session_interval[newest]);
    end
    if (config_in.valid) begin
      order_account_interval[newest] <= config_in.account.gcra_interval;
      order_account_tolerance[newest] <= config_in.account.gcra_tolerance;
      order_shift[newest] <= config_in.account.window_shift;
      order_ratio[newest].enable <= RATIO_EN && config_in.account.ratio_enable;
      order_ratio[newest].base <= config_in.account.base_allowance;
      order_ratio[newest].fill_ratio <= config_in.account.fill_ratio;
      order_ratio[newest].base_plus_fill <= '0;
    end
    if (config_stage) begin
      order_account_bucket[newest].interval_zero <= order_account_interval[newest] == '0;
      order_account_bucket[newest].interval <= TIME_WIDTH'(order_account_interval[newest]);
      order_account_bucket[newest].limit <= order_now[newest]
          + TIME_WIDTH'(order_account_tolerance[newest]);
      order_account_bucket[newest].next <= order_now[newest]
          + TIME_WIDTH'(order_account_interval[newest]);
      order_ratio[newest].window <= order_now[newest] >> order_shift[newest];
    end
  end

  // session TATs in flops, with the slot copy of each order in flight following every write
  logic [   TIME_WIDTH-1:0] session_tat             [NUM_SESSIONS];
  logic [ NUM_SESSIONS-1:0] session_parity;
  logic                     session_write_now;
  logic [SESSION_WIDTH-1:0] session_candidate_index;
  logic [   TIME_WIDTH-1:0] session_candidate_tat;
  logic                     session_candidate_bad;
  logic                     session_candidate_write;
  logic [   TIME_WIDTH-1:0] slot_session_tat        [           2];
  logic                     slot_session_bad        [           2];

  assign session_write_now = session_candidate_write && commit.apply;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int session = 0; session < NUM_SESSIONS; session++) begin
        session_tat[session] <= '0;
      end
      session_parity <= '0;
    end else if (session_write_now) begin
      session_tat[session_candidate_index] <= session_candidate_tat;
      session_parity[session_candidate_index] <= ^{session_candidate_bad, session_candidate_tat};
    end
  end

  always_ff @(posedge clk) begin
    for (int slot = 0; slot < 2; slot++) begin
      if (order_push && order_tail == 1'(unsigned'(slot))) begin
        if (session_write_now && session_candidate_index == order_record.session) begin
          slot_session_tat[slot] <= session_candidate_tat;
          slot_session_bad[slot] <= session_candidate_bad;
        end else begin
          slot_session_tat[slot] <= session_tat[order_record.session];
          slot_session_bad[slot] <= ^{session_parity[order_record.session],
                                      session_tat[order_record.session]};
        end
      end else if (session_write_now && session_candidate_index == order_session[slot]) begin
        slot_session_tat[slot] <= session_candidate_tat;
        slot_session_bad[slot] <= session_candidate_bad;
      end
    end
  end

  // report record in r_sched + 7, waiting for the book's prefetch strobe
  logic [ReportPointerWidth-1:0] record_head;
  logic [ReportPointerWidth-1:0] record_tail;
  logic [  ReportPointerWidth:0] record_count;
  logic                          record_fill  [ReportSlots];
  logic [        TIME_WIDTH-1:0] record_time  [ReportSlots];
  logic                          record_bank  [ReportSlots];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      record_head  <= '0;
      record_tail  <= '0;
      record_count <= '0;
    end else begin
      if (report_record.key_valid) begin
        record_tail <= record_tail + 1'b1;
      end
      if (prefetch.valid) begin
        record_head <= record_head + 1'b1;
      end
      record_count <= record_count + (ReportPointerWidth + 1)'(report_record.key_valid)
          - (ReportPointerWidth + 1)'(prefetch.valid);
    end
  end

  always_ff @(posedge clk) begin
    if (report_record.key_valid) begin
      record_fill[record_tail] <= report_record.kind == 3'(REPORT_FILL);
      record_time[record_tail] <= report_record.timestamp;
      record_bank[record_tail] <= report_record.bank;
    end
  end

  // report queue from the prefetch strobe to C0, its account config filled in on the response
  logic                            report_fill_used;
  logic   [ReportPointerWidth-1:0] report_head;
  logic   [ReportPointerWidth-1:0] report_tail;
  logic   [ReportPointerWidth-1:0] report_config_tail;
  logic   [  ReportPointerWidth:0] report_count;
  logic   [        TIME_WIDTH-1:0] report_time        [ReportSlots];
  logic                            report_config_bad  [ReportSlots];
  ratio_t                          report_ratio       [ReportSlots];

  assign report_fill_used = RATIO_EN && prefetch.found && record_fill[record_head];

  assign account_read.request = RATIO_EN && prefetch.valid;
  assign account_read.bank = record_bank[record_head];
  assign account_read.account = prefetch.account;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      report_head <= '0;
      report_tail <= '0;
      report_config_tail <= '0;
      report_count <= '0;
    end else begin
      if (prefetch.valid) begin
        report_tail <= report_tail + 1'b1;
      end
      if (report_pop) begin
        report_head <= report_head + 1'b1;
      end
      if (RATIO_EN && account_read.response) begin
        report_config_tail <= report_config_tail + 1'b1;
      end
      report_count <= report_count + (ReportPointerWidth + 1)'(prefetch.valid)
          - (ReportPointerWidth + 1)'(report_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (prefetch.valid) begin
      report_time[report_tail] <= record_time[record_head];
    end
    if (account_read.response) begin
      report_config_bad[report_config_tail] <= account_read.parity_error;
      report_ratio[report_config_tail].enable <= RATIO_EN && account_read.ratio_enable;
      report_ratio[report_config_tail].window <= report_time[report_config_tail]
          >> account_read.window_shift;
      report_ratio[report_config_tail].base <= account_read.base_allowance;
      report_ratio[report_config_tail].fill_ratio <= account_read.fill_ratio;
      report_ratio[report_config_tail].base_plus_fill <=
          (AllowanceWidth + 1)'(account_read.base_allowance)
          + (AllowanceWidth + 1)'(account_read.fill_ratio);
    end
  end

  // account throttle table
  logic [AccountIndexWidth-1:0]                 c0_address;
  logic [                  0:0]                 c0_payload;
  logic [                  0:0][EntryWidth-1:0] c0_data;
  logic [                  0:0]                 c0_bad;
  logic [                  0:0][EntryWidth-1:0] c0_merged_data;
  logic [                  0:0]                 c0_merged_bad;
  logic                                         c0_merged;
  logic [AccountIndexWidth-1:0]                 c1_address;
  logic                                         c1_write;
  logic [       EntryWidth-1:0]                 c1_data;
  logic                                         c1_bad;

  ptg_table_if account_table ();

  // The store reads only request, write and index. The other fields are tied off all the same,
  // because the elaboration check fails on any interface field that nothing drives.
  assign account_table.request = table_access.request
      && table_access.table_id == TABLE_ACCOUNT_THROTTLE;
  assign account_table.write = table_access.write;
  assign account_table.inject = table_access.inject;
  assign account_table.bank = 1'b0;
  assign account_table.table_id = TABLE_ACCOUNT_THROTTLE;
  assign account_table.index = table_access.index;
  assign account_table.write_data = table_access.write_data;

  ptg_exposure_store #(
      .TABLE_ID     (TABLE_ACCOUNT_THROTTLE),
      .WAYS         (1),
      .DEPTH        (NUM_ACCOUNTS),
      .ENTRY_WIDTH  (EntryWidth),
      .TAG_WIDTH    (1),
      .PAYLOAD_WIDTH(1)
  ) u_store (
      .clk            (clk),
      .rst_n          (rst_n),
      .commit         (commit),
      .table_access   (account_table),
      .ctrl           (ctrl),
      .order_push     (order_push),
      .order_read     (order_account_uses),
      .order_address  (order_record.account[AccountIndexWidth-1:0]),
      .order_tag      (1'b0),
      .order_payload  (order_account_uses),
      .report_push    (prefetch.valid),
      .report_read    (report_fill_used),
      .report_address (prefetch.account[AccountIndexWidth-1:0]),
      .report_tag     (1'b0),
      .report_payload (report_fill_used),
      .c0_address     (c0_address),
      // throttle entries carry no tag, so the tag compare is left unused
      /* verilator lint_off PINCONNECTEMPTY */
      .c0_tag         (),
      .c0_payload     (c0_payload),
      .c0_data        (c0_data),
      .c0_bad         (c0_bad),
      .c0_match       (),
      .c0_merged_data (c0_merged_data),
      .c0_merged_bad  (c0_merged_bad),
      .c0_merged_match(),
      /* verilator lint_on PINCONNECTEMPTY */
      .c0_merged      (c0_merged),
      .c1_address     (c1_address),
      .c1_tag         (1'b0),
      .c1_write       (c1_write),
      .c1_way         (1'b0),
      .c1_data        (c1_data),
      .c1_bad         (c1_bad),
      .c1_tag_kept    (1'b1)
  );

  // C0: held or forwarded entries and the precomputed operands, muxes only after the apply. A
  // host write of table 11 may commit two cycles before an order, so the session TAT is forwarded
  // from the candidate that is applied in the order's C0.
  logic                                  c0_framing;
  logic                                  c0_session_match;
  logic                                  c0_host_account;
  logic                                  c0_host_session;
  logic                                  c1_valid;
  source_e                               c1_source;
  logic                                  c1_session_used;
  logic                                  c1_account_used;
  logic                                  c1_report;
  logic                                  c1_host_account;
  logic                                  c1_host_session;
  logic                                  c1_host_bad;
  // without RATIO_EN only the TAT of a host write is stored
  /* verilator lint_off UNUSEDSIGNAL */
  account_throttle_t                     c1_host_entry;
  /* verilator lint_on UNUSEDSIGNAL */
  logic              [SESSION_WIDTH-1:0] c1_session;
  logic              [   TIME_WIDTH-1:0] c1_now;
  logic              [   TIME_WIDTH-1:0] c1_session_tat;
  logic                                  c1_session_bad;
  bucket_t                               c1_session_bucket;
  account_throttle_t                     c1_entry;
  logic                                  c1_entry_bad;
  logic                                  c1_config_bad;
  bucket_t                               c1_account_bucket;
  ratio_t                                c1_ratio;

  assign c0_framing = check.fail[int'(REASON_FRAMING)];
  assign c0_session_match = session_candidate_write
      && session_candidate_index == order_session[order_head];
  assign c0_host_account = commit.source == SOURCE_HOST
      && commit.host_table == TABLE_ACCOUNT_THROTTLE;
  assign c0_host_session = commit.source == SOURCE_HOST
      && commit.host_table == TABLE_SESSION_THROTTLE;

  // without RATIO_EN the table holds the TAT alone, and the ratio fields read as zero
  account_throttle_t c0_entry;

  if (RATIO_EN) begin : g_ratio_entry
    assign c0_entry = c0_merged ? c0_merged_data[0] : c0_data[0];
  end else begin : g_tat_entry
    assign c0_entry = '{gcra_tat: c0_merged ? c0_merged_data[0] : c0_data[0], default: '0};
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      c1_valid <= 1'b0;
    end else begin
      c1_valid <= commit.c0;
    end
  end

  always_ff @(posedge clk) begin
    if (commit.c0) begin
      c1_source <= commit.source;
      c1_report <= commit.source == SOURCE_REPORT;
      c1_session_used <= commit.source == SOURCE_ORDER && order_used[order_head] && !c0_framing;
      c1_account_used <= commit.source == SOURCE_REPORT ? c0_payload[0]
          : commit.source == SOURCE_ORDER && c0_payload[0] && !c0_framing;
      c1_host_account <= c0_host_account;
      c1_host_session <= c0_host_session;
      c1_host_bad <= table_access.inject;
      c1_host_entry <= account_throttle_t'(table_access.write_data[ACCOUNT_THROTTLE_WIDTH-1:0]);
      c1_session <= commit.source == SOURCE_HOST ? table_access.index[SESSION_WIDTH-1:0]
          : order_session[order_head];
      c1_now <= order_now[order_head];
      if (c0_session_match && commit.apply) begin
        c1_session_tat <= session_candidate_tat;
        c1_session_bad <= session_candidate_bad;
      end else begin
        c1_session_tat <= slot_session_tat[order_head];
        c1_session_bad <= slot_session_bad[order_head];
      end
      c1_session_bucket <= order_session_bucket[order_head];
      c1_entry <= c0_entry;
      c1_entry_bad <= c0_merged ? c0_merged_bad[0] : c0_bad[0];
      c1_address <= commit.source == SOURCE_HOST ? table_access.index[AccountIndexWidth-1:0]
          : c0_address;
      if (commit.source == SOURCE_REPORT) begin
        c1_config_bad <= RATIO_EN && report_config_bad[report_head];
        c1_account_bucket <= ReportBucket;
        c1_ratio <= report_ratio[report_head];
      end else begin
        c1_config_bad <= 1'b0;
        c1_account_bucket <= order_account_bucket[order_head];
        c1_ratio <= order_ratio[order_head];
      end
    end
  end

  // C1: one compare or add per path, then muxes
  logic              [        TIME_WIDTH-1:0] session_after;
  logic                                       session_conform;
  logic                                       session_late;
  logic                                       session_active;
  logic              [        TIME_WIDTH-1:0] account_after;
  logic                                       account_conform;
  logic                                       account_late;
  logic                                       account_active;
  logic                                       ratio_active;
  logic                                       window_differs;
  logic                                       window_ahead;
  logic                                       new_window;
  logic                                       credits_zero;
  logic              [  RATIO_CREDIT_WIDTH:0] credits_plus_fill;
  logic              [RATIO_CREDIT_WIDTH-1:0] credits_filled;
  logic              [RATIO_CREDIT_WIDTH-1:0] credits_next;
  // without RATIO_EN only the TAT of the candidate is stored
  /* verilator lint_off UNUSEDSIGNAL */
  account_throttle_t                          updated_entry;
  /* verilator lint_on UNUSEDSIGNAL */

  assign session_conform = c1_session_tat <= c1_session_bucket.limit;
  assign session_late = c1_session_tat > c1_now;
  assign session_after = session_late ? c1_session_tat + c1_session_bucket.interval
      : c1_session_bucket.next;
  assign session_active = c1_session_used && !c1_session_bucket.interval_zero;

  assign account_conform = c1_entry.gcra_tat <= c1_account_bucket.limit;
  assign account_late = c1_entry.gcra_tat > c1_now;
  assign account_after = account_late ? c1_entry.gcra_tat + c1_account_bucket.interval
      : c1_account_bucket.next;
  assign account_active = c1_account_used && !c1_account_bucket.interval_zero;

  assign ratio_active = RATIO_EN && c1_account_used && c1_ratio.enable;
  // A message starts a new window on any change of window, a fill only on a later one. The report
  // path uses the magnitude compare and the order path the equality compare.
  assign window_differs = c1_ratio.window != c1_entry.ratio_window;
  assign window_ahead = c1_ratio.window > c1_entry.ratio_window;
  assign new_window = !c1_entry.ratio_valid || (c1_report ? window_ahead : window_differs);
  assign credits_zero = new_window ? c1_ratio.base == '0 : c1_entry.ratio_credits == '0;
  assign credits_plus_fill = (RATIO_CREDIT_WIDTH + 1)'(c1_entry.ratio_credits)
      + (RATIO_CREDIT_WIDTH + 1)'(c1_ratio.fill_ratio);
  assign credits_filled = credits_plus_fill[RATIO_CREDIT_WIDTH] ? '1
      : credits_plus_fill[RATIO_CREDIT_WIDTH-1:0];

  always_comb begin
    if (c1_report) begin
      credits_next = new_window ? RATIO_CREDIT_WIDTH'(c1_ratio.base_plus_fill) : credits_filled;
    end else begin
      credits_next = new_window ? RATIO_CREDIT_WIDTH'(c1_ratio.base) - 1'b1
          : c1_entry.ratio_credits - 1'b1;
    end
  end

  always_comb begin
    updated_entry = c1_entry;
    if (account_active) begin
      updated_entry.gcra_tat = account_after;
    end
    if (ratio_active) begin
      updated_entry.ratio_valid = 1'b1;
      updated_entry.ratio_window  = c1_report && !window_ahead ? c1_entry.ratio_window
          : c1_ratio.window;
      updated_entry.ratio_credits = credits_next;
    end
  end

  // a candidate from a bad entry is never written, so that the bad parity stays visible
  assign c1_write = c1_host_account
      || ((account_active || ratio_active) && !c1_entry_bad && !c1_config_bad);
  assign c1_data = c1_host_account ? EntryWidth'(c1_host_entry) : EntryWidth'(updated_entry);
  assign c1_bad = c1_host_account && c1_host_bad;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      session_candidate_write <= 1'b0;
    end else begin
      session_candidate_write <= c1_valid
          && (c1_host_session || (session_active && !c1_session_bad));
    end
  end

  always_ff @(posedge clk) begin
    if (c1_valid) begin
      session_candidate_index <= c1_session;
      session_candidate_tat   <= c1_host_session ? c1_host_entry.gcra_tat : session_after;
      session_candidate_bad   <= c1_host_session && c1_host_bad;
    end
  end

  // result in C0 + 2
  logic session_parity_error;
  logic account_parity_error;

  assign session_parity_error = c1_session_used && c1_session_bad;
  assign account_parity_error = c1_account_used && (c1_entry_bad || c1_config_bad);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      result.valid <= 1'b0;
    end else begin
      result.valid <= c1_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (c1_valid) begin
      result.source <= c1_source;
      result.fail   <= '0;
      if (c1_source == SOURCE_ORDER) begin
        result.fail[int'(REASON_PARITY)] <= session_parity_error || account_parity_error;
        result.fail[int'(REASON_SESSION_THROTTLE)] <= session_active && !session_conform;
        result.fail[int'(REASON_ACCOUNT_THROTTLE)] <= account_active && !account_conform;
        result.fail[int'(REASON_RATIO)] <= ratio_active && credits_zero;
      end
      result.parity_error <= session_parity_error || account_parity_error;
      if (c1_report && c1_config_bad) begin
        result.parity_table <= TABLE_ACCOUNT_CONFIG;
        result.parity_index <= TABLE_INDEX_WIDTH'(c1_address);
      end else if (account_parity_error) begin
        result.parity_table <= TABLE_ACCOUNT_THROTTLE;
        result.parity_index <= TABLE_INDEX_WIDTH'(c1_address);
      end else begin
        result.parity_table <= TABLE_SESSION_THROTTLE;
        result.parity_index <= TABLE_INDEX_WIDTH'(c1_session);
      end
      result.kind <= '0;
      result.invalid <= 1'b0;
      result.unknown <= 1'b0;
      result.account <= '0;
    end
  end

  // host writes of table 11, acknowledged once applied
  logic session_write_apply;
  logic session_write_ack;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      session_write_apply <= 1'b0;
      session_write_ack   <= 1'b0;
    end else begin
      session_write_apply <= c1_valid && c1_host_session;
      session_write_ack   <= session_write_apply && commit.apply;
    end
  end

  // host reads: table 10 through the store, table 11 from the flops once the commits before the
  // request have been written
  logic                     session_read_start;
  logic                     session_read_busy;
  logic [              1:0] session_read_settle;
  logic [SESSION_WIDTH-1:0] session_read_index;
  logic                     session_read_done;
  logic                     session_ack;
  logic [   TIME_WIDTH-1:0] session_read_tat;
  logic                     session_read_bad;

  assign session_read_start = table_access.request && !table_access.write
      && table_access.table_id == TABLE_SESSION_THROTTLE && !session_read_busy;
  assign session_read_done = session_read_busy && session_read_settle == '0 && !session_ack;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      session_read_busy   <= 1'b0;
      session_read_settle <= '0;
      session_ack         <= 1'b0;
    end else begin
      if (session_read_start) begin
        session_read_busy   <= 1'b1;
        session_read_settle <= 2'(HostSettle);
      end else if (session_read_settle != '0) begin
        session_read_settle <= session_read_settle - 1'b1;
      end
      if (session_ack) begin
        session_read_busy <= 1'b0;
      end
      session_ack <= session_read_done;
    end
  end

  always_ff @(posedge clk) begin
    if (session_read_start) begin
      session_read_index <= table_access.index[SESSION_WIDTH-1:0];
    end
    if (session_read_done) begin
      session_read_tat <= session_tat[session_read_index];
      session_read_bad <= ^{session_parity[session_read_index], session_tat[session_read_index]};
    end
  end

  assign table_access.ack = session_ack || session_write_ack || account_table.ack;
  assign table_access.read_data = session_ack ? STAGING_WIDTH'(session_read_tat)
      : account_table.read_data;
  assign table_access.parity_error = session_ack ? session_read_bad : account_table.parity_error;

endmodule
