package ptg_mix_test_pkg;
  import ptg_pkg::*;
  import ptg_model_pkg::*;
  import ptg_book_model_pkg::*;
  import ptg_tb_pkg::*;
  import ptg_exchange_pkg::*;
  import ptg_test_pkg::*;
  import ptg_state_test_pkg::*;

  localparam int AccountConfigWords = 12;
  localparam int HoldPollLimit = 600;
  localparam bit [63:0] NotionalTop = 64'hffff_ffff_ffff_ffff;
  localparam bit [47:0] QuantityTop = 48'hffff_ffff_ffff;

  typedef struct {
    int scope;
    int id;
  } kill_scope_t;

  // host and order mix
  typedef struct {
    int messages;
    int kill_weight;
    int commit_weight;
    int exposure_weight;
    int edge_percent;
    int fill_percent;
    int host_gap_low;
    int host_gap_high;
  } mix_plan_t;

  // edge cases reached, counted at each commit
  class ptg_edge_tally extends ptg_state_listener;
    ptg_exchange exchange;
    ptg_model model;
    int edge_instruments[$];
    int saturated_released;
    int top_quantity_released;
    int boundary_released;
    int beyond_rejected;
    int wrap_rejected;
    int top_fills;
    int zero_fills;

    function new(ptg_exchange exchange, ptg_model model);
      this.exchange = exchange;
      this.model = model;
    endfunction

    virtual function void egress_message(int session, byte_queue_t bytes, longint cycle);
      exchange.egress_message(session, bytes, cycle);
    endfunction

    function void collar_case(ptg_verdict v, int instrument);
      reference_price_t quote = decode_reference(
          model.tables.message_entry(TableReferencePrice, instrument, v.c0).image);
      instrument_config_t config_entry = decode_instrument(
          model.tables.message_entry(TableInstrumentConfig, instrument, v.c0).image);
      logic signed [127:0] price = signed'({{64{v.price_ticks[63]}}, v.price_ticks});
      logic signed [127:0] center = signed'({{64{quote.price[63]}}, quote.price});
      bit [127:0] bound = 128'(config_entry.collar_bps) * magnitude(center);
      bit [127:0] distance = magnitude(price - center);
      if (!quote.valid) return;
      if (v.reason == REASON_NONE && distance * 128'd10000 == bound) boundary_released++;
      if (v.reason == REASON_COLLAR && distance == bound / 128'd10000 + 128'd1) beyond_rejected++;
    endfunction

    // a rejected order leaves the exposure as it was, so the sum it was refused on can be rebuilt
    function void exposure_case(ptg_verdict v, int account, bit [63:0] quantity);
      book_exposure_t e = model.book.exposure[account];
      int group = side_group(v.side);
      if (128'(e.quantity[group]) + 128'(quantity) > 128'(QuantityTop) ||
          128'(e.notional[group]) + 128'(notional_of(quantity, v.price_ticks)) > 128'(NotionalTop))
        wrap_rejected++;
    endfunction

    virtual function void order_committed(ptg_verdict v);
      bit [63:0] quantity;
      int instrument;
      exchange.order_committed(v);
      if (!v.matched || v.framing || v.kind != ORDER_NEW || v.reason inside {[REASON_FRAMING:REASON_FIELD]})
        return;
      quantity = v.value[FIELD_QUANTITY];
      instrument = int'(v.value[FIELD_INSTRUMENT]);
      if (v.reason == REASON_NONE) begin
        if (128'(quantity) * magnitude(signed'({{64{v.price_ticks[63]}}, v.price_ticks})) > 128'(Max63))
          saturated_released++;
        if (quantity == QuantityMax) top_quantity_released++;
      end
      foreach (edge_instruments[i]) if (edge_instruments[i] == instrument) collar_case(v, instrument);
      if (v.reason == REASON_EXPOSURE) exposure_case(v, int'(v.value[FIELD_ACCOUNT]), quantity);
    endfunction

    virtual function void report_committed(ptg_verdict v);
      exchange.report_committed(v);
      if (!v.matched || v.kind != REPORT_FILL || !v.present[FIELD_QUANTITY]) return;
      if (v.value[FIELD_QUANTITY] == 0 && !v.report_valid) zero_fills++;
      if (v.value[FIELD_QUANTITY] == QuantityMax && v.report_valid && !v.unknown) top_fills++;
    endfunction
  endclass

  class ptg_mix_tests extends ptg_state_tests;
    int edge_instruments[$];
    int edge_accounts[$];
    int last_account;
    int zero_account;
    int tight_account;
    int host_account;
    int rewritten_accounts[$];
    kill_scope_t active_kills[$];
    bit exposure_written[int];
    bit host_busy;
    ptg_edge_tally tally;

    // run statistics
    int kill_writes;
    int kill_clears;
    int idle_kill_writes;
    int commits_done;
    int held_writes;
    int report_held_writes;
    int exposure_writes;
    int edge_orders;
    int injected_fills;

    function new(virtual ptg_tb_if vif, ptg_model model, ptg_scoreboard sb, bit [63:0] seed);
      super.new(vif, model, sb, seed);
    endfunction

    static function bit owns(string name);
      return name == "state_churn" || name == "state_edges";
    endfunction

    function int unused_id(int start, int used[$]);
      int id = start;
      while (in_list(id, used)) id++;
      return id;
    endfunction

    function bit [31:0] limit_words(int index, bit [63:0] max_notional, bit [31:0] quantity_buy,
                                    bit [31:0] quantity_sell, bit [63:0] notional_buy,
                                    bit [63:0] notional_sell);
      return account_words_of(1'b1, max_notional, quantity_buy, quantity_sell, notional_buy,
                              notional_sell, index);
    endfunction

    task write_account_limits(input int account, input bit [63:0] max_notional,
                              input bit [31:0] quantity_buy, input bit [31:0] quantity_sell,
                              input bit [63:0] notional_buy, input bit [63:0] notional_sell);
      bit [31:0] words[$];
      for (int w = 0; w < AccountConfigWords; w++)
        words.push_back(limit_words(w, max_notional, quantity_buy, quantity_sell, notional_buy,
                                    notional_sell));
      config_write(TableAccountConfig, account, words);
    endtask

    // the price stream is kept off these instruments, so that their collar boundaries stay
    // where the test put them
    task setup_edges();
      int used[$] = instrument_pool;
      int accounts_used[$] = account_pool;
      int entries = 0;
      edge_instruments.delete();
      edge_accounts.delete();
      for (int sign = 0; sign < 2; sign++) begin
        int instrument = unused_id(2, used);
        bit [63:0] spread = 64'h2000_0000_0000_0000 | (rng.next() & 64'h1fff_ffff_ffff_ffff);
        used.push_back(instrument);
        write_instrument(instrument, 1'b1, 1'b0, rng.range(5000, 9999), 32'hffff_ffff);
        write_reference(instrument, 1'b1, sign == 0 ? spread : -spread);
        edge_instruments.push_back(instrument);
        entries++;
      end
      begin
        int instrument = num_instruments - 1;
        write_instrument(instrument, 1'b1, 1'b0, 0, 32'hffff_ffff);
        write_reference(instrument, 1'b1, 64'(rng.range(1, 1000)));
        edge_instruments.push_back(instrument);
        entries++;
      end
      begin
        int instrument = unused_id(2, used);
        write_instrument(instrument, 1'b1, 1'b0, 10000, 32'h1);
        write_reference(instrument, 1'b1, 64'(rng.range(1000, 100000)));
        edge_instruments.push_back(instrument);
        entries++;
      end
      collar_instruments = edge_instruments;

      // top limits, a closed sell side, MAX_NOTIONAL one below saturation
      last_account = num_accounts - 1;
      zero_account = unused_id(1, accounts_used);
      accounts_used.push_back(zero_account);
      tight_account = unused_id(1, accounts_used);
      accounts_used.push_back(tight_account);
      host_account = unused_id(1, accounts_used);
      write_account_limits(last_account, NotionalTop, 32'hffff_ffff, 32'hffff_ffff, NotionalTop,
                           NotionalTop);
      write_account_limits(zero_account, Max63, 32'hffff_ffff, 32'h0, NotionalTop, 64'h0);
      write_account_limits(tight_account, Max63 - 1, 32'hffff_ffff, 32'hffff_ffff, NotionalTop,
                           NotionalTop);
      write_account_limits(host_account, NotionalTop, 32'hffff_ffff, 32'hffff_ffff, NotionalTop,
                           NotionalTop);
      edge_accounts = '{last_account, zero_account, tight_account, host_account};
      entries += 4;

      // the host rewrites the limits and exposure of these alone, the last account and the
      // closed sell side keep their setup
      rewritten_accounts = '{tight_account, host_account};
      for (int i = 0; i < account_pool.size() - 1; i++) rewritten_accounts.push_back(account_pool[i]);
      settle_both_banks(entries);
    endtask

    // edge values
    function bit [63:0] edge_quantity();
      case (rng.below(8))
        0: return 64'd1;
        1: return 64'd2;
        2: return 64'd4;
        3: return 64'h8000_0000;
        4: return 64'hffff_fffe;
        5: return 64'hffff_ffff;
        default: return 64'(rng.range(1, 3000));
      endcase
    endfunction

    // on the collar boundary and one tick either side
    function bit [63:0] edge_ticks(int instrument);
      version_t entry = model.tables.host_entry(TableInstrumentConfig, instrument, LongintMax, 1'b1);
      bit [63:0] ticks = traffic.reference_ticks(instrument);
      logic signed [127:0] center = signed'({{64{ticks[63]}}, ticks});
      bit [127:0] margin = magnitude(center) * 128'(entry.image[31:16]) / 128'd10000;
      logic signed [127:0] price;
      case (rng.below(7))
        0: price = center + signed'(margin);
        1: price = center - signed'(margin);
        2: price = center + signed'(margin) + 1;
        3: price = center - signed'(margin) - 1;
        4: price = center + signed'(margin / 2);
        default: price = center;
      endcase
      return price[63:0];
    endfunction

    function ptg_stimulus edge_order(int session);
      int instrument = edge_instruments[rng.below(edge_instruments.size())];
      int account = rng.chance(80) ? edge_accounts[rng.below(edge_accounts.size())] :
          account_pool[rng.below(account_pool.size())];
      int side = rng.chance(60) ? SideBuy : rng.chance(50) ? SideSell : SideShort;
      bit [63:0] quantity = edge_quantity();
      ptg_stimulus s;
      // the buy side of this account is otherwise empty, so the largest quantity can fill its limit
      if (account == zero_account && side == SideBuy && rng.chance(50)) quantity = QuantityMax;
      s = make_order(session, ORDER_NEW, account, instrument, side, quantity, edge_ticks(instrument),
                     new_clordid(session));
      s.label = {"edge ", s.label};
      edge_orders++;
      return s;
    endfunction

    // live order clear of the race rule, on a fixed layout because the random templates of
    // layout 2 can overlap and take a report for another kind
    function int settled_slot();
      for (int i = 0; i < 16; i++) begin
        int slot = live_slot();
        book_order_t o;
        if (slot < 0) continue;
        o = model.book.store[slot];
        if (o.pending || o.fast_ack || vif.cycle - o.inserted < 100 || vif.cycle - o.replaced < 100)
          continue;
        if (!exchange.key_quiet(o.session, o.clordid) || traffic.session_layout(o.session) == 2)
          continue;
        return slot;
      end
      return -1;
    endfunction

    // fills of edge quantities
    task inject_fill();
      int slot = settled_slot();
      book_order_t o;
      bit [63:0] quantity;
      order_key_t key;
      ptg_stimulus report;
      if (slot < 0) return;
      o = model.book.store[slot];
      case (rng.below(4))
        0: quantity = 64'h0;
        1: quantity = 64'hffff_ffff;
        2: quantity = 64'(o.open_quantity);
        default: quantity = o.open_quantity > 1 ? 64'(o.open_quantity) - 1 : 64'd1;
      endcase
      // counted as outside, so that the traffic leaves the key alone until the fill commits
      key = order_key(o.session, o.clordid);
      if (!exchange.reports_outside.exists(key)) exchange.reports_outside[key] = 0;
      exchange.reports_outside[key]++;
      report = report_for(o.session, REPORT_FILL, o.clordid, quantity);
      if (quantity == 0) report.expect_reason = REASON_FIELD;
      send_report(report);
      injected_fills++;
    endtask

    // kill set or clear
    task kill_step();
      longint accept;
      int choice = rng.below(100);
      bit global_set = 1'b0;
      foreach (active_kills[i]) if (active_kills[i].scope == KILL_GLOBAL) global_set = 1'b1;
      if (active_kills.size() > 0 && (rng.chance(45) || (global_set && rng.chance(80)))) begin
        int pick = rng.below(active_kills.size());
        if (global_set)
          foreach (active_kills[i]) if (active_kills[i].scope == KILL_GLOBAL) pick = i;
        kill_write(active_kills[pick].scope, active_kills[pick].id, 1'b0, accept);
        active_kills.delete(pick);
        kill_clears++;
      end else if (choice < 92) begin
        kill_scope_t k;
        k.scope = choice < 8 ? KILL_GLOBAL : choice < 50 ? KILL_SESSION : KILL_ACCOUNT;
        k.id = k.scope == KILL_GLOBAL ? 0 : k.scope == KILL_SESSION ? rng.below(NUM_SESSIONS) :
            rng.chance(30) ? edge_accounts[rng.below(edge_accounts.size())] :
            account_pool[rng.below(account_pool.size())];
        kill_write(k.scope, k.id, 1'b1, accept);
        active_kills.push_back(k);
        kill_writes++;
      end else begin
        // writes without effect
        bit [1:0] response;
        case (rng.below(3))
          0: write(RegKillControl, {16'(rng.below(NUM_SESSIONS)), 13'b0, 2'd3, 1'b1}, response, accept);
          1: kill_write(KILL_SESSION, NUM_SESSIONS + rng.below(8), 1'b1, accept);
          default: kill_write(KILL_ACCOUNT, num_accounts + rng.below(8), 1'b1, accept);
        endcase
        idle_kill_writes++;
      end

      // kill registers
      if (rng.chance(50)) begin
        bit [31:0] data;
        reg_write(RegAccountKillIndex, 32'(active_kills.size() > 0 && active_kills[0].scope == KILL_ACCOUNT ?
                                           active_kills[0].id : last_account));
        reg_read(RegKillStatus, data);
        reg_read(RegSessionKillLow, data);
        reg_read(RegSessionKillHigh, data);
        reg_read(RegAccountKillState, data);
      end
    endtask

    task clear_kills();
      longint accept;
      foreach (active_kills[i]) kill_write(active_kills[i].scope, active_kills[i].id, 1'b0, accept);
      active_kills.delete();
    endtask

    // config change and commit
    task commit_step();
      config_write_t entries[$];
      int first = config_log.size();
      int account = rng.chance(60) ? rewritten_accounts[rng.below(2)] :
          rewritten_accounts[rng.below(rewritten_accounts.size())];
      bit [63:0] limits[4];
      bit [63:0] max_notional;
      bit [1:0] response;
      longint commit_accept;
      longint accept;
      bit [31:0] status;
      bit report_held = 1'b0;
      foreach (limits[i])
        case (rng.below(5))
          0: limits[i] = 64'h0;
          1: limits[i] = 64'd1;
          2: limits[i] = NotionalTop;
          3: limits[i] = Max63;
          default: limits[i] = 64'(rng.range(1000, 60000)) * 64'(rng.range(1, 200000));
        endcase
      max_notional = rng.chance(50) ? NotionalTop : rng.chance(50) ? Max63 : Max63 - 1;
      write_account_limits(account, max_notional, limits[0] > 64'hffff_ffff ? 32'hffff_ffff : 32'(limits[0]),
                           limits[1] > 64'hffff_ffff ? 32'hffff_ffff : 32'(limits[1]), limits[2], limits[3]);
      if (rng.chance(40)) begin
        int instrument = instrument_pool[rng.below(instrument_pool.size())];
        while (in_list(instrument, edge_instruments)) instrument = instrument_pool[rng.below(instrument_pool.size())];
        write_instrument(instrument, rng.chance(90), rng.chance(5), rng.range(50, 3000),
                         rng.chance(30) ? 32'hffff_ffff : 32'(rng.range(2000, 300000)));
      end
      for (int i = first; i < config_log.size(); i++) entries.push_back(config_log[i]);

      // load the staging window of the first copy before the COMMIT, so that its table write
      // lands inside the shadow hold
      for (int w = 0; w < ptg_tables::words(entries[0].table_id); w++)
        reg_write(RegData0 + 12'(4 * w), w < entries[0].words.size() ? entries[0].words[w] : 32'h0);
      reg_write(RegTableIndex, 32'(entries[0].index));
      commit(commit_accept);
      commits_done++;
      write(RegTableControl, {19'b0, 5'(entries[0].table_id), 8'h01}, response, accept);
      if (response != RespOkay)
        ptg_log::error($sformatf("banked write of table %0d after a COMMIT answered %0d",
                                 entries[0].table_id, response));
      reg_read(RegStatus, status);
      if (status[StatusShadowHold] && status[StatusTableBusy]) held_writes++;
      while ((status[StatusTableBusy] || status[StatusShadowHold]) && vif.cycle - accept < HoldPollLimit) begin
        if (status[StatusTableBusy] && vif.cycle > commit_accept + BankSwitchDelay + ShadowHoldCycles)
          report_held = 1'b1;
        reg_read(RegStatus, status);
      end
      if (status[StatusTableBusy] || status[StatusShadowHold])
        ptg_log::error($sformatf("STATUS 0x%08h still busy %0d cycles after a banked write in the hold",
                                 status, vif.cycle - accept));
      if (report_held) report_held_writes++;
      for (int i = 1; i < entries.size(); i++)
        table_write(entries[i].table_id, entries[i].index, entries[i].words);
    endtask

    // host exposure write
    function bit [63:0] exposure_value(bit [63:0] current, bit [63:0] top);
      case (rng.below(7))
        0, 6: return 64'h0;
        1: return top - 64'(rng.below(4));
        2: return top - 64'(rng.range(1, 100000));
        3: return 64'hffff_ffff;
        4: return Max63;
        default: return current;
      endcase
    endfunction

    task exposure_step();
      int account = rng.chance(70) ? rewritten_accounts[rng.below(2)] :
          rewritten_accounts[rng.below(rewritten_accounts.size())];
      book_exposure_t e = model.book.exposure[account];
      bit [47:0] quantity[2];
      bit [63:0] notional[2];
      longint accept;
      for (int g = 0; g < 2; g++) begin
        quantity[g] = 48'(exposure_value(64'(e.quantity[g]), 64'(QuantityTop)));
        notional[g] = exposure_value(e.notional[g], NotionalTop);
      end
      write_state(TableAccountExposure, account,
                  '{quantity[0][31:0], 32'(quantity[0][47:32]), quantity[1][31:0], 32'(quantity[1][47:32]),
                    notional[0][31:0], notional[0][63:32], notional[1][31:0], notional[1][63:32]},
                  accept);
      exposure_written[account] = 1'b1;
      exposure_writes++;
    endtask

    task host_churn(input mix_plan_t p);
      int total = p.kill_weight + p.commit_weight + p.exposure_weight;
      host_busy = 1'b1;
      while (background) begin
        int choice;
        repeat (rng.range(p.host_gap_low, p.host_gap_high)) @(posedge vif.clk);
        if (!background) break;
        choice = rng.below(total);
        if (choice < p.kill_weight) kill_step();
        else if (choice < p.kill_weight + p.commit_weight) commit_step();
        else exposure_step();
      end
      host_busy = 1'b0;
    endtask

    // write every rewritten exposure entry back to the reservations of its live orders, so that
    // the read-back can check the sums of the book
    task restore_exposure();
      foreach (exposure_written[a]) begin
        bit [47:0] quantity[2] = '{48'h0, 48'h0};
        bit [63:0] notional[2] = '{64'h0, 64'h0};
        longint accept;
        foreach (model.book.store[slot])
          if (model.book.store[slot].live && model.book.store[slot].account == a) begin
            bit [63:0] q;
            bit [63:0] n;
            int g = side_group(model.book.store[slot].side);
            model.book.reservation(slot, q, n);
            quantity[g] += 48'(q);
            notional[g] += n;
          end
        write_state(TableAccountExposure, a,
                    '{quantity[0][31:0], 32'(quantity[0][47:32]), quantity[1][31:0], 32'(quantity[1][47:32]),
                      notional[0][31:0], notional[0][63:32], notional[1][31:0], notional[1][63:32]},
                    accept);
      end
    endtask

    function void require(bit reached, string what);
      if (!reached) ptg_log::error($sformatf("the run never reached %s", what));
    endfunction

    // mixed traffic
    task test_mix(input mix_plan_t p);
      configure(1'b0, 1'b1);
      setup_edges();
      traffic.cancel_percent = 0;
      traffic.replace_percent = 0;
      egress.ready_percent = 70;
      notices.ready_percent = 70;
      audits.ready_percent = 70;
      exchange.max_delay = 150;
      exchange.unsolicited_interval = 30;
      tally = new(exchange, model);
      tally.edge_instruments = edge_instruments;
      sb.listener = tally;
      reg_write(RegIrqMask, 32'h2);
      start_prices();
      start_exchange(1'b1);
      fork
        host_churn(p);
      join_none
      $display("traffic from cycle %0d", vif.cycle);

      for (int i = 0; i < p.messages; i++) begin
        int session = rng.below(NUM_SESSIONS);
        int choice = rng.below(100);
        int slot = live_slot();
        ptg_stimulus s = null;
        int account = account_pool[rng.below(account_pool.size())];
        int instrument = instrument_pool[rng.below(instrument_pool.size())];

        // leave pending replaces and ended orders for the read-back
        if (i == p.messages - p.messages / 8) exchange.forget(30);

        if (rng.chance(p.fill_percent)) inject_fill();
        if (choice < p.edge_percent) begin
          s = edge_order(session);
        end else if (choice < p.edge_percent + 30 || slot < 0) begin
          int side = rng.chance(70) ? SideBuy : rng.chance(70) ? SideSell : SideShort;
          s = make_order(session, ORDER_NEW, account, instrument, side, 64'(rng.range(1, 3000)),
                         order_ticks(session, instrument), new_clordid(session));
        end else if (choice < p.edge_percent + 45) begin
          book_order_t o = model.book.store[slot];
          s = make_order(o.session, ORDER_CANCEL, o.account, o.instrument, o.side,
                         64'(o.open_quantity), o.price, o.clordid);
        end else if (choice < p.edge_percent + 65) begin
          book_order_t o = model.book.store[slot];
          bit [63:0] quantity = rng.chance(20) ? edge_quantity() : 64'(rng.range(1, 3000));
          if (!exchange.key_quiet(o.session, o.clordid)) continue;
          s = make_order(o.session, ORDER_REPLACE, o.account, o.instrument, o.side, quantity,
                         in_list(o.instrument, edge_instruments) ? edge_ticks(o.instrument) :
                         order_ticks(o.session, o.instrument), o.clordid);
          exchange.note_order(s, o.session, o.clordid);
        end else if (choice < p.edge_percent + 70) begin
          book_order_t o = model.book.store[slot];
          if (!exchange.key_quiet(o.session, o.clordid)) continue;
          s = make_order(o.session, ORDER_NEW, o.account, o.instrument, o.side, 64'(rng.range(1, 300)),
                         o.price, o.clordid);
          exchange.note_order(s, o.session, o.clordid);
        end else begin
          s = traffic.order(session);
        end
        s.idle_before = rng.chance(60) ? 0 : rng.range(1, 12);
        send(s);
      end

      background = 1'b0;
      while (host_busy) @(posedge vif.clk);
      stop_exchange(30);
      drain();
      clear_kills();
      restore_exposure();
      settle();
      $display("%s", exchange.summary());
      $display("kill writes %0d set, %0d cleared, %0d without effect; %0d commits, %0d banked writes met the hold, %0d of them past its order part; %0d exposure writes; %0d edge orders; %0d injected fills",
               kill_writes, kill_clears, idle_kill_writes, commits_done, held_writes, report_held_writes,
               exposure_writes, edge_orders, injected_fills);
      $display("released with a saturated notional %0d, with quantity 2^32 - 1 %0d, on the collar boundary %0d; COLLAR one tick beyond %0d; EXPOSURE on a sum past the field %0d; fills of 2^32 - 1 applied %0d, of 0 refused %0d",
               tally.saturated_released, tally.top_quantity_released, tally.boundary_released,
               tally.beyond_rejected, tally.wrap_rejected, tally.top_fills, tally.zero_fills);
      check_exchange_run();
      reg_check(RegIrqStatus, {29'b0, model.irq_status}, "IRQ_STATUS");
      if (vif.irq !== |(model.irq_status & model.irq_mask))
        ptg_log::error($sformatf("irq %b with IRQ_STATUS %b and IRQ_MASK %b", vif.irq,
                                 model.irq_status, model.irq_mask));
      check_counters();
      readback_all(1'b1);
    endtask

    virtual task run_state(input string name, output bit found);
      found = 1'b1;
      case (name)
        "state_churn": begin
          test_mix('{messages: 1500, kill_weight: 50, commit_weight: 30, exposure_weight: 20,
                     edge_percent: 8, fill_percent: 10, host_gap_low: 20, host_gap_high: 200});
          require(kill_writes >= 5 && kill_clears >= 5, "five kills set and cleared");
          require(report_held_writes > 0, "a banked write held past the order part of the hold");
          require(held_writes > 0, "a banked write during the shadow hold");
          require(model.verdict_count[REASON_KILLED] > 0, "a KILLED reject");
        end
        "state_edges": begin
          test_mix('{messages: 1500, kill_weight: 0, commit_weight: 30, exposure_weight: 70,
                     edge_percent: 40, fill_percent: 15, host_gap_low: 150, host_gap_high: 700});
          require(model.verdict_count[REASON_EXPOSURE] > 0, "an EXPOSURE reject");
          require(model.verdict_count[REASON_MAX_NOTIONAL] > 0, "a MAX_NOTIONAL reject");
          require(model.verdict_count[REASON_COLLAR] > 0, "a COLLAR reject");
          require(model.verdict_count[REASON_MAX_QUANTITY] > 0, "a MAX_QUANTITY reject");
          require(tally.saturated_released > 0, "a release with a saturated notional");
          require(tally.top_quantity_released > 0, "a release of quantity 2^32 - 1");
          require(tally.boundary_released > 0, "a release on the collar boundary");
          require(tally.beyond_rejected > 0, "a COLLAR reject one tick beyond the boundary");
          require(tally.wrap_rejected > 0, "an EXPOSURE reject on a sum past the field width");
        end
        default: super.run_state(name, found);
      endcase
    endtask
  endclass

endpackage
