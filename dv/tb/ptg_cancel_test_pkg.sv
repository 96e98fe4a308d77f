package ptg_cancel_test_pkg;
  import ptg_pkg::*;
  import ptg_model_pkg::*;
  import ptg_book_model_pkg::*;
  import ptg_cancel_model_pkg::*;
  import ptg_tb_pkg::*;
  import ptg_exchange_pkg::*;
  import ptg_test_pkg::*;
  import ptg_state_test_pkg::*;

  localparam int FullLayout = 3;
  localparam int FullNewTemplate = 3;
  localparam int FullCancelTemplate = 4;
  localparam int FullConfirmTemplate = 14;
  localparam int FullRejectTemplate = 15;
  localparam int FullImageLength = 40;
  localparam int FullLocateOffset = 27;
  localparam int LinkSessionNext = 0;
  localparam int LinkAccountNext = 2;
  localparam int PassLimitBase = 4000;
  localparam int PollCycles = 16;
  localparam int FlipOrderStore = 9;
  localparam int FlipCancelMarks = 15;
  localparam int FlipAccountHead = 13;
  localparam int UpperLayout = 2;
  localparam int UpperNewTemplate = 6;
  localparam int UpperCancelTemplate = 7;
  localparam int UpperImageLength = 32;
  localparam int LongImageLength = 60;
  localparam int BankEdge = 6;
  localparam int RecoveryVictims = 10;
  localparam int RecoveryCycles = 3000;
  localparam int RecoveryChecked = RecoveryCycles / FirstBeatSpacing * 4 / 5;
  localparam int AuditFifoRecords = 16;
  localparam int AuditStallCycles = 1500;
  localparam int AuditStallQuiet = 400;

  typedef bit [31:0] word_queue_t[$];

  // a generated cancel as it left the egress
  class ptg_seen_cancel;
    int session;
    byte unsigned bytes[$];
    longint present;
    longint departures[$];

    function longint first();
      return departures[0];
    endfunction

    function longint last();
      return departures[departures.size()-1];
    endfunction
  endclass

  class ptg_seen_record;
    bit [63:0] beats[AUDIT_BEATS];
  endclass

  // an audit record of either kind, by the cycles of its first and last beat
  typedef struct {
    longint first;
    longint last;
    bit     generated;
  } record_span_t;

  // Generated cancels and their records are removed from the samples before the scoreboard sees
  // them, so that it keeps checking released messages and order records alone.
  class ptg_cancel_monitor;
    ptg_scoreboard sb;
    ptg_model model;
    bit enabled;
    bit keep_ready;
    ptg_seen_cancel seen[$];
    ptg_seen_record records[$];
    int egress_total[NUM_SESSIONS];
    int cancels[NUM_SESSIONS];
    bit ready_log[longint];
    bit [63:0] time_base;
    bit have_time;
    bit keep_record_log;
    record_span_t record_log[$];

    // scope-list link whose stored parity the testbench inverts, -1 for none
    int flip_slot;
    int flip_word;
    int flips_done;

    local int position;
    local bit decided;
    local bit generated;
    local ptg_seen_cancel open;
    local stream_sample_t previous;
    local bit previous_generated;
    local int audit_position;
    local bit audit_generated;
    local bit [63:0] audit_beats[$];
    local stream_sample_t audit_previous;
    local bit audit_previous_generated;
    local longint record_first;

    function new(ptg_model model, ptg_scoreboard sb);
      this.model = model;
      this.sb = sb;
      flip_slot = -1;
      previous.reset = 1'b1;
      audit_previous.reset = 1'b1;
    endfunction

    function bit idle();
      return open == null && audit_beats.size() == 0;
    endfunction

    function bit [63:0] time_at(longint cycle);
      return time_base + 64'(cycle * 256 / 100);
    endfunction

    // due released beat
    function bit released_next(stream_sample_t s);
      egress_beat_t e;
      if (sb.egress_expected.size() == 0) return 1'b0;
      e = sb.egress_expected[0];
      if (e.arrival + HoldLatency > s.cycle) return 1'b0;
      return s.user == 6'(e.session) && s.keep == e.keep && s.last == e.last &&
          ((s.data ^ e.data) & ptg_scoreboard::lane_mask(e.keep)) == 0;
    endfunction

    function void held(string name, stream_sample_t earlier, stream_sample_t s);
      if (earlier.reset || earlier.cycle != s.cycle - 1 || !earlier.valid || earlier.ready) return;
      if (!s.valid)
        ptg_log::error($sformatf("%s tvalid fell in cycle %0d before the beat was taken", name, s.cycle));
      else if (s.data != earlier.data || s.keep != earlier.keep || s.last != earlier.last ||
               s.user != earlier.user)
        ptg_log::error($sformatf("%s beat changed in cycle %0d while stalled", name, s.cycle));
    endfunction

    function stream_sample_t egress_filter(stream_sample_t s);
      stream_sample_t out = s;
      if (!enabled) return s;
      if (s.reset) begin
        position = 0;
        decided = 1'b0;
        generated = 1'b0;
        open = null;
        previous = s;
        previous_generated = 1'b0;
        return s;
      end
      if (!have_time) begin
        time_base = s.time_ns - 64'(s.cycle * 256 / 100);
        have_time = 1'b1;
      end
      if (keep_ready) ready_log[s.cycle] = s.ready;

      // a message boundary decides between a released message and a generated cancel
      if (s.valid && position == 0 && !decided) begin
        decided = 1'b1;
        generated = !released_next(s);
      end
      if (previous_generated) held("egress (generated cancel)", previous, s);
      if (decided && generated) begin
        if (open == null) begin
          open = new();
          open.session = int'(s.user);
          open.present = s.cycle;
        end
        if (s.valid && s.ready) begin
          if (s.user != 6'(open.session))
            ptg_log::error($sformatf("generated cancel changed tuser in cycle %0d", s.cycle));
          if (!s.last && s.keep != 8'hff)
            ptg_log::error($sformatf("generated cancel beat in cycle %0d with tkeep %02h before tlast",
                                     s.cycle, s.keep));
          if (s.last && !ptg_scoreboard::contiguous(s.keep))
            ptg_log::error($sformatf("generated cancel last beat in cycle %0d with tkeep %02h", s.cycle,
                                     s.keep));
          for (int j = 0; j < 8; j++) if (s.keep[j]) open.bytes.push_back(s.data[8*j+:8]);
          open.departures.push_back(s.cycle);
          sb.last_departure = s.cycle;
          sb.have_departure = 1'b1;
          sb.last_activity = s.cycle;
        end
        out.valid = 1'b0;
      end
      previous = s;
      previous_generated = decided && generated;

      if (s.valid && s.ready) begin
        position++;
        if (s.last) begin
          egress_total[s.user]++;
          if (generated) begin
            cancels[open.session]++;
            seen.push_back(open);
            if (sb.listener != null) sb.listener.egress_message(open.session, open.bytes, s.cycle);
            open = null;
          end
          position = 0;
          decided = 1'b0;
          generated = 1'b0;
        end
      end
      return out;
    endfunction

    function stream_sample_t audit_filter(stream_sample_t s);
      stream_sample_t out = s;
      if (!enabled || !model.audit_en) return s;
      if (s.reset) begin
        audit_position = 0;
        audit_generated = 1'b0;
        audit_beats.delete();
        audit_previous = s;
        audit_previous_generated = 1'b0;
        return s;
      end
      // the record type in the first beat decides for the whole record
      if (s.valid && audit_position == 0) audit_generated = s.data[33:32] == RecordGenerated;
      if (audit_previous_generated) held("audit (generated cancel)", audit_previous, s);
      audit_previous = s;
      audit_previous_generated = audit_generated;
      if (audit_generated) out.valid = 1'b0;
      if (s.valid && s.ready) begin
        if (audit_position == 0) record_first = s.cycle;
        audit_position++;
        if (audit_generated) begin
          if (s.keep != 8'hff)
            ptg_log::error($sformatf("audit tkeep %02h in cycle %0d (generated cancel)", s.keep, s.cycle));
          audit_beats.push_back(s.data);
          if (s.last || audit_position == AUDIT_BEATS) begin
            if (!s.last || audit_position != AUDIT_BEATS) begin
              ptg_log::error($sformatf("generated cancel record of %0d beats with tlast %0d in cycle %0d",
                                       audit_position, s.last, s.cycle));
            end else begin
              ptg_seen_record r = new();
              foreach (r.beats[b]) r.beats[b] = audit_beats[b];
              records.push_back(r);
            end
            audit_beats.delete();
          end
        end
        if (s.last || audit_position == AUDIT_BEATS) begin
          if (keep_record_log) begin
            record_span_t span = '{record_first, s.cycle, audit_generated};
            record_log.push_back(span);
          end
          audit_position = 0;
          audit_generated = 1'b0;
        end
      end
      return out;
    endfunction
  endclass

  typedef struct {
    int     count;
    int     minimum;
    int     maximum;
    longint total;
    int     worst_late;
    int     first_lag;
  } interval_stats_t;

  class ptg_cancel_tests extends ptg_state_tests;
    ptg_cancel_model cancel_model;
    ptg_cancel_monitor monitor;
    bit load_running;
    int load_exclude_session;
    int load_exclude_account;
    int load_only_session;
    int load_sent;
    int extra_accounts[$];
    longint later_accept;
    int late_cancels;
    longint pass_ends[$];
    bit watch_ends;

    function new(virtual ptg_tb_if vif, ptg_model model, ptg_scoreboard sb, bit [63:0] seed,
                 ptg_cancel_monitor monitor);
      super.new(vif, model, sb, seed);
      this.monitor = monitor;
      cancel_model = new(model);
    endfunction

    static function field_desc_t field_at(bit [5:0] offset, bit [2:0] width_m1, bit big_endian);
      field_desc_t d;
      d.present = 1'b1;
      d.offset = offset;
      d.width_m1 = width_m1;
      d.big_endian = big_endian;
      return d;
    endfunction

    // layout 3, every cancel field present
    function template_t full_template(int kind);
      template_t t = '0;
      t.valid = 1'b1;
      t.kind = 3'(kind);
      t.layout = 2'(FullLayout);
      t.type_offset = 6'd0;
      t.type_width_m1 = 2'd1;
      t.side_buy = 8'h42;
      t.side_sell = 8'h53;
      t.side_short = 8'h54;
      t.price_scale = 32'd1;
      t.fields[FIELD_LENGTH] = field_at(6'd2, 3'd0, 1'b0);
      t.fields[FIELD_CLORDID] = field_at(6'd5, 3'd7, 1'b0);
      case (kind)
        ORDER_NEW, ORDER_CANCEL: begin
          t.type_value = kind == ORDER_NEW ? 32'h464e : 32'h4643;
          t.fields[FIELD_ACCOUNT] = field_at(6'd3, 3'd1, 1'b1);
          t.fields[FIELD_INSTRUMENT] = field_at(6'd13, 3'd2, 1'b1);
          t.fields[FIELD_SIDE] = field_at(6'd16, 3'd0, 1'b0);
          t.fields[FIELD_QUANTITY] = field_at(6'd17, 3'd3, 1'b1);
          t.fields[FIELD_PRICE] = field_at(6'd21, 3'd5, 1'b0);
          t.fields[FIELD_LOCATE] = field_at(6'(FullLocateOffset), 3'd0, 1'b0);
          t.min_length = 8'(FullImageLength);
          t.max_length = kind == ORDER_NEW ? 8'd48 : 8'(FullImageLength);
          // the cancel's price field carries ticks whatever the scale says
          if (kind == ORDER_CANCEL) t.price_scale = 32'd100;
        end
        default: begin
          t.type_value = kind == REPORT_CANCEL ? 32'h3252 : 32'h3652;
          t.min_length = 8'd16;
          t.max_length = 8'd16;
        end
      endcase
      return t;
    endfunction

    static function word_queue_t image_words(byte unsigned image[64], int length, int template_index);
      word_queue_t words;
      for (int w = 0; w < 16; w++)
        words.push_back({image[4*w+3], image[4*w+2], image[4*w+1], image[4*w]});
      words.push_back({20'b0, 4'(template_index), 8'(length)});
      return words;
    endfunction

    task setup_full_layout();
      byte unsigned image[64];
      int entries = 0;
      write_template(TableOrderTemplate, FullNewTemplate, full_template(ORDER_NEW));
      write_template(TableOrderTemplate, FullCancelTemplate, full_template(ORDER_CANCEL));
      write_template(TableReportTemplate, FullConfirmTemplate, full_template(REPORT_CANCEL));
      write_template(TableReportTemplate, FullRejectTemplate, full_template(REPORT_CANCEL_REJ));
      entries += 4;
      foreach (image[i]) image[i] = 8'(rng.next());
      image[0] = 8'h43;
      image[1] = 8'h46;
      image[FullLocateOffset] = 8'h01;
      config_write(TableCancelImage, FullLayout, image_words(image, FullImageLength, FullCancelTemplate));
      entries++;
      for (int s = 56; s < 60; s++) begin
        write_session(s, 1'b1, FullLayout);
        entries++;
      end
      settle_both_banks(entries);
    endtask

    task configure_cancel();
      configure(1'b1, 1'b0);
      setup_full_layout();
      egress.ready_percent = 100;
      notices.ready_percent = 100;
      audits.ready_percent = 100;
      exchange.reject_percent = 0;
      exchange.unsolicited_interval = 0;
      exchange.unknown_percent = 0;
      exchange.cancel_confirm_percent = 100;
      exchange.replace_ack_percent = 100;
      exchange.min_delay = 20;
      exchange.max_delay = 200;
      monitor.enabled = 1'b1;
      reg_write(RegIrqMask, 32'h1 << IrqPassDone);
      start_exchange(1'b0);
    endtask

    // extra accounts, both banks
    task add_accounts(input int count);
      int added = 0;
      for (int a = 0; a < num_accounts && added < count; a++) begin
        if (in_list(a, account_pool)) continue;
        write_account(a, 1'b1, 64'hffff_ffff_ffff_ffff);
        extra_accounts.push_back(a);
        added++;
      end
      settle_both_banks(added);
    endtask

    function int layout_of(int session);
      return traffic.session_layout(session);
    endfunction

    // resting order
    function ptg_stimulus book_order(int session, int account, int instrument, int side = -1);
      ptg_stimulus s;
      if (side < 0) side = rng.chance(70) ? SideBuy : SideShort;
      s = make_order(session, ORDER_NEW, account, instrument, side, 64'(rng.range(1, 3000)),
                     order_ticks(session, instrument), new_clordid(session));
      s.idle_before = 0;
      return expecting(s, REASON_NONE);
    endfunction

    task fill_book(input int sessions[$], input int accounts[$], input int count);
      for (int i = 0; i < count; i++)
        send(book_order(sessions[rng.below(sessions.size())], accounts[rng.below(accounts.size())],
                        instrument_pool[rng.below(4)]), 8);
    endtask

    // KILL_CONTROL with MASS_CANCEL
    task mass_kill(input int scope, input int id, input bit set, output longint accept,
                   input longint start = 0);
      bit [1:0] response;
      bit [31:0] data = {16'(id), 12'b0, 1'b1, 2'(scope), set};
      write(RegKillControl, data, response, accept, 4'hf, start);
      if (response != RespOkay) ptg_log::error($sformatf("KILL_CONTROL write answered %0d", response));
      void'(cancel_model.kill_write(accept, data));
    endtask

    // pass pending reads set from w + 4 until the pass of that scope is taken, after w + 36
    task check_pending(input longint write, input string label);
      bit [31:0] status;
      bit [1:0] response;
      read(RegKillStatus, status, response, write + KillDelay);
      if (vif.cycle < write + PassStartDelay && !status[KillStatusPending])
        ptg_log::error($sformatf("%s: KILL_STATUS 0x%08h read before cycle %0d shows no pass pending (kill written in %0d)",
                                 label, status, write + PassStartDelay, write));
    endtask

    task mass_kill_later(input int scope, input int id, input longint start);
      longint accept;
      later_accept = -1;
      mass_kill(scope, id, 1'b1, accept, start);
      later_accept = accept;
    endtask

    // the book as every order up to c0 = w + 3 left it, for the pass of a kill written in w
    task wait_book(input longint write);
      while (vif.cycle < write + PassDrainOffset + CommitOffset + 3) @(posedge vif.clk);
    endtask

    task wait_passes(input longint since, input int limit, output longint done);
      bit [31:0] status;
      do begin
        repeat (PollCycles) @(posedge vif.clk);
        reg_read(RegKillStatus, status);
      end while (status[KillStatusPending:KillStatusActive] != 0 && vif.cycle - since < limit);
      done = vif.cycle;
      if (status[KillStatusPending:KillStatusActive] != 0)
        ptg_log::error($sformatf("KILL_STATUS 0x%08h: passes still active or pending %0d cycles after cycle %0d",
                                 status, limit, since));
      wait_egress_quiet();
    endtask

    // Cancels already built can leave after the pass bits clear, so the tests wait until the
    // egress and the audit stream have carried no generated cancel for a while.
    task wait_egress_quiet();
      int count = monitor.seen.size();
      int at_start = count;
      longint last_change = vif.cycle;
      longint start = vif.cycle;
      while (vif.cycle - last_change < 100 && vif.cycle - start < 4000) begin
        @(posedge vif.clk);
        if (monitor.seen.size() != count || !monitor.idle() ||
            (model.audit_en && monitor.records.size() < monitor.seen.size())) begin
          count = monitor.seen.size();
          last_change = vif.cycle;
        end
      end
      if (count - at_start > late_cancels) late_cancels = count - at_start;
    endtask

    task wait_first_cancel(input int first_seen, input int limit);
      longint start = vif.cycle;
      while (monitor.seen.size() <= first_seen && vif.cycle - start < limit) @(posedge vif.clk);
    endtask

    // release the exchange and drain
    task exchange_settle();
      longint start = vif.cycle;
      exchange.holding = 1'b0;
      while ((!exchange.idle() || orders.busy() || reports.busy() || !sb.idle() || !monitor.idle()) &&
             vif.cycle - start < DrainLimit)
        @(posedge vif.clk);
      repeat (40) @(posedge vif.clk);
      if (!exchange.idle())
        ptg_log::error($sformatf("exchange still holds %0d reports after %0d cycles",
                                 exchange.schedule.size(), DrainLimit));
    endtask

    // the base drain can stop in a gap between two answers of a running exchange
    task settle_book();
      longint start = vif.cycle;
      while ((orders.busy() || reports.busy() || !sb.idle() || !monitor.idle() ||
              (!exchange.holding && !exchange.idle())) && vif.cycle - start < DrainLimit)
        @(posedge vif.clk);
      if (orders.busy() || reports.busy() || !sb.idle())
        ptg_log::error($sformatf("traffic not settled after %0d cycles: %s", DrainLimit, sb.pending_text()));
      repeat (40) @(posedge vif.clk);
    endtask

    function void compare_cancel(ptg_cancel c, int seen_index, longint write, string label);
      string text = cancel_differs(c, seen_index, write);
      if (text != "")
        ptg_log::error($sformatf("%s: %s left in cycle %0d differs:%s", label, c.describe(),
                                 monitor.seen[seen_index].first(), text));
    endfunction

    function string cancel_differs(ptg_cancel c, int seen_index, longint write);
      ptg_seen_cancel s = monitor.seen[seen_index];
      string text = "";
      if (s.session != c.session) text = {text, $sformatf(" session %0d", s.session)};
      if (s.bytes.size() != c.bytes.size()) begin
        text = {text, $sformatf(" %0d bytes", s.bytes.size())};
      end else begin
        foreach (s.bytes[i])
          if (s.bytes[i] != c.bytes[i]) begin
            text = {text, $sformatf(" byte %0d is %02h, expected %02h", i, s.bytes[i], c.bytes[i])};
            break;
          end
      end
      if (model.audit_en) begin
        if (seen_index >= monitor.records.size()) begin
          text = {text, " no audit record"};
        end else begin
          ptg_seen_record r = monitor.records[seen_index];
          for (int b = 0; b < 4; b++)
            if (r.beats[b] != c.audit[b])
              text = {text, $sformatf(" audit beat %0d %016h, expected %016h", b, r.beats[b], c.audit[b])};
          if (r.beats[4] < monitor.time_at(write + PassStartDelay) || r.beats[4] > monitor.time_at(s.first()))
            text = {text, $sformatf(" audit time %0d outside %0d to %0d", r.beats[4],
                                    monitor.time_at(write + PassStartDelay), monitor.time_at(s.first()))};
        end
      end
      return text;
    endfunction

    // service order seen on the egress
    function void print_runs(int first_seen, int count, int limit, string label);
      string text = "";
      int shown = 0;
      int i = first_seen;
      while (i < first_seen + count && i < monitor.records.size() && shown < limit) begin
        int session = int'(monitor.records[i].beats[0][13:8]);
        int account = int'(monitor.records[i].beats[2][63:48]);
        int same_session = 1;
        int same_account = 1;
        while (i + same_session < monitor.records.size() && i + same_session < first_seen + count &&
               int'(monitor.records[i+same_session].beats[0][13:8]) == session)
          same_session++;
        while (i + same_account < monitor.records.size() && i + same_account < first_seen + count &&
               int'(monitor.records[i+same_account].beats[2][63:48]) == account)
          same_account++;
        if (same_account >= same_session) begin
          text = {text, $sformatf(" account %0d x%0d,", account, same_account)};
          i += same_account;
        end else begin
          text = {text, $sformatf(" session %0d x%0d,", session, same_session)};
          i += same_session;
        end
        shown++;
      end
      $display("%s, cancels from %0d:%s", label, first_seen, text);
    endfunction

    // cancels of one pass, in order
    function void compare_pass(ptg_cancel planned[$], int first_seen, longint write, string label);
      int got = monitor.seen.size() - first_seen;
      for (int i = 0; i < planned.size() && i < got; i++)
        compare_cancel(planned[i], first_seen + i, write, label);
      if (got != planned.size())
        ptg_log::error($sformatf("%s: %0d cancels on the egress, the model builds %0d", label, got,
                                 planned.size()));
    endfunction

    // the latest cycle the pass clock can have started: no cancel leaves before it is due
    function longint clock_bound(int first_seen, int count);
      longint origin = monitor.seen[first_seen].first();
      for (int k = 1; k < count && first_seen + k < monitor.seen.size(); k++)
        if (monitor.seen[first_seen+k].first() - longint'(CancelSpacing * k) < origin)
          origin = monitor.seen[first_seen+k].first() - longint'(CancelSpacing * k);
      return origin;
    endfunction

    // Measured from the first cancel, cancel k must leave by first + 8k + bound. With strict set,
    // every cancel is also held to the pass clock that the later cancels imply, which catches a
    // late first cancel followed by a catch-up burst.
    function interval_stats_t check_spacing(int first_seen, int count, int bound, string label,
                                            bit strict = 1'b0);
      interval_stats_t stats = '{0, 0, 0, 0, 0, 0};
      longint origin;
      longint clock;
      if (count == 0 || first_seen >= monitor.seen.size()) return stats;
      origin = monitor.seen[first_seen].first();
      clock = clock_bound(first_seen, count);
      stats.first_lag = int'(origin - clock);
      if (strict && stats.first_lag > bound)
        ptg_log::error($sformatf("%s: first cancel left in cycle %0d, %0d cycles after the pass clock that later cancels imply (cycle %0d, bound %0d)",
                                 label, origin, stats.first_lag, clock, bound));
      for (int k = 1; k < count && first_seen + k < monitor.seen.size(); k++) begin
        longint departure = monitor.seen[first_seen+k].first();
        int interval = int'(departure - monitor.seen[first_seen+k-1].first());
        int late = int'(departure - (origin + longint'(CancelSpacing * k)));
        if (stats.count == 0 || interval < stats.minimum) stats.minimum = interval;
        if (stats.count == 0 || interval > stats.maximum) stats.maximum = interval;
        stats.count++;
        stats.total += interval;
        if (late > stats.worst_late) stats.worst_late = late;
        if (late > bound)
          ptg_log::error($sformatf("%s: cancel %0d left in cycle %0d, %0d cycles after first cancel + 8k (bound %0d)",
                                   label, k, departure, late, bound));
        if (strict && departure - longint'(CancelSpacing * k) - clock > bound)
          ptg_log::error($sformatf("%s: cancel %0d left in cycle %0d, %0d cycles after the pass clock + 8k (bound %0d)",
                                   label, k, departure, departure - longint'(CancelSpacing * k) - clock, bound));
      end
      return stats;
    endfunction

    function void print_spacing(interval_stats_t stats, string label);
      if (stats.count == 0) begin
        $display("%s: fewer than two cancels, no interval", label);
        return;
      end
      $display("%s: %0d intervals between cancels, minimum %0d, maximum %0d, mean %0.3f cycles, latest cancel %0d cycles after first cancel + 8k, first cancel %0d cycles behind the pass clock of the later ones",
               label, stats.count, stats.minimum, stats.maximum, real'(stats.total) / stats.count,
               stats.worst_late, stats.first_lag);
    endfunction

    // the pass starts no earlier than w + 36 and after every message with c0 <= w + 3 has left
    function void check_pass_start(longint write, int first_seen, string label);
      longint first;
      if (first_seen >= monitor.seen.size()) return;
      first = monitor.seen[first_seen].first();
      $display("%s: kill written in cycle %0d, first cancel left at w + %0d", label, write, first - write);
      if (first < write + PassStartDelay)
        ptg_log::error($sformatf("%s: first cancel left in cycle %0d, kill written in %0d", label, first, write));
      foreach (sb.departed[i])
        if (sb.departed[i].c0 <= write + PassDrainOffset && sb.departed[i].last_departure >= first)
          ptg_log::error($sformatf("%s: message with c0 %0d left in cycle %0d, after the first cancel in %0d (kill written in %0d)",
                                   label, sb.departed[i].c0, sb.departed[i].last_departure, first, write));
    endfunction

    function longint departure_of(longint c0);
      foreach (sb.departed[i]) if (sb.departed[i].c0 == c0) return sb.departed[i].last_departure;
      return -1;
    endfunction

    function int seen_index_of(int session, bit [63:0] clordid, int first_seen, int skip = 0);
      for (int i = first_seen; i < monitor.seen.size(); i++) begin
        if (monitor.seen[i].session != session) continue;
        if (key_of(monitor.seen[i]) == clordid) begin
          if (skip == 0) return i;
          skip--;
        end
      end
      return -1;
    endfunction

    // client order ID of a seen cancel
    function bit [63:0] key_of(ptg_seen_cancel s);
      ptg_message m = new();
      version_t image = model.tables.host_entry(TableCancelImage, layout_of(s.session), LongintMax, 1'b1);
      template_t t = traffic.template_at(TableOrderTemplate, int'(image.image[ImageTemplateBit+:4]));
      foreach (s.bytes[i]) m.bytes.push_back(s.bytes[i]);
      return ptg_model::read_field(m, int'(t.fields[FIELD_CLORDID].offset),
                                   int'(t.fields[FIELD_CLORDID].width_m1) + 1,
                                   t.fields[FIELD_CLORDID].big_endian);
    endfunction

    task check_cancel_counters();
      for (int r = 0; r < NUM_REASONS; r++)
        reg_check(RegVerdictCount + 12'(4 * r), model.verdict_count[r], $sformatf("VERDICT_COUNT[%0d]", r));
      reg_check(RegReportsInvalid, model.reports_invalid, "REPORTS_INVALID");
      reg_check(RegReportsUnknown, model.reports_unknown, "REPORTS_UNKNOWN");
      for (int k = 0; k < NUM_REPORT_KINDS; k++)
        reg_check(RegReportsByKind + 12'(4 * k), model.reports_by_kind[k],
                  $sformatf("REPORTS_BY_KIND[%0d]", k));
      reg_check(RegParityCount, model.parity_count, "PARITY_COUNT");
      reg_check(RegParityLog, model.parity_log(), "PARITY_LOG");
      reg_check(RegCancelsGenerated, cancel_model.cancels_generated, "CANCELS_GENERATED");
    endtask

    // pass bits, PASS_DONE and irq
    task check_pass_registers(input bit expect_done);
      if (expect_done) model.irq_status[IrqPassDone] = 1'b1;
      reg_check(RegKillStatus, cancel_model.kill_status_idle(vif.cycle), "KILL_STATUS after the passes");
      reg_check(RegIrqStatus, {29'b0, model.irq_status}, "IRQ_STATUS after the passes");
      if (vif.irq !== |(model.irq_status & model.irq_mask))
        ptg_log::error($sformatf("irq %b after the passes with IRQ_STATUS 0x%0h and IRQ_MASK 0x%0h", vif.irq,
                                 model.irq_status, model.irq_mask));
      reg_check(RegCancelsGenerated, cancel_model.cancels_generated, "CANCELS_GENERATED");
      reg_write(RegIrqStatus, 32'h6);
      reg_check(RegIrqStatus, {29'b0, model.irq_status}, "IRQ_STATUS after clearing KILL and PASS_DONE");
      if (vif.irq !== |(model.irq_status & model.irq_mask))
        ptg_log::error($sformatf("irq %b after clearing PASS_DONE", vif.irq));
    endtask

    // egress totals per session
    function void check_egress_totals();
      int total = 0;
      for (int s = 0; s < NUM_SESSIONS; s++) begin
        int expected = sb.ingress_messages[s] - sb.rejected_messages[s] + monitor.cancels[s];
        total += monitor.cancels[s];
        if (monitor.egress_total[s] != expected)
          ptg_log::error($sformatf("session %0d: %0d messages left on the egress, expected %0d in - %0d rejected + %0d generated cancels",
                                   s, monitor.egress_total[s], sb.ingress_messages[s],
                                   sb.rejected_messages[s], monitor.cancels[s]));
      end
      if (model.audit_en && monitor.records.size() != monitor.seen.size())
        ptg_log::error($sformatf("%0d generated cancels but %0d audit records of generated cancels",
                                 monitor.seen.size(), monitor.records.size()));
      if (total != int'(cancel_model.cancels_generated))
        ptg_log::error($sformatf("%0d generated cancels on the egress, the model built %0d", total,
                                 cancel_model.cancels_generated));
    endfunction

    // one scope killed with MASS_CANCEL while the book holds still, compared cancel by cancel
    task quiet_pass(input int scope, input int id, input int bound, input string label,
                    output ptg_cancel planned[$], output int first_seen,
                    output interval_stats_t stats);
      longint accept;
      longint done;
      planned.delete();
      first_seen = monitor.seen.size();
      exchange.holding = 1'b1;
      mass_kill(scope, id, 1'b1, accept);
      check_pending(accept, label);
      wait_book(accept);
      cancel_model.plan_pass(scope, id, accept + PassStartDelay, 1'b0, planned);
      wait_passes(accept, PassLimitBase + CancelSpacing * 4 * planned.size(), done);
      compare_pass(planned, first_seen, accept, label);
      check_pass_start(accept, first_seen, label);
      stats = check_spacing(first_seen, planned.size(), bound, label);
      print_spacing(stats, label);
    endtask

    // state read-back, sampled at default sizes
    task readback_state(input bit lists);
      words_t data;
      int slots[$];
      bit seen_way[int];
      bit seen_pair[int];
      int accounts[$];
      readback_mismatches = 0;
      entries_read = 0;
      if (model.num_orders <= 4096) begin
        if (lists) readback_all(1'b1);
        else readback_tables();
        return;
      end
      for (int s = 0; s < model.num_orders; s++)
        if (model.book.store[s].inserted != 0 || model.book.store[s].live) slots.push_back(s);
      while (slots.size() > 150) slots.delete(rng.below(slots.size()));
      accounts = account_pool;
      foreach (extra_accounts[i]) if (i < 64) accounts.push_back(extra_accounts[i]);
      foreach (accounts[i]) check_entry(TableAccountExposure, accounts[i], ExposureWords, data);
      foreach (slots[i]) begin
        book_order_t o = model.book.store[slots[i]];
        int pair_base = model.book.position_bucket(o.account, o.instrument) * Ways;
        check_entry(TableOrderStore, slots[i], OrderWords, data);
        if (lists && o.live) check_entry(TableScopeList, slots[i], LinkWords, data);
        for (int half = 0; half < 2; half++) begin
          int base = model.book.way_base(half, model.book.book_bucket(half, o.session, o.clordid));
          for (int w = 0; w < Ways; w++)
            if (!seen_way.exists(base + w)) begin
              seen_way[base+w] = 1'b1;
              check_entry(TableBookIndex, base + w, IndexWords, data);
            end
        end
        for (int w = 0; w < Ways; w++)
          if (!seen_pair.exists(pair_base + w)) begin
            seen_pair[pair_base+w] = 1'b1;
            check_entry(TablePosition, pair_base + w, PositionWords, data);
          end
      end
      if (lists) begin
        for (int h = 0; h < NUM_SESSIONS; h++) check_entry(TableScopeList, model.num_orders + h, 1, data);
        foreach (accounts[i])
          check_entry(TableScopeList, model.num_orders + NUM_SESSIONS + accounts[i], 1, data);
      end
      $display("read back a sample of %0d state entries at default sizes (%0d order slots of %0d used), %0d differ from the model",
               entries_read, slots.size(), model.num_orders, readback_mismatches);
      if (model.book.live_orders() != 0)
        $display("model book holds %0d live orders", model.book.live_orders());
    endtask

    // read-back without the scope lists
    task readback_tables();
      words_t data;
      readback_mismatches = 0;
      entries_read = 0;
      for (int a = 0; a < num_accounts; a++) check_entry(TableAccountExposure, a, ExposureWords, data);
      for (int i = 0; i < Ways * model.num_position_buckets; i++)
        check_entry(TablePosition, i, PositionWords, data);
      for (int s = 0; s < model.num_orders; s++) check_entry(TableOrderStore, s, OrderWords, data);
      for (int i = 0; i < 2 * Ways * model.num_book_buckets; i++)
        check_entry(TableBookIndex, i, IndexWords, data);
      $display("read back %0d entries of the exposure, position, order-store and book-index tables, %0d differ from the model",
               entries_read, readback_mismatches);
    endtask

    task finish_cancel_test(input bit lists = 1'b1);
      exchange_settle();
      check_egress_totals();
      check_cancel_counters();
      $display("%s", exchange.summary());
      $display("generated cancels %0d, audit records of generated cancels %0d, CANCELS_GENERATED %0d, at most %0d cancels left after the pass bits cleared",
               monitor.seen.size(), monitor.records.size(), cancel_model.cancels_generated, late_cancels);
      readback_state(lists);
    endtask

    // DR7 and the kill target with MASS_CANCEL: in-scope orders at c0 = w - 26 to w + 6
    task test_cancel_window();
      int latency;
      int scopes[3] = '{KILL_SESSION, KILL_ACCOUNT, KILL_GLOBAL};
      int sessions[3] = '{4, 7, 57};
      configure_cancel();
      host_write_latency(latency);
      foreach (scopes[n]) begin
        int scope = scopes[n];
        int reached[int];
        for (int phase = 0; phase < 6; phase++) begin
          int session = sessions[phase % 3];
          int account = account_pool[3 + phase % 2];
          int instrument = instrument_pool[phase % 4];
          int id = scope == KILL_SESSION ? session : scope == KILL_ACCOUNT ? account : 0;
          ptg_stimulus window[$];
          ptg_stimulus resident;
          ptg_cancel planned[$];
          int first_seen = monitor.seen.size();
          longint start;
          longint accept;
          longint planned_write;
          longint done;
          string label = $sformatf("kill scope %0d phase %0d", scope, phase);
          interval_stats_t stats;

          // resident orders in and out of the scope
          for (int i = 0; i < 3; i++) begin
            int other_session = scope == KILL_SESSION ? session : sessions[rng.below(3)] + 2 * i;
            int other_account = scope == KILL_ACCOUNT ? account : account_pool[rng.below(8)];
            send(book_order(other_session, other_account, instrument));
          end
          if (scope != KILL_GLOBAL) begin
            send(book_order(scope == KILL_SESSION ? session + 2 : session,
                            scope == KILL_ACCOUNT ? account_pool[6] : account, instrument));
            send(book_order(scope == KILL_SESSION ? session + 4 : session + 2,
                            scope == KILL_ACCOUNT ? account_pool[7] : account_pool[1], instrument));
          end
          resident = book_order(session, account, instrument, SideBuy);
          send(resident);
          settle_book();

          // in-scope orders every six cycles around the write
          start = vif.cycle + 40;
          planned_write = start + latency;
          for (int d = -26 + phase; d <= 6; d += 6) begin
            ptg_stimulus s = book_order(session, account, instrument);
            s.expect_reason = -1;
            s.start_cycle = planned_write + d;
            s.label = $sformatf("%s, order at w %s %0d", label, d < 0 ? "-" : "+", d < 0 ? -d : d);
            orders.queue.push_back(s);
            window.push_back(s);
          end
          exchange.holding = 1'b1;
          later_accept = -1;
          fork
            mass_kill_later(scope, id, start);
          join_none
          foreach (window[i]) begin
            int achieved;
            while (window[i].c0 < 0) @(posedge vif.clk);
            achieved = int'(window[i].c0 - planned_write);
            window[i].expect_reason = achieved >= KillDelay ? REASON_KILLED : REASON_NONE;
            reached[achieved] = 1;
          end
          while (later_accept < 0) @(posedge vif.clk);
          accept = later_accept;
          if (accept != planned_write)
            ptg_log::error($sformatf("%s: kill write accepted in cycle %0d, planned for %0d", label,
                                     accept, planned_write));
          check_pending(accept, label);

          // cancels and reports of the killed scope still pass
          if (phase < 2) begin
            ptg_stimulus cancel = make_order(session, ORDER_CANCEL, account, instrument, SideBuy,
                                             64'd1, order_ticks(session, instrument),
                                             clordid_of(resident));
            send(expecting(cancel, REASON_NONE, "cancel of a resident order in the killed scope"));
            if (layout_of(session) != FullLayout)
              send_report(report_for(session, REPORT_NEW_ACK, clordid_of(resident)));
          end
          wait_book(accept);
          cancel_model.plan_pass(scope, id, accept + PassStartDelay, 1'b0, planned);
          wait_passes(accept, PassLimitBase + CancelSpacing * 4 * planned.size(), done);
          compare_pass(planned, first_seen, accept, label);
          check_pass_start(accept, first_seen, label);
          stats = check_spacing(first_seen, planned.size(), 48 / BEAT_BYTES - 1, label);
          print_spacing(stats, label);

          // every released window order has its cancel, and it leaves after the order
          foreach (window[i])
            if (window[i].c0 - accept <= PassDrainOffset) begin
              int at = seen_index_of(session, clordid_of(window[i]), first_seen);
              longint left = departure_of(window[i].c0);
              if (at < 0)
                ptg_log::error($sformatf("%s: no cancel for the order with c0 at w + %0d", label,
                                         window[i].c0 - accept));
              else if (seen_index_of(session, clordid_of(window[i]), first_seen, 1) >= 0)
                ptg_log::error($sformatf("%s: two cancels for the order with c0 at w + %0d", label,
                                         window[i].c0 - accept));
              else if (left < 0 || monitor.seen[at].first() <= left)
                ptg_log::error($sformatf("%s: cancel for the order with c0 at w + %0d left in cycle %0d, the order in %0d",
                                         label, window[i].c0 - accept, monitor.seen[at].first(), left));
            end
          check_pass_registers(1'b1);
          exchange_settle();
          kill_write(scope, id, 1'b0, done);
          settle_book();
        end
        for (int d = -26; d <= 6; d++)
          if (!reached.exists(d))
            ptg_log::error($sformatf("kill scope %0d: no in-scope order with c0 at w + %0d", scope, d));
        $display("kill scope %0d: in-scope orders at every c0 from w - 26 to w + 6", scope);
      end
      finish_cancel_test();
    endtask

    function bit [63:0] clordid_of(ptg_stimulus s);
      template_t t = order_template(s.session, ORDER_NEW);
      ptg_message m = new();
      foreach (s.bytes[i]) m.bytes.push_back(s.bytes[i]);
      return ptg_model::read_field(m, int'(t.fields[FIELD_CLORDID].offset),
                                   int'(t.fields[FIELD_CLORDID].width_m1) + 1,
                                   t.fields[FIELD_CLORDID].big_endian);
    endfunction

    // 48-byte load outside the pass
    task load_traffic();
      int sessions[$];
      int accounts[$];
      for (int s = 0; s < NUM_SESSIONS; s += 2) if (s != load_exclude_session) sessions.push_back(s);
      if (load_only_session >= 0) sessions = '{load_only_session};
      foreach (account_pool[i]) if (account_pool[i] != load_exclude_account) accounts.push_back(account_pool[i]);
      while (load_running) begin
        ptg_stimulus s = book_order(sessions[rng.below(sessions.size())],
                                    accounts[rng.below(accounts.size())], instrument_pool[rng.below(4)],
                                    SideBuy);
        s.expect_reason = -1;
        send(s, 8);
        load_sent++;
      end
    endtask

    task start_load(input int session, input int account, input int only = -1);
      load_only_session = only;
      load_exclude_session = session;
      load_exclude_account = account;
      load_running = 1'b1;
      exchange_fill = 1'b1;
      fork
        load_traffic();
      join_none
      repeat (200) @(posedge vif.clk);
    endtask

    task stop_load();
      load_running = 1'b0;
      exchange_fill = 1'b0;
      while (orders.busy()) @(posedge vif.clk);
    endtask

    // the kill target of mass cancel: scoped and global passes over a large book under load
    task test_cancel_rate();
      int scopes[4] = '{KILL_SESSION, KILL_SESSION, KILL_ACCOUNT, KILL_GLOBAL};
      int session = 4;
      int second_session = 12;
      int killed_session = 6;
      int account;
      int per_scope = 1500;
      int others[$];
      int account_sessions[$] = '{9, 11, 58};
      int other_accounts[$];
      configure_cancel();
      account = account_pool[5];
      foreach (account_pool[i]) if (account_pool[i] != account) other_accounts.push_back(account_pool[i]);
      for (int s = 1; s < NUM_SESSIONS; s += 2) if (s != 9 && s != 11) others.push_back(s);
      fill_book('{session}, other_accounts, per_scope);
      fill_book('{second_session}, other_accounts, per_scope * 2 / 3);
      fill_book(account_sessions, '{account}, per_scope);
      fill_book(others, other_accounts, per_scope / 3);
      settle_book();
      exchange_settle();
      $display("book before the passes: %0d live orders", model.book.live_orders());
      foreach (scopes[n]) begin
        int scope = scopes[n];
        int id = scope == KILL_SESSION ? (n == 0 ? session : second_session) :
            scope == KILL_ACCOUNT ? account : 0;
        ptg_cancel planned[$];
        int first_seen;
        int sent_before;
        int released_before = sb.reasons[REASON_NONE];
        longint done;
        string label = n == 0 ? "session pass, released load" :
            n == 1 ? "session pass, load of killed orders at the full ingress rate" :
            scope == KILL_ACCOUNT ? "account pass, released load" : "global pass, load of killed orders";
        interval_stats_t stats;
        // the second session pass runs beside orders of a killed session, which leave no egress
        // beat and so keep the ingress at one order every six cycles
        if (n == 1) kill_write(KILL_SESSION, killed_session, 1'b1, done);
        start_load(scope == KILL_SESSION ? id : -1, scope == KILL_ACCOUNT ? account : -1,
                   n == 1 ? killed_session : -1);
        sent_before = load_sent;
        fork
          begin
            bit [31:0] status;
            repeat (PassStartDelay + 40) @(posedge vif.clk);
            reg_read(RegKillStatus, status);
            if (status[KillStatusPending:KillStatusActive] == 0)
              ptg_log::error($sformatf("%s: KILL_STATUS 0x%08h shows no pass shortly after the write",
                                       label, status));
          end
        join_none
        // 48-byte orders, so a due cancel waits at most for the five further beats of one
        quiet_pass(scope, id, 48 / BEAT_BYTES - 1, label, planned, first_seen, stats);
        stop_load();
        $display("%s: %0d cancels over a book of %0d orders in scope, %0d load orders sent during the pass, %0d released in all so far",
                 label, planned.size(), planned.size(), load_sent - sent_before,
                 sb.reasons[REASON_NONE] - released_before);
        check_pass_registers(1'b1);
        exchange_settle();
        kill_write(scope, id, 1'b0, done);
        if (n == 1) kill_write(KILL_SESSION, killed_session, 1'b0, done);
        settle_book();
      end
      rate_sparse_passes();
      finish_cancel_test();
    endtask

    // DR4: fills and cancel confirms that delete orders around the walker's cursor
    task test_cancel_cursor();
      int session = 4;
      ptg_cancel planned[$];
      int first_seen;
      longint accept;
      longint done;
      longint origin;
      bit optional[int];
      int offsets[int];
      string kept = "";
      string skipped = "";
      int targets[$];
      int deleted = 0;
      int taken = 0;
      int j = 0;
      configure_cancel();
      fill_book('{session}, account_pool, 600);
      fill_book('{6, 8, 10}, account_pool, 100);
      settle_book();
      exchange_settle();

      first_seen = monitor.seen.size();
      exchange.holding = 1'b1;
      mass_kill(KILL_SESSION, session, 1'b1, accept);
      wait_book(accept);
      cancel_model.plan_pass(KILL_SESSION, session, accept + PassStartDelay, 1'b0, planned);
      // the walker runs about a hundred cycles ahead of the egress, so the reports aim at the pass
      // clock that the first twenty cancels show, from 140 to 60 cycles before a cancel is due
      wait_first_cancel(first_seen + 19, PassLimitBase);
      origin = monitor.seen.size() > first_seen + 19 ? clock_bound(first_seen, 20) : vif.cycle;
      for (int k = 30; k < planned.size() - 10; k += 20) targets.push_back(k);
      foreach (targets[n]) begin
        int k = targets[n];
        ptg_cancel c = planned[k];
        int offset = -140 + (n * 3) % 81;
        int kind = n % 2 == 0 ? REPORT_FILL : REPORT_CANCEL;
        exchange_report_t r;
        ptg_stimulus s;
        order_key_t key = order_key(c.session, c.clordid);
        r = '{0, c.session, c.clordid, kind, 64'(c.quantity), 1'b0};
        s = exchange.build(r);
        s.start_cycle = origin + CancelSpacing * k + offset - ReportReady - 5;
        s.label = $sformatf("report kind %0d for cancel %0d of the pass, offset %0d", kind, k, offset);
        if (exchange.orders.exists(key)) exchange.orders[key].live = 1'b0;
        while (vif.cycle + 20 < s.start_cycle) @(posedge vif.clk);
        reports.queue.push_back(s);
        optional[k] = 1'b1;
        offsets[k] = offset;
        deleted++;
      end
      wait_passes(accept, PassLimitBase + CancelSpacing * 4 * planned.size(), done);

      // the cancels are the planned ones in order, each deleted order with at most one
      for (int i = 0; i < planned.size(); i++) begin
        if (first_seen + j < monitor.seen.size() && monitor.seen[first_seen+j].session == planned[i].session &&
            key_of(monitor.seen[first_seen+j]) == planned[i].clordid) begin
          compare_cancel(planned[i], first_seen + j, accept, "cursor pass");
          if (optional.exists(i)) begin
            taken++;
            kept = {kept, $sformatf(" %0d", offsets[i])};
          end
          j++;
        end else if (!optional.exists(i)) begin
          ptg_log::error($sformatf("cursor pass: no cancel for %s", planned[i].describe()));
        end else begin
          skipped = {skipped, $sformatf(" %0d", offsets[i])};
        end
      end
      if (first_seen + j != monitor.seen.size())
        ptg_log::error($sformatf("cursor pass: %0d cancels beyond the planned ones",
                                 monitor.seen.size() - first_seen - j));
      cancel_model.cancels_generated -= 32'(deleted - taken);
      $display("cursor pass: %0d cancels planned, %0d orders deleted during the pass, %0d of them cancelled before the delete",
               planned.size(), deleted, taken);
      $display("cursor pass: delete commit relative to the pass clock + 8k, with a cancel:%s; without:%s",
               kept, skipped);
      print_spacing(check_spacing(first_seen, monitor.seen.size() - first_seen, MAX_MSG_BEATS - 1,
                                  "cursor pass"), "cursor pass");
      check_pass_start(accept, first_seen, "cursor pass");
      check_pass_registers(1'b1);
      exchange_settle();
      kill_write(KILL_SESSION, session, 1'b0, done);
      settle_book();
      finish_cancel_test();
    endtask

    // R1: sessions of every layout, partial fills and pending replaces, one global pass
    task test_cancel_layouts();
      int sessions[$] = '{0, 2, 4, 1, 3, 5, 56, 57, 58, 59};
      ptg_cancel planned[$];
      int first_seen;
      int parsed_before;
      int unparsed_before;
      interval_stats_t stats;
      longint done;
      configure_cancel();
      foreach (sessions[i])
        for (int n = 0; n < 8; n++) begin
          int instrument = instrument_pool[rng.below(4)];
          ptg_stimulus s = book_order(sessions[i], account_pool[rng.below(8)], instrument);
          if (rng.chance(30))
            s = expecting(make_order(sessions[i], ORDER_NEW, account_pool[rng.below(8)], instrument,
                                     SideShort, 64'(rng.range(100000, 4000000)),
                                     order_ticks(sessions[i], instrument), new_clordid(sessions[i])),
                          REASON_NONE);
          send(s);
        end
      settle_book();
      exchange_settle();

      // partial fills on every layout, and replaces left pending where a template exists
      for (int n = 0; n < 12; n++) begin
        int slot = live_slot();
        book_order_t o;
        bit [63:0] fill;
        order_key_t key;
        if (slot < 0) continue;
        o = model.book.store[slot];
        key = order_key(o.session, o.clordid);
        if (layout_of(o.session) == FullLayout || o.open_quantity < 2) continue;
        fill = 64'(rng.range(1, int'(o.open_quantity) - 1));
        if (exchange.orders.exists(key)) exchange.orders[key].leaves -= fill;
        send_report(report_for(o.session, REPORT_FILL, o.clordid, fill));
      end
      settle_book();
      exchange.holding = 1'b1;
      for (int n = 0; n < 8; n++) begin
        int slot = live_slot();
        book_order_t o;
        if (slot < 0) continue;
        o = model.book.store[slot];
        if (layout_of(o.session) == FullLayout || o.pending) continue;
        send(expecting(make_order(o.session, ORDER_REPLACE, o.account, o.instrument, o.side,
                                  64'(rng.range(1, 3000)), order_ticks(o.session, o.instrument),
                                  o.clordid), REASON_NONE, "replace left pending over the pass"));
      end
      settle_book();

      parsed_before = exchange.parsed[ORDER_CANCEL];
      unparsed_before = exchange.unparsed;
      quiet_pass(KILL_GLOBAL, 0, MAX_MSG_BEATS - 1, "global pass over every layout", planned, first_seen,
                 stats);
      check_pass_registers(1'b1);
      if (exchange.parsed[ORDER_CANCEL] - parsed_before != planned.size() ||
          exchange.unparsed != unparsed_before)
        ptg_log::error($sformatf("exchange parsed %0d cancels (%0d unparsed) of %0d generated",
                                 exchange.parsed[ORDER_CANCEL] - parsed_before,
                                 exchange.unparsed - unparsed_before, planned.size()));
      begin
        int per_layout[4] = '{0, 0, 0, 0};
        foreach (planned[i]) per_layout[planned[i].layout]++;
        $display("generated cancels per layout: %0d, %0d, %0d, %0d", per_layout[0], per_layout[1],
                 per_layout[2], per_layout[3]);
      end
      exchange_settle();
      kill_write(KILL_GLOBAL, 0, 1'b0, done);
      settle_book();
      if (model.book.live_orders() != 0)
        ptg_log::error($sformatf("%0d orders still live after the exchange confirmed every cancel",
                                 model.book.live_orders()));
      finish_cancel_test();
    endtask

    // A list parity event is logged as table 13 with its index. Later list events are counted in
    // cycles the specification leaves open, so the model takes the count read back.
    task check_list_event(input int index, input string label);
      bit [31:0] log_value;
      bit [31:0] count_value;
      reg_read(RegParityLog, log_value);
      reg_read(RegParityCount, count_value);
      if (log_value != {1'b1, 2'b00, 5'(TableScopeList), 4'h0, 20'(index)})
        ptg_log::error($sformatf("%s: PARITY_LOG 0x%08h, expected table %0d index %0d", label,
                                 log_value, TableScopeList, index));
      if (count_value == 0) ptg_log::error($sformatf("%s: PARITY_COUNT 0", label));
      $display("%s: PARITY_LOG 0x%08h, PARITY_COUNT %0d", label, log_value, count_value);
      model.parity_event(TableScopeList, index);
      model.parity_count = count_value;
      check_pass_registers(1'b1);
    endtask

    // R2: the parity of a session link inverted while the pass walks the list
    task test_cancel_list_parity();
      int session = 6;
      int account;
      ptg_cancel planned[$];
      ptg_cancel scanned[$];
      int slots[$];
      int first_seen;
      int flip_at;
      int flip_slot;
      longint accept;
      longint done;
      bit [31:0] count_value;
      configure_cancel();
      account = account_pool[7];
      fill_book('{session}, account_pool, 120);
      fill_book('{8, 10, 57}, '{account}, 60);
      fill_book('{12, 14}, account_pool, 40);
      settle_book();
      exchange_settle();
      reg_write(RegParityLog, 32'h0);

      first_seen = monitor.seen.size();
      exchange.holding = 1'b1;
      mass_kill(KILL_SESSION, session, 1'b1, accept);
      wait_book(accept);
      cancel_model.visit_order(KILL_SESSION, session, 1'b0, slots);
      flip_at = slots.size() / 2;
      flip_slot = slots[flip_at];
      wait_first_cancel(first_seen, PassLimitBase);
      monitor.flip_word = LinkSessionNext;
      monitor.flip_slot = flip_slot;
      while (monitor.flip_slot >= 0) @(posedge vif.clk);
      wait_passes(accept, PassLimitBase + CancelSpacing * 8 * slots.size(), done);

      // a prefix of the list, then the scan of every in-scope slot
      begin
        int got = monitor.seen.size() - first_seen;
        int matched = -1;
        string reading = "";
        cancel_model.visit_order(KILL_SESSION, session, 1'b1, slots);
        for (int prefix = 0; prefix <= flip_at + 1 && matched < 0; prefix++) begin
          int list_slots[$];
          int variants[2][$];
          int head[$];
          cancel_model.visit_order(KILL_SESSION, session, 1'b0, list_slots);
          for (int i = 0; i < prefix && i < list_slots.size(); i++) head.push_back(list_slots[i]);
          variants[0] = head;
          variants[1] = head;
          foreach (slots[i]) begin
            variants[0].push_back(slots[i]);
            if (!in_list(slots[i], head)) variants[1].push_back(slots[i]);
          end
          for (int v = 1; v < 2 && matched < 0; v++) begin
            bit same = variants[v].size() == got;
            for (int i = 0; i < got && same; i++)
              same = key_of(monitor.seen[first_seen+i]) == model.book.store[variants[v][i]].clordid &&
                  monitor.seen[first_seen+i].session == model.book.store[variants[v][i]].session;
            if (same) begin
              matched = prefix;
              reading = "the in-scope slots not yet cancelled";
              foreach (variants[v][i]) begin
                ptg_cancel c = cancel_model.build(variants[v][i], accept + PassStartDelay);
                compare_cancel(c, first_seen + i, accept, "pass with a list parity error");
                cancel_model.cancels_generated++;
              end
            end
          end
        end
        if (matched < 0)
          ptg_log::error($sformatf("pass with a list parity error: %0d cancels are not the list up to slot %0d followed by a scan of the %0d in-scope slots that skips the cancelled ones",
                                   got, flip_slot, slots.size()));
        else
          $display("pass with a list parity error at list place %0d (slot %0d): %0d cancels from the list, then a scan of %s",
                   flip_at, flip_slot, matched, reading);
      end

      // the event is logged as table 13, and later passes scan the order store
      check_list_event(flip_slot, $sformatf("session link parity error in slot %0d", flip_slot));

      // the confirms unlink the order whose link is bad, so the lists are untrusted from here on
      exchange_settle();
      reg_read(RegParityCount, count_value);
      model.parity_count = count_value;
      first_seen = monitor.seen.size();
      begin
        longint account_accept;
        mass_kill(KILL_ACCOUNT, account, 1'b1, account_accept);
        wait_book(account_accept);
        cancel_model.plan_pass(KILL_ACCOUNT, account, account_accept + PassStartDelay, 1'b1, scanned);
        wait_passes(account_accept, PassLimitBase + CancelSpacing * 4 * scanned.size(), done);
        compare_pass(scanned, first_seen, account_accept, "account pass after the lists became untrusted");
      end
      reg_read(RegParityCount, count_value);
      model.parity_count = count_value;
      check_pass_registers(1'b1);
      exchange_settle();
      kill_write(KILL_SESSION, session, 1'b0, done);
      kill_write(KILL_ACCOUNT, account, 1'b0, done);
      settle_book();
      reg_read(RegParityCount, count_value);
      model.parity_count = count_value;
      $display("scope lists not read back: the inverted link keeps its bad parity and every host read of it is a parity event");
      finish_cancel_test(1'b0);
    endtask

    // the parity of an account-list head inverted before that account's pass, so that the walk
    // meets the error at its first read and the whole pass is the scan
    task test_cancel_head_parity();
      int account;
      int head_index;
      ptg_cancel planned[$];
      int first_seen;
      longint accept;
      longint done;
      bit [31:0] count_value;
      string label = "account pass with a bad list head";
      configure_cancel();
      account = account_pool[5];
      head_index = model.num_orders + NUM_SESSIONS + account;
      fill_book('{6, 8, 10}, '{account}, 24);
      fill_book('{6, 8, 10, 12}, account_pool, 80);
      settle_book();
      exchange_settle();
      reg_write(RegParityLog, 32'h0);

      flip_parity(FlipAccountHead, account);
      first_seen = monitor.seen.size();
      exchange.holding = 1'b1;
      mass_kill(KILL_ACCOUNT, account, 1'b1, accept);
      wait_book(accept);
      cancel_model.plan_pass(KILL_ACCOUNT, account, accept + PassStartDelay, 1'b1, planned);
      wait_passes(accept, PassLimitBase + CancelSpacing * 8 * planned.size(), done);
      compare_pass(planned, first_seen, accept, label);
      check_once(first_seen, label);
      $display("%s: account %0d, %0d cancels by scan", label, account, monitor.seen.size() - first_seen);
      check_list_event(head_index, label);

      // later passes start as scans
      exchange_settle();
      planned.delete();
      first_seen = monitor.seen.size();
      exchange.holding = 1'b1;
      mass_kill(KILL_SESSION, 12, 1'b1, accept);
      wait_book(accept);
      cancel_model.plan_pass(KILL_SESSION, 12, accept + PassStartDelay, 1'b1, planned);
      wait_passes(accept, PassLimitBase + CancelSpacing * 8 * planned.size(), done);
      compare_pass(planned, first_seen, accept, "session pass after a bad list head");
      check_once(first_seen, "session pass after a bad list head");
      reg_read(RegParityCount, count_value);
      model.parity_count = count_value;
      check_pass_registers(1'b1);
      exchange_settle();
      kill_write(KILL_ACCOUNT, account, 1'b0, done);
      kill_write(KILL_SESSION, 12, 1'b0, done);
      settle_book();
      reg_read(RegParityCount, count_value);
      model.parity_count = count_value;
      $display("scope lists not read back: the inverted head keeps its bad parity and every host read of it is a parity event");
      finish_cancel_test(1'b0);
    endtask

    // R4: thousands of account kills with MASS_CANCEL while a long global pass runs
    task test_cancel_requests();
      int accounts[$];
      int killed[$];
      pass_request_t pending[$];
      ptg_cancel planned[$];
      ptg_host_request requests[$];
      int first_seen;
      longint accept;
      longint done;
      bit [31:0] status;
      int kills = 3000;
      int global_count;
      configure_cancel();
      add_accounts(96);
      accounts = account_pool;
      foreach (extra_accounts[i]) accounts.push_back(extra_accounts[i]);
      begin
        int sessions[$];
        for (int s = 0; s < NUM_SESSIONS; s++) sessions.push_back(s);
        fill_book(sessions, accounts, 3000);
      end
      settle_book();
      exchange_settle();

      first_seen = monitor.seen.size();
      exchange.holding = 1'b1;
      mass_kill(KILL_GLOBAL, 0, 1'b1, accept);
      wait_book(accept);
      cancel_model.plan_pass(KILL_GLOBAL, 0, accept + PassStartDelay, 1'b0, planned);
      global_count = planned.size();

      // account kills back to back, some accounts more than once, and three session kills out
      // of order among them
      for (int i = 0; i < kills; i++) begin
        ptg_host_request request = new();
        int id = i < accounts.size() ? accounts[i] : rng.below(num_accounts);
        int scope = KILL_ACCOUNT;
        if (i >= accounts.size() && rng.chance(15)) id = killed[rng.below(killed.size())];
        if (i == 300 || i == 600 || i == 900) begin
          scope = KILL_SESSION;
          id = i == 300 ? 9 : i == 600 ? 2 : 5;
        end
        request.write = 1'b1;
        request.address = RegKillControl;
        request.data = {16'(id), 12'b0, 1'b1, 2'(scope), 1'b1};
        request.strobe = 4'hf;
        host.writes.push_back(request);
        requests.push_back(request);
        if (scope == KILL_ACCOUNT) killed.push_back(id);
      end
      while (!requests[requests.size()-1].done) @(posedge vif.clk);
      reg_read(RegKillStatus, status);
      $display("after %0d account kill writes in cycles %0d to %0d: KILL_STATUS 0x%08h", kills,
               requests[0].accept, requests[requests.size()-1].accept, status);
      if (status[KillStatusActive] != 1'b1 || status[KillStatusPending] != 1'b1)
        ptg_log::error($sformatf("KILL_STATUS 0x%08h after the account kills, expected a pass active and passes pending",
                                 status));
      foreach (requests[i]) begin
        if (requests[i].response != RespOkay)
          ptg_log::error($sformatf("account kill write %0d answered %0d", i, requests[i].response));
        if (cancel_model.kill_write(requests[i].accept, requests[i].data)) pending.push_back(cancel_model.requests[$]);
      end

      // the session passes and then the account passes follow the global one by number, over
      // the same book
      ptg_cancel_model::service_order(pending);
      foreach (pending[i])
        cancel_model.plan_pass(pending[i].scope, pending[i].id,
                               requests[requests.size()-1].accept + PassStartDelay, 1'b0, planned);
      wait_passes(accept, PassLimitBase + CancelSpacing * 4 * planned.size() + 200 * pending.size(), done);
      compare_pass(planned, first_seen, accept, "global pass, session passes and account passes");
      print_runs(first_seen + global_count, planned.size() - global_count, 24,
                 "passes after the global one as seen on the egress");
      begin
        string text = "";
        for (int i = 0; i < pending.size() && i < 8; i++)
          text = {text, $sformatf(" %s %0d,", pending[i].scope == KILL_SESSION ? "session" : "account",
                                  pending[i].id)};
        $display("passes after the global one in the model's service order:%s ...", text);
      end
      // the order above holds only if every request was pending when the global pass ended
      if (monitor.seen.size() > first_seen + global_count &&
          monitor.seen[first_seen+global_count].first() <= requests[requests.size()-1].accept)
        ptg_log::error($sformatf("the first pass after the global one left a cancel in cycle %0d, before the last kill write in %0d",
                                 monitor.seen[first_seen+global_count].first(),
                                 requests[requests.size()-1].accept));
      $display("%0d kill writes (three of them for sessions), %0d passes after the global one, %0d cancels",
               kills, pending.size(), planned.size());
      check_pass_registers(1'b1);
      exchange_settle();
      kill_write(KILL_GLOBAL, 0, 1'b0, done);
      settle_book();
      if (model.book.live_orders() != 0)
        ptg_log::error($sformatf("%0d orders still live after the exchange confirmed every cancel",
                                 model.book.live_orders()));
      finish_cancel_test();
    endtask

    // R6: cancels due at pass start + 8k, overdue ones back to back after egress stalls
    task test_cancel_egress();
      int sessions[2] = '{8, 57};
      configure_cancel();
      fill_book('{8}, account_pool, 200);
      fill_book('{57}, account_pool, 150);
      settle_book();
      exchange_settle();
      monitor.keep_ready = 1'b1;
      foreach (sessions[n]) begin
        ptg_cancel planned[$];
        int first_seen = monitor.seen.size();
        longint accept;
        longint done;
        longint origin;
        longint last;
        int checked = 0;
        string label = $sformatf("session %0d pass, %s", sessions[n], n == 0 ? "egress always ready" :
                                 "egress stalls");
        exchange.holding = 1'b1;
        mass_kill(KILL_SESSION, sessions[n], 1'b1, accept);
        wait_book(accept);
        cancel_model.plan_pass(KILL_SESSION, sessions[n], accept + PassStartDelay, 1'b0, planned);
        if (n == 1) begin
          wait_first_cancel(first_seen, PassLimitBase);
          repeat (100) @(posedge vif.clk);
          egress.ready_percent = 0;
          repeat (60) @(posedge vif.clk);
          egress.ready_percent = 100;
          repeat (200) @(posedge vif.clk);
          egress.ready_percent = 50;
          repeat (150) @(posedge vif.clk);
          egress.ready_percent = 0;
          repeat (9) @(posedge vif.clk);
          egress.ready_percent = 100;
        end
        wait_passes(accept, PassLimitBase + CancelSpacing * 4 * planned.size(), done);
        compare_pass(planned, first_seen, accept, label);
        check_pass_start(accept, first_seen, label);

        // every beat against the egress rule and the pass clock
        if (monitor.seen.size() > first_seen) begin
          origin = clock_bound(first_seen, monitor.seen.size() - first_seen);
          last = origin - 1;
          for (int k = 0; first_seen + k < monitor.seen.size(); k++) begin
            ptg_seen_cancel s = monitor.seen[first_seen+k];
            foreach (s.departures[b]) begin
              longint presented = b == 0 ? origin + longint'(CancelSpacing * k) : last + 1;
              longint leave;
              if (b == 0 && last + 1 > presented) presented = last + 1;
              leave = presented;
              while (monitor.ready_log.exists(leave) && !monitor.ready_log[leave]) leave++;
              if (b == 0 && s.present != presented)
                ptg_log::error($sformatf("%s: cancel %0d presented in cycle %0d, expected %0d", label, k,
                                         s.present, presented));
              if (s.departures[b] != leave)
                ptg_log::error($sformatf("%s: beat %0d of cancel %0d left in cycle %0d, expected %0d",
                                         label, b, k, s.departures[b], leave));
              last = s.departures[b];
              checked++;
            end
          end
        end
        $display("%s: %0d cancels, %0d beats checked against due cycles from cycle %0d and back-to-back departure",
                 label, monitor.seen.size() - first_seen, checked, origin);
        if (n == 0)
          print_spacing(check_spacing(first_seen, monitor.seen.size() - first_seen, 0, label, 1'b1), label);
        check_pass_registers(1'b1);
        exchange_settle();
        kill_write(KILL_SESSION, sessions[n], 1'b0, done);
        settle_book();
      end
      monitor.keep_ready = 1'b0;
      finish_cancel_test();
    endtask

    // Overdue cancels leave back to back until the audit FIFO is full and then at the pace of the
    // audit stream, which takes AUDIT_BEATS beats for the record of every cancel. Returns how
    // many cancels left after their due cycle.
    function int check_overdue(int first_seen, string label);
      longint origin;
      int overdue = 0;
      if (monitor.seen.size() <= first_seen) return 0;
      origin = clock_bound(first_seen, monitor.seen.size() - first_seen);
      for (int k = 1; first_seen + k < monitor.seen.size(); k++) begin
        ptg_seen_cancel previous = monitor.seen[first_seen+k-1];
        ptg_seen_cancel s = monitor.seen[first_seen+k];
        longint due = origin + longint'(CancelSpacing * k);
        longint pace = previous.last() + 1 + AUDIT_BEATS - previous.departures.size();
        longint latest = due > pace ? due : pace;
        while (monitor.ready_log.exists(latest) && !monitor.ready_log[latest]) latest++;
        if (s.present < due)
          ptg_log::error($sformatf("%s: cancel %0d presented in cycle %0d, before its due cycle %0d",
                                   label, k, s.present, due));
        if (s.first() > latest)
          ptg_log::error($sformatf("%s: cancel %0d left in cycle %0d, due in %0d, the previous one left in %0d to %0d",
                                   label, k, s.first(), due, previous.first(), previous.last()));
        if (s.first() > due) overdue++;
      end
      return overdue;
    endfunction

    // an egress stall much longer than the pass clock's spacing, so that most of the pass falls
    // due behind it
    task test_cancel_long_stall();
      int session = 8;
      ptg_cancel planned[$];
      int first_seen;
      longint accept;
      longint done;
      int overdue;
      string label = "session pass behind a long egress stall";
      configure_cancel();
      fill_book('{session}, account_pool, 300);
      fill_book('{12}, account_pool, 40);
      settle_book();
      exchange_settle();
      monitor.keep_ready = 1'b1;
      first_seen = monitor.seen.size();
      exchange.holding = 1'b1;
      mass_kill(KILL_SESSION, session, 1'b1, accept);
      wait_book(accept);
      cancel_model.plan_pass(KILL_SESSION, session, accept + PassStartDelay, 1'b0, planned);
      wait_first_cancel(first_seen, PassLimitBase);
      repeat (40) @(posedge vif.clk);
      egress.ready_percent = 0;
      repeat (CancelSpacing * planned.size() * 3 / 4) @(posedge vif.clk);
      egress.ready_percent = 100;
      wait_passes(accept, PassLimitBase + CancelSpacing * 4 * planned.size(), done);
      compare_pass(planned, first_seen, accept, label);
      check_pass_start(accept, first_seen, label);
      overdue = check_overdue(first_seen, label);
      $display("%s: %0d cancels, %0d of them left after their due cycle", label,
               monitor.seen.size() - first_seen, overdue);
      if (overdue < planned.size() / 2)
        ptg_log::error($sformatf("%s: only %0d of %0d cancels overdue", label, overdue, planned.size()));
      check_pass_registers(1'b1);
      exchange_settle();
      kill_write(KILL_SESSION, session, 1'b0, done);
      settle_book();
      monitor.keep_ready = 1'b0;
      finish_cancel_test();
    endtask

    // Session 40 is moved to layout 1, whose new orders are 32 bytes, so that each order takes 4
    // beats and the ingress spaces them by the 6-cycle rule alone.
    task test_cancel_audit_stall();
      int session = 5;
      int flow_session = 40;
      int offered = 20;
      int bound = 32 / BEAT_BYTES - 1;
      ptg_stimulus flow[$];
      ptg_cancel planned[$];
      int first_seen;
      int reported_seen;
      int records_before;
      int wrong_counts = 0;
      int order_records = 0;
      int cancel_records = 0;
      bit [31:0] counted;
      bit [31:0] value;
      bit status_seen[bit [31:0]];
      string status_text = "";
      longint start;
      longint accept;
      longint resume = -1;
      longint done;
      interval_stats_t stats;
      string label = "session pass behind a stalled audit stream";

      configure_cancel();
      write_session(flow_session, 1'b1, 1);
      settle_both_banks(1);
      for (int i = 0; i < 6; i++) send(book_order(session, account_pool[i], instrument_pool[i % 4]), 8);
      settle_book();
      exchange_settle();

      // audit FIFO filled with order records
      exchange.holding = 1'b1;
      monitor.keep_record_log = 1'b1;
      records_before = monitor.record_log.size();
      first_seen = monitor.seen.size();
      audits.ready_percent = 0;
      repeat (4) @(posedge vif.clk);
      for (int i = 0; i < offered; i++) begin
        ptg_stimulus s = book_order(flow_session, account_pool[i % account_pool.size()],
                                    instrument_pool[i % 4]);
        flow.push_back(s);
        orders.queue.push_back(s);
      end
      start = vif.cycle;
      while (flow[AuditFifoRecords-1].c0 < 0 && vif.cycle - start < 1000) @(posedge vif.clk);
      if (flow[AuditFifoRecords-1].c0 < 0)
        ptg_log::error($sformatf("%s: order %0d of session %0d not taken %0d cycles after the first was offered",
                                 label, AuditFifoRecords, flow_session, vif.cycle - start));
      for (int i = 1; i < AuditFifoRecords; i++)
        if (flow[i].c0 != flow[i-1].c0 + FirstBeatSpacing)
          ptg_log::error($sformatf("%s: order %0d of session %0d started in cycle %0d, the one before in %0d",
                                   label, i + 1, flow_session, flow[i].c0, flow[i-1].c0));
      while (vif.cycle < flow[AuditFifoRecords-1].c0 + AuditStallQuiet) @(posedge vif.clk);
      reg_check(RegCancelsGenerated, cancel_model.cancels_generated, "CANCELS_GENERATED before the pass");

      // pass written against the full FIFO
      mass_kill(KILL_SESSION, session, 1'b1, accept);
      check_pending(accept, label);
      wait_book(accept);
      counted = cancel_model.cancels_generated;
      cancel_model.plan_pass(KILL_SESSION, session, accept + PassStartDelay, 1'b0, planned);
      if (planned.size() != 6)
        ptg_log::error($sformatf("%s: the model builds %0d cancels for the 6 live orders of session %0d",
                                 label, planned.size(), session));

      // nothing built, counted or sent during the stall
      reported_seen = first_seen;
      for (int poll = 0; vif.cycle < accept + AuditStallCycles - PollCycles; poll++) begin
        reg_read(RegCancelsGenerated, value);
        if (value != counted) begin
          if (wrong_counts == 0)
            ptg_log::error($sformatf("%s: CANCELS_GENERATED reads %0d in cycle %0d (w + %0d) with the audit stream stalled and its FIFO full, expected %0d",
                                     label, value, vif.cycle, vif.cycle - accept, counted));
          wrong_counts++;
        end
        while (reported_seen < monitor.seen.size()) begin
          ptg_log::error($sformatf("%s: cancel %0d presented on the egress in cycle %0d (w + %0d) and left from cycle %0d with the audit stream stalled",
                                   label, reported_seen - first_seen, monitor.seen[reported_seen].present,
                                   monitor.seen[reported_seen].present - accept,
                                   monitor.seen[reported_seen].first()));
          reported_seen++;
        end
        if (poll % 8 == 0) begin
          reg_read(RegKillStatus, value);
          if (!status_seen.exists(value)) begin
            status_seen[value] = 1'b1;
            status_text = {status_text, $sformatf(" 0x%0h from cycle %0d", value, vif.cycle)};
          end
          if (value[KillStatusPending:KillStatusActive] == 0)
            ptg_log::error($sformatf("%s: KILL_STATUS 0x%08h in cycle %0d shows no pass before any cancel was built",
                                     label, value, vif.cycle));
          reg_read(RegIrqStatus, value);
          if (value[IrqPassDone])
            ptg_log::error($sformatf("%s: IRQ_STATUS 0x%08h in cycle %0d shows PASS_DONE before any cancel was built",
                                     label, value, vif.cycle));
        end
        repeat (PollCycles) @(posedge vif.clk);
      end
      while (vif.cycle < accept + AuditStallCycles) @(posedge vif.clk);
      while (reported_seen < monitor.seen.size()) begin
        ptg_log::error($sformatf("%s: cancel %0d presented on the egress in cycle %0d (w + %0d) with the audit stream stalled",
                                 label, reported_seen - first_seen, monitor.seen[reported_seen].present,
                                 monitor.seen[reported_seen].present - accept));
        reported_seen++;
      end
      if (wrong_counts > 1)
        ptg_log::error($sformatf("%s: CANCELS_GENERATED read other than %0d in %0d polls during the stall",
                                 label, counted, wrong_counts));
      if (flow[AuditFifoRecords].c0 >= 0)
        ptg_log::error($sformatf("%s: order %0d of session %0d taken in cycle %0d with the audit FIFO full",
                                 label, AuditFifoRecords + 1, flow_session, flow[AuditFifoRecords].c0));
      $display("%s: kill written in cycle %0d, KILL_STATUS during the stall:%s", label, accept, status_text);

      // stream moves, the pass runs
      audits.ready_percent = 100;
      start = vif.cycle;
      while (monitor.record_log.size() <= records_before && vif.cycle - start < 100) @(posedge vif.clk);
      if (monitor.record_log.size() > records_before) resume = monitor.record_log[records_before].first;
      else ptg_log::error($sformatf("%s: no audit record within 100 cycles of the stall's end", label));
      wait_passes(accept, PassLimitBase + AuditStallCycles + CancelSpacing * 4 * planned.size(), done);
      start = vif.cycle;
      while (flow[offered-1].c0 < 0 && vif.cycle - start < 1000) @(posedge vif.clk);
      compare_pass(planned, first_seen, accept, label);

      // a cancel is built once the FIFO has a free place, which is after the first record left
      for (int k = 0; k < planned.size() && first_seen + k < monitor.records.size(); k++) begin
        longint built = build_cycle(first_seen + k);
        if (resume >= 0 && built < resume + AUDIT_BEATS)
          ptg_log::error($sformatf("%s: cancel %0d built in cycle %0d by its record's time, the audit FIFO held %0d records until cycle %0d",
                                   label, k, built, AuditFifoRecords, resume + AUDIT_BEATS - 1));
      end
      stats = check_spacing(first_seen, planned.size(), bound, label, 1'b1);
      print_spacing(stats, label);
      if (monitor.seen.size() > first_seen && monitor.records.size() > first_seen)
        $display("%s: audit stream moved in cycle %0d, first cancel built in %0d and left in %0d",
                 label, resume, build_cycle(first_seen), monitor.seen[first_seen].first());

      // held orders of session 40
      for (int i = AuditFifoRecords; i < offered; i++) begin
        if (flow[i].c0 < 0)
          ptg_log::error($sformatf("%s: order %0d of session %0d never taken", label, i + 1, flow_session));
        else if (resume >= 0 && flow[i].c0 <= resume + AUDIT_BEATS)
          ptg_log::error($sformatf("%s: order %0d of session %0d taken in cycle %0d, the audit FIFO held %0d records until cycle %0d",
                                   label, i + 1, flow_session, flow[i].c0, AuditFifoRecords,
                                   resume + AUDIT_BEATS - 1));
        else
          $display("%s: order %0d of session %0d taken in cycle %0d, %0d cycles after the stream moved",
                   label, i + 1, flow_session, flow[i].c0, flow[i].c0 - resume);
      end
      check_pass_registers(1'b1);
      exchange_settle();
      foreach (flow[i])
        if (flow[i].c0 >= 0 && departure_of(flow[i].c0) < 0)
          ptg_log::error($sformatf("%s: order %0d of session %0d (c0 %0d) did not leave on the egress",
                                   label, i + 1, flow_session, flow[i].c0));

      // the held order records first, then the rest in order
      for (int i = records_before; i < monitor.record_log.size(); i++) begin
        record_span_t span = monitor.record_log[i];
        if (i - records_before < AuditFifoRecords && span.generated)
          ptg_log::error($sformatf("%s: audit record %0d after the stall began is a cancel record (cycles %0d to %0d), ahead of the %0d order records held in the FIFO",
                                   label, i - records_before + 1, span.first, span.last,
                                   AuditFifoRecords));
        if (span.generated) cancel_records++;
        else order_records++;
      end
      if (order_records != offered || cancel_records != planned.size())
        ptg_log::error($sformatf("%s: %0d order records and %0d cancel records on the audit stream after the stall began, expected %0d and %0d",
                                 label, order_records, cancel_records, offered, planned.size()));
      monitor.keep_record_log = 1'b0;
      kill_write(KILL_SESSION, session, 1'b0, done);
      settle_book();
      finish_cancel_test();
    endtask

    // 48-byte orders back to back on every session, all released
    task recovery_load(input int accounts[$]);
      while (load_running) begin
        ptg_stimulus s = clean_order(rng.below(NUM_SESSIONS), ORDER_NEW, 48,
                                     instrument_pool[rng.below(4)], accounts[rng.below(accounts.size())]);
        s.expect_reason = REASON_NONE;
        send(s, 8);
        load_sent++;
      end
    endtask

    // R5: an account pass of ten orders under full load, then exact 32-cycle latency once the
    // egress FIFO has drained
    task test_cancel_latency_recovery();
      int victim_sessions[$] = '{9, 11, 58};
      int load_accounts[$];
      int account;
      int departed_start;
      int backlog_start;
      int first_seen;
      int victims_live = 0;
      int checked = 0;
      int waited = 0;
      int worst = 0;
      longint first_cancel;
      longint pass_end;
      longint load_end;
      longint drained = -1;
      longint done;
      ptg_cancel planned[$];
      interval_stats_t stats;
      string label = "account pass of ten orders under full load";
      configure_cancel();
      account = account_pool[5];
      for (int i = 0; i < 4; i++) load_accounts.push_back(account_pool[i]);
      for (int i = 0; i < RecoveryVictims; i++)
        send(book_order(victim_sessions[i % victim_sessions.size()], account, instrument_pool[i % 4]), 8);
      settle_book();
      exchange_settle();

      // load, then the kill once the egress runs at the full beat rate
      departed_start = sb.departed.size();
      backlog_start = sb.backlogs.size();
      exchange.holding = 1'b1;
      load_running = 1'b1;
      fork
        recovery_load(load_accounts);
      join_none
      repeat (400) @(posedge vif.clk);
      quiet_pass(KILL_ACCOUNT, account, 48 / BEAT_BYTES - 1, label, planned, first_seen, stats);
      if (planned.size() != RecoveryVictims)
        ptg_log::error($sformatf("%s: the model plans %0d cancels, %0d orders were placed", label,
                                 planned.size(), RecoveryVictims));
      if (monitor.seen.size() <= first_seen) begin
        ptg_log::error($sformatf("%s: no cancel left the egress", label));
        load_running = 1'b0;
        finish_cancel_test();
        return;
      end
      first_cancel = monitor.seen[first_seen].first();
      pass_end = monitor.seen[monitor.seen.size()-1].last();
      while (vif.cycle < pass_end + RecoveryCycles) @(posedge vif.clk);
      load_end = vif.cycle;
      load_running = 1'b0;
      while (orders.busy()) @(posedge vif.clk);
      settle_book();

      // the backlog that the cancels left, and its end
      for (int b = backlog_start; b < sb.backlogs.size(); b++)
        if (sb.backlogs[b].start >= first_cancel && sb.backlogs[b].start <= pass_end)
          drained = sb.backlogs[b].finish;
      if (drained < 0) begin
        ptg_log::error($sformatf("%s: no released beat waited behind the cancels in cycles %0d to %0d",
                                 label, first_cancel, pass_end));
        drained = pass_end;
      end

      for (int k = departed_start; k < sb.departed.size(); k++) begin
        egress_message_t m = sb.departed[k];
        if (m.worst > worst) worst = m.worst;
        if (!m.exact) waited++;
        if (m.last_departure < first_cancel && !m.exact)
          ptg_log::error($sformatf("%s: message %0d (c0 %0d) before the first cancel left after up to %0d cycles",
                                   label, m.message, m.c0, m.worst));
        if (m.c0 <= drained || m.c0 >= load_end) continue;
        checked++;
        if (!m.exact)
          ptg_log::error($sformatf("%s: message %0d with c0 %0d, after the egress FIFO was empty in cycle %0d, left after up to %0d cycles",
                                   label, m.message, m.c0, drained, m.worst));
      end
      $display("%s: cancels left in cycles %0d to %0d, %0d messages waited (up to %0d cycles), egress FIFO empty from the end of cycle %0d on",
               label, first_cancel, pass_end, waited, worst, drained);
      $display("%s: %0d messages admitted from cycle %0d to %0d checked for exact %0d-cycle latency, at least %0d required",
               label, checked, drained + 1, load_end - 1, HoldLatency, RecoveryChecked);
      if (waited == 0)
        ptg_log::error($sformatf("%s: no released message waited behind the cancels", label));
      if (checked < RecoveryChecked)
        ptg_log::error($sformatf("%s: only %0d messages admitted after the egress FIFO drained, at least %0d required",
                                 label, checked, RecoveryChecked));

      // the exchange confirms every cancel
      check_pass_registers(1'b1);
      exchange_settle();
      kill_write(KILL_ACCOUNT, account, 1'b0, done);
      settle_book();
      for (int slot = 0; slot < model.num_orders; slot++)
        if (model.book.store[slot].live && model.book.store[slot].account == account) victims_live++;
      if (victims_live != 0)
        ptg_log::error($sformatf("%s: %0d orders of account %0d still live after the cancel confirms",
                                 label, victims_live, account));
      finish_cancel_test();
    endtask

    // with MASS_CANCEL_EN = 0 the kill alone takes effect
    task test_cancel_features_off();
      int session = 4;
      int account;
      int instrument;
      int latency;
      int scopes[3] = '{KILL_SESSION, KILL_ACCOUNT, KILL_GLOBAL};
      configure(1'b1, 1'b0);
      account = account_pool[3];
      instrument = instrument_pool[1];
      host_write_latency(latency);
      reg_write(RegIrqMask, 32'h1 << IrqPassDone);
      fill_book('{session}, '{account}, 20);
      settle();
      foreach (scopes[n]) begin
        int scope = scopes[n];
        int id = scope == KILL_SESSION ? session : scope == KILL_ACCOUNT ? account : 0;
        longint start = vif.cycle + 20;
        longint accept;
        longint clear_accept;
        bit [31:0] status;
        ptg_stimulus early = book_order(session, account, instrument);
        ptg_stimulus late = book_order(session, account, instrument);
        early.expect_reason = REASON_NONE;
        early.start_cycle = start + latency + 2;
        late.expect_reason = REASON_KILLED;
        late.start_cycle = start + latency + 8;
        orders.queue.push_back(early);
        orders.queue.push_back(late);
        mass_kill(scope, id, 1'b1, accept, start);
        repeat (600) @(posedge vif.clk);
        settle();
        reg_read(RegKillStatus, status);
        if (status != {31'b0, scope == KILL_GLOBAL})
          ptg_log::error($sformatf("KILL_STATUS 0x%08h with MASS_CANCEL_EN = 0 after a kill of scope %0d",
                                   status, scope));
        reg_check(RegCancelsGenerated, 32'h0, "CANCELS_GENERATED with MASS_CANCEL_EN = 0");
        reg_check(RegIrqStatus, {29'b0, model.irq_status}, "IRQ_STATUS with MASS_CANCEL_EN = 0");
        if (model.irq_status[IrqPassDone]) ptg_log::error("model expects PASS_DONE with MASS_CANCEL_EN = 0");
        if (vif.irq !== 1'b0) ptg_log::error("irq high with only PASS_DONE enabled and MASS_CANCEL_EN = 0");
        reg_write(RegIrqStatus, 32'h2);
        kill_write(scope, id, 1'b0, clear_accept);
        settle();
      end
      if (cancel_model.requests.size() != 0)
        ptg_log::error("the model planned a pass with MASS_CANCEL_EN = 0");
      check_counters();
    endtask

    // pass bits, then the exchange's answers, and the kill cleared
    task close_pass(input int scope, input int id);
      longint done;
      check_pass_registers(1'b1);
      exchange_settle();
      kill_write(scope, id, 1'b0, done);
      settle_book();
    endtask

    task flip_parity(input int what, input int index);
      monitor.flip_word = what;
      monitor.flip_slot = index;
      while (monitor.flip_slot >= 0) @(posedge vif.clk);
    endtask

    // the build cycle that a cancel's audit record carries
    function longint build_cycle(int seen_index);
      bit [63:0] stamp;
      longint c;
      if (seen_index >= monitor.records.size()) return -1;
      stamp = monitor.records[seen_index].beats[4];
      c = longint'((stamp - monitor.time_base) * 100 / 256);
      while (monitor.time_at(c) < stamp) c++;
      while (monitor.time_at(c - 1) >= stamp) c--;
      return c;
    endfunction

    function void check_once(int first_seen, string label, int end_seen = -1);
      bit taken[string];
      if (end_seen < 0 || end_seen > monitor.seen.size()) end_seen = monitor.seen.size();
      for (int i = first_seen; i < end_seen; i++) begin
        string key = $sformatf("%0d/%016h", monitor.seen[i].session, key_of(monitor.seen[i]));
        if (taken.exists(key))
          ptg_log::error($sformatf("%s: order %s cancelled twice in one pass (cancel %0d)", label, key,
                                   i - first_seen));
        taken[key] = 1'b1;
      end
    endfunction

    // A round with a session kill and an account kill runs two passes, and each of them can cancel
    // an order of both scopes. Such an order is cancelled at most once by each pass.
    function void check_once_per_pass(int first_seen, int second_seen, int session, int account,
                                      string label);
      bit first_pass[string];
      check_once(first_seen, {label, ", session pass"}, second_seen);
      check_once(second_seen, {label, ", account pass"});
      for (int i = first_seen; i < second_seen && i < monitor.seen.size(); i++)
        first_pass[$sformatf("%0d/%016h", monitor.seen[i].session, key_of(monitor.seen[i]))] = 1'b1;
      for (int i = second_seen; i < monitor.seen.size(); i++) begin
        bit [63:0] clordid = key_of(monitor.seen[i]);
        int order_session = monitor.seen[i].session;
        int slot;
        if (!first_pass.exists($sformatf("%0d/%016h", order_session, clordid))) continue;
        slot = model.book.find_slot(order_session, clordid);
        if (order_session != session || slot < 0 || model.book.store[slot].account != account)
          ptg_log::error($sformatf("%s: order %0d/%016h cancelled by both passes, but not of both scopes",
                                   label, order_session, clordid));
      end
    endfunction

    // lists of one order each: a global pass over every session, account passes one after the
    // other, and one account pass over an order of every session
    task rate_sparse_passes();
      int accounts[$];
      int spread_account;
      longint accepts[$];
      ptg_cancel planned[$];
      int first_seen;
      longint done;
      interval_stats_t stats;
      string label;

      add_accounts(33);
      for (int i = 0; i < 32; i++) accounts.push_back(extra_accounts[i]);
      spread_account = extra_accounts[32];
      if (model.book.live_orders() != 0)
        $display("book holds %0d live orders before the passes over single orders", model.book.live_orders());

      label = "global pass over 64 sessions of one live order each";
      for (int s = 0; s < NUM_SESSIONS; s++)
        send(book_order(s, account_pool[s % account_pool.size()], instrument_pool[s % 4]), 8);
      settle_book();
      exchange_settle();
      quiet_pass(KILL_GLOBAL, 0, 0, label, planned, first_seen, stats);
      void'(check_spacing(first_seen, planned.size(), 0, label, 1'b1));
      close_pass(KILL_GLOBAL, 0);

      // one pass per account, written in account order so that service order is write order
      label = "account passes over 32 accounts of one live order each";
      foreach (accounts[i])
        send(book_order(1 + 2 * i, accounts[i], instrument_pool[i % 4]), 8);
      settle_book();
      exchange_settle();
      planned.delete();
      first_seen = monitor.seen.size();
      exchange.holding = 1'b1;
      foreach (accounts[i]) begin
        longint accept;
        mass_kill(KILL_ACCOUNT, accounts[i], 1'b1, accept);
        accepts.push_back(accept);
      end
      wait_book(accepts[accepts.size()-1]);
      foreach (accounts[i])
        cancel_model.plan_pass(KILL_ACCOUNT, accounts[i], accepts[i] + PassStartDelay, 1'b0, planned);
      wait_passes(accepts[0], PassLimitBase + 400 * accounts.size(), done);
      compare_pass(planned, first_seen, accepts[0], label);
      stats = check_spacing(first_seen, planned.size(), 1 << 30, label);
      $display("%s: kill writes from cycle %0d to %0d, no rule spans passes, so the intervals between the passes' single cancels are measured only",
               label, accepts[0], accepts[accepts.size()-1]);
      print_spacing(stats, label);
      check_pass_registers(1'b1);
      exchange_settle();
      foreach (accounts[i]) kill_write(KILL_ACCOUNT, accounts[i], 1'b0, done);
      settle_book();

      label = "account pass over one live order of every session";
      for (int s = 0; s < NUM_SESSIONS; s++)
        send(book_order(s, spread_account, instrument_pool[s % 4]), 8);
      settle_book();
      exchange_settle();
      quiet_pass(KILL_ACCOUNT, spread_account, 0, label, planned, first_seen, stats);
      void'(check_spacing(first_seen, planned.size(), 0, label, 1'b1));
      close_pass(KILL_ACCOUNT, spread_account);
    endtask

    // parity errors in what the walker reads: an order-store entry, or a word of its record of
    // cancelled slots during a walk, during a scan after a list error and during a later scan
    task test_cancel_walker_parity(input bit marks);
      int others[$] = '{12, 14, 16};
      configure_cancel();
      if (!marks) begin
        fill_book('{6}, account_pool, 80);
        fill_book(others, account_pool, 100);
        settle_book();
        exchange_settle();
        store_phase(KILL_SESSION, 6);
        store_phase(KILL_ACCOUNT, account_pool[3]);
        finish_cancel_test();
        return;
      end

      // Session 8 ends with two orders a few slots apart, one of them the head of its list, so
      // that the walk writes the head's word before the list error and the scan reads it later.
      fill_book('{8, 10}, account_pool, 60);
      fill_book(others, account_pool, 100);
      fill_book('{8}, account_pool, 1);
      fill_book(others, account_pool, 4);
      fill_book('{8}, account_pool, 1);
      fill_book(others, account_pool, 70);
      settle_book();
      exchange_settle();
      marks_scan_phase(8);
      marks_untrusted_phase(10);
      $display("scope lists not read back: the inverted link keeps its bad parity and every host read of it is a parity event");
      finish_cancel_test(1'b0);
    endtask

    task store_phase(input int scope, input int id);
      int slots[$];
      int bad;
      ptg_cancel planned[$];
      int first_seen;
      interval_stats_t stats;
      string label = $sformatf("%s pass with a bad order-store entry", scope == KILL_SESSION ? "session" : "account");
      reg_write(RegParityLog, 32'h0);
      cancel_model.visit_order(scope, id, 1'b0, slots);
      bad = slots[slots.size() * 2 / 3];
      flip_parity(FlipOrderStore, bad);
      cancel_model.store_bad[bad] = 1'b1;
      quiet_pass(scope, id, MAX_MSG_BEATS - 1, label, planned, first_seen, stats);
      cancel_model.store_bad.delete();
      check_once(first_seen, label);
      if (seen_index_of(model.book.store[bad].session, model.book.store[bad].clordid, first_seen) >= 0)
        ptg_log::error($sformatf("%s: a cancel was built from the bad entry of slot %0d", label, bad));
      reg_check(RegParityLog, model.parity_log(), {label, ": PARITY_LOG"});
      reg_check(RegParityCount, model.parity_count, {label, ": PARITY_COUNT"});
      $display("%s: slot %0d at list place %0d of %0d skipped, %0d cancels", label, bad,
               slots.size() * 2 / 3, slots.size(), monitor.seen.size() - first_seen);
      check_pass_registers(1'b1);

      // The entry is repaired before the exchange answers, because a report that meets a bad
      // order-store entry raises the global kill. A second pass cancels the order left behind.
      flip_parity(FlipOrderStore, bad);
      exchange_settle();
      quiet_pass(scope, id, MAX_MSG_BEATS - 1, {label, ", entry repaired"}, planned, first_seen, stats);
      if (planned.size() != 1 || planned[0].slot != bad)
        ptg_log::error($sformatf("%s: the model plans %0d cancels after the repair, expected only slot %0d",
                                 label, planned.size(), bad));
      close_pass(scope, id);
    endtask

    // a pass that starts as a scan of untrusted lists reads no record, so a bad word changes nothing
    task marks_untrusted_phase(input int session);
      int slots[$];
      int target;
      int word;
      ptg_cancel planned[$];
      int first_seen;
      longint accept;
      longint done;
      string label = "session pass by scan of untrusted lists with a bad word of the record";
      reg_write(RegParityLog, 32'h0);
      cancel_model.visit_order(KILL_SESSION, session, 1'b1, slots);
      if (slots.size() < 2) begin
        ptg_log::error($sformatf("%s: session %0d holds %0d orders, the stimulus needs 2 or more", label, session,
                                 slots.size()));
        return;
      end
      target = slots[slots.size()-1];
      word = target / MarksWordSlots;
      first_seen = monitor.seen.size();
      exchange.holding = 1'b1;
      mass_kill(KILL_SESSION, session, 1'b1, accept);
      wait_book(accept);
      cancel_model.marks_bad[word] = 1'b1;
      cancel_model.plan_pass(KILL_SESSION, session, accept + PassStartDelay, 1'b1, planned);
      cancel_model.marks_bad.delete();

      wait_first_cancel(first_seen, PassLimitBase);
      flip_parity(FlipCancelMarks, word);
      wait_passes(accept, PassLimitBase + CancelSpacing * 8 * planned.size(), done);
      compare_pass(planned, first_seen, accept, label);
      check_once(first_seen, label);
      reg_check(RegParityLog, model.parity_log(), {label, ": PARITY_LOG"});
      reg_check(RegParityCount, model.parity_count, {label, ": PARITY_COUNT"});
      $display("%s: word %0d of slot %0d inverted, %0d cancels", label, word, target,
               monitor.seen.size() - first_seen);
      close_pass(KILL_SESSION, session);
    endtask

    task marks_scan_phase(input int session);
      int list_slots[$];
      int head;
      int word;
      int in_word[$];
      int first_seen;
      int got;
      int matched = -1;
      int marks_events;
      longint accept;
      longint done;
      bit [31:0] count_value;
      bit [31:0] count_before;
      string label = "session pass with a list parity error and a bad word of the record";
      reg_write(RegParityLog, 32'h0);
      cancel_model.visit_order(KILL_SESSION, session, 1'b0, list_slots);
      head = list_slots[0];
      word = head / MarksWordSlots;
      foreach (list_slots[i]) if (list_slots[i] / MarksWordSlots == word) in_word.push_back(list_slots[i]);
      if (in_word.size() != 2) begin
        ptg_log::error($sformatf("%s: word %0d of the head slot %0d holds %0d orders of session %0d, the stimulus needs 2",
                                 label, word, head, in_word.size(), session));
        return;
      end
      reg_read(RegParityCount, count_before);

      // the head's link goes bad before the write, so the walk breaks after its first order, and
      // the head's word goes bad once that order's cancel is out
      flip_parity(LinkSessionNext, head);
      first_seen = monitor.seen.size();
      exchange.holding = 1'b1;
      mass_kill(KILL_SESSION, session, 1'b1, accept);
      wait_book(accept);
      wait_first_cancel(first_seen, PassLimitBase);
      flip_parity(FlipCancelMarks, word);
      wait_passes(accept, PassLimitBase + CancelSpacing * 8 * list_slots.size(), done);

      // the head from the list, then the scan without it and without the rest of its word
      got = monitor.seen.size() - first_seen;
      if (got == 0 || key_of(monitor.seen[first_seen]) != model.book.store[head].clordid)
        ptg_log::error($sformatf("%s: the first cancel is not the head slot %0d, so the walk wrote no word before the list error",
                                 label, head));
      cancel_model.marks_bad[word] = 1'b1;
      begin
        int slots[$];
        bit same;
        cancel_model.scan_after_error(KILL_SESSION, session, 1, slots);
        same = slots.size() == got;
        for (int i = 0; i < got && same; i++)
          same = monitor.seen[first_seen+i].session == model.book.store[slots[i]].session &&
              key_of(monitor.seen[first_seen+i]) == model.book.store[slots[i]].clordid;
        if (same) begin
          matched = 1;
          foreach (slots[i]) begin
            compare_cancel(cancel_model.build(slots[i], accept + PassStartDelay), first_seen + i, accept, label);
            cancel_model.cancels_generated++;
          end
        end else begin
          ptg_log::error($sformatf("%s: %0d cancels, the model has the head, then %0d from the scan without word %0d, whose slot %0d is %s",
                                   label, got, slots.size() - 1, word, in_word[1],
                                   seen_index_of(session, model.book.store[in_word[1]].clordid, first_seen) >= 0 ?
                                   "cancelled" : "not cancelled"));
          cancel_model.cancels_generated += 32'(got);
        end
      end
      cancel_model.marks_bad.delete();
      check_once(first_seen, label);

      // The scan may read the word once or once per order of it, so the count of its events is
      // checked as a range.
      model.parity_event(TableScopeList, head);
      model.parity_event(TableCancelMarks, word);
      reg_check(RegParityLog, model.parity_log(), {label, ": PARITY_LOG"});
      reg_read(RegParityCount, count_value);
      marks_events = int'(count_value - count_before) - 1;
      if (marks_events < 1 || marks_events > in_word.size())
        ptg_log::error($sformatf("%s: PARITY_COUNT rose by %0d, expected the list event and 1 to %0d events of word %0d",
                                 label, count_value - count_before, in_word.size(), word));
      $display("%s: head slot %0d, word %0d with slot %0d, %0d cancels, PARITY_COUNT rose by %0d",
               label, head, word, in_word[1], got, count_value - count_before);
      model.parity_count = count_value;
      check_pass_registers(1'b1);

      // the confirms unlink orders beside the bad link, and how often they read it is not specified
      exchange_settle();
      reg_read(RegParityCount, count_value);
      $display("%s: PARITY_COUNT %0d after the confirms, %0d before them", label, count_value,
               model.parity_count);
      model.parity_count = count_value;
      kill_write(KILL_SESSION, session, 1'b0, done);
      settle_book();
    endtask

    // kill writes 2 to 10 cycles apart over global, session and account scopes
    task test_cancel_kill_stream();
      int sessions[$];
      int accounts[$];
      int bulk_sessions[$];
      int bulk_accounts[$];
      configure_cancel();
      for (int i = 0; i < 12; i++) begin
        sessions.push_back(i);
        accounts.push_back(account_pool[i]);
      end
      for (int s = 20; s < 56; s++) bulk_sessions.push_back(s);
      for (int i = 12; i < account_pool.size(); i++) bulk_accounts.push_back(account_pool[i]);

      stream_book(sessions, accounts);
      fill_book(bulk_sessions, bulk_accounts, 320);
      settle_book();
      exchange_settle();
      stream_phase(1'b1, sessions, accounts);
      stream_clear(sessions, accounts);

      stream_book(sessions, accounts);
      settle_book();
      exchange_settle();
      stream_phase(1'b0, sessions, accounts);
      stream_clear(sessions, accounts);
      finish_cancel_test();
    endtask

    // each session holds orders of two accounts, and each account orders of two sessions
    task stream_book(input int sessions[$], input int accounts[$]);
      foreach (sessions[i])
        for (int n = 0; n < 6; n++)
          send(book_order(sessions[i], accounts[(i + n % 2) % accounts.size()], instrument_pool[n % 4]), 8);
    endtask

    task stream_clear(input int sessions[$], input int accounts[$]);
      longint done;
      exchange_settle();
      kill_write(KILL_GLOBAL, 0, 1'b0, done);
      foreach (sessions[i]) kill_write(KILL_SESSION, sessions[i], 1'b0, done);
      foreach (accounts[i]) kill_write(KILL_ACCOUNT, accounts[i], 1'b0, done);
      settle_book();
    endtask

    task stream_phase(input bit behind_global, input int sessions[$], input int accounts[$]);
      ptg_host_request requests[$];
      pass_request_t queued[$];
      ptg_cancel planned[$];
      int first_seen = monitor.seen.size();
      int writes = 48;
      int mass_writes = 0;
      int spacing_min = 1 << 30;
      int spacing_max = 0;
      longint start;
      longint global_accept = -1;
      longint done;
      string label = behind_global ? "kill stream behind a global pass" : "kill stream";
      exchange.holding = 1'b1;
      if (behind_global) begin
        mass_kill(KILL_GLOBAL, 0, 1'b1, global_accept);
        wait_first_cancel(first_seen, PassLimitBase);
      end

      pass_ends.delete();
      if (!behind_global) begin
        watch_ends = 1'b1;
        fork
          watch_pass_ends();
        join_none
      end
      start = vif.cycle + 10;
      for (int i = 0; i < writes; i++) begin
        ptg_host_request request = new();
        int pick = rng.below(100);
        int scope = behind_global && pick < 8 ? KILL_GLOBAL : pick < 54 ? KILL_SESSION : KILL_ACCOUNT;
        int id = scope == KILL_SESSION ? sessions[rng.below(sessions.size())] :
            scope == KILL_ACCOUNT ? accounts[rng.below(accounts.size())] : 0;
        bit mass = rng.chance(70);
        bit set = scope == KILL_GLOBAL || !behind_global || rng.chance(85);
        start += rng.range(2, 10);
        request.write = 1'b1;
        request.address = RegKillControl;
        request.data = {16'(id), 12'b0, mass, 2'(scope), set};
        request.strobe = 4'hf;
        request.start_cycle = start;
        host.writes.push_back(request);
        requests.push_back(request);
        // one write at a time, so that the PASS_DONE clears of the watcher fit in between
        if (!behind_global) while (!request.done) @(posedge vif.clk);
      end
      while (!requests[requests.size()-1].done) @(posedge vif.clk);

      // the queue of requests: the global write, then every write that sets a kill or asks for a pass
      if (behind_global) begin
        pass_request_t g = '{KILL_GLOBAL, 0, 1'b1, 1'b1, global_accept, -1};
        queued.push_back(g);
      end
      foreach (requests[i]) begin
        pass_request_t r;
        if (requests[i].response != RespOkay)
          ptg_log::error($sformatf("%s: kill write %0d answered %0d", label, i, requests[i].response));
        if (i > 0) begin
          int gap = int'(requests[i].accept - requests[i-1].accept);
          if (gap < spacing_min) spacing_min = gap;
          if (gap > spacing_max) spacing_max = gap;
        end
        void'(cancel_model.kill_write(requests[i].accept, requests[i].data));
        r.scope = int'(requests[i].data[2:1]);
        r.id = int'(requests[i].data[31:16]);
        r.set = requests[i].data[0];
        r.mass = requests[i].data[KillMassCancelBit];
        r.write = requests[i].accept;
        r.released = -1;
        if (r.mass) mass_writes++;
        if (r.set || r.mass) queued.push_back(r);
      end
      ptg_cancel_model::release_cycles(queued);
      $display("%s: %0d kill writes (%0d with MASS_CANCEL) accepted %0d to %0d cycles apart, cycles %0d to %0d, last release in %0d",
               label, writes, mass_writes, spacing_min, spacing_max, requests[0].accept,
               requests[requests.size()-1].accept, queued[queued.size()-1].released);

      if (behind_global) begin
        // every request is released while the first global pass runs, so the passes that follow
        // it take their scopes in rank order, each once, and global again only for a later write
        pass_request_t order[$];
        foreach (queued[i]) if (queued[i].mass && i > 0) order.push_back(queued[i]);
        ptg_cancel_model::service_order(order);
        cancel_model.plan_pass(KILL_GLOBAL, 0, vif.cycle, 1'b0, planned);
        foreach (order[i]) cancel_model.plan_pass(order[i].scope, order[i].id, vif.cycle, 1'b0, planned);
        wait_passes(global_accept, PassLimitBase + CancelSpacing * 4 * planned.size() + 400 * order.size(), done);
        compare_pass(planned, first_seen, global_accept, label);
        print_runs(first_seen, planned.size(), 40, label);
        $display("%s: passes after the first global one:%0d, %0d cancels in all", label, order.size(), planned.size());
      end else begin
        wait_passes(requests[0].accept, PassLimitBase + 600 * mass_writes, done);
        repeat (40) @(posedge vif.clk);
        watch_ends = 1'b0;
        check_stream_passes(queued, first_seen, label);
      end
      check_pass_registers(behind_global);
    endtask

    // A pass ends in the cycle before PASS_DONE is set. With only PASS_DONE enabled, irq rises then,
    // and the watcher clears the bit for the next pass.
    task watch_pass_ends();
      while (watch_ends) begin
        @(posedge vif.clk);
        if (vif.irq === 1'b1) begin
          pass_ends.push_back(vif.cycle - 1);
          reg_write(RegIrqStatus, 32'h1 << IrqPassDone);
          while (vif.irq === 1'b1) @(posedge vif.clk);
        end
      end
    endtask

    // The passes that the release and choice rules give, with the pass ends seen on irq moved by
    // shift cycles.
    static function void predict_passes(pass_request_t queued[$], longint ends[$], int shift,
                                        output int scopes[$], output int ids[$]);
      bit served[int];
      longint free_from = LongintMin / 2;
      scopes.delete();
      ids.delete();
      for (int j = 0; j <= ends.size(); j++) begin
        longint s = LongintMax;
        longint taken;
        int best = -1;
        foreach (queued[q])
          if (queued[q].mass && !served.exists(q) && queued[q].released + 2 < s) s = queued[q].released + 2;
        if (s == LongintMax) break;
        if (s < free_from) s = free_from;
        foreach (queued[q])
          if (queued[q].mass && !served.exists(q) && queued[q].released <= s - 2 &&
              (best < 0 || ptg_cancel_model::service_rank(queued[q].scope, queued[q].id) <
                           ptg_cancel_model::service_rank(queued[best].scope, queued[best].id)))
            best = q;
        taken = s + (queued[best].scope == KILL_ACCOUNT ? 3 : 1);
        foreach (queued[q])
          if (queued[q].mass && queued[q].scope == queued[best].scope && queued[q].id == queued[best].id &&
              queued[q].released <= taken)
            served[q] = 1'b1;
        scopes.push_back(queued[best].scope);
        ids.push_back(queued[best].id);
        if (j < ends.size()) free_from = ends[j] + 1 + shift;
      end
    endfunction

    // passes found in the cancels by their scope's list, against the model's choice at each end
    function void check_stream_passes(pass_request_t queued[$], int first_seen, string label);
      int pass_scope[$];
      int pass_id[$];
      int pass_first[$];
      int i = first_seen;
      string text = "";
      while (i < monitor.seen.size()) begin
        int found = -1;
        int slots[$];
        foreach (queued[q]) begin
          bit same;
          if (!queued[q].mass || found >= 0) continue;
          cancel_model.visit_order(queued[q].scope, queued[q].id, 1'b0, slots);
          same = slots.size() > 0 && i + slots.size() <= monitor.seen.size();
          for (int k = 0; k < slots.size() && same; k++)
            same = monitor.seen[i+k].session == model.book.store[slots[k]].session &&
                key_of(monitor.seen[i+k]) == model.book.store[slots[k]].clordid;
          if (same) found = q;
        end
        if (found < 0) begin
          ptg_log::error($sformatf("%s: cancels from %0d on are not the list of any scope with a pass request",
                                   label, i - first_seen));
          break;
        end
        begin
          ptg_cancel planned[$];
          cancel_model.plan_pass(queued[found].scope, queued[found].id, LongintMax, 1'b0, planned);
          foreach (planned[k]) compare_cancel(planned[k], i + k, queued[0].write, label);
          pass_scope.push_back(queued[found].scope);
          pass_id.push_back(queued[found].id);
          pass_first.push_back(i);
          i += planned.size();
        end
      end

      foreach (pass_first[j])
        text = {text, $sformatf(" %s,", scope_text(pass_scope[j], pass_id[j]))};
      $display("%s: %0d passes, %0d pass ends seen:%s", label, pass_first.size(), pass_ends.size(), text);

      // the model's passes from the release cycles and the seen pass ends, with one cycle of slack
      // in where irq shows an end
      begin
        int matched = 0;
        string expected = "";
        for (int shift = -1; shift <= 1 && matched == 0; shift++) begin
          int scopes[$];
          int ids[$];
          bit same;
          predict_passes(queued, pass_ends, shift, scopes, ids);
          same = scopes.size() == pass_scope.size();
          foreach (scopes[j]) if (same) same = scopes[j] == pass_scope[j] && ids[j] == pass_id[j];
          if (same) matched = 1;
          if (shift == 0) foreach (scopes[j]) expected = {expected, $sformatf(" %s,", scope_text(scopes[j], ids[j]))};
        end
        if (matched == 0)
          ptg_log::error($sformatf("%s: the passes differ from the model's:%s", label, expected));
        if (pass_ends.size() != pass_first.size())
          ptg_log::error($sformatf("%s: %0d passes with cancels, %0d pass ends seen", label, pass_first.size(),
                                   pass_ends.size()));
      end
    endfunction

    // review case T3: a session kill with mass cancel is cleared and the global kill set without it
    // while an order of the session released just before the global kill waits in the egress
    task test_cancel_release_race();
      int fillers[4] = '{2, 4, 6, 8};
      int offsets[4] = '{33, 27, 10, 12};
      bit ahead_orders[4] = '{1'b1, 1'b1, 1'b0, 1'b0};
      int latency;
      int account;
      configure_cancel();
      account = account_pool[2];
      host_write_latency(latency);
      foreach (offsets[n]) begin
        ptg_stimulus ahead[$];
        ptg_stimulus order;
        // each round its own session, because an order left live would be visited again
        int session = 5 + 2 * n;
        int first_seen = monitor.seen.size();
        longint base = vif.cycle + 60;
        longint planned_write = base + latency;
        longint session_write = -1;
        longint clear_write = -1;
        longint global_write = -1;
        longint order_left;
        longint resume;
        int at;
        longint done;
        bit with_fillers;
        string label = $sformatf("T3 round %0d, order at w + %0d", n, offsets[n]);

        // From w + 3, released orders ahead of the order of the session share the stalled egress
        // with it. Otherwise one order from w + 4, which the pass does not wait for, is presented
        // when the egress stalls, so that a due cancel could still take the boundary after it.
        with_fillers = ahead_orders[n];
        exchange.holding = 1'b1;
        for (int k = 0; with_fillers && 3 + FirstBeatSpacing * (k + 1) <= offsets[n]; k++) begin
          ptg_stimulus s = book_order(k == 0 ? 10 : fillers[(k - 1) % 4], account_pool[k % 2], instrument_pool[k % 4]);
          s.start_cycle = planned_write + 3 + FirstBeatSpacing * k;
          s.expect_reason = REASON_NONE;
          orders.queue.push_back(s);
          ahead.push_back(s);
        end
        if (!with_fillers) begin
          ptg_stimulus s = book_order(12, account_pool[0], instrument_pool[0]);
          s.start_cycle = planned_write + PassDrainOffset + 1;
          s.expect_reason = REASON_NONE;
          orders.queue.push_back(s);
          ahead.push_back(s);
        end
        order = book_order(session, account, instrument_pool[1], SideBuy);
        order.start_cycle = planned_write + offsets[n];
        order.label = {label, ", the order of the session"};
        orders.queue.push_back(order);
        fork
          begin
            mass_kill(KILL_SESSION, session, 1'b1, session_write, base);
            kill_write(KILL_SESSION, session, 1'b0, clear_write);
            kill_write(KILL_GLOBAL, 0, 1'b1, global_write, planned_write + offsets[n] - 3 - latency);
          end
          begin
            while (vif.cycle < planned_write + (with_fillers ? 33 : offsets[n] + 20)) @(posedge vif.clk);
            egress.ready_percent = 0;
          end
        join
        while (order.c0 < 0) @(posedge vif.clk);
        resume = order.c0 + (with_fillers ? 40 : 180);
        while (vif.cycle < resume) @(posedge vif.clk);
        egress.ready_percent = 100;
        if ((with_fillers && ahead[0].c0 > session_write + PassDrainOffset) || clear_write + KillDelay > order.c0 ||
            global_write + KillDelay <= order.c0)
          ptg_log::error($sformatf("%s: timing not reached, session kill in %0d, clear in %0d, global kill in %0d, first order c0 %0d, order c0 %0d",
                                   label, session_write, clear_write, global_write, ahead[0].c0, order.c0));
        wait_passes(session_write, PassLimitBase, done);

        // the order leaves, and a cancel of it only after it has left
        order_left = departure_of(order.c0);
        at = seen_index_of(session, clordid_of(order), first_seen);
        if (order_left < 0) ptg_log::error($sformatf("%s: the order of the session did not leave the egress", label));
        if (monitor.seen.size() - first_seen > (at >= 0 ? 1 : 0))
          ptg_log::error($sformatf("%s: %0d cancels, the session held only the one order", label,
                                   monitor.seen.size() - first_seen));
        if (at >= 0) begin
          longint built = build_cycle(at);
          cancel_model.cancels_generated++;
          if (monitor.seen[at].first() <= order_left)
            ptg_log::error($sformatf("%s: the cancel of the order left in cycle %0d, ahead of the order's last beat in %0d",
                                     label, monitor.seen[at].first(), order_left));
          if (built <= order_left || built < global_write + PassStartDelay)
            ptg_log::error($sformatf("%s: the cancel was built in cycle %0d, before the global kill counted (order left in %0d, global kill written in %0d)",
                                     label, built, order_left, global_write));
          $display("%s: order left in cycle %0d, its cancel built in %0d and left in %0d", label,
                   order_left, built, monitor.seen[at].first());
        end else begin
          $display("%s: order left in cycle %0d, the session pass built no cancel", label, order_left);
        end
        $display("%s: session kill written in %0d, cleared in %0d, global kill in %0d, order c0 %0d, egress stalled until %0d",
                 label, session_write, clear_write, global_write, order.c0, resume);
        close_pass(KILL_GLOBAL, 0);
      end
      finish_cancel_test();
    endtask

    // parity errors injected by the host in the cancel image, the cancel template and the session
    // entry that a build reads
    task test_cancel_build_parity();
      int session = 57;
      int tables[3] = '{TableCancelImage, TableOrderTemplate, TableSessionConfig};
      int indexes[3] = '{FullLayout, FullCancelTemplate, session};
      configure_cancel();
      foreach (tables[n]) begin
        int table_id = tables[n];
        int index = indexes[n];
        bit [31:0] words[$];
        version_t good = model.tables.host_entry(table_id, index, LongintMax, 1'b1);
        ptg_cancel planned[$];
        int first_seen;
        interval_stats_t stats;
        longint done;
        string label = $sformatf("session %0d pass with a bad entry %0d of table %0d", session, index, table_id);
        for (int w = 0; w < ptg_tables::words(table_id); w++) words.push_back(good.image[32*w+:32]);
        fill_book('{session}, account_pool, 24);
        fill_book('{58}, account_pool, 8);
        settle_book();
        exchange_settle();
        reg_write(RegParityLog, 32'h0);
        reg_write(RegParityInject, {23'b0, 1'b1, 3'b0, 5'(table_id)});
        table_write(table_id, index, words);
        commit_and_settle();
        quiet_pass(KILL_SESSION, session, MAX_MSG_BEATS - 1, label, planned, first_seen, stats);
        reg_check(RegParityLog, model.parity_log(), {label, ": PARITY_LOG"});
        reg_check(RegParityCount, model.parity_count, {label, ": PARITY_COUNT"});
        $display("%s: %0d cancels built from the stored data, PARITY_COUNT %0d", label, planned.size(),
                 model.parity_count);
        check_pass_registers(1'b1);

        // both banks good before the exchange answers, since a report reads its session entry
        table_write(table_id, index, words);
        commit_and_settle();
        table_write(table_id, index, words);
        exchange_settle();
        kill_write(KILL_SESSION, session, 1'b0, done);
        settle_book();
      end
      finish_cancel_test();
    endtask

    // a report that meets a bad order-store entry raises the global kill and is not applied
    task test_cancel_report_store_parity();
      int session = 12;
      int account = account_pool[2];
      int instrument = instrument_pool[2];
      bit [63:0] ticks = order_ticks(session, instrument);
      bit [63:0] clordids[3];
      int bad;
      longint accept;
      configure(1'b1, 1'b0);
      egress.ready_percent = 100;
      notices.ready_percent = 100;
      audits.ready_percent = 100;
      reg_write(RegIrqMask, 32'h3);
      foreach (clordids[i]) begin
        clordids[i] = new_clordid(session);
        send(expecting(make_order(session, ORDER_NEW, account, instrument, SideBuy, 64'd200, ticks,
                                  clordids[i]), REASON_NONE, "resident order"));
      end
      settle();
      bad = model.book.find_slot(session, clordids[1]);
      if (bad < 0) begin
        ptg_log::error("the resident order is not in the model's book");
        return;
      end

      flip_parity(FlipOrderStore, bad);
      model.store_bad[bad] = 1'b1;
      send_report(report_for(session, REPORT_FILL, clordids[1], 50));
      settle();
      if (!model.kill_latest(KILL_GLOBAL, 0))
        ptg_log::error("the model raised no global kill for a report on a bad order-store entry");
      reg_check(RegKillStatus, {31'b0, model.kill_latest(KILL_GLOBAL, 0)},
                "KILL_STATUS after a report on a bad order-store entry");
      reg_check(RegIrqStatus, {29'b0, model.irq_status}, "IRQ_STATUS after a report on a bad order-store entry");
      check_counters();
      send(expecting(make_order(session + 1, ORDER_NEW, account_pool[3], instrument, SideBuy, 64'd10,
                                order_ticks(session + 1, instrument), new_clordid(session + 1)),
                     REASON_KILLED, "order after the global kill raised by the report"));
      send_report(report_for(session, REPORT_FILL, clordids[0], 20));
      settle();
      check_order_state(session, clordids[0], account, instrument);

      // repaired and cleared, the report applies
      flip_parity(FlipOrderStore, bad);
      model.store_bad.delete();
      kill_write(KILL_GLOBAL, 0, 1'b0, accept);
      reg_write(RegParityLog, 32'h0);
      reg_write(RegIrqStatus, 32'h7);
      settle();
      send_report(report_for(session, REPORT_FILL, clordids[1], 50));
      send(expecting(make_order(session + 1, ORDER_NEW, account_pool[3], instrument, SideBuy, 64'd10,
                                order_ticks(session + 1, instrument), new_clordid(session + 1)),
                     REASON_NONE, "order after the global kill is cleared"));
      settle();
      check_order_state(session, clordids[1], account, instrument);
      check_kill_state('{account, account_pool[3]}, "at the end");
      check_counters();
    endtask

    // a COMMIT during a pass switches the cancel image between two builds
    task test_cancel_commit();
      int session = 57;
      byte unsigned image[64];
      ptg_cancel planned[$];
      int first_seen;
      longint accept;
      longint commit_accept;
      longint done;
      int built_before = 0;
      int built_after = 0;
      int either = 0;
      string label = "session pass with a COMMIT that changes the cancel image";
      configure_cancel();
      fill_book('{session}, account_pool, 90);
      fill_book('{56, 58}, account_pool, 30);
      settle_book();
      exchange_settle();

      // the shadow bank gets other bytes after the last field of the template
      begin
        version_t v = model.tables.host_entry(TableCancelImage, FullLayout, LongintMax, 1'b1);
        for (int i = 0; i < 64; i++) image[i] = v.image[8*i+:8];
        for (int i = FullLocateOffset + 1; i < 64; i++) image[i] = 8'(rng.next());
        table_write(TableCancelImage, FullLayout, image_words(image, FullImageLength, FullCancelTemplate));
      end
      start_load(session, -1);
      first_seen = monitor.seen.size();
      exchange.holding = 1'b1;
      mass_kill(KILL_SESSION, session, 1'b1, accept);
      wait_book(accept);
      cancel_model.plan_pass(KILL_SESSION, session, accept + PassStartDelay, 1'b0, planned);
      wait_first_cancel(first_seen + 29, PassLimitBase);
      commit(commit_accept);
      wait_passes(accept, PassLimitBase + CancelSpacing * 4 * planned.size(), done);
      stop_load();

      // each cancel from the bank active in its build cycle, either bank next to the flip
      for (int i = 0; i < planned.size() && first_seen + i < monitor.seen.size(); i++) begin
        longint built = build_cycle(first_seen + i);
        longint flip = commit_accept + BankSwitchDelay;
        ptg_cancel c = cancel_model.build(planned[i].slot, built);
        string text = cancel_differs(c, first_seen + i, accept);
        if (built < 0) text = {text, " no audit record"};
        if (text != "" && built >= flip - BankEdge && built <= flip + BankEdge) begin
          ptg_cancel other = cancel_model.build(planned[i].slot, built < flip ? flip : flip - 1);
          if (cancel_differs(other, first_seen + i, accept) == "") begin
            text = "";
            either++;
          end
        end
        if (text != "")
          ptg_log::error($sformatf("%s: %s built in cycle %0d (bank flips for cycle %0d) differs:%s", label,
                                   c.describe(), built, flip, text));
        if (built < flip) built_before++;
        else built_after++;
      end
      if (monitor.seen.size() - first_seen != planned.size())
        ptg_log::error($sformatf("%s: %0d cancels on the egress, the model builds %0d", label,
                                 monitor.seen.size() - first_seen, planned.size()));
      if (built_before == 0 || built_after == 0)
        ptg_log::error($sformatf("%s: %0d cancels built before the flip and %0d after, the COMMIT missed the pass",
                                 label, built_before, built_after));
      $display("%s: COMMIT written in cycle %0d, %0d cancels built before the flip, %0d after, %0d within %0d cycles of it matched the other bank",
               label, commit_accept, built_before, built_after, either, BankEdge);
      check_pass_start(accept, first_seen, label);
      close_pass(KILL_SESSION, session);
      finish_cancel_test();
    endtask

    // a cancel image of 57 bytes or more takes every message boundary during the pass
    task test_cancel_long_image();
      int session = 57;
      byte unsigned image[64];
      ptg_cancel planned[$];
      int first_seen;
      interval_stats_t stats;
      longint first_out;
      longint last_out;
      int during = 0;
      int after = 0;
      string label = $sformatf("session pass with a cancel image of %0d bytes beside released orders",
                               LongImageLength);
      configure_cancel();
      begin
        version_t v = model.tables.host_entry(TableCancelImage, FullLayout, LongintMax, 1'b1);
        for (int i = 0; i < 64; i++) image[i] = v.image[8*i+:8];
        config_write(TableCancelImage, FullLayout, image_words(image, LongImageLength, FullCancelTemplate));
        settle_both_banks(1);
      end
      fill_book('{session}, account_pool, 60);
      fill_book('{56, 58}, account_pool, 20);
      settle_book();
      exchange_settle();
      start_load(session, -1);
      quiet_pass(KILL_SESSION, session, 0, label, planned, first_seen, stats);
      void'(check_spacing(first_seen, planned.size(), 0, label, 1'b1));
      repeat (300) @(posedge vif.clk);
      stop_load();
      if (monitor.seen.size() > first_seen) begin
        first_out = monitor.seen[first_seen].first();
        last_out = monitor.seen[monitor.seen.size()-1].last();
        foreach (sb.departed[i])
          if (sb.departed[i].last_departure >= first_out && sb.departed[i].first_departure <= last_out)
            during++;
          else if (sb.departed[i].first_departure > last_out)
            after++;
        if (during != 0)
          ptg_log::error($sformatf("%s: %0d released messages left between the first cancel in cycle %0d and the end of the last in %0d",
                                   label, during, first_out, last_out));
        if (after == 0) ptg_log::error($sformatf("%s: no released message left after the pass", label));
        $display("%s: cancels from cycle %0d to %0d, %0d released messages between, %0d after", label,
                 first_out, last_out, during, after);
      end
      close_pass(KILL_SESSION, session);
      finish_cancel_test();
    endtask

    // layout 2: one-byte type, big-endian keys, a cancel without quantity or instrument
    function template_t upper_template(int kind);
      template_t t = '0;
      t.valid = 1'b1;
      t.kind = 3'(kind);
      t.layout = 2'(UpperLayout);
      t.type_offset = 6'd0;
      t.type_width_m1 = 2'd0;
      t.type_value = kind == ORDER_NEW ? 32'h6e : 32'h63;
      t.side_buy = 8'h31;
      t.side_sell = 8'h32;
      t.side_short = 8'h35;
      t.price_scale = 32'd10;
      t.fields[FIELD_CLORDID] = field_at(6'd1, 3'd5, 1'b1);
      t.fields[FIELD_ACCOUNT] = field_at(6'd7, 3'd1, 1'b1);
      t.fields[FIELD_SIDE] = field_at(6'd12, 3'd0, 1'b0);
      t.fields[FIELD_LENGTH] = field_at(6'd25, 3'd0, 1'b0);
      if (kind == ORDER_NEW) begin
        t.fields[FIELD_INSTRUMENT] = field_at(6'd9, 3'd2, 1'b0);
        t.fields[FIELD_QUANTITY] = field_at(6'd13, 3'd3, 1'b1);
        t.fields[FIELD_PRICE] = field_at(6'd17, 3'd7, 1'b1);
        t.fields[FIELD_LOCATE] = field_at(6'd26, 3'd0, 1'b0);
        t.min_length = 8'd32;
        t.max_length = 8'd64;
      end else begin
        t.fields[FIELD_PRICE] = field_at(6'd17, 3'd4, 1'b1);
        t.min_length = 8'd26;
        t.max_length = 8'(UpperImageLength);
      end
      return t;
    endfunction

    task setup_upper_layout();
      byte unsigned image[64];
      write_template(TableOrderTemplate, UpperNewTemplate, upper_template(ORDER_NEW));
      write_template(TableOrderTemplate, UpperCancelTemplate, upper_template(ORDER_CANCEL));
      foreach (image[i]) image[i] = 8'(rng.next());
      image[0] = 8'h63;
      config_write(TableCancelImage, UpperLayout, image_words(image, UpperImageLength, UpperCancelTemplate));
      for (int s = 60; s < 64; s++) write_session(s, 1'b1, UpperLayout);
      settle_both_banks(7);
    endtask

    // passes over sessions of layouts 2 and 3
    task test_cancel_upper_layouts();
      int sessions[$] = '{60, 61, 62, 56, 57, 0, 1};
      int shared_account;
      configure_cancel();
      setup_upper_layout();
      shared_account = account_pool[6];
      foreach (sessions[i]) fill_book('{sessions[i]}, account_pool, 20);
      fill_book('{60, 63, 57, 59}, '{shared_account}, 24);
      settle_book();
      exchange_settle();
      upper_pass(KILL_SESSION, 60, "session 60 pass, layout 2");
      upper_pass(KILL_SESSION, 57, "session 57 pass, layout 3");
      upper_pass(KILL_ACCOUNT, shared_account, "account pass over layouts 2 and 3");
      upper_pass(KILL_GLOBAL, 0, "global pass over layouts 0 to 3");
      $display("layout 2 has no report templates, so its orders stay live after their cancels");
      finish_cancel_test();
    endtask

    task upper_pass(input int scope, input int id, input string label);
      ptg_cancel planned[$];
      int first_seen;
      int parsed_before = exchange.parsed[ORDER_CANCEL];
      int unparsed_before = exchange.unparsed;
      int per_layout[4] = '{0, 0, 0, 0};
      interval_stats_t stats;
      longint done;
      quiet_pass(scope, id, MAX_MSG_BEATS - 1, label, planned, first_seen, stats);
      check_pass_registers(1'b1);
      if (exchange.parsed[ORDER_CANCEL] - parsed_before != planned.size() ||
          exchange.unparsed != unparsed_before)
        ptg_log::error($sformatf("%s: exchange parsed %0d cancels (%0d unparsed) of %0d generated", label,
                                 exchange.parsed[ORDER_CANCEL] - parsed_before,
                                 exchange.unparsed - unparsed_before, planned.size()));
      foreach (planned[i]) per_layout[planned[i].layout]++;
      $display("%s: cancels per layout %0d, %0d, %0d, %0d", label, per_layout[0], per_layout[1],
               per_layout[2], per_layout[3]);
      exchange_settle();
      kill_write(scope, id, 1'b0, done);
      settle_book();
    endtask

    static function string scope_text(int scope, int id);
      string name = "account";
      if (scope == KILL_GLOBAL) return "global";
      if (scope == KILL_SESSION) name = "session";
      return $sformatf("%s %0d", name, id);
    endfunction

    // rounds of book churn and one or two kills with MASS_CANCEL under random load and backpressure
    task test_cancel_random(input int rounds);
      int all_accounts[$];
      configure_cancel();
      add_accounts(16);
      all_accounts = account_pool;
      foreach (extra_accounts[i]) all_accounts.push_back(extra_accounts[i]);
      exchange.min_delay = 10;
      for (int round = 0; round < rounds; round++) begin
        int scope;
        int id;
        int second_scope = -1;
        int second_id = 0;
        int slot;
        int count;
        int pick;
        bit with_load = rng.chance(50);
        bit clear_pass = rng.chance(10);
        bit ready = 1'b1;
        ptg_cancel planned[$];
        int first_seen;
        int first_count;
        longint accept;
        longint second_accept = -1;
        longint done;
        string label;

        // book churn with the exchange filling and cancelling
        exchange.unsolicited_interval = 40;
        count = rng.range(60, 160);
        for (int i = 0; i < count; i++)
          send(book_order(rng.below(NUM_SESSIONS), all_accounts[rng.below(all_accounts.size())],
                          instrument_pool[rng.below(4)]), 8);
        settle_book();
        repeat (rng.range(100, 600)) @(posedge vif.clk);
        exchange.unsolicited_interval = 0;
        exchange_settle();
        settle_book();

        // scopes with live orders, now and then one without
        slot = live_slot();
        pick = rng.below(100);
        scope = pick < 15 ? KILL_GLOBAL : pick < 60 ? KILL_SESSION : KILL_ACCOUNT;
        id = 0;
        if (scope == KILL_SESSION) id = slot >= 0 && rng.chance(95) ? model.book.store[slot].session : rng.below(NUM_SESSIONS);
        if (scope == KILL_ACCOUNT)
          id = slot >= 0 && rng.chance(95) ? model.book.store[slot].account : all_accounts[rng.below(all_accounts.size())];
        // a clearing write leaves the pass to other kills, which must not change during it
        if (scope != KILL_GLOBAL && !clear_pass && rng.chance(40)) begin
          int other = live_slot();
          second_scope = scope == KILL_SESSION ? KILL_ACCOUNT : KILL_SESSION;
          if (other >= 0)
            second_id = second_scope == KILL_SESSION ? model.book.store[other].session : model.book.store[other].account;
        end
        // The session is written first. Its rank is the better one, so the order of the two passes
        // does not depend on how close together the two requests are released.
        if (scope == KILL_ACCOUNT && second_scope == KILL_SESSION) begin
          second_scope = KILL_ACCOUNT;
          scope = KILL_SESSION;
          pick = id;
          id = second_id;
          second_id = pick;
        end
        label = $sformatf("round %0d: %s", round, scope_text(scope, id));
        if (second_scope >= 0) label = {label, ", then ", scope_text(second_scope, second_id)};
        if (with_load) label = {label, ", load"};
        if (clear_pass) label = {label, ", the first write clears"};

        if (rng.chance(40)) begin
          egress.ready_percent = rng.range(60, 95);
          ready = 1'b0;
        end
        if (rng.chance(40)) begin
          audits.ready_percent = rng.range(70, 95);
          ready = 1'b0;
        end
        if (with_load)
          start_load(scope == KILL_SESSION ? id : second_scope == KILL_SESSION ? second_id : -1,
                     scope == KILL_ACCOUNT ? id : second_scope == KILL_ACCOUNT ? second_id : -1);

        first_seen = monitor.seen.size();
        exchange.holding = 1'b1;
        mass_kill(scope, id, !clear_pass, accept);
        if (second_scope >= 0) mass_kill(second_scope, second_id, 1'b1, second_accept);
        wait_book(second_scope >= 0 ? second_accept : accept);
        cancel_model.plan_pass(scope, id, vif.cycle, 1'b0, planned);
        first_count = planned.size();
        if (second_scope >= 0) cancel_model.plan_pass(second_scope, second_id, vif.cycle, 1'b0, planned);
        wait_passes(accept, PassLimitBase + CancelSpacing * 8 * planned.size(), done);
        compare_pass(planned, first_seen, accept, label);
        if (second_scope >= 0) check_once_per_pass(first_seen, first_seen + first_count, id, second_id, label);
        else check_once(first_seen, label);
        check_pass_start(accept, first_seen, label);
        if (ready && !with_load && scope != KILL_GLOBAL && second_scope < 0)
          print_spacing(check_spacing(first_seen, planned.size(), 0, label), label);
        if (with_load) stop_load();
        egress.ready_percent = 100;
        audits.ready_percent = 100;
        $display("%s: %0d cancels", label, planned.size());
        check_pass_registers(1'b1);
        exchange_settle();
        kill_write(scope, id, 1'b0, done);
        if (second_scope >= 0) kill_write(second_scope, second_id, 1'b0, done);
        settle_book();
      end
      finish_cancel_test();
    endtask

    virtual task run_state(input string name, output bit found);
      found = 1'b1;
      case (name)
        "cancel_window": test_cancel_window();
        "cancel_rate": test_cancel_rate();
        "cancel_cursor": test_cancel_cursor();
        "cancel_layouts": test_cancel_layouts();
        "cancel_list_parity": test_cancel_list_parity();
        "cancel_requests": test_cancel_requests();
        "cancel_egress": test_cancel_egress();
        "cancel_features_off": test_cancel_features_off();
        "cancel_store_parity": test_cancel_walker_parity(1'b0);
        "cancel_marks_parity": test_cancel_walker_parity(1'b1);
        "cancel_kill_stream": test_cancel_kill_stream();
        "cancel_release_race": test_cancel_release_race();
        "cancel_build_parity": test_cancel_build_parity();
        "cancel_commit": test_cancel_commit();
        "cancel_long_image": test_cancel_long_image();
        "cancel_upper_layouts": test_cancel_upper_layouts();
        "cancel_random": test_cancel_random(6);
        "cancel_report_store_parity": test_cancel_report_store_parity();
        "cancel_head_parity": test_cancel_head_parity();
        "cancel_long_stall": test_cancel_long_stall();
        "cancel_audit_stall": test_cancel_audit_stall();
        "cancel_latency_recovery": test_cancel_latency_recovery();
        default: super.run_state(name, found);
      endcase
    endtask
  endclass

  function automatic ptg_state_tests create_tests(virtual ptg_tb_if vif, ptg_model model,
                                                  ptg_scoreboard sb, bit [63:0] seed,
                                                  ptg_cancel_monitor monitor);
    ptg_cancel_tests tests = new(vif, model, sb, seed, monitor);
    return tests;
  endfunction

  function automatic bit owns(string name);
    return name.len() > 7 && name.substr(0, 6) == "cancel_";
  endfunction

endpackage
