package ptg_state_test_pkg;
  import ptg_pkg::*;
  import ptg_model_pkg::*;
  import ptg_book_model_pkg::*;
  import ptg_tb_pkg::*;
  import ptg_exchange_pkg::*;
  import ptg_test_pkg::*;

  localparam int ExposureWords = 8;
  localparam int PositionWords = 6;
  localparam int OrderWords = 14;
  localparam int IndexWords = 3;
  localparam int LinkWords = 4;

  localparam int TableFreeList = 14;

  // last cycle of a report's prefetch, counted from its r_sched
  localparam int ReportPrefetchLast = 16;

  typedef bit [31:0] words_t[STAGING_WORDS];

  // a free-list slot whose RAM words the bound fault checker inverts the parity of
  int free_fault_slot = -1;
  int free_fault_width;
  int free_fault_depth;
  int free_fault_words;

  // entries read back from the gate after a run
  typedef struct {
    bit        live;
    bit        ended;
    bit        pending;
    int        side;
    int        session;
    int        account;
    int        instrument;
    bit [63:0] open_quantity;
    bit [63:0] open_notional;
    bit [63:0] pending_quantity;
    bit [63:0] pending_notional;
  } read_order_t;

  // a report that ends an order, a new order on the same key and a report racing both, with
  // the cycles the commit rules give them
  typedef struct {
    longint end_sched;
    longint race_sched;
    longint end_commit;
    longint insert;
    longint race_commit;
  } reinsert_plan_t;

  class ptg_state_tests extends ptg_tests;
    int slot_span;
    int readback_mismatches;
    int entries_read;
    words_t data_scratch;

    function new(virtual ptg_tb_if vif, ptg_model model, ptg_scoreboard sb, bit [63:0] seed);
      super.new(vif, model, sb, seed);
    endfunction

    // orders with every field chosen by the test
    function template_t order_template(int session, int kind);
      return traffic.template_at(TableOrderTemplate, traffic.find_template(
          TableOrderTemplate, traffic.session_layout(session), kind));
    endfunction

    function bit [63:0] new_clordid(int session);
      template_t t = order_template(session, ORDER_NEW);
      int width = int'(t.fields[FIELD_CLORDID].width_m1) + 1;
      bit [63:0] value = rng.next();
      if (width < 8) value &= (64'h1 << (8 * width)) - 1;
      return value == 0 ? 64'h1 : value;
    endfunction

    function bit [63:0] side_code(template_t t, int side);
      case (side)
        SideBuy: return 64'(t.side_buy);
        SideSell: return 64'(t.side_sell);
        default: return 64'(t.side_short);
      endcase
    endfunction

    function ptg_stimulus make_order(int session, int kind, int account, int instrument, int side,
                                     bit [63:0] quantity, bit [63:0] ticks, bit [63:0] clordid);
      ptg_stimulus s = new(session);
      template_t t = order_template(session, kind);
      longint scale = t.price_scale == 0 ? 1 : longint'(t.price_scale);
      bit [63:0] value[8];
      int length;
      value[FIELD_ACCOUNT] = 64'(account);
      value[FIELD_INSTRUMENT] = 64'(instrument);
      value[FIELD_CLORDID] = clordid;
      value[FIELD_SIDE] = side_code(t, side);
      value[FIELD_QUANTITY] = quantity;
      value[FIELD_PRICE] = 64'(signed'(ticks) / scale);
      value[FIELD_LOCATE] = 64'h1;
      length = int'(t.min_length);
      if (length < ptg_builder::fields_end(t)) length = ptg_builder::fields_end(t);
      value[FIELD_LENGTH] = 64'(length);
      s.bytes = ptg_builder::build(t, length, value, rng);
      s.filler = rng.next();
      s.label = $sformatf("kind %0d session %0d clordid %016h account %0d instrument %0d side %0d quantity %0d",
                          kind, session, clordid, account, instrument, side, quantity);
      return s;
    endfunction

    // ticks that the order's template carries exactly
    function bit [63:0] order_ticks(int session, int instrument);
      template_t t = order_template(session, ORDER_NEW);
      longint scale = t.price_scale == 0 ? 1 : longint'(t.price_scale);
      longint ticks = signed'(traffic.reference_ticks(instrument));
      return 64'(ticks / scale * scale);
    endfunction

    function ptg_stimulus report_for(int session, int kind, bit [63:0] clordid,
                                     bit [63:0] quantity = 1);
      ptg_stimulus s = clean_report(session, kind, int'(report_template(session, kind).min_length),
                                    longint'(quantity));
      template_t t = report_template(session, kind);
      ptg_builder::put(s.bytes, int'(t.fields[FIELD_CLORDID].offset),
                       int'(t.fields[FIELD_CLORDID].width_m1) + 1, t.fields[FIELD_CLORDID].big_endian,
                       clordid);
      s.label = $sformatf("report kind %0d session %0d clordid %016h quantity %0d", kind, session,
                          clordid, quantity);
      return s;
    endfunction

    // account config with the open limits given, in both banks
    function bit [31:0] account_words_of(bit enable, bit [63:0] max_notional, bit [31:0] quantity_buy,
                                         bit [31:0] quantity_sell, bit [63:0] notional_buy,
                                         bit [63:0] notional_sell, int index);
      bit [31:0] words[12] = '{{31'b0, enable}, max_notional[31:0], max_notional[63:32], quantity_buy,
                               quantity_sell, notional_buy[31:0], notional_buy[63:32],
                               notional_sell[31:0], notional_sell[63:32], 32'h0, 32'h0, 32'h0};
      return words[index];
    endfunction

    task write_limits(input int account, input bit [31:0] quantity_buy, input bit [31:0] quantity_sell,
                      input bit [63:0] notional_buy, input bit [63:0] notional_sell);
      bit [31:0] words[$];
      for (int w = 0; w < 12; w++)
        words.push_back(account_words_of(1'b1, 64'hffff_ffff_ffff_ffff, quantity_buy, quantity_sell,
                                         notional_buy, notional_sell, w));
      config_write(TableAccountConfig, account, words);
    endtask

    task settle_both_banks(input int entries);
      commit_and_settle();
      for (int i = config_log.size() - entries; i < config_log.size(); i++)
        table_write(config_log[i].table_id, config_log[i].index, config_log[i].words);
    endtask

    // a live order of the model's book, or -1
    function int live_slot();
      int span = model.num_orders;
      // on a large book that a run fills only in part, draw from the slots handed out so far
      if (span > 4096) begin
        if (model.book.free_list.size() == 0) slot_span = span;
        else if (model.book.free_list[0] + 64 > slot_span) slot_span = model.book.free_list[0] + 64;
        if (slot_span > 0 && slot_span < span) span = slot_span;
      end
      for (int i = 0; i < 64; i++) begin
        int slot = rng.below(span);
        if (model.book.store[slot].live) return slot;
      end
      return -1;
    endfunction

    task start_prices();
      background = 1'b1;
      fork
        reference_traffic(40);
      join_none
    endtask

    // a table access made while SHADOW_HOLD is set waits for TABLE_BUSY alone
    bit during_hold;

    task wait_access(input longint since, input int limit);
      bit [31:0] status;
      if (!during_hold) begin
        wait_idle_status(since, limit);
        return;
      end
      do begin
        reg_read(RegStatus, status);
      end while (status[StatusTableBusy] && vif.cycle - since < TableAccessLimit + 8);
      if (status[StatusTableBusy])
        ptg_log::error($sformatf("TABLE_BUSY still set %0d cycles after cycle %0d during the hold",
                                 vif.cycle - since, since));
      if (!status[StatusShadowHold])
        ptg_log::error("SHADOW_HOLD clear where the test needs an access during the hold");
    endtask

    // host access to state tables
    task read_entry(input int table_id, input int index, input int words, output words_t data);
      bit [1:0] response;
      longint accept;
      wait_access(vif.cycle, TableAccessLimit + ShadowHoldCycles);
      if (model.table_index != 20'(index)) reg_write(RegTableIndex, 32'(index));
      write(RegTableControl, {19'b0, 5'(table_id), 8'h00}, response, accept);
      if (response != RespOkay)
        ptg_log::error($sformatf("table read %0d[%0d] answered %0d", table_id, index, response));
      wait_access(accept, TableAccessLimit);
      foreach (data[w]) data[w] = '0;
      for (int w = 0; w < words; w++) reg_read(RegData0 + 12'(4 * w), data[w]);
    endtask

    task check_entry(input int table_id, input int index, input int words, output words_t data);
      image_t care;
      bit bad;
      image_t expected = model.state_image(table_id, index, care, bad);
      string text = "";
      read_entry(table_id, index, words, data);
      entries_read++;
      for (int w = 0; w < words; w++)
        if (((data[w] ^ expected[32*w+:32]) & care[32*w+:32]) != 0)
          text = {text, $sformatf(" DATA%0d %08h/%08h mask %08h", w, data[w], expected[32*w+:32],
                                  care[32*w+:32])};
      if (text != "") begin
        readback_mismatches++;
        ptg_log::error($sformatf("table %0d entry %0d differs from the model (read/expected):%s",
                                 table_id, index, text));
      end
    endtask

    task write_state(input int table_id, input int index, input bit [31:0] words[$],
                     output longint accept);
      bit [1:0] response;
      wait_access(vif.cycle, TableAccessLimit + ShadowHoldCycles);
      foreach (words[w]) reg_write(RegData0 + 12'(4 * w), words[w]);
      if (model.table_index != 20'(index)) reg_write(RegTableIndex, 32'(index));
      write(RegTableControl, {19'b0, 5'(table_id), 8'h01}, response, accept);
      if (response != RespOkay)
        ptg_log::error($sformatf("table write %0d[%0d] answered %0d", table_id, index, response));
      wait_access(accept, TableAccessLimit);
    endtask

    // the entries of one table to read back: all of them, or with a sample size the entries a
    // run touched plus that many others drawn at random
    function void pick_entries(int total, bit touched[int], int sample, output int picks[$]);
      bit chosen[int];
      picks.delete();
      if (sample == 0) begin
        for (int i = 0; i < total; i++) picks.push_back(i);
        return;
      end
      chosen = touched;
      for (int k = 0; k < sample; k++) chosen[rng.below(total)] = 1'b1;
      foreach (chosen[i]) picks.push_back(i);
    endfunction

    // slots, index ways, pairs and accounts that the model shows were ever written
    function void touched_entries(output bit slots[int], output bit ways[int],
                                  output bit pairs[int], output bit accounts[int]);
      slots.delete();
      ways.delete();
      pairs.delete();
      accounts.delete();
      foreach (account_pool[a]) accounts[account_pool[a]] = 1'b1;
      foreach (model.book.store[slot]) begin
        book_order_t o = model.book.store[slot];
        if (o.inserted == 0 && !o.live) continue;
        slots[slot] = 1'b1;
        accounts[o.account] = 1'b1;
      end
      foreach (model.book.position_used[i]) if (model.book.position_used[i]) pairs[i] = 1'b1;
      foreach (model.book.index[i])
        if (model.book.index[i].valid || model.book.index[i].clordid != 0) ways[i] = 1'b1;
    endfunction

    // state entries against the model, then the sums the book implies, from the read data
    task readback_all(input bit with_index, input int sample = 0);
      words_t data;
      read_order_t orders_read[int];
      bit [47:0] exposure_quantity[int][2];
      bit [63:0] exposure_notional[int][2];
      bit [47:0] sum_quantity[int][2];
      bit [63:0] sum_notional[int][2];
      bit touched_slots[int];
      bit touched_ways[int];
      bit touched_pairs[int];
      bit touched_accounts[int];
      int slot_picks[$];
      int way_picks[$];
      int pair_picks[$];
      int account_picks[$];
      int pair_count;
      int live = 0;
      int linked;
      int next;
      int guard;
      longint start = vif.cycle;
      readback_mismatches = 0;
      entries_read = 0;
      if (sample > 0) touched_entries(touched_slots, touched_ways, touched_pairs, touched_accounts);
      pick_entries(num_accounts, touched_accounts, sample, account_picks);
      pick_entries(model.num_orders, touched_slots, sample, slot_picks);
      pick_entries(Ways * model.num_position_buckets, touched_pairs, sample, pair_picks);
      pick_entries(2 * Ways * model.num_book_buckets, touched_ways, sample, way_picks);

      foreach (account_picks[k]) begin
        int a = account_picks[k];
        check_entry(TableAccountExposure, a, ExposureWords, data);
        exposure_quantity[a][0] = {data[1][15:0], data[0]};
        exposure_quantity[a][1] = {data[3][15:0], data[2]};
        exposure_notional[a][0] = {data[5], data[4]};
        exposure_notional[a][1] = {data[7], data[6]};
        for (int g = 0; g < 2; g++) begin
          sum_quantity[a][g] = 0;
          sum_notional[a][g] = 0;
        end
      end

      foreach (slot_picks[k]) begin
        int slot = slot_picks[k];
        read_order_t o;
        check_entry(TableOrderStore, slot, OrderWords, data);
        o.live = data[0][0];
        o.ended = data[0][1];
        o.side = int'(data[0][3:2]);
        o.pending = data[0][4];
        o.session = int'(data[0][13:8]);
        o.account = int'(data[0][31:16]);
        o.instrument = int'(data[1][15:0]);
        o.open_quantity = 64'(data[4]);
        o.open_notional = {data[8], data[7]};
        o.pending_quantity = 64'(data[9]);
        o.pending_notional = {data[13], data[12]};
        orders_read[slot] = o;
        if (o.live && o.account < num_accounts) begin
          int group = o.side == SideBuy ? 0 : 1;
          bit [63:0] q = o.open_quantity;
          bit [63:0] n = o.open_notional;
          if (o.pending && o.pending_quantity > q) q = o.pending_quantity;
          if (o.pending && o.pending_notional > n) n = o.pending_notional;
          if (!sum_quantity.exists(o.account)) begin
            ptg_log::error($sformatf("slot %0d holds a live order of account %0d, whose exposure was not read",
                                     slot, o.account));
            for (int g = 0; g < 2; g++) begin
              sum_quantity[o.account][g] = 0;
              sum_notional[o.account][g] = 0;
            end
          end
          sum_quantity[o.account][group] += 48'(q);
          sum_notional[o.account][group] += n;
          live++;
        end
      end

      // reserved exposure equals the sum of the live orders' reservations
      foreach (exposure_quantity[a])
        for (int g = 0; g < 2; g++)
          if (sum_quantity[a][g] != exposure_quantity[a][g] || sum_notional[a][g] != exposure_notional[a][g])
            ptg_log::error($sformatf("account %0d side %0d: exposure %0d / %0d read, live orders reserve %0d / %0d",
                                     a, g, exposure_quantity[a][g], exposure_notional[a][g],
                                     sum_quantity[a][g], sum_notional[a][g]));

      // live count and open sell quantity of every pair
      pair_count = 0;
      foreach (pair_picks[k]) begin
        int i = pair_picks[k];
        int count = 0;
        bit [47:0] sell = 0;
        int account;
        int instrument;
        check_entry(TablePosition, i, PositionWords, data);
        if (!data[0][0]) continue;
        pair_count++;
        account = int'(data[0][31:16]);
        instrument = int'(data[1][15:0]);
        foreach (orders_read[s])
          if (orders_read[s].live && orders_read[s].account == account &&
              orders_read[s].instrument == instrument) begin
            count++;
            if (orders_read[s].side != SideBuy) begin
              bit [63:0] q = orders_read[s].open_quantity;
              if (orders_read[s].pending && orders_read[s].pending_quantity > q)
                q = orders_read[s].pending_quantity;
              sell += 48'(q);
            end
          end
        if (data[1][31:16] != 16'(count) || {data[5][15:0], data[4]} != sell)
          ptg_log::error($sformatf("pair %0d/%0d (entry %0d): live count %0d and open sell %0d read, live orders give %0d and %0d",
                                   account, instrument, i, data[1][31:16], {data[5][15:0], data[4]},
                                   count, sell));
      end

      if (with_index)
        foreach (way_picks[k]) check_entry(TableBookIndex, way_picks[k], IndexWords, data);

      // heads and the links of every live slot, then every list walked from its head
      begin
        bit [127:0] links[int];
        int heads[int];
        foreach (orders_read[slot])
          if (orders_read[slot].live) begin
            check_entry(TableScopeList, slot, LinkWords, data);
            links[slot] = {data[3], data[2], data[1], data[0]};
          end
        for (int h = 0; h < NUM_SESSIONS; h++) begin
          check_entry(TableScopeList, model.num_orders + h, 1, data);
          heads[h] = data[0][16] ? int'(data[0][15:0]) : -1;
        end
        foreach (account_picks[k]) begin
          int h = NUM_SESSIONS + account_picks[k];
          check_entry(TableScopeList, model.num_orders + h, 1, data);
          heads[h] = data[0][16] ? int'(data[0][15:0]) : -1;
        end
        linked = 0;
        foreach (heads[h]) begin
          int previous = -1;
          int word = h < NUM_SESSIONS ? 0 : 2;
          next = heads[h];
          guard = 0;
          while (next >= 0 && guard <= model.num_orders) begin
            bit wrong;
            bit [16:0] back;
            bit [16:0] forward;
            if (!links.exists(next)) begin
              ptg_log::error($sformatf("list %0d reaches slot %0d, which is not live", h, next));
              break;
            end
            wrong = h < NUM_SESSIONS ? orders_read[next].session != h :
                orders_read[next].account != h - NUM_SESSIONS;
            back = links[next][32*(word+1)+:17];
            if (wrong || (previous < 0 ? back[16] : back != {1'b1, 16'(previous)}))
              ptg_log::error($sformatf("list %0d: slot %0d has the wrong scope or previous link", h, next));
            linked++;
            previous = next;
            forward = links[next][32*word+:17];
            next = forward[16] ? int'(forward[15:0]) : -1;
            guard++;
          end
        end
        if (linked != 2 * live)
          ptg_log::error($sformatf("%0d live orders but %0d list places (expected two each)", live, linked));
      end
      if (sample > 0)
        $display("read back the entries the run touched and %0d random others per table: %0d accounts, %0d slots, %0d position ways, %0d index ways",
                 sample, account_picks.size(), slot_picks.size(), pair_picks.size(),
                 with_index ? way_picks.size() : 0);
      $display("read back %0d state entries in %0d cycles: %0d live orders, %0d pairs, %0d entries differ from the model",
               entries_read, vif.cycle - start, live, pair_count, readback_mismatches);
      if (live != model.book.live_orders())
        ptg_log::error($sformatf("%0d live orders read, model has %0d", live, model.book.live_orders()));
    endtask

    // kill state through KILL_CONTROL
    task kill_write(input int scope, input int id, input bit set, output longint accept,
                    input longint start = 0);
      bit [1:0] response;
      write(RegKillControl, {16'(id), 12'b0, 1'b0, 2'(scope), set}, response, accept, 4'hf, start);
      if (response != RespOkay) ptg_log::error($sformatf("KILL_CONTROL write answered %0d", response));
    endtask

    // commit statistics, the race rule and the exchange's count of every session's egress
    function void check_exchange_run();
      $display("reports committed %0d, host state writes %0d, worst wait from ready to commit %0d cycles",
               sb.reports_committed, sb.host_commits, sb.worst_service_delay);
      if (model.racy_reports != 0)
        ptg_log::error($sformatf("%0d reports committed within 32 cycles of their order's insert or replace, the first a %s",
                                 model.racy_reports, model.racy_first));
      for (int session = 0; session < NUM_SESSIONS; session++)
        if (exchange.egress_messages[session] != sb.egress_messages[session])
          ptg_log::error($sformatf("session %0d: exchange parsed %0d messages, egress counted %0d",
                                   session, exchange.egress_messages[session], sb.egress_messages[session]));
    endfunction

    task test_state_random(input int messages, input bit with_index, input int sample = 0);
      int sessions = 64;
      int plan[8] = '{40, 14, 14, 4, 3, 3, 20, 2};
      int low_accounts[$];
      configure(1'b0, 1'b1);
      traffic.cancel_percent = 0;
      traffic.replace_percent = 0;

      // two accounts with low open limits, so that EXPOSURE rejects occur
      for (int i = 0; i < 2; i++) begin
        int account = account_pool[i];
        low_accounts.push_back(account);
        write_limits(account, 32'(rng.range(3000, 9000)), 32'(rng.range(3000, 9000)),
                     64'(rng.range(1000, 5000)) * 64'(rng.range(1000, 20000)),
                     64'(rng.range(1000, 5000)) * 64'(rng.range(1000, 20000)));
      end
      settle_both_banks(2);
      egress.ready_percent = 70;
      notices.ready_percent = 70;
      audits.ready_percent = 70;
      exchange.max_delay = 400;
      start_prices();
      start_exchange(1'b0);

      for (int i = 0; i < messages; i++) begin
        int session = rng.below(sessions);
        int choice = rng.below(100);
        int slot = live_slot();
        ptg_stimulus s = null;
        int account = account_pool[rng.below(account_pool.size())];
        int instrument = instrument_pool[rng.below(instrument_pool.size())];
        if (choice < plan[0] || slot < 0) begin
          int side = rng.chance(70) ? SideBuy : rng.chance(70) ? SideSell : SideShort;
          bit [63:0] ticks = order_ticks(session, instrument);
          if (rng.chance(15)) ticks = ticks + ticks / 50;
          s = make_order(session, ORDER_NEW, account, instrument, side, 64'(rng.range(1, 3000)),
                         ticks, new_clordid(session));
        end else if (choice < plan[0] + plan[1]) begin
          book_order_t o = model.book.store[slot];
          s = make_order(o.session, ORDER_CANCEL, o.account, o.instrument, o.side, 64'(o.open_quantity),
                         o.price, o.clordid);
        end else if (choice < plan[0] + plan[1] + plan[2]) begin
          book_order_t o = model.book.store[slot];
          int side = o.side;
          if (!exchange.key_quiet(o.session, o.clordid)) continue;
          if (rng.chance(8)) side = (side + 1) % 3;
          s = make_order(o.session, ORDER_REPLACE, o.account, o.instrument, side,
                         64'(rng.range(1, 3000)), order_ticks(o.session, o.instrument), o.clordid);
          exchange.note_order(s, o.session, o.clordid);
        end else if (choice < plan[0] + plan[1] + plan[2] + plan[3]) begin
          book_order_t o = model.book.store[slot];
          if (!exchange.key_quiet(o.session, o.clordid)) continue;
          s = make_order(o.session, ORDER_NEW, o.account, o.instrument, o.side, 64'(rng.range(1, 300)),
                         o.price, o.clordid);
          exchange.note_order(s, o.session, o.clordid);
        end else if (choice < plan[0] + plan[1] + plan[2] + plan[3] + plan[4]) begin
          s = make_order(session, rng.chance(50) ? ORDER_CANCEL : ORDER_REPLACE, account, instrument,
                         SideBuy, 64'(rng.range(1, 300)), order_ticks(session, instrument),
                         new_clordid(session));
        end else if (choice < plan[0] + plan[1] + plan[2] + plan[3] + plan[4] + plan[5]) begin
          s = make_order(session, ORDER_NEW, low_accounts[rng.below(2)], instrument, SideBuy,
                         64'(rng.range(500, 3000)), order_ticks(session, instrument), new_clordid(session));
        end else begin
          s = traffic.order(session);
        end
        if (rng.chance(60)) s.idle_before = 0;
        else s.idle_before = rng.range(1, 12);
        send(s);

        // towards the end the exchange leaves some orders unanswered, so that the read-back
        // finds pending replaces and ended orders
        if (i == messages - messages / 8) exchange.forget(30);
      end
      stop_exchange(30);
      background = 1'b0;
      @(posedge vif.clk);
      drain();
      $display("%s", exchange.summary());
      check_exchange_run();
      check_counters();
      readback_all(with_index, sample);
    endtask

    // directed cases
    task settle(input int cycles = 40);
      drain();
      repeat (cycles) @(posedge vif.clk);
    endtask

    task host_write_latency(output int latency);
      bit [1:0] response;
      longint accept;
      longint start = vif.cycle + 3;
      write(RegIrqMask, 32'h0, response, accept, 4'hf, start);
      latency = int'(accept - start);
    endtask

    function longint report_commit(bit [63:0] clordid, int kind);
      for (int i = sb.committed_reports.size() - 1; i >= 0; i--)
        if (sb.committed_reports[i].present[FIELD_CLORDID] &&
            sb.committed_reports[i].value[FIELD_CLORDID] == clordid &&
            sb.committed_reports[i].kind == kind)
          return sb.committed_reports[i].commit;
      return LongintMin;
    endfunction

    task check_order_state(input int session, input bit [63:0] clordid, input int account,
                           input int instrument);
      words_t data;
      int slot = model.book.find_slot(session, clordid);
      int pair = model.book.pair_index(account, instrument);
      if (slot >= 0) check_entry(TableOrderStore, slot, OrderWords, data);
      check_entry(TableAccountExposure, account, ExposureWords, data);
      if (pair >= 0) check_entry(TablePosition, pair, PositionWords, data);
    endtask

    function ptg_stimulus expecting(ptg_stimulus s, reason_e reason, string label = "");
      s.expect_reason = reason;
      if (label != "") s.label = label;
      return s;
    endfunction

    // two orders of one account from different sessions six cycles apart, the first at the limit
    task test_limit_race();
      int account;
      int instrument;
      bit [63:0] ticks;
      words_t data;
      configure(1'b1, 1'b0);
      account = account_pool[3];
      instrument = instrument_pool[3];
      ticks = order_ticks(0, instrument);
      write_limits(account, 32'd1000, 32'd1000, notional_of(64'd1000, ticks),
                   notional_of(64'd1000, ticks));
      settle_both_banks(1);
      for (int round = 0; round < 4; round++) begin
        longint start = vif.cycle + 20;
        bit notional = round % 2;
        int side = round < 2 ? SideBuy : SideShort;
        bit [63:0] first = notional ? 64'd500 : 64'd1000;
        bit [63:0] price = notional ? 2 * ticks : ticks;
        bit [63:0] clordid = new_clordid(0);
        ptg_stimulus a = make_order(0, ORDER_NEW, account, instrument, side, first, price, clordid);
        ptg_stimulus b = make_order(1, ORDER_NEW, account, instrument, side, 64'd1,
                                    order_ticks(1, instrument), new_clordid(1));
        a.start_cycle = start;
        b.start_cycle = start + 6;
        a.label = $sformatf("limit race round %0d (%s), first order reaches the limit", round,
                            notional ? "notional" : "quantity");
        b.label = $sformatf("limit race round %0d, second order six cycles later", round);
        a.expect_reason = REASON_NONE;
        b.expect_reason = REASON_EXPOSURE;
        orders.queue.push_back(a);
        orders.queue.push_back(b);
        settle();
        if (b.c0 - a.c0 != 6)
          ptg_log::error($sformatf("limit race round %0d: orders %0d cycles apart, planned 6", round,
                                   b.c0 - a.c0));
        check_entry(TableAccountExposure, account, ExposureWords, data);

        // the cancel confirm of the first order frees the limit for the next round
        send_report(report_for(0, REPORT_CANCEL, clordid));
        settle();
        check_entry(TableAccountExposure, account, ExposureWords, data);
      end
      check_counters();
    endtask

    // a fill for an order whose cancel-replace is in flight, committing 2 to 8 cycles before or
    // after the replace, applied exactly in both cases
    task test_fill_replace_race();
      int account;
      int instrument;
      bit [63:0] ticks;
      int reached[int];
      configure(1'b1, 1'b0);
      sb.keep_commits = 1'b1;
      account = account_pool[1];
      instrument = instrument_pool[1];
      ticks = order_ticks(0, instrument);
      for (int d = -8; d <= 8; d++) begin
        bit [63:0] clordid = new_clordid(0);
        ptg_stimulus order;
        ptg_stimulus replace;
        ptg_stimulus fill;
        longint start;
        longint fill_commit;
        if (d > -2 && d < 2) continue;
        order = make_order(0, ORDER_NEW, account, instrument, SideBuy, 64'd1000, ticks, clordid);
        send(expecting(order, REASON_NONE));
        settle();
        start = vif.cycle + 30;
        replace = make_order(0, ORDER_REPLACE, account, instrument, SideBuy, 64'd1500, ticks, clordid);
        replace.start_cycle = start;
        replace.expect_reason = REASON_NONE;
        fill = report_for(0, REPORT_FILL, clordid, 300);
        fill.start_cycle = start + CommitOffset + d - ReportReady - (fill.beats() - 1);
        orders.queue.push_back(replace);
        reports.queue.push_back(fill);
        settle();
        fill_commit = report_commit(clordid, REPORT_FILL);
        reached[int'(fill_commit - (replace.c0 + CommitOffset))] = 1;
        check_order_state(0, clordid, account, instrument);
      end
      foreach (reached[d]) $display("fill committed %0d cycles from the replace", d);
      if (model.racy_reports != 0)
        ptg_log::error($sformatf("%0d reports fall under the race rule, the first a %s", model.racy_reports,
                                 model.racy_first));
      for (int d = 2; d <= 8; d++)
        if (!reached.exists(d) || !reached.exists(-d))
          ptg_log::error($sformatf("fill at %0d cycles before and after the replace not reached", d));
      check_counters();
    endtask

    // a replace ack then a fill 2 to 8 cycles later, and a fill then a replace 2 to 8 cycles later
    task test_replace_ack_fill();
      int account;
      int instrument;
      int spare;
      int latency;
      bit [63:0] ticks;
      int reached_ack[int];
      int reached_replace[int];
      configure(1'b1, 1'b0);
      sb.keep_commits = 1'b1;
      account = account_pool[2];
      spare = account_pool[5];
      instrument = instrument_pool[2];
      ticks = order_ticks(0, instrument);
      host_write_latency(latency);

      for (int d = 2; d <= 8; d++) begin
        bit [63:0] clordid = new_clordid(0);
        ptg_stimulus ack;
        ptg_stimulus fill;
        longint start;
        longint ready;
        longint ack_commit;
        longint fill_commit;
        send(expecting(make_order(0, ORDER_NEW, account, instrument, SideBuy, 64'd1000, ticks, clordid),
                    REASON_NONE));
        settle();
        send(expecting(make_order(0, ORDER_REPLACE, account, instrument, SideBuy, 64'd700,
                               ticks * 5 / 4, clordid), REASON_NONE));
        settle();

        // the ack is held back by an order commit, and for 2 cycles also by a host write
        ack = report_for(0, REPORT_REPLACE_ACK, clordid);
        fill = report_for(0, REPORT_FILL, clordid, 100);
        start = vif.cycle + 40;
        ack.start_cycle = start;
        ready = start + (ack.beats() - 1) + ReportReady;
        if (d >= 6) begin
          fill.start_cycle = ready + d - ReportReady - (fill.beats() - 1);
        end else begin
          ptg_stimulus blocker = make_order(2, ORDER_NEW, spare, instrument, SideBuy, 64'd1, ticks,
                                            new_clordid(2));
          longint block = d == 2 ? ready : ready + 1;
          blocker.start_cycle = block - CommitOffset;
          blocker.expect_reason = REASON_NONE;
          orders.queue.push_back(blocker);
          fill.start_cycle = ready + (d == 2 ? 6 : d + 3) - ReportReady - (fill.beats() - 1);
          if (d == 2) begin
            bit [31:0] zero[$] = '{0, 0, 0, 0, 0, 0, 0, 0};
            fork
              begin
                longint accept;
                bit [1:0] response;
                wait_idle_status(vif.cycle, TableAccessLimit);
                foreach (zero[w]) reg_write(RegData0 + 12'(4 * w), zero[w]);
                reg_write(RegTableIndex, 32'(spare + 1));
                write(RegTableControl, {19'b0, 5'(TableAccountExposure), 8'h01}, response, accept,
                      4'hf, ready - 1 - HostReady - latency);
              end
            join_none
          end
        end
        reports.queue.push_back(ack);
        reports.queue.push_back(fill);
        settle();
        ack_commit = report_commit(clordid, REPORT_REPLACE_ACK);
        fill_commit = report_commit(clordid, REPORT_FILL);
        reached_ack[int'(fill_commit - ack_commit)] = 1;
        check_order_state(0, clordid, account, instrument);
      end

      // a fill, then the replace committing d cycles later
      for (int d = 2; d <= 8; d++) begin
        bit [63:0] clordid = new_clordid(0);
        ptg_stimulus fill;
        ptg_stimulus replace;
        longint start;
        longint fill_commit;
        send(expecting(make_order(0, ORDER_NEW, account, instrument, SideBuy, 64'd1000, ticks, clordid),
                    REASON_NONE));
        settle();
        fill = report_for(0, REPORT_FILL, clordid, 200);
        start = vif.cycle + 20;
        fill.start_cycle = start;
        replace = make_order(0, ORDER_REPLACE, account, instrument, SideBuy, 64'd900, ticks, clordid);
        replace.start_cycle = start + (fill.beats() - 1) + ReportReady + d - CommitOffset;
        replace.expect_reason = REASON_NONE;
        reports.queue.push_back(fill);
        orders.queue.push_back(replace);
        settle();
        fill_commit = report_commit(clordid, REPORT_FILL);
        reached_replace[int'(replace.c0 + CommitOffset - fill_commit)] = 1;
        check_order_state(0, clordid, account, instrument);
      end
      foreach (reached_ack[d]) $display("fill committed %0d cycles after the replace ack", d);
      foreach (reached_replace[d]) $display("replace committed %0d cycles after the fill", d);
      for (int d = 2; d <= 8; d++) begin
        if (!reached_ack.exists(d))
          ptg_log::error($sformatf("fill %0d cycles after the replace ack not reached", d));
        if (!reached_replace.exists(d))
          ptg_log::error($sformatf("replace %0d cycles after the fill not reached", d));
      end
      check_counters();
    endtask

    // a second replace before the first's ack, and after it
    task test_replace_pending();
      int account;
      int instrument;
      bit [63:0] ticks;
      configure(1'b1, 1'b0);
      account = account_pool[4];
      instrument = instrument_pool[4];
      ticks = order_ticks(0, instrument);
      for (int round = 0; round < 2; round++) begin
        int session = round == 0 ? 0 : 1;
        bit [63:0] clordid = new_clordid(session);
        bit [63:0] price = order_ticks(session, instrument);
        words_t data;
        send(expecting(make_order(session, ORDER_NEW, account, instrument, SideBuy, 64'd100, price, clordid),
                    REASON_NONE));
        send(expecting(make_order(session, ORDER_REPLACE, account, instrument, SideBuy, 64'd200, price,
                               clordid), REASON_NONE));
        send(expecting(make_order(session, ORDER_REPLACE, account, instrument, SideBuy, 64'd300, price,
                               clordid), REASON_REPLACE_PENDING, "second replace before the ack"));
        settle();
        check_order_state(session, clordid, account, instrument);
        send_report(expecting(report_for(session, round == 0 ? REPORT_REPLACE_ACK : REPORT_REPLACE_REJ,
                                      clordid), REASON_NONE));
        settle();
        send(expecting(make_order(session, ORDER_REPLACE, account, instrument, SideBuy, 64'd400, price,
                               clordid), REASON_NONE, "second replace after the ack"));
        settle();
        check_order_state(session, clordid, account, instrument);
        send(expecting(make_order(session, ORDER_REPLACE, account, instrument, SideBuy, 64'd500, price,
                               clordid), REASON_REPLACE_PENDING));
        settle();
      end
      check_counters();
    endtask

    // a bank commit in the same cycle as an order on that account, with the limits changed
    task test_bank_commit_exposure();
      int account;
      int instrument;
      int latency;
      int reached[int];
      bit [63:0] ticks;
      bit active_tight = 1'b0;
      configure(1'b1, 1'b0);
      account = account_pool[6];
      instrument = instrument_pool[6];
      ticks = order_ticks(0, instrument);
      host_write_latency(latency);
      for (int trial = 0; trial < 12; trial++) begin
        int delta = trial % 6 - 1;
        bit tight = !active_tight;
        ptg_stimulus s = make_order(0, ORDER_NEW, account, instrument, SideBuy, 64'd50, ticks,
                                    new_clordid(0));
        longint start;
        longint accept;
        bit [1:0] response;
        int achieved;

        // active bank loose and shadow bank tight, or the other way round
        write_limits(account, tight ? 32'd10 : 32'hffff_ffff, 32'hffff_ffff, 64'hffff_ffff_ffff_ffff,
                     64'hffff_ffff_ffff_ffff);
        wait_idle_status(vif.cycle, TableAccessLimit + ShadowHoldCycles);
        start = vif.cycle + 3;
        s.start_cycle = start + latency + delta;
        orders.queue.push_back(s);
        write(RegCommit, 32'h1, response, accept, 4'hf, start);
        while (s.c0 < 0) @(posedge vif.clk);
        achieved = int'(s.c0 - accept);
        s.expect_reason = (achieved >= BankSwitchDelay ? tight : active_tight) ? REASON_EXPOSURE :
            REASON_NONE;
        reached[achieved] = 1;
        active_tight = tight;
        settle();
      end
      foreach (reached[d])
        $display("order with c0 at the commit write %s %0d", d < 0 ? "-" : "+", d < 0 ? -d : d);
      if (!reached.exists(0) || !reached.exists(3) || !reached.exists(4))
        ptg_log::error("orders at c0 = w, w + 3 and w + 4 were not all reached");
      check_counters();
    endtask

    // pairs of pool accounts and instruments that share one position bucket
    function void bucket_pairs(int wanted, output int accounts[$], output int instruments[$]);
      int counts[int];
      int best = -1;
      foreach (account_pool[a])
        foreach (instrument_pool[i]) begin
          int bucket = model.book.position_bucket(account_pool[a], instrument_pool[i]);
          counts[bucket] = counts.exists(bucket) ? counts[bucket] + 1 : 1;
          if (best < 0 || counts[bucket] > counts[best]) best = bucket;
        end
      accounts.delete();
      instruments.delete();
      foreach (account_pool[a])
        foreach (instrument_pool[i])
          if (model.book.position_bucket(account_pool[a], instrument_pool[i]) == best &&
              accounts.size() < wanted) begin
            accounts.push_back(account_pool[a]);
            instruments.push_back(instrument_pool[i]);
          end
      if (accounts.size() < wanted)
        ptg_log::error($sformatf("only %0d pairs share position bucket %0d", accounts.size(), best));
    endfunction

    task check_bucket(input int account, input int instrument);
      words_t data;
      int base = model.book.position_bucket(account, instrument) * Ways;
      for (int w = 0; w < Ways; w++) check_entry(TablePosition, base + w, PositionWords, data);
    endtask

    // a new pair whose bucket is full, then the bucket freed by full fills and the pair accepted
    task test_position_full();
      int accounts[$];
      int instruments[$];
      bit [63:0] clordids[9];
      configure(1'b1, 1'b0);
      bucket_pairs(9, accounts, instruments);
      for (int p = 0; p < 8; p++) begin
        clordids[p] = new_clordid(0);
        send(expecting(make_order(0, ORDER_NEW, accounts[p], instruments[p], SideBuy, 64'd100,
                               order_ticks(0, instruments[p]), clordids[p]), REASON_NONE));
      end
      clordids[8] = new_clordid(0);
      send(expecting(make_order(0, ORDER_NEW, accounts[8], instruments[8], SideBuy, 64'd100,
                             order_ticks(0, instruments[8]), clordids[8]), REASON_POSITION_FULL,
                  "ninth pair in a full bucket"));
      settle();
      check_bucket(accounts[0], instruments[0]);

      // a full fill leaves a net position, so the pair stays until a sell brings it to zero
      send_report(report_for(0, REPORT_FILL, clordids[0], 100));
      settle();
      send(expecting(make_order(0, ORDER_NEW, accounts[8], instruments[8], SideBuy, 64'd100,
                             order_ticks(0, instruments[8]), new_clordid(0)), REASON_POSITION_FULL,
                  "ninth pair with a filled pair holding its way"));
      clordids[0] = new_clordid(0);
      send(expecting(make_order(0, ORDER_NEW, accounts[0], instruments[0], SideSell, 64'd100,
                             order_ticks(0, instruments[0]), clordids[0]), REASON_NONE,
                  "sell of the filled position"));
      settle();
      check_bucket(accounts[0], instruments[0]);
      send_report(report_for(0, REPORT_FILL, clordids[0], 100));
      settle();
      check_bucket(accounts[0], instruments[0]);
      send(expecting(make_order(0, ORDER_NEW, accounts[8], instruments[8], SideBuy, 64'd100,
                             order_ticks(0, instruments[8]), clordids[8]), REASON_NONE,
                  "ninth pair once a way is free"));
      settle();
      check_bucket(accounts[0], instruments[0]);
      check_counters();
    endtask

    // repeated full fills on pairs of one bucket, with the live counts read back
    task test_position_live_counts();
      int accounts[$];
      int instruments[$];
      bit [63:0] clordids[$];
      int owners[$];
      configure(1'b1, 1'b0);
      bucket_pairs(4, accounts, instruments);
      for (int k = 0; k < 24; k++) begin
        int p = k % 4;
        clordids.push_back(new_clordid(0));
        owners.push_back(p);
        send(expecting(make_order(0, ORDER_NEW, accounts[p], instruments[p], SideBuy, 64'(10 + k),
                               order_ticks(0, instruments[p]), clordids[k]), REASON_NONE));
      end
      settle();
      check_bucket(accounts[0], instruments[0]);
      for (int k = 0; k < 24; k++) begin
        send_report(report_for(0, REPORT_FILL, clordids[k], 64'(10 + k + (k % 3 == 0 ? 5 : 0))));
        if (k % 4 == 3) begin
          settle();
          check_bucket(accounts[0], instruments[0]);
        end
      end
      settle();
      check_bucket(accounts[0], instruments[0]);
      check_counters();
    endtask

    // an order that ends while its replace is pending, its ID reused, the replace reject, the ID
    // accepted
    task test_ended_pending_duplicate();
      int account;
      int instrument;
      configure(1'b1, 1'b0);
      account = account_pool[7];
      instrument = instrument_pool[7];
      for (int round = 0; round < 2; round++) begin
        bit [63:0] clordid = new_clordid(0);
        bit [63:0] ticks = order_ticks(0, instrument);
        send(expecting(make_order(0, ORDER_NEW, account, instrument, SideBuy, 64'd100, ticks, clordid),
                    REASON_NONE));
        send(expecting(make_order(0, ORDER_REPLACE, account, instrument, SideBuy, 64'd150, ticks, clordid),
                    REASON_NONE));
        settle();
        if (round == 0) send_report(report_for(0, REPORT_FILL, clordid, 100));
        else send_report(report_for(0, REPORT_CANCEL, clordid));
        settle();
        check_order_state(0, clordid, account, instrument);
        send(expecting(make_order(0, ORDER_NEW, account, instrument, SideBuy, 64'd10, ticks, clordid),
                    REASON_DUPLICATE, "new order on the ID of an ended order with a replace pending"));
        send(expecting(make_order(0, ORDER_CANCEL, account, instrument, SideBuy, 64'd10, ticks, clordid),
                    REASON_UNKNOWN_ORDER, "cancel of an ended order"));
        settle();
        send_report(report_for(0, REPORT_FILL, clordid, 5));
        settle();
        send_report(report_for(0, round == 0 ? REPORT_REPLACE_REJ : REPORT_REPLACE_ACK, clordid));
        settle();
        check_order_state(0, clordid, account, instrument);
        send(expecting(make_order(0, ORDER_NEW, account, instrument, SideBuy, 64'd10, ticks, clordid),
                    REASON_NONE, "the ID once the replace answer deleted the ended order"));
        settle();
        check_order_state(0, clordid, account, instrument);
      end
      $display("reports for no live order: %0d", model.reports_unknown);
      check_counters();
    endtask

    // orders at 6, 7 and 8 cycle spacing, reports at full rate and a host position write
    task test_report_load();
      int accounts[$];
      int instruments[$];
      int latency;
      int worst_busy = 0;
      configure(1'b1, 1'b0);
      egress.ready_percent = 100;
      notices.ready_percent = 100;
      audits.ready_percent = 100;
      sb.clear_statistics();
      exchange.min_delay = 1;
      exchange.max_delay = 60;
      start_exchange(1'b1);
      fork
        for (int i = 0; i < 600; i++) begin
          int session = rng.below(64);
          int instrument = instrument_pool[rng.below(4)];
          ptg_stimulus s = make_order(session, ORDER_NEW, account_pool[rng.below(4)],
                                      instrument, SideBuy, 64'(rng.range(1, 500)),
                                      order_ticks(session, instrument), new_clordid(session));
          s.idle_before = i / 200;
          s.expect_reason = REASON_NONE;
          send(s, 8);
        end
        for (int w = 0; w < 12; w++) begin
          words_t data;
          bit [31:0] words[$];
          longint accept;
          bit [31:0] status;
          bit [1:0] response;
          int index;
          repeat (rng.range(200, 400)) @(posedge vif.clk);
          index = model.book.position_bucket(account_pool[w % 8], instrument_pool[w]) * Ways;
          read_entry(TablePosition, index, PositionWords, data);
          for (int k = 0; k < PositionWords; k++) words.push_back(data[k]);
          foreach (words[k]) reg_write(RegData0 + 12'(4 * k), words[k]);
          if (model.table_index != 20'(index)) reg_write(RegTableIndex, 32'(index));
          write(RegTableControl, {19'b0, 5'(TablePosition), 8'h01}, response, accept);
          if (response != RespOkay) ptg_log::error("position write under load answered SLVERR");
          do reg_read(RegStatus, status);
          while (status[StatusTableBusy] && vif.cycle - accept < 2 * TableAccessLimit);
          if (vif.cycle - accept > worst_busy) worst_busy = int'(vif.cycle - accept);
          if (status[StatusTableBusy])
            ptg_log::error($sformatf("position write accepted in cycle %0d still busy after %0d cycles",
                                     accept, vif.cycle - accept));
        end
      join
      stop_exchange();
      drain();
      $display("%s", exchange.summary());
      $display("reports %0d, report cycles with tvalid high and tready low %0d, host state writes %0d, worst wait from ready to commit %0d cycles, TABLE_BUSY seen clear %0d cycles after the write",
               sb.reports, sb.report_stalls, sb.host_commits, sb.worst_service_delay, worst_busy);
      if (sb.report_stalls != 0)
        ptg_log::error($sformatf("%0d report cycles back-pressured", sb.report_stalls));
      if (sb.worst_service_delay > 8)
        ptg_log::error($sformatf("a report or host write waited %0d cycles from ready to commit",
                                 sb.worst_service_delay));
      if (worst_busy > TableAccessLimit + 8)
        ptg_log::error($sformatf("a host position write stayed busy for %0d cycles", worst_busy));
      check_counters();
    endtask

    // a kill written in cycle w for each scope, with orders of that scope at c0 from w - 2 to w + 6
    task test_kill_timing();
      int latency;
      int session = 4;
      int account;
      int instrument;
      bit [63:0] ticks;
      configure(1'b1, 1'b0);
      account = account_pool[10];
      instrument = instrument_pool[10];
      ticks = order_ticks(session, instrument);
      host_write_latency(latency);
      reg_write(RegIrqMask, 32'h2);
      for (int scope = KILL_GLOBAL; scope <= KILL_ACCOUNT; scope++) begin
        int id = scope == KILL_SESSION ? session : scope == KILL_ACCOUNT ? account : 0;
        bit [63:0] resident = new_clordid(session);
        int reached[int];
        send(expecting(make_order(session, ORDER_NEW, account, instrument, SideBuy, 64'd500, ticks,
                               resident), REASON_NONE, "resident order of the killed scope"));
        settle();
        for (int offset = -2; offset <= 6; offset++) begin
          ptg_stimulus s = make_order(session, ORDER_NEW, account, instrument, SideBuy, 64'd10, ticks,
                                      new_clordid(session));
          longint start = vif.cycle + 10;
          longint accept;
          longint clear_accept;
          int achieved;
          s.start_cycle = start + latency + offset;
          s.label = $sformatf("kill scope %0d, order at w %s %0d", scope, offset < 0 ? "-" : "+",
                              offset < 0 ? -offset : offset);
          orders.queue.push_back(s);
          kill_write(scope, id, 1'b1, accept, start);
          while (s.c0 < 0) @(posedge vif.clk);
          achieved = int'(s.c0 - accept);
          s.expect_reason = achieved >= KillDelay ? REASON_KILLED : REASON_NONE;
          reached[achieved] = 1;
          settle();
          if (offset == 6) begin
            // cancels and reports still pass while the scope is killed
            reg_write(RegAccountKillIndex, 32'(account));
            reg_check(RegKillStatus, {31'b0, scope == KILL_GLOBAL}, "KILL_STATUS");
            reg_check(RegSessionKillLow, scope == KILL_SESSION ? 32'h1 << session : 32'h0,
                      "SESSION_KILL_LO");
            reg_check(RegSessionKillHigh, 32'h0, "SESSION_KILL_HI");
            reg_check(RegAccountKillState, {31'b0, scope == KILL_ACCOUNT}, "ACCOUNT_KILL_STATE");
            reg_check(RegIrqStatus, {29'b0, model.irq_status}, "IRQ_STATUS after a kill");
            if (vif.irq !== 1'b1) ptg_log::error("irq low after a kill with IRQ_MASK.KILL set");
            send(expecting(make_order(session, ORDER_REPLACE, account, instrument, SideBuy, 64'd600, ticks,
                                   resident), REASON_KILLED, "replace in a killed scope"));
            send_report(report_for(session, REPORT_FILL, resident, 100));
            settle();
            check_order_state(session, resident, account, instrument);
            send(expecting(make_order(session, ORDER_CANCEL, account, instrument, SideBuy, 64'd400, ticks,
                                   resident), REASON_NONE, "cancel in a killed scope"));
            send_report(report_for(session, REPORT_CANCEL, resident));
            settle();
            check_order_state(session, resident, account, instrument);
          end
          reg_write(RegIrqStatus, 32'h2);
          kill_write(scope, id, 1'b0, clear_accept);
          settle();
        end
        foreach (reached[d])
          $display("kill scope %0d: order with c0 at w %s %0d", scope, d < 0 ? "-" : "+", d < 0 ? -d : d);
        for (int d = -2; d <= 6; d++)
          if (!reached.exists(d))
            ptg_log::error($sformatf("kill scope %0d: no order with c0 at w + %0d", scope, d));
      end

      // a write beyond the table changes nothing
      begin
        longint accept;
        kill_write(KILL_ACCOUNT, num_accounts, 1'b1, accept);
        kill_write(KILL_SESSION, 64, 1'b1, accept);
        settle();
        send(expecting(make_order(session, ORDER_NEW, account, instrument, SideBuy, 64'd10, ticks,
                               new_clordid(session)), REASON_NONE, "kill writes beyond the tables"));
        settle();
        reg_check(RegSessionKillLow, 32'h0, "SESSION_KILL_LO after a write beyond the table");
        reg_check(RegSessionKillHigh, 32'h0, "SESSION_KILL_HI after a write beyond the table");
      end
      check_counters();
    endtask

    // an ACCOUNT field of the order's template written after the order is built
    function void put_account(ptg_stimulus s, template_t t, bit [63:0] value);
      ptg_builder::put(s.bytes, int'(t.fields[FIELD_ACCOUNT].offset),
                       int'(t.fields[FIELD_ACCOUNT].width_m1) + 1, t.fields[FIELD_ACCOUNT].big_endian,
                       value);
    endfunction

    // orders whose ACCOUNT aliases a killed account in its low bits, or is absent
    task test_kill_account_range();
      int sessions[2] = '{4, 5};
      int kinds[2] = '{ORDER_NEW, ORDER_REPLACE};
      int session_absent = 20;
      int killed_account;
      int open_account;
      int instrument;
      bit [63:0] resident;
      template_t absent;
      longint accept;
      configure(1'b1, 1'b0);
      killed_account = account_pool[10];
      open_account = account_pool[11];
      instrument = instrument_pool[10];

      // layout 3 is layout 0 without the ACCOUNT field
      foreach (kinds[i]) begin
        absent = order_template(sessions[0], kinds[i]);
        absent.layout = 2'd3;
        absent.fields[FIELD_ACCOUNT].present = 1'b0;
        write_template(TableOrderTemplate, 14 + i, absent);
      end
      write_session(session_absent, 1'b1, 3);
      commit_and_settle();
      replay_config();

      resident = new_clordid(sessions[0]);
      send(expecting(make_order(sessions[0], ORDER_NEW, killed_account, instrument, SideBuy, 64'd500,
                                order_ticks(sessions[0], instrument), resident),
                     REASON_NONE, "resident order of the account to be killed"));
      settle();
      kill_write(KILL_ACCOUNT, killed_account, 1'b1, accept);
      kill_write(KILL_ACCOUNT, 0, 1'b1, accept);
      settle();
      reg_write(RegAccountKillIndex, 32'(killed_account));
      reg_check(RegAccountKillState, 32'h1, "ACCOUNT_KILL_STATE of the killed account");

      foreach (sessions[i]) begin
        int session = sessions[i];
        template_t t = order_template(session, ORDER_NEW);
        bit [63:0] field_max = (64'h1 << (8 * (int'(t.fields[FIELD_ACCOUNT].width_m1) + 1))) - 1;
        bit [63:0] ticks = order_ticks(session, instrument);
        bit [63:0] values[$];

        // controls on the table
        send(expecting(make_order(session, ORDER_NEW, killed_account, instrument, SideBuy, 64'd10,
                                  ticks, new_clordid(session)),
                       REASON_KILLED, $sformatf("session %0d, killed account %0d", session,
                                                killed_account)));
        send(expecting(make_order(session, ORDER_NEW, open_account, instrument, SideBuy, 64'd10,
                                  ticks, new_clordid(session)),
                       REASON_NONE, $sformatf("session %0d, open account %0d", session, open_account)));

        // aliases of the killed account beyond the table, up to the field's width
        values = '{64'(num_accounts), field_max - 64'(num_accounts - 1) + 64'(killed_account)};
        for (bit [63:0] multiple = 1; multiple * 64'(num_accounts) <= field_max;
             multiple = multiple < 4 ? multiple + 1 : 2 * multiple)
          values.push_back(multiple * 64'(num_accounts) + 64'(killed_account));
        foreach (values[v]) begin
          ptg_stimulus s = make_order(session, ORDER_NEW, killed_account, instrument, SideBuy, 64'd10,
                                      ticks, new_clordid(session));
          put_account(s, t, values[v]);
          send(expecting(s, REASON_FIELD, $sformatf("session %0d, account %0d beyond the table",
                                                    session, values[v])));
        end
      end
      settle();

      // a replace of the resident order with an alias of its own account
      send(expecting(make_order(sessions[0], ORDER_REPLACE, killed_account + num_accounts,
                                instrument, SideBuy, 64'd600, order_ticks(sessions[0], instrument),
                                resident),
                     REASON_FIELD, "replace with an alias of the killed account"));
      send(expecting(make_order(sessions[0], ORDER_REPLACE, killed_account, instrument, SideBuy,
                                64'd600, order_ticks(sessions[0], instrument), resident),
                     REASON_KILLED, "replace with the killed account"));

      // no ACCOUNT field, with a killed account in the bytes where layout 0 has it
      for (int i = 0; i < 2; i++) begin
        int stale = i == 0 ? killed_account : 0;
        template_t t = order_template(sessions[0], ORDER_NEW);
        bit [63:0] ticks = order_ticks(session_absent, instrument);
        ptg_stimulus s = make_order(session_absent, ORDER_NEW, stale, instrument, SideBuy, 64'd10,
                                    ticks, new_clordid(session_absent));
        put_account(s, t, 64'(stale));
        send(expecting(s, REASON_FIELD, $sformatf("new order without ACCOUNT, %0d in its bytes",
                                                  stale)));
        s = make_order(session_absent, ORDER_REPLACE, stale, instrument, SideBuy, 64'd10, ticks,
                       new_clordid(session_absent));
        put_account(s, t, 64'(stale));
        send(expecting(s, REASON_FIELD, $sformatf("replace without ACCOUNT, %0d in its bytes",
                                                  stale)));
      end
      settle();

      // a session kill still rejects an order beyond the table, because KILLED comes before FIELD
      kill_write(KILL_SESSION, sessions[0], 1'b1, accept);
      settle();
      send(expecting(make_order(sessions[0], ORDER_NEW, killed_account + num_accounts, instrument,
                                SideBuy, 64'd10, order_ticks(sessions[0], instrument),
                                new_clordid(sessions[0])),
                     REASON_KILLED, "killed session, account beyond the table"));
      settle();
      kill_write(KILL_SESSION, sessions[0], 1'b0, accept);
      kill_write(KILL_ACCOUNT, killed_account, 1'b0, accept);
      kill_write(KILL_ACCOUNT, 0, 1'b0, accept);
      settle();
      send(expecting(make_order(sessions[0], ORDER_NEW, killed_account, instrument, SideBuy, 64'd10,
                                order_ticks(sessions[0], instrument), new_clordid(sessions[0])),
                     REASON_NONE, "account after its kill is cleared"));
      settle();
      check_order_state(sessions[0], resident, killed_account, instrument);
      check_counters();
    endtask

    // a parity error in an exposure and a position entry, then an order and a report that use it
    task parity_state_case(input int table_id, input int account, input int instrument);
      words_t data;
      bit [31:0] words[$];
      bit [63:0] resident = new_clordid(0);
      bit [63:0] ticks = order_ticks(0, instrument);
      longint accept;
      int index;
      send(expecting(make_order(0, ORDER_NEW, account, instrument, SideBuy, 64'd300, ticks, resident),
                  REASON_NONE));
      settle();
      index = table_id == TableAccountExposure ? account : model.book.pair_index(account, instrument);
      read_entry(table_id, index, table_id == TableAccountExposure ? ExposureWords : PositionWords, data);
      for (int w = 0; w < (table_id == TableAccountExposure ? ExposureWords : PositionWords); w++)
        words.push_back(data[w]);
      reg_write(RegParityInject, {23'b0, 1'b1, 3'b0, 5'(table_id)});
      write_state(table_id, index, words, accept);
      reg_check(RegParityInject, {27'b0, 5'(table_id)}, "PARITY_INJECT after the write");
      settle();

      send(expecting(make_order(0, ORDER_NEW, account, instrument, SideBuy, 64'd10, ticks, new_clordid(0)),
                  REASON_PARITY, $sformatf("order using the bad table %0d entry", table_id)));
      settle();
      send_report(report_for(0, REPORT_FILL, resident, 100));
      settle();
      reg_check(RegReportsInvalid, model.reports_invalid, "REPORTS_INVALID after a report on a bad entry");
      reg_check(RegParityCount, model.parity_count, "PARITY_COUNT");
      reg_check(RegParityLog, model.parity_log(), "PARITY_LOG");
      reg_check(RegIrqStatus, {29'b0, model.irq_status}, "IRQ_STATUS");
      reg_write(RegAccountKillIndex, 32'(account));
      reg_check(RegAccountKillState, 32'h1, "ACCOUNT_KILL_STATE after a report on a bad entry");
      send(expecting(make_order(0, ORDER_NEW, account, instrument, SideBuy, 64'd10, ticks, new_clordid(0)),
                  REASON_KILLED, "order after the kill raised by the report"));
      settle();
      check_order_state(0, resident, account, instrument);

      // repair, clear the kill and the log, and the report applies
      write_state(table_id, index, words, accept);
      kill_write(KILL_ACCOUNT, account, 1'b0, accept);
      reg_write(RegParityLog, 32'h0);
      reg_write(RegIrqStatus, 32'h7);
      settle();
      send_report(report_for(0, REPORT_FILL, resident, 100));
      settle();
      check_order_state(0, resident, account, instrument);
    endtask

    task test_state_parity();
      configure(1'b1, 1'b0);
      reg_write(RegIrqMask, 32'h3);
      parity_state_case(TableAccountExposure, account_pool[11], instrument_pool[11]);
      parity_state_case(TablePosition, account_pool[12], instrument_pool[12]);
      check_counters();
    endtask

    // host reads of the order store, book index and scope lists, and writes to them refused
    task test_state_tables();
      words_t data;
      bit [63:0] clordids[$];
      int account;
      int instrument;
      bit [63:0] ticks;
      configure(1'b1, 1'b0);
      account = account_pool[13];
      instrument = instrument_pool[13];
      ticks = order_ticks(0, instrument);
      for (int k = 0; k < 6; k++) begin
        clordids.push_back(new_clordid(0));
        send(expecting(make_order(0, ORDER_NEW, account, instrument, SideBuy, 64'(100 + k), ticks,
                               clordids[k]), REASON_NONE));
      end
      send(expecting(make_order(0, ORDER_REPLACE, account, instrument, SideBuy, 64'd900, ticks * 9 / 8,
                             clordids[2]), REASON_NONE));
      settle();
      send_report(report_for(0, REPORT_CANCEL, clordids[4]));
      send_report(report_for(0, REPORT_FILL, clordids[5], 10));
      settle();
      for (int slot = 0; slot < 8; slot++) check_entry(TableOrderStore, slot, OrderWords, data);
      foreach (clordids[k]) begin
        int way = model.book.find_way(0, clordids[k]);
        int left = model.book.way_base(0, model.book.book_bucket(0, 0, clordids[k]));
        if (way >= 0) check_entry(TableBookIndex, way, IndexWords, data);
        check_entry(TableBookIndex, left + Ways - 1, IndexWords, data);
      end
      for (int slot = 0; slot < 8; slot++)
        if (model.book.store[slot].live) check_entry(TableScopeList, slot, LinkWords, data);
      check_entry(TableScopeList, model.num_orders, 1, data);
      check_entry(TableScopeList, model.num_orders + NUM_SESSIONS + account, 1, data);

      // writes to read-only tables and indexes beyond them
      foreach (clordids[k]) begin
        for (int t = TableOrderStore; t <= TableScopeList; t++) begin
          if (t == TableAccountThrottle || t == TableSessionThrottle) continue;
          reg_write(RegTableIndex, 32'(k));
          reg_write(RegTableControl, {19'b0, 5'(t), 8'h01}, RespSlverr);
        end
      end
      reg_write(RegTableIndex, 32'(model.num_orders));
      reg_write(RegTableControl, {19'b0, 5'(TableOrderStore), 8'h00}, RespSlverr);
      reg_write(RegTableIndex, 32'(model.num_orders + NUM_SESSIONS + num_accounts));
      reg_write(RegTableControl, {19'b0, 5'(TableScopeList), 8'h00}, RespSlverr);
      reg_write(RegTableIndex, 32'(2 * Ways * model.num_book_buckets));
      reg_write(RegTableControl, {19'b0, 5'(TableBookIndex), 8'h00}, RespSlverr);
      reg_write(RegTableIndex, 32'(Ways * model.num_position_buckets));
      reg_write(RegTableControl, {19'b0, 5'(TablePosition), 8'h00}, RespSlverr);
      reg_write(RegTableIndex, 32'(num_accounts));
      reg_write(RegTableControl, {19'b0, 5'(TableAccountExposure), 8'h01}, RespSlverr);

      // scope-list reads further beyond the table, past its power-of-two size and at the top
      begin
        int entries = model.num_orders + NUM_SESSIONS + num_accounts;
        int beyond[4] = '{entries + 1, 2 ** $clog2(entries), 2 ** $clog2(entries) + NUM_SESSIONS,
                          20'hfffff};
        foreach (beyond[i]) begin
          reg_write(RegTableIndex, 32'(beyond[i]));
          reg_write(RegTableControl, {19'b0, 5'(TableScopeList), 8'h00}, RespSlverr);
        end
      end
      check_entry(TableScopeList, model.num_orders + NUM_SESSIONS + num_accounts - 1, 1, data);
      check_counters();
    endtask

    // 65,536 new orders with random keys, few pairs, high limits and no reports
    task test_book_full(input int total);
      int accounts[2];
      int instruments[2];
      int book_full;
      configure(1'b1, 1'b0);
      egress.ready_percent = 100;
      notices.ready_percent = 100;
      audits.ready_percent = 100;
      accounts = '{account_pool[0], account_pool[1]};
      instruments = '{instrument_pool[0], instrument_pool[1]};
      for (int i = 0; i < total; i++) begin
        int session = rng.below(NUM_SESSIONS);
        int instrument = instruments[rng.below(2)];
        ptg_stimulus s = make_order(session, ORDER_NEW, accounts[rng.below(2)], instrument, SideBuy,
                                    64'(rng.range(1, 100)), order_ticks(session, instrument),
                                    new_clordid(session));
        s.idle_before = 0;
        send(s, 8);
      end
      drain();
      book_full = sb.reasons[REASON_BOOK_FULL];
      $display("BOOK_FULL rejects: %0d of %0d new orders with random keys (%0d released, %0d live in the model)",
               book_full, total, sb.reasons[REASON_NONE], model.book.live_orders());
      if (sb.reasons[REASON_NONE] + book_full != total)
        ptg_log::error($sformatf("%0d orders were rejected for a reason other than BOOK_FULL",
                                 total - sb.reasons[REASON_NONE] - book_full));
      check_counters();
    endtask

    // the free list runs out on a reduced book, then freed slots are reused in the order freed
    task test_book_exhaust();
      int total = model.num_orders + model.num_orders / 8;
      int freed = 0;
      configure(1'b1, 1'b0);
      egress.ready_percent = 100;
      notices.ready_percent = 100;
      audits.ready_percent = 100;
      for (int i = 0; i < total; i++) begin
        int session = rng.below(NUM_SESSIONS);
        int instrument = instrument_pool[rng.below(4)];
        ptg_stimulus s = make_order(session, ORDER_NEW, account_pool[rng.below(4)], instrument, SideBuy,
                                    64'(rng.range(1, 100)), order_ticks(session, instrument),
                                    new_clordid(session));
        s.idle_before = 0;
        send(s, 8);
      end
      settle();
      $display("BOOK_FULL rejects after %0d new orders on %0d slots: %0d", total, model.num_orders,
               sb.reasons[REASON_BOOK_FULL]);
      if (sb.reasons[REASON_BOOK_FULL] == 0) ptg_log::error("the book never filled");

      // cancel confirms free slots in a random order, then new orders take them
      for (int k = 0; k < 48; k++) begin
        int slot = live_slot();
        if (slot < 0) continue;
        send_report(report_for(model.book.store[slot].session, REPORT_CANCEL,
                               model.book.store[slot].clordid));
        freed++;
      end
      settle();
      for (int k = 0; k < freed + 8; k++) begin
        int session = rng.below(NUM_SESSIONS);
        int instrument = instrument_pool[rng.below(4)];
        send(make_order(session, ORDER_NEW, account_pool[rng.below(4)], instrument, SideBuy,
                        64'(rng.range(1, 100)), order_ticks(session, instrument), new_clordid(session)));
      end
      settle();
      $display("%0d slots freed by cancel confirms and taken again, BOOK_FULL rejects now %0d", freed,
               sb.reasons[REASON_BOOK_FULL]);

      // with the free list empty, the slot a cancel confirm frees goes to an order right behind it
      sb.keep_commits = 1'b1;
      for (int d = -4; d <= 8; d++) begin
        int slot = live_slot();
        int session = rng.below(NUM_SESSIONS);
        int instrument = instrument_pool[rng.below(4)];
        bit [63:0] clordid;
        ptg_stimulus cancel;
        ptg_stimulus order;
        longint start = vif.cycle + 40;
        if ((d > -2 && d < 2) || slot < 0) continue;
        clordid = model.book.store[slot].clordid;
        cancel = report_for(model.book.store[slot].session, REPORT_CANCEL, clordid);
        cancel.start_cycle = start;
        order = make_order(session, ORDER_NEW, account_pool[rng.below(4)], instrument, SideBuy, 64'd10,
                           order_ticks(session, instrument), new_clordid(session));
        order.start_cycle = start + (cancel.beats() - 1) + ReportReady + d - CommitOffset;
        order.expect_reason = d > 0 ? REASON_NONE : REASON_BOOK_FULL;
        order.label = $sformatf("new order on a full book %0d cycles from a cancel confirm", d);
        reports.queue.push_back(cancel);
        orders.queue.push_back(order);
        settle();
        if (order.c0 + CommitOffset - report_commit(clordid, REPORT_CANCEL) != d)
          ptg_log::error($sformatf("order planned %0d cycles from the cancel confirm came %0d cycles from it",
                                   d, order.c0 + CommitOffset - report_commit(clordid, REPORT_CANCEL)));
        if (d < 0) begin
          // the freed slot is taken by one more order, so that the book is full again
          send(expecting(make_order(session, ORDER_NEW, account_pool[0], instrument, SideBuy, 64'd10,
                                    order_ticks(session, instrument), new_clordid(session)), REASON_NONE));
          settle();
        end
      end
      check_counters();
      readback_all(1'b1);
    endtask

    // a report that frees exposure or adds position, and an order on the same account or pair
    // committing 2 to 8 cycles before or after it
    task test_report_order_spacing();
      int account;
      int seller;
      int instrument;
      bit [63:0] ticks;
      int reached[int];
      configure(1'b1, 1'b0);
      account = account_pool[14];
      seller = account_pool[15];
      instrument = instrument_pool[14];
      sb.keep_commits = 1'b1;
      ticks = order_ticks(0, instrument);
      write_limits(account, 32'd1000, 32'd1000, 64'hffff_ffff_ffff_ffff, 64'hffff_ffff_ffff_ffff);
      settle_both_banks(1);
      for (int d = -8; d <= 8; d++) begin
        bit [63:0] held = new_clordid(0);
        bit [63:0] next = new_clordid(0);
        bit [63:0] bought = new_clordid(0);
        bit [63:0] sold = new_clordid(0);
        int pair_instrument = instrument_pool[16 + (d + 8) % 16];
        ptg_stimulus cancel;
        ptg_stimulus order;
        ptg_stimulus fill;
        ptg_stimulus sell;
        longint start;
        longint ready;
        if (d > -2 && d < 2) continue;

        // exposure: the cancel confirm of an order at the limit, and a new order needing the room
        send(expecting(make_order(0, ORDER_NEW, account, instrument, SideBuy, 64'd1000, ticks, held),
                       REASON_NONE));
        settle();
        cancel = report_for(0, REPORT_CANCEL, held);
        start = vif.cycle + 40;
        cancel.start_cycle = start;
        ready = start + (cancel.beats() - 1) + ReportReady;
        order = make_order(0, ORDER_NEW, account, instrument, SideBuy, 64'd1000, ticks, next);
        order.start_cycle = ready + d - CommitOffset;
        order.expect_reason = d > 0 ? REASON_NONE : REASON_EXPOSURE;
        order.label = $sformatf("order %0d cycles from the cancel confirm of an order at the limit", d);
        reports.queue.push_back(cancel);
        orders.queue.push_back(order);
        settle();
        reached[int'(order.c0 + CommitOffset - report_commit(held, REPORT_CANCEL))] = 1;
        check_entry(TableAccountExposure, account, ExposureWords, data_scratch);
        if (d > 0) send_report(report_for(0, REPORT_CANCEL, next));

        // position: a buy fill, and a sell that needs the position
        send(expecting(make_order(0, ORDER_NEW, seller, pair_instrument, SideBuy, 64'd100,
                                  order_ticks(0, pair_instrument), bought), REASON_NONE));
        settle();
        fill = report_for(0, REPORT_FILL, bought, 100);
        start = vif.cycle + 40;
        fill.start_cycle = start;
        ready = start + (fill.beats() - 1) + ReportReady;
        sell = make_order(0, ORDER_NEW, seller, pair_instrument, SideSell, 64'd100,
                          order_ticks(0, pair_instrument), sold);
        sell.start_cycle = ready + d - CommitOffset;
        sell.expect_reason = d > 0 ? REASON_NONE : REASON_SHORT_SELL;
        sell.label = $sformatf("sell %0d cycles from the fill that gives the position", d);
        reports.queue.push_back(fill);
        orders.queue.push_back(sell);
        settle();
        reached[100 + int'(sell.c0 + CommitOffset - report_commit(bought, REPORT_FILL))] = 1;
        check_order_state(0, sold, seller, pair_instrument);
      end
      for (int d = -8; d <= 8; d++) begin
        if (d > -2 && d < 2) continue;
        if (!reached.exists(d) || !reached.exists(100 + d))
          ptg_log::error($sformatf("order %0d cycles from the report not reached", d));
      end
      check_counters();
    endtask

    // order-side messages on one key six cycles apart, and a report ending an order with an
    // order on its key committing 2 to 8 cycles before or after it
    task test_same_key_spacing();
      int account;
      int instrument;
      bit [63:0] ticks;
      int reached[int];
      configure(1'b1, 1'b0);
      sb.keep_commits = 1'b1;
      account = account_pool[17];
      instrument = instrument_pool[17];
      ticks = order_ticks(0, instrument);
      for (int follower = 0; follower < 4; follower++) begin
        bit [63:0] clordid = new_clordid(0);
        longint start = vif.cycle + 20;
        ptg_stimulus first = make_order(0, ORDER_NEW, account, instrument, SideBuy, 64'd100, ticks, clordid);
        ptg_stimulus second;
        ptg_stimulus third;
        case (follower)
          0: second = expecting(make_order(0, ORDER_CANCEL, account, instrument, SideBuy, 64'd100, ticks,
                                           clordid), REASON_NONE, "cancel six cycles after its order");
          1: second = expecting(make_order(0, ORDER_REPLACE, account, instrument, SideBuy, 64'd200, ticks,
                                           clordid), REASON_NONE, "replace six cycles after its order");
          2: second = expecting(make_order(0, ORDER_NEW, account, instrument, SideBuy, 64'd100, ticks,
                                           clordid), REASON_DUPLICATE, "same ID six cycles later");
          default: second = expecting(make_order(0, ORDER_REPLACE, account, instrument, SideSell, 64'd200,
                                                 ticks, clordid), REASON_REPLACE_MISMATCH,
                                      "replace of another side six cycles after its order");
        endcase
        third = expecting(make_order(0, ORDER_REPLACE, account, instrument, SideBuy, 64'd300, ticks,
                                     clordid), follower == 1 ? REASON_REPLACE_PENDING : REASON_NONE,
                          "replace twelve cycles after the order");
        first.expect_reason = REASON_NONE;
        first.start_cycle = start;
        second.start_cycle = start + 6;
        third.start_cycle = start + 12;
        orders.queue.push_back(first);
        orders.queue.push_back(second);
        orders.queue.push_back(third);
        settle();
        if (third.c0 - first.c0 != 12)
          ptg_log::error($sformatf("same-key orders %0d cycles apart, planned 6 and 12", third.c0 - first.c0));
        check_order_state(0, clordid, account, instrument);
      end

      for (int d = -8; d <= 8; d++) begin
        bit [63:0] clordid = new_clordid(0);
        ptg_stimulus cancel;
        ptg_stimulus reuse;
        longint start;
        longint ready;
        if (d > -2 && d < 2) continue;
        send(expecting(make_order(0, ORDER_NEW, account, instrument, SideBuy, 64'd100, ticks, clordid),
                       REASON_NONE));
        settle();
        cancel = report_for(0, REPORT_CANCEL, clordid);
        start = vif.cycle + 40;
        cancel.start_cycle = start;
        ready = start + (cancel.beats() - 1) + ReportReady;
        reuse = make_order(0, ORDER_NEW, account, instrument, SideBuy, 64'd50, ticks, clordid);
        reuse.start_cycle = ready + d - CommitOffset;
        reuse.expect_reason = d > 0 ? REASON_NONE : REASON_DUPLICATE;
        reuse.label = $sformatf("new order on the ID %0d cycles from its cancel confirm", d);
        reports.queue.push_back(cancel);
        orders.queue.push_back(reuse);
        settle();
        reached[int'(reuse.c0 + CommitOffset - report_commit(clordid, REPORT_CANCEL))] = 1;
        check_order_state(0, clordid, account, instrument);
        if (d > 0) send_report(report_for(0, REPORT_CANCEL, clordid));
        settle();
      end
      for (int d = -8; d <= 8; d++)
        if ((d <= -2 || d >= 2) && !reached.exists(d))
          ptg_log::error($sformatf("new order %0d cycles from the cancel confirm not reached", d));
      check_counters();
    endtask

    // account and instrument of one pool entry, 1,000 shares a side, and the host write latency
    task setup_host_write_account(input int entry, output int account, output int instrument,
                                  output bit [63:0] ticks, output int latency);
      configure(1'b1, 1'b0);
      account = account_pool[entry];
      instrument = instrument_pool[entry];
      ticks = order_ticks(0, instrument);
      write_limits(account, 32'd1000, 32'd1000, 64'hffff_ffff_ffff_ffff, 64'hffff_ffff_ffff_ffff);
      settle_both_banks(1);
      host_write_latency(latency);
    endtask

    // a host exposure write and an order on that account committing 2 to 8 cycles before or after it
    task test_host_write_spacing();
      int account;
      int instrument;
      int latency;
      bit [63:0] ticks;
      int reached[int];
      setup_host_write_account(18, account, instrument, ticks, latency);
      for (int d = -8; d <= 8; d++) begin
        bit [31:0] zero[$] = '{0, 0, 0, 0, 0, 0, 0, 0};
        bit [31:0] near[$] = '{990, 0, 0, 0, 0, 0, 0, 0};
        ptg_stimulus order;
        longint accept;
        longint start;
        bit [1:0] response;
        words_t data;
        if (d > -2 && d < 2) continue;
        write_state(TableAccountExposure, account, zero, accept);
        settle();
        foreach (near[w]) reg_write(RegData0 + 12'(4 * w), near[w]);
        reg_write(RegTableIndex, 32'(account));
        start = vif.cycle + 40;
        order = make_order(0, ORDER_NEW, account, instrument, SideBuy, 64'd20, ticks, new_clordid(0));
        order.start_cycle = start + latency + HostReady + d - CommitOffset;
        order.expect_reason = d > 0 ? REASON_EXPOSURE : REASON_NONE;
        order.label = $sformatf("order %0d cycles from a host exposure write", d);
        orders.queue.push_back(order);
        write(RegTableControl, {19'b0, 5'(TableAccountExposure), 8'h01}, response, accept, 4'hf, start);
        if (response != RespOkay) ptg_log::error("exposure write answered SLVERR");
        settle();
        reached[int'(order.c0 + CommitOffset - (accept + HostReady))] = 1;
        check_entry(TableAccountExposure, account, ExposureWords, data);
      end
      foreach (reached[d])
        $display("order committed %s %0d cycles from the host write's ready cycle", d < 0 ? "-" : "+",
                 d < 0 ? -d : d);
      for (int d = -8; d <= 8; d++)
        if ((d <= -2 || d >= 2) && !reached.exists(d))
          ptg_log::error($sformatf("order %0d cycles from the host write not reached", d));
      check_counters();
    endtask

    // free-list RAM fault, applied by the checker bound into the free list
    task flip_free_slot(input int slot, output int words);
      free_fault_width = 0;
      while ((1 << free_fault_width) < model.num_orders) free_fault_width++;
      free_fault_depth = model.num_orders;
      free_fault_words = 0;
      free_fault_slot = slot;
      repeat (3) @(posedge vif.clk);
      words = free_fault_words;
      if (free_fault_slot >= 0) begin
        ptg_log::error("the free-list fault was not applied, the checker is not bound");
        free_fault_slot = -1;
      end
    endtask

    // new orders on random keys until the model's free list is empty
    task fill_book(input int accounts[$], input int instruments[$]);
      int rounds = 0;
      while (model.book.free_list.size() > 0 && rounds < 8) begin
        int count = model.book.free_list.size();
        for (int i = 0; i < count; i++) begin
          int session = rng.below(NUM_SESSIONS);
          int instrument = instruments[rng.below(instruments.size())];
          ptg_stimulus s = make_order(session, ORDER_NEW, accounts[rng.below(accounts.size())],
                                      instrument, SideBuy, 64'(rng.range(1, 100)),
                                      order_ticks(session, instrument), new_clordid(session));
          s.idle_before = 0;
          send(s, 8);
        end
        settle();
        rounds++;
      end
      if (model.book.free_list.size() > 0)
        ptg_log::error($sformatf("%0d free slots left after %0d rounds of new orders",
                                 model.book.free_list.size(), rounds));
    endtask

    function ptg_stimulus report_on_slot(int slot, int kind, bit [63:0] quantity = 1);
      return report_for(model.book.store[slot].session, kind, model.book.store[slot].clordid, quantity);
    endfunction

    // cancel confirms of a number of live orders, found in slot order
    task confirm_cancels(input int count);
      int done = 0;
      for (int slot = 0; slot < model.num_orders && done < count; slot++)
        if (model.book.store[slot].live) begin
          send_report(report_on_slot(slot, REPORT_CANCEL));
          done++;
        end
      settle();
    endtask

    task check_pair(input int pair, input int account);
      words_t data;
      check_entry(TablePosition, pair, PositionWords, data);
      check_entry(TableAccountExposure, account, ExposureWords, data);
    endtask

    // a free-list word with bad parity is dropped on its way to the book, and its slot stays lost
    // until reset
    task test_free_list_parity();
      int accounts[$];
      int instruments[$];
      int position;
      int lost;
      int words;
      int released;
      bit [31:0] data;
      configure(1'b1, 1'b0);
      egress.ready_percent = 100;
      notices.ready_percent = 100;
      audits.ready_percent = 100;
      accounts = account_pool[0:3];
      instruments = instrument_pool[0:3];

      // a few orders first, so that the bad word is not at the start of the ring
      for (int i = 0; i < 40; i++) begin
        int session = rng.below(NUM_SESSIONS);
        send(make_order(session, ORDER_NEW, accounts[rng.below(4)], instruments[0], SideBuy, 64'd10,
                        order_ticks(session, instruments[0]), new_clordid(session)));
      end
      settle();
      confirm_cancels(12);
      check_counters();

      // the bad word lies well behind the head, beyond any prefetch
      position = 16 + rng.below(48);
      lost = model.book.free_list[position];
      flip_free_slot(lost, words);
      $display("free-list words holding slot %0d (free-list position %0d) made bad: %0d", lost,
               position, words);
      if (words == 0) ptg_log::error($sformatf("no free-list word holds free slot %0d", lost));
      model.book.free_list.delete(position);

      // the book fills with one slot fewer, and one event is logged as table 14, index 0
      fill_book(accounts, instruments);
      model.parity_event(TableFreeList, 0);
      released = model.book.live_orders();
      $display("book full with %0d live orders on %0d slots, slot %0d lost", released,
               model.num_orders, lost);
      if (released != model.num_orders - 1 || model.book.store[lost].live)
        ptg_log::error($sformatf("%0d live orders with slot %0d lost, expected %0d", released, lost,
                                 model.num_orders - 1));
      for (int i = 0; i < 4; i++) begin
        int session = rng.below(NUM_SESSIONS);
        send(expecting(make_order(session, ORDER_NEW, accounts[0], instruments[0], SideBuy, 64'd10,
                                  order_ticks(session, instruments[0]), new_clordid(session)),
                       REASON_BOOK_FULL, "new order on the book that lost a slot"));
      end
      settle();
      check_counters();
      reg_read(RegIrqStatus, data);
      if (!data[0]) ptg_log::error("IRQ_STATUS.PARITY clear after a free-list parity event");

      // freed slots come back, the lost one does not
      confirm_cancels(100);
      fill_book(accounts, instruments);
      send(expecting(make_order(0, ORDER_NEW, accounts[0], instruments[0], SideBuy, 64'd10,
                                order_ticks(0, instruments[0]), new_clordid(0)), REASON_BOOK_FULL,
                     "new order after the freed slots are taken again"));
      settle();
      check_counters();
      readback_all(1'b1);

      // reset brings the slot back
      drain();
      reset_dut(8);
      wait_init();
      configure(1'b1, 1'b0);
      accounts = account_pool[0:3];
      instruments = instrument_pool[0:3];
      fill_book(accounts, instruments);
      released = model.book.live_orders();
      $display("after reset the book holds %0d live orders on %0d slots", released, model.num_orders);
      if (released != model.num_orders)
        ptg_log::error($sformatf("%0d live orders after reset, expected %0d", released,
                                 model.num_orders));
      check_counters();
    endtask

    // one pair takes every slot of the book, so that its 16-bit live count wraps to zero
    task test_live_count_wrap();
      int account;
      int instrument;
      int accounts[$];
      int instruments[$];
      int pair;
      int slot;
      int sent = 0;
      words_t data;
      configure(1'b1, 1'b0);
      egress.ready_percent = 100;
      notices.ready_percent = 100;
      audits.ready_percent = 100;
      account = account_pool[0];
      instrument = instrument_pool[0];

      // up to one short of the wrap
      for (int i = 0; i < model.num_orders - 1; i++) begin
        int session = rng.below(NUM_SESSIONS);
        ptg_stimulus s = make_order(session, ORDER_NEW, account, instrument, SideBuy,
                                    64'(rng.range(1, 100)), order_ticks(session, instrument),
                                    new_clordid(session));
        s.idle_before = 0;
        send(s, 8);
        sent++;
      end
      settle();
      pair = model.book.pair_index(account, instrument);
      $display("%0d new orders on pair %0d/%0d: %0d live, live count %0d", sent, account, instrument,
               model.book.live_orders(), pair < 0 ? -1 : model.book.position[pair].live_count);
      if (pair < 0) begin
        ptg_log::error("the pair holds no position entry");
        return;
      end
      check_pair(pair, account);

      // the last free slots, then the book is full with the count at zero
      accounts.push_back(account);
      instruments.push_back(instrument);
      fill_book(accounts, instruments);
      $display("book full: %0d live orders, live count %0d", model.book.live_orders(),
               model.book.position[pair].live_count);
      if (model.book.live_orders() != model.num_orders || model.book.position[pair].live_count != 0)
        ptg_log::error("the book did not fill with one pair");
      check_pair(pair, account);
      send(expecting(make_order(0, ORDER_NEW, account, instrument, SideBuy, 64'd1,
                                order_ticks(0, instrument), new_clordid(0)), REASON_BOOK_FULL,
                     "new order on a full book"));
      settle();

      // a full fill takes the count back below the wrap, a cancel confirm lowers it again, and a
      // new order in the freed slot raises it to 65,535
      slot = live_slot();
      send_report(report_on_slot(slot, REPORT_FILL, 64'(model.book.store[slot].open_quantity)));
      settle();
      check_pair(pair, account);
      slot = live_slot();
      send_report(report_on_slot(slot, REPORT_FILL));
      slot = live_slot();
      send_report(report_on_slot(slot, REPORT_CANCEL));
      settle();
      check_pair(pair, account);
      check_entry(TableOrderStore, slot, OrderWords, data);
      send(expecting(make_order(1, ORDER_NEW, account, instrument, SideSell, 64'd1,
                                order_ticks(1, instrument), new_clordid(1)), REASON_NONE,
                     "sell in the slot a cancel confirm freed"));
      settle();
      $display("after a fill, a cancel confirm and a new order: live count %0d, net %0d",
               model.book.position[pair].live_count, model.book.position[pair].net);
      check_pair(pair, account);
      check_counters();
    endtask

    // a report for an order under the race rule, answered either way by the gate
    task settle_race(input string what, inout int outcomes[2]);
      bit [31:0] unknown;
      if (model.racy_open.size() == 0) begin
        ptg_log::error($sformatf("%s: no report fell under the race rule", what));
        return;
      end
      reg_read(RegReportsUnknown, unknown);
      if (unknown == model.reports_unknown) begin
        model.settle_racy(1'b1);
        outcomes[1]++;
      end else if (unknown == model.reports_unknown + 1) begin
        model.settle_racy(1'b0);
        outcomes[0]++;
      end else begin
        ptg_log::error($sformatf("%s: REPORTS_UNKNOWN reads %0d, the model allows %0d or %0d", what,
                                 unknown, model.reports_unknown, model.reports_unknown + 1));
        model.settle_racy(1'b1);
      end
      if (model.racy_open.size() != 0)
        ptg_log::error($sformatf("%s: %0d more reports fell under the race rule", what,
                                 model.racy_open.size()));
    endtask

    // an order and a report planned to commit d cycles after it, and the distance reached
    task order_then_report(input ptg_stimulus order, input ptg_stimulus report, input int d,
                           input bit [63:0] clordid, input int kind, output longint distance);
      longint start = vif.cycle + 30;
      order.start_cycle = start;
      order.expect_reason = REASON_NONE;
      report.start_cycle = start + CommitOffset + d - ReportReady - (report.beats() - 1);
      orders.queue.push_back(order);
      reports.queue.push_back(report);
      settle();
      distance = report_commit(clordid, kind) - (order.c0 + CommitOffset);
    endtask

    // reports within 32 cycles of the insert of their order, and fills after a replace ack that
    // came within 32 cycles of its replace, each read back after the outcome the gate chose
    task test_race_unknown();
      int account;
      int instrument;
      bit [63:0] ticks;
      int kinds[5] = '{REPORT_FILL, REPORT_FILL, REPORT_CANCEL, REPORT_REJECT, REPORT_NEW_ACK};
      int outcomes[2] = '{0, 0};
      int reached[int];
      configure(1'b1, 1'b0);
      sb.keep_commits = 1'b1;
      model.racy_either = 1'b1;
      account = account_pool[3];
      instrument = instrument_pool[3];
      ticks = order_ticks(0, instrument);

      // a report right behind the new order
      for (int d = 2; d <= 34; d++) begin
        bit [63:0] clordid = new_clordid(0);
        int kind = kinds[d % 5];
        bit [63:0] quantity = d % 5 == 1 ? 64'd1000 : 64'd250;
        ptg_stimulus order = make_order(0, ORDER_NEW, account, instrument, d % 3 == 0 ? SideShort : SideBuy,
                                        64'd1000, ticks, clordid);
        longint distance;
        order_then_report(order, report_for(0, kind, clordid, quantity), d, clordid, kind, distance);
        reached[int'(distance)] = 1;
        if (distance < RaceWindow) settle_race($sformatf("report kind %0d %0d cycles after its insert", kind, distance), outcomes);
        else if (model.racy_open.size() != 0)
          ptg_log::error($sformatf("report %0d cycles after its insert held under the race rule", distance));
        check_order_state(0, clordid, account, instrument);
      end
      for (int d = 2; d < RaceWindow; d++)
        if (!reached.exists(d))
          ptg_log::error($sformatf("report %0d cycles after its insert not reached", d));
      $display("reports right behind their insert: %0d counted unknown, %0d applied", outcomes[0],
               outcomes[1]);

      // a fill after a replace ack that committed d cycles after its replace
      reached.delete();
      for (int d = 2; d <= 34; d += 4) begin
        bit [63:0] clordid = new_clordid(0);
        longint distance;
        int earlier[2] = outcomes;
        send(expecting(make_order(0, ORDER_NEW, account, instrument, SideBuy, 64'd1000, ticks, clordid),
                       REASON_NONE));
        settle();
        order_then_report(make_order(0, ORDER_REPLACE, account, instrument, SideBuy, 64'd600,
                                     ticks * 5 / 4, clordid),
                          report_for(0, REPORT_REPLACE_ACK, clordid), d, clordid,
                          REPORT_REPLACE_ACK, distance);
        reached[int'(distance)] = 1;
        if (model.racy_open.size() != 0)
          ptg_log::error($sformatf("replace ack %0d cycles after its replace held under the race rule",
                                   distance));
        check_order_state(0, clordid, account, instrument);

        // two partial fills, each allowed either outcome after a fast ack
        for (int f = 0; f < 2; f++) begin
          send_report(report_for(0, REPORT_FILL, clordid, 64'd100));
          settle();
          if (distance < RaceWindow) settle_race($sformatf("fill %0d after a replace ack %0d cycles after its replace", f, distance), outcomes);
          else if (model.racy_open.size() != 0)
            ptg_log::error($sformatf("fill after a replace ack %0d cycles after its replace held under the race rule",
                                     distance));
          check_order_state(0, clordid, account, instrument);
        end
        send_report(report_for(0, REPORT_CANCEL, clordid));
        settle();
        check_order_state(0, clordid, account, instrument);
        $display("replace ack %0d cycles after its replace: fills %0d unknown, %0d applied", distance,
                 outcomes[0] - earlier[0], outcomes[1] - earlier[1]);
      end
      $display("reports under the race rule: %0d counted unknown, %0d applied", outcomes[0], outcomes[1]);
      model.racy_either = 1'b0;
      check_counters();
      readback_all(1'b1);
    endtask

    // report commit: first cycle at or after ready that keeps 2 cycles from every order commit
    // and from the previous served commit
    static function longint served_at(longint ready, longint previous, longint order_commits[$]);
      longint t = ready > previous + CommitGap ? ready : previous + CommitGap;
      bit blocked;
      do begin
        blocked = 1'b0;
        foreach (order_commits[i])
          if (order_commits[i] >= t - 1 && order_commits[i] <= t + 1) blocked = 1'b1;
        if (blocked) t++;
      end while (blocked);
      return t;
    endfunction

    // two reports ended in end_last and race_last long after the report before them, the new
    // order starting in insert_c0 and, with other set, an unrelated order in other_c0
    static function reinsert_plan_t reinsert_schedule(longint end_last, longint race_last,
                                                      longint insert_c0, bit other,
                                                      longint other_c0);
      reinsert_plan_t p;
      longint commits[$];
      commits.push_back(insert_c0 + CommitOffset);
      if (other) commits.push_back(other_c0 + CommitOffset);
      p.end_sched = end_last;
      p.race_sched = race_last > end_last + ReportSpacing ? race_last : end_last + ReportSpacing;
      p.insert = insert_c0 + CommitOffset;
      p.end_commit = served_at(p.end_sched + ReportReady, LongintMin / 2, commits);
      p.race_commit = served_at(p.race_sched + ReportReady, p.end_commit, commits);
      return p;
    endfunction

    // the racing report's prefetch comes before the delete commits, and its commit after the
    // insert
    static function bit reinsert_window(reinsert_plan_t p);
      return p.race_sched + ReportPrefetchLast < p.end_commit && p.end_commit < p.insert &&
          p.insert < p.race_commit;
    endfunction

    // commit cycle of the n-th last committed report on the key, counted from 0
    function longint key_commit(bit [63:0] clordid, int back);
      for (int i = sb.committed_reports.size() - 1; i >= 0; i--)
        if (sb.committed_reports[i].present[FIELD_CLORDID] &&
            sb.committed_reports[i].value[FIELD_CLORDID] == clordid) begin
          if (back == 0) return sb.committed_reports[i].commit;
          back--;
        end
      return LongintMin;
    endfunction

    // The order of one account on a key ends by a report that commits after the prefetch of a
    // second report on the key, and a new order of another account takes the key before that
    // second report commits. With other_offset at zero or
    // above an unrelated order commits there and moves the first report's commit. Offsets count
    // from the first report's r_sched. The second report races its new order, so the gate may
    // apply it to that order or count it unknown, and any change to the old account is an error.
    task reinsert_case(input int index, input int other_offset, input int race_offset,
                       input int insert_offset, inout int outcomes[2], output bit landed);
      int session = 0;
      int other_session = 1;
      int end_kinds[4] = '{REPORT_FILL, REPORT_CANCEL, REPORT_FILL, REPORT_REJECT};
      int race_kinds[8] = '{REPORT_FILL, REPORT_CANCEL, REPORT_NEW_ACK, REPORT_FILL, REPORT_REJECT,
                            REPORT_REPLACE_ACK, REPORT_CANCEL_REJ, REPORT_REPLACE_REJ};
      int end_kind = end_kinds[index % 4];
      int race_kind = race_kinds[index % 8];
      int old_account = account_pool[20 + index % 4];
      int new_account = account_pool[24 + index % 4];
      int old_instrument = instrument_pool[20 + index % 4];
      int new_instrument = instrument_pool[24 + index % 4];
      int new_side = index % 3 == 1 ? SideShort : SideBuy;
      bit [63:0] clordid = new_clordid(session);
      bit [63:0] other_clordid = new_clordid(other_session);
      bit [63:0] end_quantity = end_kind == REPORT_FILL && index % 8 >= 4 ? 64'd700 : 64'd500;
      bit [63:0] race_quantity = index % 16 < 8 ? 64'd120 : 64'd300;
      int old_slot;
      int old_pair;
      longint start;
      reinsert_plan_t plan;
      ptg_stimulus ender;
      ptg_stimulus racer;
      ptg_stimulus insert;
      ptg_stimulus other = null;
      string what;

      send(expecting(make_order(session, ORDER_NEW, old_account, old_instrument, SideBuy, 64'd500,
                                order_ticks(session, old_instrument), clordid), REASON_NONE,
                     "order that ends before its key is taken again"));
      settle();
      old_slot = model.book.find_slot(session, clordid);
      old_pair = model.book.pair_index(old_account, old_instrument);

      start = vif.cycle + 60;
      ender = expecting(report_for(session, end_kind, clordid, end_quantity), REASON_NONE);
      racer = expecting(report_for(session, race_kind, clordid, race_quantity), REASON_NONE);
      insert = expecting(make_order(session, ORDER_NEW, new_account, new_instrument, new_side,
                                    64'd300, order_ticks(session, new_instrument), clordid),
                         REASON_NONE, "new order on the key of the ended order");
      ender.start_cycle = start - (ender.beats() - 1);
      racer.start_cycle = start + race_offset - (racer.beats() - 1);
      insert.start_cycle = start + insert_offset - CommitOffset;
      if (other_offset >= 0) begin
        other = expecting(make_order(other_session, ORDER_NEW, account_pool[28], instrument_pool[28],
                                     SideBuy, 64'd10, order_ticks(other_session, instrument_pool[28]),
                                     other_clordid), REASON_NONE,
                          "order that moves the ending report's commit");
        other.start_cycle = start + other_offset - CommitOffset;
      end
      reports.queue.push_back(ender);
      reports.queue.push_back(racer);
      if (other != null && other_offset < insert_offset) orders.queue.push_back(other);
      orders.queue.push_back(insert);
      if (other != null && other_offset > insert_offset) orders.queue.push_back(other);
      settle();

      // the window, from the cycles the drivers recorded
      plan = reinsert_schedule(ender.c0 + ender.beats() - 1, racer.c0 + racer.beats() - 1,
                               insert.c0, other != null, other != null ? other.c0 : 0);
      landed = reinsert_window(plan);
      what = $sformatf("case %0d: r_sched %0d and %0d, end commit %0d, insert %0d, race commit %0d",
                       index, plan.end_sched, plan.race_sched, plan.end_commit, plan.insert,
                       plan.race_commit);
      $display("%s, report kinds %0d and %0d, %s", what, end_kind, race_kind,
               landed ? string'("in the window") : string'("outside the window"));
      if (key_commit(clordid, 1) != plan.end_commit || key_commit(clordid, 0) != plan.race_commit)
        ptg_log::error($sformatf("%s: the scoreboard commits the reports in %0d and %0d", what,
                                 key_commit(clordid, 1), key_commit(clordid, 0)));
      if (!landed)
        ptg_log::error($sformatf("%s: not in the window planned", what));

      // the racing report applied to the new order or counted unknown, and nothing else
      settle_race(what, outcomes);
      check_order_state(session, clordid, new_account, new_instrument);
      check_entry(TableOrderStore, old_slot, OrderWords, data_scratch);
      check_entry(TableAccountExposure, old_account, ExposureWords, data_scratch);
      if (old_pair >= 0) check_entry(TablePosition, old_pair, PositionWords, data_scratch);
      check_counters();

      // the next case starts without live orders of this one
      if (model.book.find_slot(session, clordid) >= 0)
        send_report(report_for(session, REPORT_CANCEL, clordid));
      if (other != null) send_report(report_for(other_session, REPORT_CANCEL, other_clordid));
      settle();
    endtask

    // a report whose key is deleted and inserted again between its prefetch and its commit, over
    // the whole window: the first report's commit moved by 0 to 3 cycles, the racing report 6 to
    // 10 cycles behind it, and the insert in every cycle that the commit rules leave between
    // the two commits
    task test_race_reinsert();
      int others[4] = '{-1, ReportReady - 1, ReportReady, ReportReady + 1};
      int outcomes[2] = '{0, 0};
      int cases = 0;
      int landed_cases = 0;
      configure(1'b1, 1'b0);
      sb.keep_commits = 1'b1;
      model.racy_either = 1'b1;
      foreach (others[o])
        for (int race = ReportSpacing; race <= ReportSpacing + 4; race++)
          for (int insert = ReportReady; insert <= ReportReady + race + 4; insert++) begin
            reinsert_plan_t plan;
            bit landed;
            if (others[o] >= 0 && insert - others[o] < FirstBeatSpacing &&
                others[o] - insert < FirstBeatSpacing)
              continue;
            plan = reinsert_schedule(1000, 1000 + race, 1000 + insert - CommitOffset, others[o] >= 0,
                                     1000 + others[o] - CommitOffset);
            if (!reinsert_window(plan)) continue;
            reinsert_case(cases, others[o], race, insert, outcomes, landed);
            cases++;
            if (landed) landed_cases++;
          end
      $display("reports racing a delete and a reinsert of their key: %0d cases, %0d in the window, %0d counted unknown, %0d applied to the new order",
               cases, landed_cases, outcomes[0], outcomes[1]);
      if (landed_cases == 0) ptg_log::error("no case reached the window");
      model.racy_either = 1'b0;
      check_counters();
      readback_all(1'b1);
    endtask

    // kill bits and KILL_STATUS as the model has them
    task check_kill_state(input int accounts[$], input string when);
      bit [31:0] low = '0;
      bit [31:0] high = '0;
      for (int s = 0; s < 32; s++) begin
        low[s] = model.kill_latest(KILL_SESSION, s);
        high[s] = model.kill_latest(KILL_SESSION, s + 32);
      end
      reg_check(RegKillStatus, {31'b0, model.kill_latest(KILL_GLOBAL, 0)}, {"KILL_STATUS ", when});
      reg_check(RegSessionKillLow, low, {"SESSION_KILL_LO ", when});
      reg_check(RegSessionKillHigh, high, {"SESSION_KILL_HI ", when});
      foreach (accounts[i]) begin
        reg_write(RegAccountKillIndex, 32'(accounts[i]));
        reg_check(RegAccountKillState, {31'b0, model.kill_latest(KILL_ACCOUNT, accounts[i])},
                  $sformatf("ACCOUNT_KILL_STATE of account %0d %s", accounts[i], when));
      end
      reg_check(RegIrqStatus, {29'b0, model.irq_status}, {"IRQ_STATUS ", when});
    endtask

    // kill state read back, then an order that the kills must or must not stop
    task kill_state_probe(input int accounts[$], input string when, input ptg_stimulus order,
                          input reason_e reason);
      settle();
      check_kill_state(accounts, when);
      send(expecting(order, reason, {"order ", when}));
      settle();
    endtask

    // KILL_CONTROL writes with scope 3 change no kill bit, whatever the state and the id
    task test_kill_scope_three();
      int session = 5;
      int account;
      int instrument;
      int accounts[$];
      bit [63:0] ticks;
      longint accept;
      configure(1'b1, 1'b0);
      account = account_pool[6];
      instrument = instrument_pool[6];
      accounts = '{account, account_pool[7], 0, num_accounts - 1};
      ticks = order_ticks(session, instrument);

      // nothing set
      for (int set = 0; set < 2; set++)
        foreach (accounts[i]) kill_write(3, accounts[i], set[0], accept);
      kill_write(3, session, 1'b1, accept);
      kill_state_probe(accounts, "after scope 3 writes with no kill set",
                       make_order(session, ORDER_NEW, account, instrument, SideBuy, 64'd10, ticks,
                                  new_clordid(session)), REASON_NONE);

      // every scope set, then cleared through scope 3 with the matching ids
      kill_write(KILL_GLOBAL, 0, 1'b1, accept);
      kill_write(KILL_SESSION, session, 1'b1, accept);
      kill_write(KILL_ACCOUNT, account, 1'b1, accept);
      settle();
      reg_write(RegIrqStatus, 32'h7);
      kill_write(3, 0, 1'b0, accept);
      kill_write(3, session, 1'b0, accept);
      kill_write(3, account, 1'b0, accept);
      kill_state_probe(accounts, "after scope 3 clears with every scope killed",
                       make_order(session, ORDER_NEW, account, instrument, SideBuy, 64'd10, ticks,
                                  new_clordid(session)), REASON_KILLED);

      // only the account killed, scope 3 sets aimed at the session and the global kill
      kill_write(KILL_GLOBAL, 0, 1'b0, accept);
      kill_write(KILL_SESSION, session, 1'b0, accept);
      settle();
      reg_write(RegIrqStatus, 32'h7);
      kill_write(3, session, 1'b1, accept);
      kill_write(3, 0, 1'b1, accept);
      kill_state_probe(accounts, "after scope 3 sets with the account killed",
                       make_order(session + 1, ORDER_NEW, account_pool[7], instrument, SideBuy, 64'd10,
                                  order_ticks(session + 1, instrument), new_clordid(session + 1)),
                       REASON_NONE);
      kill_write(KILL_ACCOUNT, account, 1'b0, accept);
      settle();
      check_kill_state(accounts, "at the end");
      check_counters();
    endtask

    // reports offered with no idle cycle between them, so that the ingress holds tready low
    // until six cycles after the previous first beat
    task test_report_spacing();
      ptg_stimulus sent[$];
      int lengths[$];
      int spaced = 0;
      configure(1'b1, 1'b0);
      reports.min_spacing = 0;
      sb.clear_statistics();
      for (int i = 0; i < 60; i++) begin
        int session = rng.below(NUM_SESSIONS);
        int kind = rng.chance(50) ? REPORT_FILL : REPORT_CANCEL;
        int shortest = int'(report_template(session, kind).min_length);
        int length = i % 3 == 0 ? shortest : rng.range(shortest, 64);
        ptg_stimulus s = clean_report(session, kind, length);
        // a length the template does not allow is a length fault, which the model decides
        if (length != shortest) s.expect_reason = -1;
        s.idle_before = i % 20 == 0 ? 12 : 0;
        sent.push_back(s);
        send_report(s, 2);
      end
      drain();
      for (int i = 1; i < sent.size(); i++) begin
        longint distance = sent[i].c0 - sent[i-1].c0;
        int beats = sent[i-1].beats();
        if (sent[i].c0 < 0 || sent[i-1].c0 < 0) begin
          ptg_log::error($sformatf("report %0d or %0d never started", i - 1, i));
          continue;
        end
        if (sent[i].idle_before > 0) continue;
        if (distance < FirstBeatSpacing)
          ptg_log::error($sformatf("report %0d started %0d cycles after report %0d", i, distance, i - 1));
        if (beats < FirstBeatSpacing && distance == FirstBeatSpacing) spaced++;
        if (beats >= FirstBeatSpacing && distance != beats)
          ptg_log::error($sformatf("report %0d of %0d beats held, the next started %0d cycles later",
                                   i - 1, beats, distance));
      end
      $display("reports %0d, cycles with report tvalid high and tready low %0d, back-to-back short reports spaced 6 cycles apart %0d",
               sb.reports, sb.report_stalls, spaced);
      if (sb.report_stalls == 0 || spaced == 0)
        ptg_log::error("no report was held at its first beat");
      reports.min_spacing = FirstBeatSpacing;
      check_counters();
    endtask

    // a notice stream stopped until the ingress holds orders back, then released
    task test_notice_hold();
      ptg_stimulus sent[$];
      int session = 9;
      int instrument;
      int accepted = 0;
      longint accept;
      configure(1'b1, 1'b0);
      instrument = instrument_pool[2];
      egress.ready_percent = 100;
      audits.ready_percent = 100;
      notices.ready_percent = 0;
      sb.clear_statistics();
      kill_write(KILL_SESSION, session, 1'b1, accept);
      settle();
      for (int i = 0; i < 80; i++) begin
        ptg_stimulus s = make_order(session, ORDER_NEW, account_pool[i % 4], instrument, SideBuy, 64'd10,
                                    order_ticks(session, instrument), new_clordid(session));
        s = expecting(s, REASON_KILLED, "order of a killed session with the notice stream stopped");
        sent.push_back(s);
        send(s, 100);
      end
      repeat (3000) @(posedge vif.clk);
      foreach (sent[i]) if (sent[i].c0 >= 0) accepted++;
      $display("orders accepted with the notice stream stopped %0d of %0d, boundary cycles held %0d",
               accepted, sent.size(), sb.boundary_stalls);
      if (accepted == 0 || accepted >= sent.size())
        ptg_log::error($sformatf("%0d of %0d orders accepted with the notice stream stopped", accepted,
                                 sent.size()));
      notices.ready_percent = 100;
      drain();
      kill_write(KILL_SESSION, session, 1'b0, accept);
      settle();
      notices.ready_percent = 30;
      for (int i = 0; i < 40; i++) begin
        ptg_stimulus s = make_order(session, ORDER_NEW, account_pool[i % 4], instrument, SideBuy,
                                    64'(i % 2 == 0 ? 10 : 0), order_ticks(session, instrument),
                                    new_clordid(session));
        send(s, 8);
      end
      drain();
      notices.ready_percent = 100;
      check_counters();
    endtask

    // a bad session entry and a bad report template, each met by a report
    task report_parity_case(input int table_id, input int index, input int session,
                            input bit [31:0] words[$]);
      ptg_stimulus bad;
      reg_write(RegParityLog, 32'h0);
      reg_write(RegIrqStatus, 32'h7);
      reg_write(RegParityInject, {23'b0, 1'b1, 3'b0, 5'(table_id)});
      table_write(table_id, index, words);
      commit_and_settle();
      bad = clean_report(session, REPORT_FILL, int'(report_template(session, REPORT_FILL).min_length));
      bad.expect_reason = REASON_PARITY;
      send_report(bad);
      send_report(clean_report(session + 1, REPORT_CANCEL,
                               int'(report_template(session + 1, REPORT_CANCEL).min_length)));
      drain();
      reg_check(RegReportsInvalid, model.reports_invalid, "REPORTS_INVALID after a report on a bad entry");
      reg_check(RegParityCount, model.parity_count, "PARITY_COUNT");
      reg_check(RegParityLog, model.parity_log(), "PARITY_LOG");
      reg_check(RegIrqStatus, {29'b0, model.irq_status}, "IRQ_STATUS");
      if (model.parity_log_table != 5'(table_id))
        ptg_log::error($sformatf("the model logged table %0d for a report on a bad table %0d entry",
                                 model.parity_log_table, table_id));

      // repair both banks, and the report is valid again
      table_write(table_id, index, words);
      commit_and_settle();
      table_write(table_id, index, words);
      send_report(clean_report(session, REPORT_FILL, int'(report_template(session, REPORT_FILL).min_length)));
      drain();
      check_counters();
    endtask

    task test_report_parity();
      int session = 3;
      int layout;
      int template_index;
      bit [31:0] words[$];
      configure(1'b1, 1'b0);
      reg_write(RegIrqMask, 32'h1);
      layout = traffic.session_layout(session);
      report_parity_case(TableSessionConfig, session, session, '{{29'b0, 2'(layout), 1'b1}, 32'h0, 32'h0});
      template_index = traffic.find_template(TableReportTemplate, layout, REPORT_FILL);
      for (int w = 0; w < 8; w++)
        words.push_back(template_word(traffic.template_at(TableReportTemplate, template_index), w));
      report_parity_case(TableReportTemplate, template_index, session, words);
    endtask

    // a cancel confirm and a host exposure write ready in the same cycle, the report first, and
    // an order on that account committing from 4 cycles before to 6 cycles after them
    task test_report_host_wait();
      int account;
      int instrument;
      int latency;
      bit [63:0] ticks;
      int waits[int];
      sb.keep_commits = 1'b1;
      setup_host_write_account(19, account, instrument, ticks, latency);
      for (int d = -4; d <= 6; d++) begin
        bit [31:0] zero[$] = '{0, 0, 0, 0, 0, 0, 0, 0};
        bit [31:0] staged[$] = '{10, 0, 0, 0, 0, 0, 0, 0};
        bit [63:0] held = new_clordid(0);
        bit [63:0] next = new_clordid(0);
        ptg_stimulus cancel;
        ptg_stimulus order;
        ptg_verdict confirm;
        longint accept;
        longint start;
        longint ready;
        bit [1:0] response;
        words_t data;

        // an order at the limit, then the staged exposure write
        write_state(TableAccountExposure, account, zero, accept);
        settle();
        send(expecting(make_order(0, ORDER_NEW, account, instrument, SideBuy, 64'd1000, ticks, held),
                       REASON_NONE));
        settle();
        foreach (staged[w]) reg_write(RegData0 + 12'(4 * w), staged[w]);
        reg_write(RegTableIndex, 32'(account));

        // the confirm frees the room that the next order needs
        cancel = report_for(0, REPORT_CANCEL, held);
        start = vif.cycle + 40;
        cancel.start_cycle = start;
        ready = start + (cancel.beats() - 1) + ReportReady;
        order = make_order(0, ORDER_NEW, account, instrument, SideBuy, 64'd1000, ticks, next);
        order.start_cycle = ready + d - CommitOffset;
        // the staged 10 shares leave no room, so the order passes only between the two commits
        order.expect_reason = d == CommitGap || d == CommitGap + 1 ? REASON_NONE : REASON_EXPOSURE;
        order.label = $sformatf("order %0d cycles from a tied cancel confirm and exposure write", d);
        reports.queue.push_back(cancel);
        orders.queue.push_back(order);
        sb.worst_service_delay = 0;
        write(RegTableControl, {19'b0, 5'(TableAccountExposure), 8'h01}, response, accept, 4'hf,
              ready - HostReady - latency);
        if (response != RespOkay) ptg_log::error("exposure write answered SLVERR");
        settle();
        check_entry(TableAccountExposure, account, ExposureWords, data);

        confirm = sb.committed_reports.size() > 0 ? sb.committed_reports[$] : null;
        if (confirm == null || confirm.ready != ready || accept + HostReady != ready ||
            order.c0 + CommitOffset - ready != d)
          ptg_log::error($sformatf("offset %0d: confirm ready in %0d, exposure write in %0d, order commit in %0d, planned %0d, %0d and %0d",
                                   d, confirm == null ? -1 : confirm.ready, accept + HostReady,
                                   order.c0 + CommitOffset, ready, ready, ready + d));
        else
          waits[d] = sb.worst_service_delay;
      end
      foreach (waits[d])
        $display("order commit %s%0d cycles from the tie: longest wait from ready to commit %0d cycles",
                 d < 0 ? "-" : "+", d < 0 ? -d : d, waits[d]);
      if (!waits.exists(3) || waits[3] != 5)
        ptg_log::error("the exposure write never waited behind both the confirm and the order commit");
      check_counters();
    endtask

    // an order on a bad instrument entry while the host reads a bad account entry, the read
    // started one cycle later in each round so that the two events meet in one cycle
    task test_parity_together();
      int session = 4;
      int instrument;
      int account;
      int bad_account;
      bit [31:0] instrument_words[$];
      bit [31:0] account_words[$];
      configure(1'b1, 1'b0);
      instrument = instrument_pool[8];
      account = account_pool[8];
      bad_account = account_pool[9];
      instrument_words = '{instrument_word0(1'b1, 1'b0, 10000), 32'hffff_ffff};
      for (int w = 0; w < 12; w++)
        account_words.push_back(account_words_of(1'b1, 64'hffff_ffff_ffff_ffff, 32'hffff_ffff,
                                                 32'hffff_ffff, 64'hffff_ffff_ffff_ffff,
                                                 64'hffff_ffff_ffff_ffff, w));
      reg_write(RegParityInject, {23'b0, 1'b1, 3'b0, 5'(TableInstrumentConfig)});
      table_write(TableInstrumentConfig, instrument, instrument_words);
      reg_write(RegParityInject, {23'b0, 1'b1, 3'b0, 5'(TableAccountConfig)});
      table_write(TableAccountConfig, bad_account, account_words);
      commit_and_settle();

      // the first event is logged, so the log does not depend on the order of later ones
      reg_write(RegParityLog, 32'h0);
      send(expecting(clean_order(session, ORDER_NEW, 48, instrument, account), REASON_PARITY));
      drain();
      reg_check(RegParityLog, model.parity_log(), "PARITY_LOG after the first order on a bad entry");

      reg_write(RegTableIndex, 32'(bad_account));
      for (int offset = -8; offset <= 40; offset++) begin
        ptg_stimulus s = expecting(clean_order(session, ORDER_NEW, 48, instrument, account),
                                   REASON_PARITY, $sformatf("order with a host read %0d cycles after its c0",
                                                            offset));
        longint start = vif.cycle + 20;
        longint accept;
        bit [1:0] response;
        s.start_cycle = start;
        orders.queue.push_back(s);
        write(RegTableControl, {19'b0, 5'(TableAccountConfig), 8'h02}, response, accept, 4'hf,
              start + offset);
        if (response != RespOkay)
          ptg_log::error($sformatf("read of a bad account entry answered %0d", response));
        drain();
        wait_idle_status(accept, TableAccessLimit);
        if (s.c0 != start)
          ptg_log::error($sformatf("order planned for cycle %0d started in %0d", start, s.c0));
      end
      reg_check(RegParityCount, model.parity_count, "PARITY_COUNT after the reads beside orders");

      // repair both banks
      table_write(TableInstrumentConfig, instrument, instrument_words);
      table_write(TableAccountConfig, bad_account, account_words);
      commit_and_settle();
      table_write(TableInstrumentConfig, instrument, instrument_words);
      table_write(TableAccountConfig, bad_account, account_words);
      check_counters();
    endtask

    virtual task run_state(input string name, output bit found);
      found = 1'b1;
      case (name)
        "state_random": test_state_random(3000, 1'b1);
        "limit_race": test_limit_race();
        "fill_replace_race": test_fill_replace_race();
        "replace_ack_fill": test_replace_ack_fill();
        "replace_pending": test_replace_pending();
        "bank_commit_exposure": test_bank_commit_exposure();
        "position_full": test_position_full();
        "position_live_counts": test_position_live_counts();
        "ended_pending_duplicate": test_ended_pending_duplicate();
        "report_load": test_report_load();
        "kill_timing": test_kill_timing();
        "kill_account_range": test_kill_account_range();
        "state_parity": test_state_parity();
        "state_tables": test_state_tables();
        "book_full": test_book_full(65536);
        "book_exhaust": test_book_exhaust();
        "report_order_spacing": test_report_order_spacing();
        "same_key_spacing": test_same_key_spacing();
        "host_write_spacing": test_host_write_spacing();
        "state_random_sampled": test_state_random(3000, 1'b1, 256);
        "free_list_parity": test_free_list_parity();
        "live_count_wrap": test_live_count_wrap();
        "race_unknown": test_race_unknown();
        "race_reinsert": test_race_reinsert();
        "kill_scope_three": test_kill_scope_three();
        "report_spacing": test_report_spacing();
        "notice_hold": test_notice_hold();
        "report_parity": test_report_parity();
        "report_host_wait": test_report_host_wait();
        "parity_together": test_parity_together();
        default: found = 1'b0;
      endcase
    endtask
  endclass

endpackage
