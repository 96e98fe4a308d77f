package ptg_test_pkg;
  import ptg_pkg::*;
  import ptg_model_pkg::*;
  import ptg_tb_pkg::*;
  import ptg_exchange_pkg::*;

  localparam int DrainLimit = 100000;
  localparam int ResetSearchLimit = 50000;

  typedef struct {
    int        table_id;
    int        index;
    bit [31:0] words[$];
  } config_write_t;

  class ptg_tests;
    virtual ptg_tb_if vif;
    int num_accounts;
    int num_instruments;
    ptg_model model;
    ptg_scoreboard sb;
    ptg_random rng;
    ptg_traffic traffic;
    ptg_stream_port orders;
    ptg_stream_port reports;
    ptg_ref_port refs;
    ptg_host_port host;
    ptg_sink_control egress;
    ptg_sink_control notices;
    ptg_sink_control audits;
    ptg_exchange exchange;
    bit exchange_running;
    bit exchange_fill;
    string cases_dir;
    bit running;
    bit finished;
    bit config_busy;
    bit background;
    bit host_background;
    config_write_t config_log[$];
    int account_pool[$];
    int instrument_pool[$];

    // instruments and account kept out of the background traffic for the collar boundary orders
    int collar_instruments[$];
    longint collar_references[$];
    longint collar_margins[$];
    int collar_account;
    int collar_orders;

    function new(virtual ptg_tb_if vif, ptg_model model, ptg_scoreboard sb, bit [63:0] seed);
      ptg_random traffic_rng;
      this.vif = vif;
      this.model = model;
      this.sb = sb;
      num_accounts = model.num_accounts;
      num_instruments = model.num_instruments;
      rng = new(seed);
      traffic_rng = new(rng.next());
      traffic = new(model, traffic_rng);
      orders = new();
      reports = new();
      reports.min_spacing = FirstBeatSpacing;
      refs = new();
      host = new();
      egress = new(rng.next());
      notices = new(rng.next());
      audits = new(rng.next());
      exchange = new(model, traffic, reports, rng.next());
      sb.listener = exchange;
    endfunction

    // host accesses, each through the pin-level host model
    task write(input bit [11:0] address, input bit [31:0] data, output bit [1:0] response,
               output longint accept, input bit [3:0] strobe = 4'hf, input longint start = 0);
      ptg_host_request request = new();
      request.write = 1'b1;
      request.address = address;
      request.data = data;
      request.strobe = strobe;
      request.start_cycle = start;
      host.writes.push_back(request);
      while (!request.done) @(posedge vif.clk);
      response = request.response;
      accept = request.accept;
    endtask

    task read(input bit [11:0] address, output bit [31:0] data, output bit [1:0] response,
              input longint start = 0);
      ptg_host_request request = new();
      request.address = address;
      request.start_cycle = start;
      host.reads.push_back(request);
      while (!request.done) @(posedge vif.clk);
      data = request.data;
      response = request.response;
    endtask

    // host access layer
    task reg_write(input bit [11:0] address, input bit [31:0] data,
                   input bit [1:0] expected = RespOkay);
      bit [1:0] response;
      longint accept;
      write(address, data, response, accept);
      if (response != expected)
        ptg_log::error($sformatf("write 0x%03h = 0x%08h answered %0d, expected %0d", address, data,
                                 response, expected));
    endtask

    task reg_read(input bit [11:0] address, output bit [31:0] data);
      bit [1:0] response;
      read(address, data, response);
    endtask

    task reg_check(input bit [11:0] address, input bit [31:0] expected, input string name);
      bit [31:0] data;
      reg_read(address, data);
      if (data != expected)
        ptg_log::error($sformatf("%s (0x%03h) reads 0x%08h, expected 0x%08h", name, address, data, expected));
    endtask

    task wait_idle_status(input longint since, input int limit);
      bit [31:0] status;
      do begin
        reg_read(RegStatus, status);
      end while ((status[StatusTableBusy] || status[StatusShadowHold]) && vif.cycle - since < limit + 32);
      if (status[StatusTableBusy] || status[StatusShadowHold])
        ptg_log::error($sformatf("STATUS 0x%08h still busy %0d cycles after cycle %0d", status,
                                 vif.cycle - since, since));
    endtask

    task table_write(input int table_id, input int index, input bit [31:0] words[$]);
      bit [1:0] response;
      longint accept;
      wait_idle_status(vif.cycle, TableAccessLimit + ShadowHoldCycles);
      for (int w = 0; w < ptg_tables::words(table_id); w++) begin
        bit [31:0] word = w < words.size() ? words[w] : 32'h0;
        if (word != model.staging[w]) reg_write(RegData0 + 12'(4 * w), word);
      end
      if (model.table_index != 20'(index)) reg_write(RegTableIndex, 32'(index));
      write(RegTableControl, {19'b0, 5'(table_id), 8'h01}, response, accept);
      if (response != RespOkay)
        ptg_log::error($sformatf("table write %0d[%0d] answered %0d", table_id, index, response));
      wait_idle_status(accept, TableAccessLimit);
    endtask

    task table_read(input int table_id, input int index, input bit active,
                    output bit [31:0] words[STAGING_WORDS]);
      bit [1:0] response;
      longint accept;
      wait_idle_status(vif.cycle, TableAccessLimit + ShadowHoldCycles);
      reg_write(RegTableIndex, 32'(index));
      write(RegTableControl, {19'b0, 5'(table_id), 6'b0, active, 1'b0}, response, accept);
      if (response != RespOkay)
        ptg_log::error($sformatf("table read %0d[%0d] answered %0d", table_id, index, response));
      wait_idle_status(accept, TableAccessLimit);
      for (int w = 0; w < STAGING_WORDS; w++) reg_read(RegData0 + 12'(4 * w), words[w]);
    endtask

    task config_write(input int table_id, input int index, input bit [31:0] words[$]);
      config_write_t c;
      c.table_id = table_id;
      c.index = index;
      c.words = words;
      config_log.push_back(c);
      table_write(table_id, index, words);
    endtask

    // the other bank gets the same banked entries, in the same order
    task replay_config();
      foreach (config_log[i])
        if (ptg_tables::banked(config_log[i].table_id))
          table_write(config_log[i].table_id, config_log[i].index, config_log[i].words);
    endtask

    task commit(output longint accept);
      bit [1:0] response;
      wait_idle_status(vif.cycle, TableAccessLimit + ShadowHoldCycles);
      write(RegCommit, 32'h1, response, accept);
      if (response != RespOkay) ptg_log::error($sformatf("COMMIT answered %0d", response));
    endtask

    task commit_and_settle();
      longint accept;
      commit(accept);
      wait_idle_status(accept, ShadowHoldCycles + BankSwitchDelay);
    endtask

    task load_file(input string name);
      int fd;
      string token;
      string line;
      int table_id;
      int index;
      int count;
      bit [31:0] word;
      bit [31:0] words[$];
      fd = $fopen({cases_dir, "/", name}, "r");
      if (fd == 0) begin
        ptg_log::error($sformatf("cannot open %s/%s", cases_dir, name));
        finish();
      end
      while ($fscanf(fd, "%s", token) == 1) begin
        if (token.substr(0, 0) == "#") begin
          void'($fgets(line, fd));
          continue;
        end
        if (token != "entry" || $fscanf(fd, "%d %d %d", table_id, index, count) != 3) begin
          ptg_log::error($sformatf("%s: cannot parse '%s'", name, token));
          finish();
        end
        words.delete();
        for (int i = 0; i < count; i++) begin
          if ($fscanf(fd, "%h", word) != 1) begin
            ptg_log::error($sformatf("%s: entry %0d[%0d] has fewer than %0d words", name, table_id,
                                     index, count));
            finish();
          end
          words.push_back(word);
        end
        config_write(table_id, index, words);
      end
      $fclose(fd);
    endtask

    // reset and init
    task reset_dut(input int cycles);
      @(posedge vif.clk);
      vif.rst_n <= 1'b0;
      repeat (cycles) @(posedge vif.clk);
      vif.rst_n <= 1'b1;
    endtask

    task wait_init();
      bit [31:0] status;
      longint start = vif.cycle;
      do begin
        reg_read(RegStatus, status);
      end while (!status[StatusInitDone] && vif.cycle - start < sb.init_limit + 400);
      if (!status[StatusInitDone]) begin
        ptg_log::error($sformatf("STATUS.INIT_DONE not set %0d cycles after reset", vif.cycle - start));
        finish();
      end
    endtask

    task check_identity();
      reg_check(RegId, IdValue, "ID");
      reg_check(RegVersion, VersionValue, "VERSION");
      reg_check(RegFeatures, model.features(), "FEATURES");
    endtask

    task drain(input int limit = DrainLimit);
      longint start = vif.cycle;
      while ((orders.busy() || reports.busy() || refs.busy() || !sb.idle()) &&
             vif.cycle - start < limit)
        @(posedge vif.clk);
      repeat (4) @(posedge vif.clk);
      if (orders.busy() || reports.busy() || refs.busy() || !sb.idle())
        ptg_log::error($sformatf("drain timed out after %0d cycles: %0d orders, %0d reports, %0d price updates queued, %s",
                                 limit, orders.queue.size(), reports.queue.size(), refs.queue.size(),
                                 sb.pending_text()));
    endtask

    task check_counters();
      bit [31:0] data;
      for (int r = 0; r < NUM_REASONS; r++)
        reg_check(RegVerdictCount + 12'(4 * r), model.verdict_count[r],
                  $sformatf("VERDICT_COUNT[%0d]", r));
      reg_check(RegReportsInvalid, model.reports_invalid, "REPORTS_INVALID");
      reg_check(RegReportsUnknown, model.reports_unknown, "REPORTS_UNKNOWN");
      for (int k = 0; k < NUM_REPORT_KINDS; k++)
        reg_check(RegReportsByKind + 12'(4 * k), model.reports_by_kind[k],
                  $sformatf("REPORTS_BY_KIND[%0d]", k));
      reg_check(RegParityCount, model.parity_count, "PARITY_COUNT");
      reg_check(RegParityLog, model.parity_log(), "PARITY_LOG");
      reg_check(RegCancelsGenerated, 32'h0, "CANCELS_GENERATED");
    endtask

    // $finish lets the current time step complete, so a second call must do nothing
    task finish();
      if (finished) return;
      finished = 1'b1;
      running = 1'b0;
      if (sb != null) sb.summary();
      if (ptg_log::errors == 0) begin
        $display("TEST PASSED");
        $finish;
      end else begin
        $display("%0d errors", ptg_log::errors);
        $display("TEST FAILED");
        $fatal(1, "TEST FAILED");
      end
    endtask

    // table contents
    function bit [31:0] instrument_word0(bit enable, bit restricted, int collar_bps);
      return {16'(collar_bps), 14'b0, restricted, enable};
    endfunction

    task write_instrument(input int instrument, input bit enable, input bit restricted,
                          input int collar_bps, input bit [31:0] max_quantity);
      config_write(TableInstrumentConfig, instrument,
                   '{instrument_word0(enable, restricted, collar_bps), max_quantity});
    endtask

    task write_account(input int account, input bit enable, input bit [63:0] max_notional);
      config_write(TableAccountConfig, account,
                   '{{31'b0, enable}, max_notional[31:0], max_notional[63:32], 32'hffff_ffff,
                     32'hffff_ffff, 32'hffff_ffff, 32'hffff_ffff, 32'hffff_ffff, 32'hffff_ffff,
                     32'h0, 32'h0, 32'h0});
    endtask

    task write_reference(input int instrument, input bit valid, input bit [63:0] price);
      table_write(TableReferencePrice, instrument, '{{31'b0, valid}, price[31:0], price[63:32]});
    endtask

    task write_session(input int session, input bit enable, input int layout);
      config_write(TableSessionConfig, session, '{{29'b0, 2'(layout), enable}, 32'h0, 32'h0});
    endtask

    function bit [31:0] template_word(template_t t, int w);
      image_t image = encode_template(t);
      return image[32*w+:32];
    endfunction

    task write_template(input int table_id, input int index, input template_t t);
      bit [31:0] words[$];
      for (int w = 0; w < 8; w++) words.push_back(template_word(t, w));
      config_write(table_id, index, words);
    endtask

    // random but well-formed layout 2, for extraction widths and byte orders the files do not use
    function template_t random_template(int kind, bit report, int layout);
      template_t t = '0;
      int widths[9];
      int slots[$];
      int position;
      bit [63:0] type_mask;
      widths[0] = rng.range(1, 4);
      widths[1 + FIELD_ACCOUNT] = rng.range(2, 4);
      widths[1 + FIELD_INSTRUMENT] = rng.range(2, 4);
      widths[1 + FIELD_CLORDID] = rng.range(3, 8);
      widths[1 + FIELD_SIDE] = rng.range(1, 2);
      widths[1 + FIELD_QUANTITY] = rng.range(2, 8);
      widths[1 + FIELD_PRICE] = rng.range(2, 8);
      widths[1 + FIELD_LENGTH] = rng.range(1, 2);
      widths[1 + FIELD_LOCATE] = 1;
      for (int i = 0; i < 9; i++) slots.push_back(i);
      for (int i = 8; i > 0; i--) begin
        int j = rng.below(i + 1);
        int k = slots[i];
        slots[i] = slots[j];
        slots[j] = k;
      end
      position = rng.range(0, 2);
      foreach (slots[i]) begin
        int item = slots[i];
        if (item == 0) begin
          t.type_offset = 6'(position);
          t.type_width_m1 = 2'(widths[0] - 1);
          t.type_big_endian = rng.chance(50);
        end else begin
          t.fields[item-1].offset = 6'(position);
          t.fields[item-1].width_m1 = 3'(widths[item] - 1);
          t.fields[item-1].big_endian = rng.chance(50);
          t.fields[item-1].present = 1'b1;
        end
        position += widths[item] + rng.range(0, 1);
      end
      if (!report && kind == ORDER_CANCEL)
        for (int f = 0; f < NUM_FIELDS; f++)
          if (f != FIELD_CLORDID && rng.chance(50)) t.fields[f].present = 1'b0;
      if (rng.chance(40)) t.fields[FIELD_LOCATE].present = 1'b0;
      if (rng.chance(30)) t.fields[FIELD_LENGTH].present = 1'b0;
      type_mask = widths[0] == 4 ? 64'hffff_ffff : (64'h1 << (8 * widths[0])) - 1;
      t.valid = 1'b1;
      t.kind = 3'(kind);
      t.layout = 2'(layout);
      t.type_value = 32'((rng.next() & type_mask & ~64'hff) | 64'(8'h40 + kind + (report ? 8 : 0)));
      case (rng.below(6))
        0: t.price_scale = 32'd1;
        1: t.price_scale = 32'd3;
        2: t.price_scale = 32'd100;
        3: t.price_scale = 32'd65536;
        4: t.price_scale = 32'h7fff_ffff;
        default: t.price_scale = 32'hffff_ffff;
      endcase
      t.side_buy = 8'h61;
      t.side_sell = 8'h62;
      t.side_short = 8'h63;
      t.min_length = 8'(ptg_builder::fields_end(t) + rng.range(0, 6));
      t.max_length = 8'(int'(t.min_length) + rng.range(0, 60));
      return t;
    endfunction

    // instrument, account and reference price contents, drawn from the seed
    task setup_markets(input int instruments, input int accounts, input bit strict);
      instrument_pool.delete();
      account_pool.delete();
      for (int i = 0; i < instruments; i++) begin
        int instrument = i == instruments - 1 ? num_instruments - 1 : (i * 37) % num_instruments;
        bit enable = strict || rng.chance(92);
        bit restricted = !strict && rng.chance(5);
        int collar = strict ? 10000 : rng.range(50, 3000);
        bit [31:0] max_quantity = strict ? 32'hffff_ffff : 32'(rng.range(2000, 300000));
        write_instrument(instrument, enable, restricted, collar, max_quantity);
        instrument_pool.push_back(instrument);
        if (strict || rng.chance(85)) begin
          longint price = longint'(rng.range(100, 2000000));
          if (!strict && rng.chance(10)) price = -price;
          write_reference(instrument, 1'b1, 64'(price));
        end
      end
      for (int i = 0; i < accounts; i++) begin
        int account = i == accounts - 1 ? num_accounts - 1 : (i * 5) % num_accounts;
        bit [63:0] max_notional = strict ? 64'hffff_ffff_ffff_ffff :
            64'(rng.range(1000, 100000)) * 64'(rng.range(1000, 100000));
        write_account(account, strict || rng.chance(92), max_notional);
        account_pool.push_back(account);
      end
      traffic.instruments = instrument_pool;
      traffic.accounts = account_pool;
    endtask

    // both banks hold the same configuration afterwards, bank 1 active
    task configure(input bit strict, input bit random_layout);
      config_log.delete();
      load_file("ptg_layout_le.txt");
      load_file("ptg_layout_be.txt");
      load_file("ptg_sessions.txt");
      if (random_layout) begin
        for (int k = 0; k < 3; k++) write_template(TableOrderTemplate, 12 + k, random_template(k, 1'b0, 2));
        for (int k = 0; k < 2; k++) write_template(TableReportTemplate, 14 + k, random_template(k, 1'b1, 2));
        for (int s = 60; s < 64; s++) write_session(s, 1'b1, 2);
      end
      if (!strict) begin
        write_session(13, 1'b0, 1);
        write_session(46, 1'b0, 0);
      end
      setup_markets(strict ? 64 : 48, strict ? 32 : 24, strict);
      commit_and_settle();
      replay_config();
    endtask

    // background report and reference traffic
    task report_traffic(input int sessions);
      while (background) begin
        if (reports.queue.size() < 2)
          reports.queue.push_back(traffic.report(rng.below(sessions)));
        @(posedge vif.clk);
      end
    endtask

    task reference_traffic(input int percent_idle);
      while (background) begin
        if (refs.queue.size() < 2) begin
          ref_update_t u;
          int instrument = instrument_pool[rng.below(instrument_pool.size())];
          bit [63:0] ticks = traffic.reference_ticks(instrument);
          longint price = signed'(ticks);
          price = price + longint'(rng.range(-200, 200)) * (price / 20000 + 1);
          if (rng.chance(3)) instrument = rng.below(65536);
          foreach (collar_instruments[i])
            if (instrument == collar_instruments[i]) instrument = instrument_pool[0];
          u.instrument = instrument;
          u.price = 64'(price);
          u.idle_before = rng.chance(percent_idle) ? rng.range(1, 30) : 0;
          u.start_cycle = 0;
          refs.queue.push_back(u);
        end
        @(posedge vif.clk);
      end
    endtask

    task start_background(input int report_sessions, input int ref_idle_percent);
      background = 1'b1;
      fork
        report_traffic(report_sessions);
        reference_traffic(ref_idle_percent);
      join_none
    endtask

    task stop_background();
      background = 1'b0;
      @(posedge vif.clk);
    endtask

    // the exchange runs beside the traffic, and fills the report port when asked to
    task exchange_traffic();
      while (exchange_running) begin
        exchange.step(vif.cycle, 2);
        if (exchange_fill && reports.queue.size() < 2) begin
          int session = rng.below(64);
          ptg_stimulus s = exchange.build('{0, session, rng.next(), rng.below(NUM_REPORT_KINDS),
                                            64'(rng.range(1, 500)), 1'b1});
          if (s != null) begin
            reports.queue.push_back(s);
            exchange.sent_unknown++;
          end
        end
        @(posedge vif.clk);
      end
    endtask

    task start_exchange(input bit fill);
      exchange_running = 1'b1;
      exchange_fill = fill;
      fork
        exchange_traffic();
      join_none
    endtask

    // answers for everything still outstanding, except the share the exchange is told to forget,
    // which leaves pending replaces and ended orders in the book
    task stop_exchange(input int forget_percent = 0);
      longint start = vif.cycle;
      exchange.unsolicited_interval = 0;
      exchange.unknown_percent = 0;
      exchange_fill = 1'b0;
      exchange.forget(forget_percent);
      while ((!exchange.idle() || orders.busy() || reports.busy() || !sb.idle()) &&
             vif.cycle - start < DrainLimit)
        @(posedge vif.clk);
      exchange_running = 1'b0;
      @(posedge vif.clk);
      if (!exchange.idle())
        ptg_log::error($sformatf("exchange still holds %0d reports after %0d cycles",
                                 exchange.schedule.size(), DrainLimit));
    endtask

    task send(input ptg_stimulus s, input int depth = 4);
      while (orders.queue.size() >= depth) @(posedge vif.clk);
      orders.queue.push_back(s);
    endtask

    // a valid order that every stateless check passes, for the directed tests
    function ptg_stimulus clean_order(int session, int kind, int length, int instrument,
                                      int account, bit [63:0] clordid = 0);
      template_t t = traffic.template_at(TableOrderTemplate, traffic.find_template(
          TableOrderTemplate, traffic.session_layout(session), kind));
      longint scale = t.price_scale == 0 ? 1 : longint'(t.price_scale);
      bit [63:0] ticks = traffic.reference_ticks(instrument);
      return priced_order(session, kind, length, instrument, account, 64'(signed'(ticks) / scale),
                          clordid);
    endfunction

    function ptg_stimulus priced_order(int session, int kind, int length, int instrument,
                                       int account, bit [63:0] wire_price, bit [63:0] clordid = 0);
      ptg_stimulus s = new(session);
      int layout = traffic.session_layout(session);
      int index = traffic.find_template(TableOrderTemplate, layout, kind);
      template_t t = traffic.template_at(TableOrderTemplate, index);
      bit [63:0] value[8];
      value[FIELD_ACCOUNT] = 64'(account);
      value[FIELD_INSTRUMENT] = 64'(instrument);
      value[FIELD_CLORDID] = clordid == 0 ? rng.next() : clordid;
      value[FIELD_SIDE] = 64'(t.side_buy);
      value[FIELD_QUANTITY] = 64'(rng.range(1, 100));
      value[FIELD_PRICE] = wire_price;
      value[FIELD_LENGTH] = 64'(length);
      value[FIELD_LOCATE] = 64'h1;
      s.bytes = ptg_builder::build(t, length, value, rng);
      s.filler = rng.next();
      s.label = $sformatf("clean kind %0d length %0d session %0d", kind, length, session);
      return s;
    endfunction

    // a report of a loaded template, valid unless the caller changes it
    function ptg_stimulus clean_report(int session, int kind, int length, longint quantity = -1);
      ptg_stimulus s = new(session);
      int index = traffic.find_template(TableReportTemplate, traffic.session_layout(session), kind);
      template_t t = traffic.template_at(TableReportTemplate, index);
      bit [63:0] value[8];
      value[FIELD_ACCOUNT] = 64'(account_pool[rng.below(account_pool.size())]);
      value[FIELD_INSTRUMENT] = 64'(instrument_pool[rng.below(instrument_pool.size())]);
      value[FIELD_CLORDID] = rng.next();
      value[FIELD_SIDE] = 64'(t.side_buy);
      value[FIELD_QUANTITY] = quantity < 0 ? 64'(rng.range(1, 500)) : 64'(quantity);
      value[FIELD_PRICE] = 64'(rng.range(1, 100000));
      value[FIELD_LENGTH] = 64'(length);
      value[FIELD_LOCATE] = 64'h0;
      s.bytes = ptg_builder::build(t, length, value, rng);
      s.filler = rng.next();
      s.expect_reason = REASON_NONE;
      s.label = $sformatf("report kind %0d length %0d session %0d", kind, length, session);
      return s;
    endfunction

    function template_t report_template(int session, int kind);
      return traffic.template_at(TableReportTemplate, traffic.find_template(
          TableReportTemplate, traffic.session_layout(session), kind));
    endfunction

    task send_report(input ptg_stimulus s, input int depth = 4);
      while (reports.queue.size() >= depth) @(posedge vif.clk);
      reports.queue.push_back(s);
    endtask

    function bit in_list(int value, int list[$]);
      foreach (list[i]) if (list[i] == value) return 1'b1;
      return 1'b0;
    endfunction

    // reference prices and collars whose boundary abs(price - ref) x 10,000 == COLLAR_BPS x abs(ref)
    // falls on a whole tick
    task setup_collar_cases();
      longint references[5] = '{250000, -250000, 64'sd2814749767106560000, 7, 0};
      int collars[5] = '{120, 120, 20000, 0, 500};
      int instrument = 1;
      collar_instruments.delete();
      collar_references.delete();
      collar_margins.delete();
      foreach (references[i]) begin
        longint magnitude = references[i] < 0 ? -references[i] : references[i];
        while (in_list(instrument, instrument_pool)) instrument++;
        collar_instruments.push_back(instrument);
        collar_references.push_back(references[i]);
        collar_margins.push_back(magnitude / 10000 * longint'(collars[i]));
        if (128'(collar_margins[i]) * 128'd10000 != 128'(collars[i]) * 128'(magnitude))
          ptg_log::error($sformatf("collar case %0d has no whole-tick boundary", i));
        write_instrument(instrument, 1'b1, 1'b0, collars[i], 32'hffff_ffff);
        write_reference(instrument, 1'b1, 64'(references[i]));
        instrument++;
      end
      collar_account = 1;
      while (in_list(collar_account, account_pool)) collar_account++;
      write_account(collar_account, 1'b1, 64'hffff_ffff_ffff_ffff);
      commit_and_settle();
      foreach (collar_instruments[i]) write_instrument(collar_instruments[i], 1'b1, 1'b0, collars[i], 32'hffff_ffff);
      write_account(collar_account, 1'b1, 64'hffff_ffff_ffff_ffff);
      collar_orders = 0;
    endtask

    // at the boundary on both sides, one tick beyond and one tick inside
    task send_collar_case(input int which);
      longint center = collar_references[which];
      longint margin = collar_margins[which];
      longint prices[6] = '{center + margin, center + margin + 1, center + margin - 1,
                            center - margin, center - margin - 1, center - margin + 1};
      foreach (prices[k]) begin
        int session = 2 * rng.below(20);
        longint distance = prices[k] > center ? prices[k] - center : center - prices[k];
        ptg_stimulus s = priced_order(session, ORDER_NEW, 48, collar_instruments[which],
                                      collar_account, 64'(prices[k]));
        // an order inside the collar may still meet the account's open notional limit, because
        // several saturated notionals of these prices exceed it
        s.expect_reason = distance <= margin ? REASON_NONE : REASON_COLLAR;
        s.state_allowed = distance <= margin;
        s.label = $sformatf("collar boundary, reference %0d margin %0d price %0d", center,
                            margin, prices[k]);
        send(s);
        collar_orders++;
      end
    endtask

    // tests
    task change_config();
      int changed_instruments[$];
      int changed_accounts[$];
      longint accept;
      for (int i = 0; i < 3; i++) begin
        int instrument = instrument_pool[rng.below(instrument_pool.size())];
        write_instrument(instrument, rng.chance(80), rng.chance(10), rng.range(50, 3000),
                         32'(rng.range(2000, 300000)));
      end
      for (int i = 0; i < 2; i++)
        write_account(account_pool[rng.below(account_pool.size())], rng.chance(80),
                      64'(rng.range(1000, 100000)) * 64'(rng.range(1000, 100000)));
      commit(accept);
      wait_idle_status(accept, ShadowHoldCycles + BankSwitchDelay);
      for (int i = config_log.size() - 5; i < config_log.size(); i++)
        table_write(config_log[i].table_id, config_log[i].index, config_log[i].words);
    endtask

    // commits land while orders flow, so messages on either side of w + 4 see different banks
    task config_changes();
      config_busy = 1'b1;
      while (background) begin
        repeat (rng.range(300, 1500)) @(posedge vif.clk);
        if (background) change_config();
      end
      config_busy = 1'b0;
    endtask

    task test_random(input int messages);
      int sessions = 64;
      configure(1'b0, 1'b1);
      setup_collar_cases();
      egress.ready_percent = 70;
      notices.ready_percent = 60;
      audits.ready_percent = 60;
      start_background(sessions, 40);
      fork
        config_changes();
      join_none
      for (int i = 0; i < messages; i++) begin
        send(traffic.order(rng.below(sessions)));
        if (i % 100 == 50) send_collar_case((i / 100) % collar_instruments.size());
      end
      stop_background();
      while (config_busy) @(posedge vif.clk);
      drain();
      $display("collar boundary orders: %0d on %0d instruments (%0d inside the collar held by a book or exposure check), orders with a valid side code below a non-zero high byte: %0d",
               collar_orders, collar_instruments.size(), sb.state_held, traffic.wide_side_orders);
      check_counters();
    endtask

    task test_latency(input int rounds);
      longint worst = 0;
      configure(1'b1, 1'b0);
      egress.ready_percent = 100;
      notices.ready_percent = 100;
      audits.ready_percent = 100;
      traffic.report_gap_percent = 0;
      traffic.report_back_to_back_percent = 100;
      sb.clear_statistics();

      // the exchange answers every order and fills the report port with reports for unknown orders
      exchange.min_delay = 1;
      exchange.max_delay = 100;
      background = 1'b1;
      fork
        reference_traffic(0);
      join_none
      start_exchange(1'b1);
      for (int r = 0; r < rounds; r++)
        // sixteen pairs only, so that no position bucket fills
        for (int s = 0; s < 64; s++) begin
          ptg_stimulus order = clean_order(s, ORDER_NEW, 48, instrument_pool[rng.below(4)],
                                           account_pool[rng.below(4)]);
          order.expect_reason = REASON_NONE;
          send(order, 8);
        end
      stop_background();
      stop_exchange();
      drain();
      $display("%s", exchange.summary());
      $display("reports %0d (%0d for unknown orders), report cycles with tvalid high and tready low %0d",
               sb.reports, model.reports_unknown, sb.report_stalls);
      if (sb.report_stalls != 0)
        ptg_log::error($sformatf("%0d report cycles back-pressured", sb.report_stalls));
      $display("released beats %0d, added latency per beat (cycles:beats):", sb.released_beats);
      foreach (sb.latency[l]) $display("  latency %0d: %0d beats", l, sb.latency[l]);
      $display("ingress cycles with tvalid high and tready low at a message boundary: %0d",
               sb.boundary_stalls);
      if (sb.latency.size() != 1 || !sb.latency.exists(HoldLatency))
        ptg_log::error("a released beat left with an added latency other than 32 cycles");
      if (sb.boundary_stalls != 0)
        ptg_log::error($sformatf("%0d boundary cycles with tvalid high and tready low", sb.boundary_stalls));
      if (sb.released_beats != rounds * 64 * 6)
        ptg_log::error($sformatf("%0d beats released, expected %0d", sb.released_beats, rounds * 64 * 6));
      check_counters();
    endtask

    task test_truncation();
      configure(1'b1, 1'b0);
      notices.ready_percent = 50;
      for (int layout = 0; layout < 2; layout++)
        for (int kind = 0; kind < 3; kind++) begin
          int session = layout;
          int index = traffic.find_template(TableOrderTemplate, layout, kind);
          template_t t = traffic.template_at(TableOrderTemplate, index);
          int nominal = int'(t.min_length);
          int type_end = int'(t.type_offset) + int'(t.type_width_m1) + 1;
          int fields_end = ptg_builder::fields_end(t);
          for (int cut = 1; cut <= nominal; cut++) begin
            bit [63:0] clordid = rng.next();
            ptg_stimulus s = clean_order(session, kind, nominal, instrument_pool[0], account_pool[0],
                                         clordid);
            if (kind != ORDER_NEW && cut == nominal) begin
              ptg_stimulus live = clean_order(session, ORDER_NEW, 48, instrument_pool[0],
                                              account_pool[0], clordid);
              live.expect_reason = REASON_NONE;
              live.label = $sformatf("layout %0d order for the uncut kind %0d", layout, kind);
              send(live);
            end
            while (s.bytes.size() > cut) void'(s.bytes.pop_back());
            if (cut < type_end) s.expect_reason = REASON_TEMPLATE;
            else if (cut < fields_end) s.expect_reason = REASON_TRUNCATED;
            else if (cut < nominal) s.expect_reason = REASON_LENGTH;
            else s.expect_reason = REASON_NONE;
            s.idle_before = rng.chance(50) ? 0 : rng.range(1, 5);
            s.label = $sformatf("layout %0d kind %0d cut to %0d of %0d bytes", layout, kind, cut, nominal);
            send(s);
          end
        end
      drain();
      check_counters();
    endtask

    task aligned_commit(input int delta, input int latency, input int account,
                        input bit old_enabled, input bit [31:0] poison[$],
                        output int achieved);
      ptg_stimulus s = clean_order(0, ORDER_NEW, 48, instrument_pool[0], account);
      longint accept;
      bit [1:0] response;
      bit new_enabled = !old_enabled;
      for (int w = 0; w < poison.size(); w++) reg_write(RegData0 + 12'(4 * w), poison[w]);
      reg_write(RegTableIndex, 32'(account));
      wait_idle_status(vif.cycle, TableAccessLimit + ShadowHoldCycles);
      begin
        longint start = vif.cycle + 3;
        s.start_cycle = start + latency + delta;
        s.label = $sformatf("order at commit + %0d", delta);
        orders.queue.push_back(s);
        write(RegCommit, 32'h1, response, accept, 4'hf, start);
      end
      // the old bank is written at once, so this write is held while the old bank is still in use
      write(RegTableControl, {19'b0, 5'(TableAccountConfig), 8'h01}, response, accept);
      while (s.c0 < 0) @(posedge vif.clk);
      achieved = int'(s.c0 - model.last_commit);
      s.expect_reason = (achieved >= BankSwitchDelay ? new_enabled : old_enabled) ? REASON_NONE :
          REASON_ACCOUNT;
      drain();
    endtask

    task test_commit();
      int account;
      int latency;
      int achieved;
      int reached[int];
      bit enabled = 1'b1;
      bit [31:0] good[$];
      bit [31:0] poison_on[$];
      bit [31:0] poison_off[$];
      longint accept;
      bit [1:0] response;
      configure(1'b1, 1'b0);
      account = account_pool[1];
      good = '{32'h1, 32'hffff_ffff, 32'hffff_ffff, 32'hffff_ffff, 32'hffff_ffff, 32'hffff_ffff,
               32'hffff_ffff, 32'hffff_ffff, 32'hffff_ffff, 32'h0, 32'h0, 32'h0};
      poison_on = good;
      poison_on[1] = 32'h1;
      poison_on[2] = 32'h0;
      poison_off = poison_on;
      poison_off[0] = 32'h0;

      // the shadow bank has the account disabled
      write_account(account, 1'b0, 64'hffff_ffff_ffff_ffff);

      // host write to commit acceptance latency
      begin
        longint start = vif.cycle + 3;
        write(RegIrqMask, 32'h0, response, accept, 4'hf, start);
        latency = int'(accept - start);
      end

      for (int trial = 0; trial < 40; trial++) begin
        int delta = -2 + trial % 10;
        if (trial >= 20 && reached.exists(0) && reached.exists(3) && reached.exists(4)) break;
        if (enabled) aligned_commit(delta, latency, account, enabled, poison_on, achieved);
        else aligned_commit(delta, latency, account, enabled, poison_off, achieved);
        reached[achieved] = 1;
        // repair the held write, so the next commit makes the opposite setting active
        write_account(account, enabled, 64'hffff_ffff_ffff_ffff);
        enabled = !enabled;
      end
      foreach (reached[d]) $display("order first beat reached at commit + %0d", d);
      if (!reached.exists(0) || !reached.exists(3) || !reached.exists(4))
        ptg_log::error("orders at c0 = w, w + 3 and w + 4 were not all reached");
      drain();
      check_counters();
    endtask

    // a price update in cycle u is seen by an order exactly when u <= c0 + 14
    task test_reference();
      int instrument;
      int account;
      int reached[int];
      bit [63:0] inside_price = 64'd100000;
      bit [63:0] outside_price = 64'd200000;
      configure(1'b1, 1'b0);
      instrument = instrument_pool[5];
      account = account_pool[2];
      write_instrument(instrument, 1'b1, 1'b0, 100, 32'hffff_ffff);
      commit_and_settle();
      write_instrument(instrument, 1'b1, 1'b0, 100, 32'hffff_ffff);
      for (int offset = 8; offset <= 20; offset++) begin
        ptg_stimulus s;
        ref_update_t u;
        longint start;
        longint arrival;
        write_reference(instrument, 1'b1, inside_price);
        s = clean_order(0, ORDER_NEW, 48, instrument, account);
        start = vif.cycle + 8;
        s.start_cycle = start;
        s.expect_reason = offset <= RefVisibleAfter ? REASON_COLLAR : REASON_NONE;
        s.label = $sformatf("order with a price update at c0 + %0d", offset);
        u.instrument = instrument;
        u.price = outside_price;
        u.idle_before = 0;
        u.start_cycle = start + offset;
        orders.queue.push_back(s);
        refs.queue.push_back(u);
        drain();
        arrival = model.tables.host_entry(TableReferencePrice, instrument, LongintMax, 1'b0).cycle;
        reached[int'(arrival - s.c0)] = 1;
        if (s.c0 != start || arrival - s.c0 != (offset == RefReadCycle ? offset + 1 : offset))
          ptg_log::error($sformatf("order in cycle %0d and update in cycle %0d, planned %0d and %0d",
                                   s.c0, arrival, start, start + offset));
      end
      foreach (reached[d]) $display("price update reached at c0 + %0d", d);
      check_counters();
    endtask

    task test_egress_stall();
      int lengths[6] = '{32, 37, 48, 61, 120, 192};
      int sessions[6] = '{1, 1, 0, 1, 0, 0};
      int released = 0;
      configure(1'b1, 1'b0);
      egress.ready_percent = 100;
      notices.ready_percent = 100;
      audits.ready_percent = 100;
      foreach (lengths[i]) begin
        int beats = (lengths[i] + 7) / 8;
        for (int position = 0; position < beats; position++)
          for (int hold = 1; hold <= 9; hold += 8) begin
            ptg_stimulus s = clean_order(sessions[i], ORDER_NEW, lengths[i], instrument_pool[0],
                                         account_pool[0]);
            stall_t stall;
            s.expect_reason = REASON_NONE;
            stall.message = released;
            stall.position = position;
            stall.cycles = hold;
            egress.stalls.push_back(stall);
            send(s);
            released++;
            for (int k = 0; k < 2; k++) begin
              ptg_stimulus next = clean_order(k, ORDER_NEW, 48, instrument_pool[1], account_pool[1]);
              next.expect_reason = REASON_NONE;
              send(next);
              released++;
            end
          end
      end
      drain();
      foreach (lengths[i]) begin
        int beats = (lengths[i] + 7) / 8;
        int covered = 0;
        string missing = "";
        for (int position = 0; position < beats; position++)
          if (sb.stall_seen(lengths[i], position, 1) && sb.stall_seen(lengths[i], position, 9)) covered++;
          else missing = {missing, $sformatf(" %0d", position)};
        $display("%0d-byte messages: egress stalled for 1 and 9 cycles at %0d of %0d beat positions",
                 lengths[i], covered, beats);
        if (covered != beats)
          ptg_log::error($sformatf("%0d-byte messages: no stall of 1 and 9 cycles at beat positions%s",
                                   lengths[i], missing));
      end
      check_counters();
    endtask

    // an egress stall under full load, then exact 32-cycle latency once the egress FIFO is empty
    task test_latency_recovery();
      int holds[6] = '{1, 7, 40, 1, 7, 40};
      int positions[6] = '{3, 3, 3, 0, 0, 5};
      int lead = 64;
      int spacing = 100;
      int total = lead + spacing * 6;
      configure(1'b1, 1'b0);
      egress.ready_percent = 100;
      notices.ready_percent = 100;
      audits.ready_percent = 100;
      sb.clear_statistics();
      foreach (holds[i]) begin
        stall_t stall;
        stall.message = lead + spacing * i;
        stall.position = positions[i];
        stall.cycles = holds[i];
        egress.stalls.push_back(stall);
      end
      // sixteen pairs only, so that no position bucket fills
      for (int m = 0; m < total; m++) begin
        ptg_stimulus order = clean_order(m % 64, ORDER_NEW, 48, instrument_pool[rng.below(4)],
                                         account_pool[rng.below(4)]);
        order.expect_reason = REASON_NONE;
        send(order, 8);
      end
      drain();

      $display("ingress boundary cycles with tvalid high and tready low: %0d", sb.boundary_stalls);
      if (sb.holds_unexplained > 0)
        ptg_log::error($sformatf("s_order_tready low at a message boundary in %0d cycles with no released beat waiting, first in cycle %0d",
                                 sb.holds_unexplained, sb.first_unexplained_hold));
      if (sb.released_beats != total * 6)
        ptg_log::error($sformatf("%0d beats released, expected %0d", sb.released_beats, total * 6));
      if (sb.departed.size() != total)
        ptg_log::error($sformatf("%0d messages left the egress, expected %0d", sb.departed.size(), total));
      if (sb.egress_stalls.size() != $size(holds)) begin
        ptg_log::error($sformatf("%0d egress stalls seen, %0d planned", sb.egress_stalls.size(), $size(holds)));
      end else begin
        foreach (sb.departed[k])
          if (sb.departed[k].last_departure < sb.egress_stalls[0].start && !sb.departed[k].exact)
            ptg_log::error($sformatf("message %0d (c0 %0d) before the first stall left after up to %0d cycles",
                                     sb.departed[k].message, sb.departed[k].c0, sb.departed[k].worst));
        foreach (holds[i]) recovery_check(i, holds[i], positions[i]);
      end
      check_counters();
    endtask

    task recovery_check(input int index, input int hold, input int position);
      interval_t stall = sb.egress_stalls[index];
      longint next_start = index + 1 < sb.egress_stalls.size() ? sb.egress_stalls[index+1].start :
          LongintMax;
      longint drained = -1;
      int first = -1;
      int later = 0;
      if (stall.finish - stall.start != hold)
        ptg_log::error($sformatf("stall %0d held the egress for %0d cycles, planned %0d", index,
                                 stall.finish - stall.start, hold));
      foreach (sb.backlogs[b])
        if (drained < 0 && sb.backlogs[b].start >= stall.start && sb.backlogs[b].start <= stall.finish)
          drained = sb.backlogs[b].finish;
      if (drained < 0) begin
        ptg_log::error($sformatf("stall %0d in cycles %0d to %0d left no released beat waiting",
                                 index, stall.start, stall.finish - 1));
        return;
      end
      foreach (sb.departed[k]) begin
        egress_message_t m = sb.departed[k];
        if (m.first_departure <= stall.finish || m.last_departure >= next_start) continue;
        if (m.c0 > drained && !m.exact)
          ptg_log::error($sformatf("message %0d with c0 %0d, after the egress FIFO was empty in cycle %0d, left after up to %0d cycles",
                                   m.message, m.c0, drained, m.worst));
        if (first >= 0) begin
          if (m.exact) later++;
          else ptg_log::error($sformatf("message %0d (c0 %0d) after recovery from stall %0d left after up to %0d cycles",
                                        m.message, m.c0, index, m.worst));
        end else if (m.exact) begin
          first = k;
        end
      end
      if (first < 0) begin
        ptg_log::error($sformatf("no message with exact latency after stall %0d", index));
        return;
      end
      $display("stall %0d of %0d cycles at beat %0d (cycles %0d to %0d): egress FIFO empty at the end of cycle %0d, first exact message c0 %0d leaves in cycle %0d, %0d cycles after the stall ended, then %0d more exact messages",
               index, hold, position, stall.start, stall.finish - 1, drained, sb.departed[first].c0,
               sb.departed[first].first_departure, sb.departed[first].first_departure - stall.finish,
               later);
    endtask

    task test_framing();
      configure(1'b1, 1'b0);
      notices.ready_percent = 70;
      for (int round = 0; round < 2; round++) begin
        for (int c = 0; c < 17; c++) begin
          ptg_stimulus s = clean_order(c % 2, ORDER_NEW, c % 2 ? 40 : 64, instrument_pool[0],
                                       account_pool[0]);
          ptg_stimulus after = clean_order(c % 2, ORDER_NEW, 48, instrument_pool[1], account_pool[1]);
          int beats = s.beats();
          s.expect_reason = REASON_FRAMING;
          case (c)
            0: begin s.gap_beat = 1; s.gap_cycles = 1; end
            1: begin s.gap_beat = 3; s.gap_cycles = 5; end
            2: begin s.gap_beat = beats - 1; s.gap_cycles = 1; end
            3: begin s.gap_beat = 2; s.gap_cycles = 40; end
            4: s.tuser_beat = 1;
            5: s.tuser_beat = beats - 1;
            6: begin s.keep_beat = 0; s.keep_value = 8'h7f; end
            7: begin s.keep_beat = beats - 1; s.keep_value = 8'h00; end
            8: begin s.keep_beat = beats - 1; s.keep_value = 8'h05; end
            9: begin s.keep_beat = beats - 1; s.keep_value = 8'hfe; end
            10: begin s.keep_beat = beats - 1; s.keep_value = 8'h80; end
            11: begin
              s = clean_order(0, ORDER_NEW, 192, instrument_pool[0], account_pool[0]);
              s.expect_reason = REASON_NONE;
            end
            12: begin
              s = clean_order(0, ORDER_NEW, 192, instrument_pool[0], account_pool[0]);
              for (int i = 0; i < 8; i++) s.bytes.push_back(8'(rng.next()));
              s.expect_reason = REASON_FRAMING;
            end
            13: begin
              s = clean_order(0, ORDER_NEW, 192, instrument_pool[0], account_pool[0]);
              for (int i = 0; i < 48; i++) s.bytes.push_back(8'(rng.next()));
              s.expect_reason = REASON_FRAMING;
            end
            14: begin
              s = new(0);
              s.bytes.push_back(8'h4e);
              s.expect_reason = REASON_TEMPLATE;
            end
            15: begin
              s = new(1);
              s.keep_beat = 0;
              s.keep_value = 8'h00;
              s.expect_reason = REASON_FRAMING;
            end
            default: begin
              s.gap_beat = 1;
              s.gap_cycles = 3;
              s.tuser_beat = 2;
            end
          endcase
          s.label = $sformatf("framing case %0d", c);
          s.idle_before = round == 0 ? 0 : rng.range(0, 7);
          after.expect_reason = REASON_NONE;
          after.idle_before = 0;
          send(s);
          send(after);
        end
      end
      drain();
      check_counters();
    endtask

    // a parity error in an entry an order uses rejects it
    task parity_case(input int table_id, input int index, input ptg_stimulus hit,
                     input ptg_stimulus miss, input bit [31:0] words[$]);
      bit [31:0] data[STAGING_WORDS];
      bit banked = ptg_tables::banked(table_id);
      reg_write(RegParityInject, {23'b0, 1'b1, 3'b0, 5'(table_id)});
      reg_check(RegParityInject, {23'b0, 1'b1, 3'b0, 5'(table_id)}, "PARITY_INJECT armed");
      table_write(table_id, index, words);
      reg_check(RegParityInject, {27'b0, 5'(table_id)}, "PARITY_INJECT after the write");
      if (banked) commit_and_settle();
      hit.expect_reason = REASON_PARITY;
      miss.expect_reason = REASON_NONE;
      send(hit);
      send(miss);
      drain();
      reg_check(RegParityCount, model.parity_count, "PARITY_COUNT");
      reg_check(RegParityLog, model.parity_log(), "PARITY_LOG");
      reg_check(RegIrqStatus, {29'b0, model.irq_status}, "IRQ_STATUS");
      if (vif.irq !== 1'b1) ptg_log::error($sformatf("irq low after a parity event on table %0d", table_id));

      // the host read of the bad entry is an event of its own
      table_read(table_id, index, 1'b1, data);
      reg_check(RegParityCount, model.parity_count, "PARITY_COUNT after a host read");
      reg_write(RegParityLog, 32'h0);
      reg_write(RegIrqStatus, 32'h7);
      reg_check(RegParityLog, 32'h0, "PARITY_LOG after clearing");
      reg_check(RegIrqStatus, 32'h0, "IRQ_STATUS after clearing");
      if (vif.irq !== 1'b0) ptg_log::error("irq high after IRQ_STATUS was cleared");

      // repair both banks
      table_write(table_id, index, words);
      if (banked) begin
        commit_and_settle();
        table_write(table_id, index, words);
      end
    endtask

    task test_parity();
      int session = 2;
      int layout;
      int instrument;
      int account;
      int template_index;
      bit [31:0] words[$];
      bit [31:0] data[STAGING_WORDS];
      configure(1'b1, 1'b0);
      layout = traffic.session_layout(session);
      instrument = instrument_pool[3];
      account = account_pool[3];
      template_index = traffic.find_template(TableOrderTemplate, layout, ORDER_NEW);
      notices.ready_percent = 100;
      reg_write(RegIrqMask, 32'h1);
      reg_check(RegIrqStatus, 32'h0, "IRQ_STATUS");
      reg_check(RegParityCount, 32'h0, "PARITY_COUNT");
      reg_check(RegParityLog, 32'h0, "PARITY_LOG");

      for (int w = 0; w < 8; w++)
        words.push_back(template_word(traffic.template_at(TableOrderTemplate, template_index), w));

      // the cancel that passes needs a live order, placed before the template goes bad
      begin
        bit [63:0] clordid = rng.next();
        ptg_stimulus live = clean_order(session, ORDER_NEW, 48, instrument, account, clordid);
        live.expect_reason = REASON_NONE;
        send(live);
        drain();
        parity_case(TableOrderTemplate, template_index,
                    clean_order(session, ORDER_NEW, 48, instrument, account),
                    clean_order(session, ORDER_CANCEL, traffic.template_at(TableOrderTemplate,
                        traffic.find_template(TableOrderTemplate, layout, ORDER_CANCEL)).min_length,
                        instrument, account, clordid), words);
      end

      words = '{{29'b0, 2'(layout), 1'b1}, 32'h0, 32'h0};
      parity_case(TableSessionConfig, session, clean_order(session, ORDER_NEW, 48, instrument, account),
                  clean_order(session + 2, ORDER_NEW, 48, instrument, account), words);

      words = '{instrument_word0(1'b1, 1'b0, 10000), 32'hffff_ffff};
      parity_case(TableInstrumentConfig, instrument,
                  clean_order(session, ORDER_NEW, 48, instrument, account),
                  clean_order(session, ORDER_NEW, 48, instrument_pool[4], account), words);

      words = '{32'h1, 32'hffff_ffff, 32'hffff_ffff, 32'hffff_ffff, 32'hffff_ffff, 32'hffff_ffff,
                32'hffff_ffff, 32'hffff_ffff, 32'hffff_ffff, 32'h0, 32'h0, 32'h0};
      parity_case(TableAccountConfig, account, clean_order(session, ORDER_NEW, 48, instrument, account),
                  clean_order(session, ORDER_NEW, 48, instrument, account_pool[4]), words);

      begin
        bit [63:0] ticks = traffic.reference_ticks(instrument);
        words = '{32'h1, ticks[31:0], ticks[63:32]};
        parity_case(TableReferencePrice, instrument,
                    clean_order(session, ORDER_NEW, 48, instrument, account),
                    clean_order(session, ORDER_NEW, 48, instrument_pool[4], account), words);
      end

      // tables that orders do not read here: host read only
      for (int t = TableReportTemplate; t <= TableCancelImage; t += 2) begin
        version_t v = model.tables.host_entry(t, 0, LongintMax, 1'b0);
        words.delete();
        for (int w = 0; w < ptg_tables::words(t); w++) words.push_back(v.image[32*w+:32]);
        reg_write(RegParityInject, {23'b0, 1'b1, 3'b0, 5'(t)});
        table_write(t, 0, words);
        table_read(t, 0, 1'b0, data);
        reg_check(RegParityCount, model.parity_count, "PARITY_COUNT after a host read");
        reg_check(RegParityLog, model.parity_log(), "PARITY_LOG after a host read");
        reg_write(RegParityLog, 32'h0);
        table_write(t, 0, words);
        table_read(t, 0, 1'b0, data);
      end

      // two bad entries in one message, the lower table number is logged
      begin
        ptg_stimulus hit = clean_order(session, ORDER_NEW, 48, instrument, account);
        bit [31:0] account_words[$] = '{32'h1, 32'hffff_ffff, 32'hffff_ffff, 32'hffff_ffff,
                                        32'hffff_ffff, 32'hffff_ffff, 32'hffff_ffff, 32'hffff_ffff,
                                        32'hffff_ffff, 32'h0, 32'h0, 32'h0};
        words.delete();
        for (int w = 0; w < 8; w++)
          words.push_back(template_word(traffic.template_at(TableOrderTemplate, template_index), w));
        reg_write(RegParityInject, {23'b0, 1'b1, 3'b0, 5'(TableAccountConfig)});
        table_write(TableAccountConfig, account, account_words);
        reg_write(RegParityInject, {23'b0, 1'b1, 3'b0, 5'(TableOrderTemplate)});
        table_write(TableOrderTemplate, template_index, words);
        commit_and_settle();
        hit.expect_reason = REASON_PARITY;
        send(hit);
        drain();
        reg_check(RegParityLog, model.parity_log(), "PARITY_LOG with two bad entries");
        if (model.parity_log_table != 5'(TableOrderTemplate))
          ptg_log::error("model logged the wrong table for two bad entries");
      end
      drain();
      check_counters();
    endtask

    // host accesses one after the other, so that an accepted access is often open at any edge
    task host_traffic();
      bit [31:0] data;
      bit [1:0] response;
      longint accept;
      while (host_background) begin
        write(RegTableIndex, 32'(rng.below(64)), response, accept);
        if (!host_background) break;
        read(rng.chance(50) ? RegTableIndex : RegId, data, response);
      end
    endtask

    // a parity event on a cancel image, which no order reads, so that irq is high entering reset
    task raise_irq();
      version_t v = model.tables.host_entry(TableCancelImage, 0, LongintMax, 1'b0);
      bit [31:0] words[$];
      bit [31:0] data[STAGING_WORDS];
      for (int w = 0; w < ptg_tables::words(TableCancelImage); w++) words.push_back(v.image[32*w+:32]);
      reg_write(RegIrqMask, 32'h1);
      reg_write(RegParityInject, {23'b0, 1'b1, 3'b0, 5'(TableCancelImage)});
      table_write(TableCancelImage, 0, words);
      table_read(TableCancelImage, 0, 1'b0, data);
      reg_check(RegIrqStatus, {29'b0, model.irq_status}, "IRQ_STATUS");
      if (vif.irq !== 1'b1) ptg_log::error("irq low after a parity event with IRQ_MASK.PARITY set");
    endtask

    // reset asserted while an order, a report, an egress message and a notice are each between
    // their first beat and tlast, and an AXI4-Lite response is due in the first reset cycle
    task reset_in_message(input bit write_side);
      ptg_host_request other = new();
      string due = write_side ? "write" : "read";
      string presented_name = write_side ? "read" : "write";
      longint start = vif.cycle;
      longint reset_cycle;
      bit found = 1'b0;
      bit presented;
      host_background = 1'b1;
      fork
        host_traffic();
      join_none
      while (!found && vif.cycle - start < ResetSearchLimit) begin
        if (orders.queue.size() < 4) orders.queue.push_back(traffic.order(rng.below(64)));
        @(negedge vif.clk);
        found = vif.order_inside && vif.report_inside && vif.egress_inside && vif.notice_inside &&
            (write_side ? vif.write_accepted : vif.read_accepted) &&
            !(write_side ? vif.read_presented : vif.write_presented) && vif.irq === 1'b1;
        if (!found) @(posedge vif.clk);
      end
      if (!found) begin
        host_background = 1'b0;
        ptg_log::error($sformatf("no cycle within %0d with every port inside a message", ResetSearchLimit));
        finish();
      end

      // the other channel presents an access in the first reset cycle
      other.write = !write_side;
      other.address = write_side ? RegId : RegIrqMask;
      other.data = 32'h2;
      other.strobe = 4'hf;
      other.start_cycle = vif.cycle + 1;
      if (write_side) host.reads.push_back(other);
      else host.writes.push_back(other);

      @(posedge vif.clk);
      vif.rst_n <= 1'b0;
      @(negedge vif.clk);
      reset_cycle = vif.cycle;
      presented = write_side ? vif.read_presented : vif.write_presented;
      background = 1'b0;
      host_background = 1'b0;
      orders.flush();
      reports.flush();
      refs.flush();
      $display("reset from cycle %0d inside an order, a report, an egress message and a notice, with irq high, an AXI4-Lite %s response due and a %s presented",
               reset_cycle, due, presented_name);
      if (!presented)
        ptg_log::error($sformatf("the AXI4-Lite %s was not presented in the first reset cycle %0d",
                                 presented_name, reset_cycle));
      repeat (2) @(posedge vif.clk);
      if (vif.reset_entry != reset_cycle)
        ptg_log::error($sformatf("outputs of the first reset cycle %0d were not checked (entry %0d)",
                                 reset_cycle, vif.reset_entry));
      if (!other.aborted)
        ptg_log::error($sformatf("AXI4-Lite %s presented in reset cycle %0d was accepted in cycle %0d",
                                 presented_name, reset_cycle, other.accept));
    endtask

    // register access in the first cycle after reset, then init and the first traffic; rst_n
    // stays low for hold_edges more edges and the release edge, or a drawn number if negative
    task leave_reset(input int hold_edges = -1);
      bit [31:0] data;
      bit [1:0] write_response;
      bit [1:0] read_response;
      longint accept;
      ptg_stimulus first;
      ptg_stimulus first_report;
      repeat (hold_edges < 0 ? rng.range(1, 18) : hold_edges) @(posedge vif.clk);

      first = new(5);
      for (int i = 0; i < 48; i++) first.bytes.push_back(8'(rng.next()));
      first.start_cycle = vif.cycle + 2;
      first.expect_reason = REASON_TEMPLATE;
      first.filler = rng.next();
      first.label = "first order after reset";
      orders.queue.push_back(first);
      first_report = new(5);
      for (int i = 0; i < 40; i++) first_report.bytes.push_back(8'(rng.next()));
      first_report.start_cycle = vif.cycle + 2;
      reports.queue.push_back(first_report);
      begin
        ref_update_t u;
        u.instrument = 7;
        u.price = 64'd123456;
        u.idle_before = 0;
        u.start_cycle = vif.cycle + 2;
        refs.queue.push_back(u);
      end
      fork
        write(RegIrqMask, 32'h5, write_response, accept, 4'hf, vif.cycle + 2);
        read(RegId, data, read_response, vif.cycle + 2);
        begin
          @(posedge vif.clk);
          vif.rst_n <= 1'b1;
          $display("reset released after cycle %0d", vif.cycle);
        end
      join
      if (write_response != RespOkay || read_response != RespOkay || data != IdValue)
        ptg_log::error($sformatf("register access after reset: write %0d, read %0d data 0x%08h",
                                 write_response, read_response, data));
      if (accept != sb.reset_end)
        ptg_log::error($sformatf("write presented in cycle %0d, the first after reset, accepted in cycle %0d",
                                 sb.reset_end, accept));
      reg_check(RegIrqMask, 32'h5, "IRQ_MASK after reset");
      reg_read(RegStatus, data);
      if (data[StatusInitDone]) ptg_log::error("STATUS.INIT_DONE set right after reset");
      reg_write(RegTableIndex, 32'h0);
      reg_write(RegTableControl, {19'b0, 5'(TableSessionConfig), 8'h01}, RespSlverr);
      reg_write(RegIrqMask, 32'h0);
      wait_init();
      drain();
      check_counters();
    endtask

    task test_reset();
      for (int trial = 0; trial < 2; trial++) begin
        configure(1'b0, 1'b0);
        egress.ready_percent = 70;
        notices.ready_percent = 60;
        audits.ready_percent = 60;
        raise_irq();
        start_background(64, 40);
        for (int i = 0; i < 100; i++) send(traffic.order(rng.below(64)));
        reset_in_message(trial == 0);
        leave_reset();
      end

      // normal operation again
      configure(1'b0, 1'b0);
      start_background(64, 40);
      for (int i = 0; i < 400; i++) send(traffic.order(rng.below(64)));
      stop_background();
      drain();
      check_counters();
    endtask

    // report templates of layout 3 take up to 255 bytes, for sessions 62 and 63
    task long_report_layout();
      for (int kind = REPORT_FILL; kind <= REPORT_CANCEL; kind++) begin
        template_t t = traffic.template_at(TableReportTemplate, kind);
        t.layout = 2'd3;
        t.max_length = 8'd255;
        write_template(TableReportTemplate, 13 + kind, t);
      end
      write_session(62, 1'b1, 3);
      write_session(63, 1'b1, 3);
    endtask

    function ptg_stimulus framing_report(int session, int kind, int length, string what);
      ptg_stimulus s = clean_report(session, kind, length);
      s.expect_reason = REASON_FRAMING;
      s.label = {s.label, " ", what};
      return s;
    endfunction

    // a report cut to the given number of bytes, with the reason the cut implies
    function ptg_stimulus cut_report(int session, int kind, int cut);
      template_t t = report_template(session, kind);
      ptg_stimulus s = clean_report(session, kind, int'(t.min_length));
      int type_end = int'(t.type_offset) + int'(t.type_width_m1) + 1;
      while (s.bytes.size() > cut) void'(s.bytes.pop_back());
      if (cut < type_end) s.expect_reason = REASON_TEMPLATE;
      else if (cut < ptg_builder::fields_end(t)) s.expect_reason = REASON_TRUNCATED;
      else if (cut < int'(t.min_length)) s.expect_reason = REASON_LENGTH;
      s.label = $sformatf("%s cut to %0d", s.label, cut);
      return s;
    endfunction

    task test_reports();
      int gap_lengths[5] = '{1, 2, 5, 17, 40};
      bit [7:0] inner_keep[5] = '{8'h7f, 8'h00, 8'h01, 8'hfe, 8'hef};
      bit [7:0] last_keep[4] = '{8'h00, 8'h05, 8'hfe, 8'h80};
      int long_lengths[5] = '{65, 128, 185, 191, 192};
      int over_lengths[3] = '{193, 200, 256};
      int tuser_beats[3] = '{1, 3, 5};
      int layout0_cuts[3] = '{1, 12, 36};
      int layout1_cuts[2] = '{20, 22};
      int sent = 0;
      int framing = 0;
      int position;
      ptg_stimulus cases[$];
      configure(1'b1, 1'b0);
      long_report_layout();
      commit_and_settle();
      long_report_layout();
      egress.ready_percent = 90;
      notices.ready_percent = 100;
      audits.ready_percent = 100;

      for (int round = 0; round < 2; round++) begin
        // every kind on both layouts
        for (int session = 0; session < 2; session++)
          for (int kind = 0; kind < NUM_REPORT_KINDS; kind++) begin
            ptg_stimulus s = clean_report(session, kind, int'(report_template(session, kind).min_length));
            if (round == 1 && s.beats() > 1) begin
              s.gap_beat = rng.range(1, s.beats() - 1);
              s.gap_cycles = rng.range(1, 12);
            end
            cases.push_back(s);
          end

        // one gap before each beat position
        for (int beat = 1; beat < 8; beat++) begin
          ptg_stimulus s = clean_report(0, REPORT_FILL, 64);
          s.gap_beat = beat;
          s.gap_cycles = gap_lengths[(beat + round) % 5];
          cases.push_back(s);
        end
        for (int beat = 1; beat < 4; beat++) begin
          ptg_stimulus s = clean_report(1, REPORT_REPLACE_ACK, 32);
          s.gap_beat = beat;
          s.gap_cycles = gap_lengths[(beat + 2 * round) % 5];
          cases.push_back(s);
        end

        // a gap before every beat
        begin
          ptg_stimulus s = clean_report(0, REPORT_CANCEL, 56);
          for (int beat = 1; beat < s.beats(); beat++) s.gaps[beat] = 1 + (beat + round) % 3;
          cases.push_back(s);
          s = clean_report(62, REPORT_FILL, 192);
          for (int beat = 1; beat < s.beats(); beat++) s.gaps[beat] = 1 + (beat + round) % 4;
          cases.push_back(s);
        end

        // long reports up to the limit
        foreach (long_lengths[i])
          cases.push_back(clean_report(62 + i % 2, REPORT_FILL + i % 2, long_lengths[i]));
        begin
          ptg_stimulus s = clean_report(63, REPORT_CANCEL, 192);
          s.gap_beat = 23;
          s.gap_cycles = 30;
          cases.push_back(s);
        end

        // more than 192 bytes
        foreach (over_lengths[i]) begin
          ptg_stimulus s = framing_report(62, REPORT_FILL, 192, "long");
          while (s.bytes.size() < over_lengths[i]) s.bytes.push_back(8'(rng.next()));
          if (round == 1) begin
            s.gaps[5] = 3;
            s.gaps[23] = 9;
            if (s.beats() > 24) s.gaps[24] = 2;
          end
          cases.push_back(s);
        end

        // partial tkeep before tlast
        for (int beat = 0; beat < 5; beat++) begin
          ptg_stimulus s = framing_report(0, REPORT_NEW_ACK, 48, "inner keep");
          s.keep_beat = beat;
          s.keep_value = inner_keep[beat];
          if (round == 1 && beat > 0) s.gaps[beat] = gap_lengths[beat];
          cases.push_back(s);
        end

        // bad tkeep on the last beat
        foreach (last_keep[i]) begin
          ptg_stimulus s = framing_report(1, REPORT_REJECT, 32, "last keep");
          s.keep_beat = s.beats() - 1;
          s.keep_value = last_keep[i];
          if (round == 1) s.gaps[s.beats() - 1] = 4;
          cases.push_back(s);
        end

        // tuser change
        foreach (tuser_beats[i]) begin
          ptg_stimulus s = framing_report(0, REPORT_FILL, 48, "tuser");
          s.tuser_beat = tuser_beats[i];
          if (round == 1) s.gaps[tuser_beats[i]] = 6;
          cases.push_back(s);
        end

        // invalid without a framing fault
        foreach (layout0_cuts[i]) begin
          ptg_stimulus s = cut_report(0, REPORT_CANCEL_REJ, layout0_cuts[i]);
          if (round == 1 && s.beats() > 1) s.gaps[1] = 3;
          cases.push_back(s);
        end
        foreach (layout1_cuts[i]) cases.push_back(cut_report(1, REPORT_FILL, layout1_cuts[i]));
        begin
          template_t t = report_template(1, REPORT_REPLACE_REJ);
          ptg_stimulus s = clean_report(1, REPORT_REPLACE_REJ, 32);
          ptg_builder::put(s.bytes, int'(t.fields[FIELD_LENGTH].offset),
                           int'(t.fields[FIELD_LENGTH].width_m1) + 1, t.fields[FIELD_LENGTH].big_endian,
                           64'd31);
          s.expect_reason = REASON_LENGTH;
          s.label = {s.label, " length field 31"};
          cases.push_back(s);
          s = clean_report(0, REPORT_NEW_ACK, 40);
          t = report_template(0, REPORT_NEW_ACK);
          position = int'(t.type_offset);
          s.bytes[position] = s.bytes[position] ^ 8'h80;
          s.expect_reason = REASON_TEMPLATE;
          s.label = {s.label, " type changed"};
          cases.push_back(s);
          s = clean_report(0, REPORT_FILL, 40, 0);
          s.expect_reason = REASON_FIELD;
          s.label = {s.label, " quantity 0"};
          cases.push_back(s);
          s = clean_report(1, REPORT_FILL, 32, 0);
          s.expect_reason = REASON_FIELD;
          s.label = {s.label, " quantity 0"};
          if (round == 1) s.gaps[2] = 7;
          cases.push_back(s);
          s = clean_report(1, REPORT_FILL, 32, 64'hffff_ffff);
          s.label = {s.label, " quantity 2^32 - 1"};
          cases.push_back(s);
        end

        // a long gap before tlast, then a one-beat report and a full one right behind it
        for (int i = 0; i < 3; i++) begin
          ptg_stimulus s = clean_report(0, REPORT_FILL, 40);
          s.gap_beat = 4;
          s.gap_cycles = 20 + 5 * i;
          cases.push_back(s);
          cases.push_back(cut_report(1, REPORT_NEW_ACK, 8));
          cases.push_back(clean_report(1, REPORT_CANCEL, 24));
        end
      end

      // orders alongside
      fork
        for (int i = 0; i < 150; i++) begin
          ptg_stimulus order = clean_order(2 + i % 4, ORDER_NEW, 48, instrument_pool[0], account_pool[0]);
          order.expect_reason = REASON_NONE;
          order.idle_before = rng.range(0, 10);
          send(order);
        end
      join_none

      // a valid report right behind every framing fault
      foreach (cases[i]) begin
        ptg_stimulus s = cases[i];
        if (i > 0 && rng.chance(30)) s.idle_before = rng.range(1, 7);
        send_report(s);
        sent++;
        if (s.expect_reason == REASON_FRAMING) begin
          int session = rng.below(2);
          int kind = rng.below(NUM_REPORT_KINDS);
          ptg_stimulus after = clean_report(session, kind,
                                            int'(report_template(session, kind).min_length));
          send_report(after);
          sent++;
          framing++;
        end
      end
      drain();
      $display("reports sent %0d, seen %0d, invalid %0d (%0d framing faults, %0d intended), %0d gap cycles inside reports",
               sent, sb.reports, sb.reports_invalid, sb.reports_framing, framing, sb.report_gap_cycles);
      if (sb.report_gap_cycles == 0) ptg_log::error("no report had a tvalid gap");
      for (int k = 0; k < NUM_REPORT_KINDS; k++)
        $display("  kind %0d: %0d valid", k, model.reports_by_kind[k]);
      if (sb.reports != sent) ptg_log::error($sformatf("%0d reports seen, %0d sent", sb.reports, sent));
      if (sb.reports_framing != framing)
        ptg_log::error($sformatf("%0d reports with a framing fault, %0d intended", sb.reports_framing, framing));
      check_counters();
    endtask

    task check_registers();
      bit [31:0] data;
      bit [1:0] response;
      longint accept;
      bit [11:0] unmapped[6] = '{12'h00c, 12'h01c, 12'h04c, 12'h0d0, 12'h218, 12'hffc};
      bit [11:0] zero[4] = '{12'h16c, 12'h18c, 12'h1bc, 12'h1fc};
      bit [11:0] write_only[3] = '{RegControl, RegCommit, RegTableControl};
      foreach (unmapped[i]) begin
        read(unmapped[i], data, response);
        reg_write(unmapped[i], 32'h1, RespSlverr);
      end
      foreach (zero[i]) read(zero[i], data, response);
      reg_write(RegId, 32'h1, RespSlverr);
      write(RegIrqMask, 32'h3, response, accept, 4'h7);
      reg_check(RegIrqMask, 32'h0, "IRQ_MASK after a partial write");

      // address bits 1 and 0 are ignored
      reg_check(RegId | 12'h3, IdValue, "ID at an unaligned address");
      reg_write(RegIrqMask | 12'h2, 32'h3);
      reg_check(RegIrqMask | 12'h1, 32'h3, "IRQ_MASK written and read at unaligned addresses");
      reg_write(RegIrqMask, 32'h0);
      reg_write(RegCommit | 12'h1, 32'h0);
      read(RegData0 + 12'h2, data, response);
      read(12'h00e, data, response);
      reg_write(RegTableIndex, 32'(num_instruments));
      reg_write(RegTableControl, {19'b0, 5'(TableInstrumentConfig), 8'h01}, RespSlverr);
      reg_write(RegTableIndex, 32'h0);
      reg_write(RegTableControl, {19'b0, 5'(TableOrderStore), 8'h01}, RespSlverr);
      reg_write(RegTableControl, {19'b0, 5'd20, 8'h00}, RespSlverr);
      reg_write(RegControl, 32'h1);
      foreach (write_only[i]) read(write_only[i], data, response);
    endtask


    virtual task run_state(input string name, output bit found);
      found = 1'b0;
    endtask

    // the runner starts each test in its own directory below the repository
    task find_cases();
      string candidate = "dv/tests/cases";
      for (int up = 0; up < 8; up++) begin
        int fd = $fopen({candidate, "/ptg_sessions.txt"}, "r");
        if (fd != 0) begin
          $fclose(fd);
          cases_dir = candidate;
          return;
        end
        candidate = {"../", candidate};
      end
      ptg_log::error("dv/tests/cases not found from the working directory, give +CASES=");
      finish();
    endtask

    task run(input string name);
      int reset_edges = 9;
      running = 1'b1;
      if (cases_dir == "") find_cases();

      // rst_n is low from time zero, so the first edge is already a reset edge
      void'($value$plusargs("RESET_EDGES=%d", reset_edges));
      reset_dut(reset_edges - 1);
      wait_init();
      check_identity();
      check_registers();
      case (name)
        "random": test_random(2500);
        "latency": test_latency(20);
        "truncation": test_truncation();
        "commit": test_commit();
        "egress_stall": test_egress_stall();
        "latency_recovery": test_latency_recovery();
        "reports": test_reports();
        "reference": test_reference();
        "framing": test_framing();
        "parity": test_parity();
        "reset": test_reset();
        "features_off": test_random(1200);
        default: begin
          bit found;
          run_state(name, found);
          if (!found) ptg_log::error($sformatf("unknown test %s", name));
        end
      endcase
      drain();
      sb.final_check();
      finish();
    endtask
  endclass

endpackage
