package ptg_throttle_model_pkg;
  import ptg_pkg::*;

  localparam bit [31:0] CreditMax = 32'hffff_ffff;
  localparam int BucketSession = 0;
  localparam int BucketAccount = 1;
  localparam int ReportHoldMargin = 3;
  localparam int ReportKeep = 4096;
  localparam longint ReportOpen = 64'sh7fff_ffff_ffff_ffff;

  typedef bit [STAGING_WIDTH-1:0] throttle_image_t;

  typedef struct {
    bit [63:0] tat;
    bit [63:0] window;
    bit [31:0] credits;
    bit        ratio_valid;
    bit        bad;
  } throttle_entry_t;

  // changes of the message checked last, applied only if it is released
  typedef struct {
    bit        valid;
    longint    c0;
    int        session;
    bit        session_change;
    bit [63:0] session_tat;
    int        account;
    bit        account_change;
    bit [63:0] account_tat;
    bit        ratio_change;
    bit [63:0] window;
    bit [31:0] credits;
  } throttle_update_t;

  // session and account GCRA buckets and the ratio window of each account
  class ptg_throttle_model;
    int num_accounts;
    bit ratio_en;
    throttle_entry_t sessions[NUM_SESSIONS];
    throttle_entry_t accounts[];
    throttle_update_t pending;

    // the last message checked, for tests that plan in time_ns
    longint last_c0;
    bit [63:0] last_now;

    // what the traffic reached
    int checked;
    int at_limit[2];
    int past_limit[2];
    int bucket_fails[2];
    int ratio_fails;
    int ratio_checked;
    int new_windows;
    int stale_windows;
    int fills;
    int fill_new_windows;
    int fill_stale_windows;
    int saturated;
    int wrapped;

    function new(int num_accounts, bit ratio_en);
      this.num_accounts = num_accounts;
      this.ratio_en = ratio_en;
      reset();
    endfunction

    function void reset();
      accounts = new[num_accounts];
      foreach (sessions[i]) sessions[i] = '{default: '0};
      foreach (accounts[i]) accounts[i] = '{default: '0};
      pending = '{default: '0};
      last_c0 = -1;
      last_now = '0;
      checked = 0;
      at_limit = '{0, 0};
      past_limit = '{0, 0};
      bucket_fails = '{0, 0};
      ratio_fails = 0;
      ratio_checked = 0;
      new_windows = 0;
      stale_windows = 0;
      fills = 0;
      fill_new_windows = 0;
      fill_stale_windows = 0;
      saturated = 0;
      wrapped = 0;
    endfunction

    // conformance of one bucket and its TAT if the message is released
    function bit gcra(int bucket, bit [63:0] tat, bit [31:0] interval, bit [31:0] tolerance,
                      bit [63:0] now, output bit change, output bit [63:0] next);
      bit [63:0] limit = now + 64'(tolerance);
      bit [63:0] start = tat > now ? tat : now;
      change = interval != 0;
      next = start + 64'(interval);
      if (!change) return 1'b1;
      if (limit < now || next < start) wrapped++;
      if (tat == limit) at_limit[bucket]++;
      if (tat == limit + 64'h1) past_limit[bucket]++;
      if (tat > limit) bucket_fails[bucket]++;
      return tat <= limit;
    endfunction

    // a message starts a new window whenever its window differs, a fill only when it is later
    static function bit message_window(throttle_entry_t e, bit [63:0] window);
      return !e.ratio_valid || window != e.window;
    endfunction

    static function bit fill_window(throttle_entry_t e, bit [63:0] window);
      return !e.ratio_valid || window > e.window;
    endfunction

    // codes 24 to 26 of a matched new order or replace, with the configs of its bank
    function bit [31:0] check(longint c0, int session, session_config_t session_config,
                              bit account_ok, int account, account_config_t account_config,
                              bit [63:0] now);
      bit [31:0] fails = '0;
      throttle_update_t u = '{default: '0};
      u.valid = 1'b1;
      u.c0 = c0;
      u.session = session;
      u.account = account;
      last_c0 = c0;
      last_now = now;
      checked++;

      if (!gcra(BucketSession, sessions[session].tat, session_config.gcra_interval,
                session_config.gcra_tolerance, now, u.session_change, u.session_tat))
        fails[REASON_SESSION_THROTTLE] = 1'b1;
      if (account_ok) begin
        throttle_entry_t e = accounts[account];
        if (!gcra(BucketAccount, e.tat, account_config.gcra_interval,
                  account_config.gcra_tolerance, now, u.account_change, u.account_tat))
          fails[REASON_ACCOUNT_THROTTLE] = 1'b1;
        if (ratio_en && account_config.ratio_enable) begin
          bit [63:0] window = now >> account_config.window_shift;
          bit [31:0] credits = e.credits;
          ratio_checked++;
          if (message_window(e, window)) begin
            credits = 32'(account_config.base_allowance);
            new_windows++;
            if (e.ratio_valid && window < e.window) stale_windows++;
          end
          if (credits == 0) begin
            fails[REASON_RATIO] = 1'b1;
            ratio_fails++;
          end else begin
            u.ratio_change = 1'b1;
            u.window = window;
            u.credits = credits - 32'h1;
          end
        end
      end
      pending = u;
      return fails;
    endfunction

    // a released message changes the buckets it was checked against
    function void released(longint c0);
      if (!pending.valid || pending.c0 != c0) return;
      if (pending.session_change) sessions[pending.session].tat = pending.session_tat;
      if (pending.account_change) accounts[pending.account].tat = pending.account_tat;
      if (pending.ratio_change) begin
        accounts[pending.account].window = pending.window;
        accounts[pending.account].credits = pending.credits;
        accounts[pending.account].ratio_valid = 1'b1;
      end
      pending.valid = 1'b0;
    endfunction

    // an applied fill, with the account config of the bank at the report's first beat
    function void fill(int account, account_config_t account_config, bit [63:0] first_beat_time);
      throttle_entry_t e;
      bit [63:0] window;
      bit [32:0] sum;
      if (!ratio_en || !account_config.ratio_enable) return;
      e = accounts[account];
      window = first_beat_time >> account_config.window_shift;
      fills++;
      if (fill_window(e, window)) begin
        sum = 33'(account_config.base_allowance) + 33'(account_config.fill_ratio);
        fill_new_windows++;
      end else begin
        sum = 33'(e.credits) + 33'(account_config.fill_ratio);
        if (window < e.window) fill_stale_windows++;
      end
      if (sum > 33'(CreditMax)) begin
        sum = 33'(CreditMax);
        saturated++;
      end
      accounts[account].credits = sum[31:0];
      accounts[account].window = window > e.window ? window : e.window;
      accounts[account].ratio_valid = 1'b1;
    endfunction

    // a host write replaces the whole entry and its parity, the ratio fields only with RATIO_EN
    function void host_write(int table_id, int index, throttle_image_t data, bit bad);
      if (table_id == TABLE_SESSION_THROTTLE) begin
        sessions[index].tat = data[63:0];
        sessions[index].bad = bad;
        return;
      end
      accounts[index].tat = data[63:0];
      accounts[index].bad = bad;
      if (!ratio_en) return;
      accounts[index].window = data[127:64];
      accounts[index].credits = data[159:128];
      accounts[index].ratio_valid = data[160];
    endfunction

    function bit session_bad(int session);
      return sessions[session].bad;
    endfunction

    function bit account_bad(int account);
      return accounts[account].bad;
    endfunction

    // tables 10 and 11 in the staging layout
    function throttle_image_t image(int table_id, int index, output bit bad);
      throttle_image_t data = '0;
      throttle_entry_t e = table_id == TABLE_ACCOUNT_THROTTLE ? accounts[index] : sessions[index];
      data[63:0] = e.tat;
      if (table_id == TABLE_ACCOUNT_THROTTLE) begin
        data[127:64] = e.window;
        data[159:128] = e.credits;
        data[160] = e.ratio_valid;
      end
      bad = e.bad;
      return data;
    endfunction

    function string summary();
      return $sformatf({"throttle checks %0d: session at/past limit %0d/%0d, ",
                        "account at/past limit %0d/%0d, bucket fails %0d/%0d, ",
                        "ratio checks %0d (fails %0d, new windows %0d, back to an older window %0d), ",
                        "fills %0d (new windows %0d, older windows %0d, saturated %0d), ",
                        "wrapped sums %0d"},
                       checked, at_limit[BucketSession], past_limit[BucketSession],
                       at_limit[BucketAccount], past_limit[BucketAccount],
                       bucket_fails[BucketSession], bucket_fails[BucketAccount], ratio_checked,
                       ratio_fails, new_windows, stale_windows, fills, fill_new_windows,
                       fill_stale_windows, saturated, wrapped);
    endfunction
  endclass

  typedef struct {
    longint first_beat;
    longint ready;
  } held_report_t;

  // reports whose first beat came before a commit hold banked host writes until their ready cycle
  class ptg_report_hold_model;
    held_report_t reports[$];
    bit open;
    longint open_first_beat;
    longint last_sched;
    bit have_sched;
    int report_ready_offset;
    int report_spacing;

    // reads of STATUS that the reports decided
    int held_reads;
    int released_reads;

    function new(int report_ready_offset, int report_spacing);
      this.report_ready_offset = report_ready_offset;
      this.report_spacing = report_spacing;
      reset();
    endfunction

    function void reset();
      reports.delete();
      open = 1'b0;
      have_sched = 1'b0;
    endfunction

    // one cycle of the report ingress, seen ahead of the host accesses of that cycle
    function void port_sample(longint cycle, bit in_reset, bit transfer, bit last);
      held_report_t r;
      longint sched;
      if (in_reset) begin
        reset();
        return;
      end
      if (!transfer) return;
      if (!open) begin
        open = 1'b1;
        open_first_beat = cycle;
      end
      if (!last) return;
      open = 1'b0;
      sched = cycle;
      if (have_sched && last_sched + report_spacing > sched) sched = last_sched + report_spacing;
      last_sched = sched;
      have_sched = 1'b1;
      r.first_beat = open_first_beat;
      r.ready = sched + report_ready_offset;
      reports.push_back(r);
      while (reports.size() > 0 && reports[0].ready < cycle - ReportKeep) void'(reports.pop_front());
    endfunction

    // the last cycle that the reports with a first beat before the limit keep SHADOW_HOLD set,
    // ReportOpen while one of them has not ended
    function bit held_through(longint limit, output longint last);
      last = 0;
      if (open && open_first_beat < limit) begin
        last = ReportOpen;
        return 1'b1;
      end
      for (int j = reports.size() - 1; j >= 0; j--)
        if (reports[j].first_beat < limit) begin
          last = reports[j].ready - 1;
          return 1'b1;
        end
      return 1'b0;
    endfunction

    // 1 when SHADOW_HOLD must read set in a read accepted in this cycle, 0 when clear and -1 when
    // either is allowed, for a read past the order-side hold of every commit
    function int shadow_hold(longint cycle, longint commits[$], int bank_delay, bit count = 1'b1);
      bit unsure = 1'b0;
      held_report_t recent[$];
      if (open) recent.push_back('{open_first_beat, ReportOpen});

      // ready cycles rise with the queue, so the scan stops at the first report long done
      for (int j = reports.size() - 1; j >= 0; j--) begin
        if (reports[j].ready + ReportHoldMargin < cycle) break;
        recent.push_back(reports[j]);
      end
      foreach (commits[i]) begin
        longint w = commits[i];
        if (w >= cycle) continue;
        foreach (recent[j]) begin
          // a report starting before the bank switch used the old bank
          if (recent[j].first_beat >= w + bank_delay || recent[j].ready <= w) continue;
          if (cycle + ReportHoldMargin < recent[j].ready) begin
            if (count) held_reads++;
            return 1;
          end
          unsure = 1'b1;
        end
      end
      if (unsure) return -1;
      if (count) released_reads++;
      return 0;
    endfunction
  endclass

endpackage
