package ptg_tb_pkg;
  import ptg_pkg::*;
  import ptg_model_pkg::*;

  typedef byte unsigned byte_queue_t[$];

  typedef struct {
    longint    cycle;
    bit        reset;
    bit        valid;
    bit        ready;
    bit [63:0] data;
    bit [7:0]  keep;
    bit        last;
    bit [5:0]  user;
    bit [63:0] time_ns;
  } stream_sample_t;

  typedef struct {
    longint    cycle;
    bit        reset;
    bit        valid;
    bit        ready;
    bit [15:0] instrument;
    bit [63:0] price;
  } ref_sample_t;

  typedef struct {
    bit        write;
    longint    accept;
    longint    respond;
    bit [11:0] address;
    bit [31:0] data;
    bit [3:0]  strobe;
    bit [1:0]  response;
  } host_event_t;

  typedef struct {
    int message;
    int position;
    int cycles;
  } stall_t;

  typedef struct {
    int        instrument;
    bit [63:0] price;
    int        idle_before;
    longint    start_cycle;
  } ref_update_t;

  typedef struct {
    int        message;
    int        session;
    int        position;
    int        length;
    bit [63:0] data;
    bit [7:0]  keep;
    bit        last;
    longint    arrival;
  } egress_beat_t;

  // one released message as it left the egress
  typedef struct {
    int     message;
    int     session;
    longint c0;
    longint last_arrival;
    longint first_departure;
    longint last_departure;
    int     worst;
    bit     exact;
  } egress_message_t;

  typedef struct {
    longint start;
    longint finish;
  } interval_t;

  // a report or a host state write waiting for its commit cycle
  typedef struct {
    longint            ready;
    bit                report;
    ptg_verdict        verdict;
    host_state_write_t write;
  } service_t;

  // the exchange side of the testbench sees released messages and state commits
  virtual class ptg_state_listener;
    pure virtual function void egress_message(int session, byte_queue_t bytes, longint cycle);
    pure virtual function void order_committed(ptg_verdict v);
    pure virtual function void report_committed(ptg_verdict v);
  endclass

  class ptg_log;
    static int errors = 0;
    static int shown = 0;
    static int limit = 40;

    static function void error(string text);
      errors++;
      if (shown < limit) $display("error: %s", text);
      else if (shown == limit) $display("error: further errors are counted but not shown");
      shown++;
    endfunction
  endclass

  class ptg_stimulus;
    int session;
    byte unsigned bytes[$];
    int idle_before;
    longint start_cycle;
    int gap_beat;
    int gap_cycles;
    int gaps[int];
    int tuser_beat;
    int keep_beat;
    bit [7:0] keep_value;
    int expect_reason;
    bit state_allowed;
    string label;
    longint c0;
    bit [63:0] filler;

    function new(int session = 0);
      this.session = session;
      gap_beat = -1;
      tuser_beat = -1;
      keep_beat = -1;
      expect_reason = -1;
      c0 = -1;
      label = "";
    endfunction

    function int beats();
      return bytes.size() == 0 ? 1 : (bytes.size() + 7) / 8;
    endfunction

    // idle cycles with tvalid low ahead of a beat other than the first
    function int gap_before(int beat);
      int cycles = beat == gap_beat ? gap_cycles : 0;
      if (gaps.exists(beat)) cycles += gaps[beat];
      return cycles;
    endfunction

    function bit [63:0] beat_data(int beat);
      bit [63:0] data;
      for (int j = 0; j < 8; j++) begin
        int k = 8 * beat + j;
        data[8*j+:8] = k < bytes.size() ? bytes[k] : filler[8*j+:8];
      end
      return data;
    endfunction

    function bit [7:0] beat_keep(int beat);
      int left = bytes.size() - 8 * beat;
      if (beat == keep_beat) return keep_value;
      if (left >= 8) return 8'hff;
      if (left <= 0) return 8'h00;
      return 8'((1 << left) - 1);
    endfunction

    function bit [5:0] beat_user(int beat);
      return beat == tuser_beat ? 6'(session + 1) : 6'(session);
    endfunction
  endclass

  // handles shared between the pin-level models and the test sequences
  class ptg_stream_port;
    ptg_stimulus queue[$];
    ptg_stimulus started[$];
    bit active;
    bit drop;
    int min_spacing;

    function bit busy();
      return active || queue.size() > 0;
    endfunction

    function void flush();
      queue.delete();
      drop = 1'b1;
    endfunction
  endclass

  class ptg_ref_port;
    ref_update_t queue[$];
    bit active;
    bit drop;

    function bit busy();
      return active || queue.size() > 0;
    endfunction

    function void flush();
      queue.delete();
      drop = 1'b1;
    endfunction
  endclass

  class ptg_sink_control;
    int ready_percent;
    stall_t stalls[$];
    ptg_random rng;

    function new(bit [63:0] seed);
      ready_percent = 100;
      rng = new(seed);
    endfunction
  endclass

  class ptg_host_request;
    bit write;
    bit [11:0] address;
    bit [31:0] data;
    bit [3:0] strobe;
    longint start_cycle;
    bit [1:0] response;
    longint accept;
    bit done;
    bit aborted;
  endclass

  class ptg_host_port;
    ptg_host_request writes[$];
    ptg_host_request reads[$];
  endclass

  class ptg_builder;
    static function void put(ref byte unsigned bytes[$], input int offset, input int length,
                             input bit big_endian, input bit [63:0] value);
      for (int i = 0; i < length; i++) begin
        int position = big_endian ? offset + length - 1 - i : offset + i;
        if (position < bytes.size()) bytes[position] = value[8*i+:8];
      end
    endfunction

    static function byte_queue_t build(template_t t, int length, bit [63:0] value[8],
                                       ptg_random rng);
      byte unsigned bytes[$];
      for (int i = 0; i < length; i++) bytes.push_back(8'(rng.next()));
      put(bytes, int'(t.type_offset), int'(t.type_width_m1) + 1, t.type_big_endian,
          64'(t.type_value));
      for (int f = 0; f < NUM_FIELDS; f++)
        if (t.fields[f].present)
          put(bytes, int'(t.fields[f].offset), int'(t.fields[f].width_m1) + 1,
              t.fields[f].big_endian, value[f]);
      return bytes;
    endfunction

    // one past the last byte of the type field and every present field
    static function int fields_end(template_t t);
      int last = int'(t.type_offset) + int'(t.type_width_m1) + 1;
      for (int f = 0; f < NUM_FIELDS; f++)
        if (t.fields[f].present && int'(t.fields[f].offset) + int'(t.fields[f].width_m1) + 1 > last)
          last = int'(t.fields[f].offset) + int'(t.fields[f].width_m1) + 1;
      return last;
    endfunction
  endclass

  // random orders, cancels, replaces and reports over the loaded templates
  class ptg_traffic;
    ptg_model model;
    ptg_random rng;
    int accounts[$];
    int instruments[$];
    int field_error_percent;
    int framing_percent;
    int short_percent;
    int length_percent;
    int unmatched_percent;
    int cancel_percent;
    int replace_percent;
    int back_to_back_percent;
    int max_idle;
    int report_gap_percent;
    int report_back_to_back_percent;
    bit [63:0] recent[64][$];
    int serial;
    int wide_side_orders;

    function new(ptg_model model, ptg_random rng);
      this.model = model;
      this.rng = rng;
      field_error_percent = 8;
      framing_percent = 3;
      short_percent = 3;
      length_percent = 3;
      unmatched_percent = 2;
      cancel_percent = 15;
      replace_percent = 15;
      back_to_back_percent = 60;
      max_idle = 8;
      report_gap_percent = 20;
      report_back_to_back_percent = 50;
    endfunction

    function int session_layout(int session);
      version_t v = model.tables.host_entry(TableSessionConfig, session, LongintMax, 1'b1);
      return int'(v.image[2:1]);
    endfunction

    function template_t template_at(int table_id, int index);
      version_t v = model.tables.host_entry(table_id, index, LongintMax, 1'b1);
      return decode_template(v.image);
    endfunction

    function int find_template(int table_id, int layout, int kind);
      for (int i = 0; i < NUM_TEMPLATES; i++) begin
        template_t t = template_at(table_id, i);
        if (t.valid && int'(t.layout) == layout && int'(t.kind) == kind) return i;
      end
      return -1;
    endfunction

    function bit [63:0] reference_ticks(int instrument);
      version_t v = model.tables.host_entry(TableReferencePrice, instrument, LongintMax, 1'b0);
      if (v.image[0]) return v.image[95:32];
      return 64'(rng.range(1000, 400000));
    endfunction

    function int pick_account(bit wild);
      if (!wild || rng.chance(88)) return accounts[rng.below(accounts.size())];
      if (rng.chance(60)) return rng.below(model.num_accounts);
      return model.num_accounts + rng.below(3 * model.num_accounts);
    endfunction

    function int pick_instrument(bit wild);
      if (!wild || rng.chance(88)) return instruments[rng.below(instruments.size())];
      if (rng.chance(60)) return rng.below(model.num_instruments);
      return model.num_instruments + rng.below(3 * model.num_instruments);
    endfunction

    function bit [63:0] order_price(template_t t, int instrument);
      bit [63:0] ticks = reference_ticks(instrument);
      version_t entry = model.tables.host_entry(TableInstrumentConfig, instrument, LongintMax, 1'b1);
      longint ref_value = signed'(ticks);
      longint collar = longint'(entry.image[31:16]);
      longint spread = ref_value < 0 ? -ref_value : ref_value;
      longint offset = spread * collar / 10000;
      longint scale = t.price_scale == 0 ? 1 : longint'(t.price_scale);
      longint price = ref_value;
      case (rng.below(10))
        0: price = ref_value + offset + 1 + rng.below(int'(spread / 50 + 2));
        1: price = ref_value - offset - 1 - rng.below(int'(spread / 50 + 2));
        2: price = ref_value + offset;
        3: price = ref_value - offset;
        default: price = ref_value + rng.range(-int'(offset), int'(offset));
      endcase
      return 64'(price / scale);
    endfunction

    function void finish(ptg_stimulus s, template_t t, int length);
      if (rng.chance(back_to_back_percent)) s.idle_before = 0;
      else s.idle_before = rng.range(1, max_idle);
      s.filler = rng.next();
      if (rng.chance(short_percent) && length > 1) begin
        int keep_bytes = rng.range(1, length - 1);
        while (s.bytes.size() > keep_bytes) void'(s.bytes.pop_back());
        s.label = {s.label, " cut"};
      end
      if (rng.chance(framing_percent)) inject_framing(s, 1'b1);
    endfunction

    function void inject_framing(ptg_stimulus s, bit allow_gap);
      int beats = s.beats();
      int choice = rng.below(allow_gap ? 5 : 4);
      if (beats < 2 && (choice == 0 || choice == 1 || choice == 2)) choice = 3;
      case (choice)
        0: begin
          s.gap_beat = rng.range(1, beats - 1);
          s.gap_cycles = rng.range(1, 12);
          s.label = {s.label, " gap"};
        end
        1: begin
          s.tuser_beat = rng.range(1, beats - 1);
          s.label = {s.label, " tuser"};
        end
        2: begin
          s.keep_beat = rng.range(0, beats - 2);
          s.keep_value = 8'(rng.range(0, 254));
          s.label = {s.label, " keep"};
        end
        3: begin
          bit [7:0] bad[4] = '{8'h00, 8'h05, 8'hfe, 8'h80};
          s.keep_beat = beats - 1;
          s.keep_value = bad[rng.below(4)];
          s.label = {s.label, " last keep"};
        end
        default: begin
          int target = rng.range(193, 230);
          while (s.bytes.size() < target) s.bytes.push_back(8'(rng.next()));
          s.label = {s.label, " long"};
        end
      endcase
    endfunction

    function ptg_stimulus order(int session);
      ptg_stimulus s = new(session);
      int layout = session_layout(session);
      int kind = ORDER_NEW;
      int index;
      template_t t;
      bit [63:0] value[8];
      int length;
      bit wild = rng.chance(field_error_percent * 3);
      int choice = rng.below(100);

      if (choice < cancel_percent) kind = ORDER_CANCEL;
      else if (choice < cancel_percent + replace_percent) kind = ORDER_REPLACE;
      index = find_template(TableOrderTemplate, layout, kind);
      if (index < 0) index = find_template(TableOrderTemplate, layout, ORDER_NEW);
      if (index < 0 || rng.chance(unmatched_percent)) begin
        length = rng.range(1, 80);
        for (int i = 0; i < length; i++) s.bytes.push_back(8'(rng.next()));
        s.label = "unmatched";
        s.idle_before = rng.chance(back_to_back_percent) ? 0 : rng.range(1, max_idle);
        s.filler = rng.next();
        return s;
      end
      t = template_at(TableOrderTemplate, index);
      kind = int'(t.kind);
      s.label = $sformatf("order kind %0d template %0d", kind, index);

      value[FIELD_ACCOUNT] = 64'(pick_account(wild));
      value[FIELD_INSTRUMENT] = 64'(pick_instrument(wild));
      if (kind == ORDER_NEW || recent[session].size() == 0 || rng.chance(10)) begin
        value[FIELD_CLORDID] = rng.next();
        if (kind == ORDER_NEW) begin
          recent[session].push_back(value[FIELD_CLORDID]);
          if (recent[session].size() > 16) void'(recent[session].pop_front());
        end
      end else begin
        value[FIELD_CLORDID] = recent[session][rng.below(recent[session].size())];
      end
      case (rng.below(20))
        0, 1, 2, 3: value[FIELD_SIDE] = 64'(t.side_short);
        4, 5, 6, 7, 8, 9, 10: value[FIELD_SIDE] = 64'(t.side_sell);
        default: value[FIELD_SIDE] = 64'(t.side_buy);
      endcase
      if (wild && rng.chance(15)) value[FIELD_SIDE] = 64'(rng.below(256));
      else if (t.fields[FIELD_SIDE].present && t.fields[FIELD_SIDE].width_m1 > 0 && rng.chance(20)) begin
        // a valid code in the low byte does not make a wider field valid
        value[FIELD_SIDE] |= 64'(rng.range(1, 255)) << 8;
        wide_side_orders++;
      end
      value[FIELD_QUANTITY] = 64'(rng.range(1, 3000));
      if (rng.chance(10)) value[FIELD_QUANTITY] = 64'(rng.range(1, 200000));
      if (wild && rng.chance(20)) begin
        case (rng.below(4))
          0: value[FIELD_QUANTITY] = 0;
          1: value[FIELD_QUANTITY] = QuantityMax;
          2: value[FIELD_QUANTITY] = QuantityMax + 1;
          default: value[FIELD_QUANTITY] = rng.next();
        endcase
      end
      value[FIELD_PRICE] = order_price(t, int'(value[FIELD_INSTRUMENT]));
      if (wild && rng.chance(10)) value[FIELD_PRICE] = rng.chance(50) ? 64'h8000_0000_0000_0000 : rng.next();
      value[FIELD_LOCATE] = rng.chance(85) ? 64'(rng.range(1, 3)) : 64'h0;

      length = int'(t.min_length);
      if (int'(t.max_length) > length && rng.chance(40)) length = rng.range(length, int'(t.max_length));
      if (length < ptg_builder::fields_end(t)) length = ptg_builder::fields_end(t);
      if (rng.chance(length_percent)) begin
        if (rng.chance(50) && int'(t.min_length) > ptg_builder::fields_end(t))
          length = int'(t.min_length) - 1;
        else if (int'(t.max_length) < 192) length = int'(t.max_length) + 1;
      end
      if (length < 1) length = 1;
      value[FIELD_LENGTH] = 64'(length);
      if (wild && rng.chance(10)) value[FIELD_LENGTH] = 64'(length + 1);
      s.bytes = ptg_builder::build(t, length, value, rng);
      finish(s, t, length);
      return s;
    endfunction

    function ptg_stimulus report(int session);
      ptg_stimulus s = new(session);
      int layout = session_layout(session);
      int kind = rng.below(NUM_REPORT_KINDS);
      int index = find_template(TableReportTemplate, layout, kind);
      template_t t;
      bit [63:0] value[8];
      int length;
      s.filler = rng.next();
      s.idle_before = rng.chance(report_back_to_back_percent) ? 0 : rng.range(1, max_idle);
      if (index < 0) begin
        length = rng.range(8, 48);
        for (int i = 0; i < length; i++) s.bytes.push_back(8'(rng.next()));
        return s;
      end
      t = template_at(TableReportTemplate, index);
      value[FIELD_ACCOUNT] = 64'(pick_account(1'b0));
      value[FIELD_INSTRUMENT] = 64'(pick_instrument(1'b0));
      // a client order ID of its own, so that no report races an order of the traffic
      value[FIELD_CLORDID] = rng.next();
      value[FIELD_SIDE] = 64'(t.side_buy);
      value[FIELD_QUANTITY] = 64'(rng.range(1, 500));
      if (rng.chance(5)) value[FIELD_QUANTITY] = rng.chance(50) ? 64'h0 : QuantityMax + 1;
      value[FIELD_PRICE] = 64'(rng.range(1, 100000));
      value[FIELD_LOCATE] = 0;
      length = int'(t.min_length);
      if (int'(t.max_length) > length && rng.chance(30)) length = rng.range(length, int'(t.max_length));
      if (length < ptg_builder::fields_end(t)) length = ptg_builder::fields_end(t);
      value[FIELD_LENGTH] = 64'(length);
      if (rng.chance(3)) value[FIELD_LENGTH] = 64'(length - 1);
      s.bytes = ptg_builder::build(t, length, value, rng);
      if (rng.chance(3) && length > 1) begin
        int keep_bytes = rng.range(1, length - 1);
        while (s.bytes.size() > keep_bytes) void'(s.bytes.pop_back());
      end
      if (rng.chance(report_gap_percent) && s.beats() > 1) begin
        s.gap_beat = rng.range(1, s.beats() - 1);
        s.gap_cycles = rng.range(1, 6);
      end
      if (rng.chance(framing_percent)) inject_framing(s, 1'b0);
      return s;
    endfunction
  endclass

  class ptg_scoreboard;
    ptg_model model;
    int num_instruments;
    int init_limit;
    ptg_state_listener listener;

    // commit order of state operations
    service_t service[$];
    bit order_commit_cycle[longint];
    longint last_served;
    longint last_report_sched;
    bit have_report_sched;
    int reports_committed;
    int host_commits;
    int worst_service_delay;
    int report_stalls;
    ptg_verdict committed_reports[$];
    ptg_verdict committed_orders[$];
    bit keep_commits;
    byte_queue_t egress_bytes;

    ptg_message order_open;
    ptg_message order_waiting[$];
    ptg_message report_open;
    ptg_stimulus stimuli[$];
    ptg_stimulus report_stimuli[$];
    longint last_first_beat;
    bit have_first_beat;
    int next_id;

    egress_beat_t egress_expected[$];
    ptg_verdict notice_expected[$];
    ptg_verdict audit_expected[$];
    ptg_verdict by_time[bit [63:0]];

    bit [63:0] notice_beats[$];
    bit [5:0] notice_user;
    bit [63:0] audit_beats[$];
    stream_sample_t egress_previous;
    stream_sample_t notice_previous;
    stream_sample_t audit_previous;

    bit presenting;
    longint present_cycle;
    longint last_departure;
    bit have_departure;
    bit ready_history[longint];

    ref_sample_t ref_pending[$];
    bit ref_read_cycle[longint];
    bit ref_skip_cycle[longint];
    longint ref_host_windows[$];

    bit in_reset;
    longint reset_end;
    bit init_seen;
    longint init_cycle;
    bit init_late_reported;

    // statistics
    int latency[int];
    int boundary_stalls;
    int released_beats;
    int ingress_messages[NUM_SESSIONS];
    int rejected_messages[NUM_SESSIONS];
    int egress_messages[NUM_SESSIONS];
    int reasons[NUM_REASONS];
    int reports;
    int reports_invalid;
    int notices;
    int audits;
    longint last_activity;
    int model_intent_mismatches;
    int state_held;
    int reports_framing;
    int report_gap_cycles;

    // egress history for the latency and stall tests
    egress_message_t departed[$];
    egress_message_t departing;
    interval_t egress_stalls[$];
    interval_t backlogs[$];
    bit stalling;
    longint stall_start;
    bit backlog;
    longint backlog_start;
    int stall_cover[longint];
    int holds_unexplained;
    longint first_unexplained_hold;

    function new(ptg_model model, int num_instruments);
      this.model = model;
      this.num_instruments = num_instruments;
      init_limit = 2 * (num_instruments > model.num_accounts ? num_instruments : model.num_accounts);
      if (2 * model.num_orders > init_limit) init_limit = 2 * model.num_orders;
      init_limit += 64;
      in_reset = 1'b1;
      flush();
    endfunction

    function void flush();
      order_open = null;
      order_waiting.delete();
      report_open = null;
      stimuli.delete();
      report_stimuli.delete();
      have_first_beat = 1'b0;
      egress_expected.delete();
      notice_expected.delete();
      audit_expected.delete();
      notice_beats.delete();
      audit_beats.delete();
      presenting = 1'b0;
      have_departure = 1'b0;
      stalling = 1'b0;
      backlog = 1'b0;
      ready_history.delete();
      ref_pending.delete();
      ref_read_cycle.delete();
      ref_skip_cycle.delete();
      ref_host_windows.delete();
      service.delete();
      order_commit_cycle.delete();
      last_served = LongintMin / 2;
      have_report_sched = 1'b0;
      egress_bytes.delete();
      init_seen = 1'b0;
      init_late_reported = 1'b0;
      egress_previous.reset = 1'b1;
      notice_previous.reset = 1'b1;
      audit_previous.reset = 1'b1;
    endfunction

    function void clear_statistics();
      latency.delete();
      boundary_stalls = 0;
      released_beats = 0;
      foreach (ingress_messages[i]) begin
        ingress_messages[i] = 0;
        rejected_messages[i] = 0;
        egress_messages[i] = 0;
      end
      foreach (reasons[i]) reasons[i] = 0;
      reports = 0;
      reports_invalid = 0;
      reports_committed = 0;
      host_commits = 0;
      worst_service_delay = 0;
      report_stalls = 0;
      committed_reports.delete();
      committed_orders.delete();
      reports_framing = 0;
      report_gap_cycles = 0;
      notices = 0;
      audits = 0;
      departed.delete();
      egress_stalls.delete();
      backlogs.delete();
      stall_cover.delete();
      holds_unexplained = 0;
    endfunction

    static function longint stall_key(int length, int position, int cycles);
      return longint'(length) * 1_000_000 + longint'(position) * 1000 + longint'(cycles > 999 ? 999 : cycles);
    endfunction

    function bit stall_seen(int length, int position, int cycles);
      return stall_cover.exists(stall_key(length, position, cycles));
    endfunction

    function void begin_cycle(longint cycle, bit reset);
      if (reset) begin
        if (!in_reset) begin
          flush();
          clear_statistics();
          model.reset();
        end
        model.init_state = 1;
        in_reset = 1'b1;
        return;
      end
      if (in_reset) begin
        in_reset = 1'b0;
        reset_end = cycle;
      end
    endfunction

    function void mark_init(longint cycle);
      init_seen = 1'b1;
      init_cycle = cycle;
      model.init_state = 2;
      if (cycle > reset_end + init_limit)
        ptg_log::error($sformatf("init sweep ended in cycle %0d, %0d cycles after reset, limit %0d",
                                 cycle, cycle - reset_end, init_limit));
    endfunction

    // host accesses, applied at their response
    function void host_event(host_event_t e);
      string text;
      if (in_reset) return;
      last_activity = e.respond;
      if (e.write) begin
        text = model.host_write(e.accept, e.address, e.data, e.strobe, e.response);
        while (model.host_state_writes.size() > 0) begin
          service_t op;
          op.write = model.host_state_writes.pop_front();
          op.ready = op.write.accept + HostReady;
          op.report = 1'b0;
          op.verdict = null;
          add_service(op);
        end
        if ({e.address[11:2], 2'b00} == RegTableControl && e.response == RespOkay &&
            int'(e.data[12:8]) == TableReferencePrice)
          ref_host_windows.push_back(e.accept);
      end else begin
        text = model.host_read(e.accept, e.address, e.data, e.response);
      end
      if (text != "") ptg_log::error(text);
    endfunction

    function void note_stimulus(ptg_stimulus s);
      if (!in_reset) stimuli.push_back(s);
    endfunction

    function void note_report(ptg_stimulus s);
      if (!in_reset) report_stimuli.push_back(s);
    endfunction

    function void ref_sample(ref_sample_t s);
      if (in_reset) return;
      if (!init_seen && s.ready) mark_init(s.cycle);
      if (s.valid && s.ready) begin
        model.stream_reference(s.cycle, int'(s.instrument), s.price);
        last_activity = s.cycle;
      end
      if (init_seen && s.cycle > init_cycle) ref_pending.push_back(s);
    endfunction

    function void set_fault(ptg_message m, string text, longint cycle);
      if (m.fault) return;
      m.fault = 1'b1;
      m.fault_text = $sformatf("%s in cycle %0d", text, cycle);
      if (!m.report) ref_skip_cycle[m.c0+RefReadCycle] = 1'b1;
    endfunction

    static function bit contiguous(bit [7:0] keep);
      return keep != 0 && ((keep + 8'h01) & keep) == 0;
    endfunction

    // one beat of a message, true at its last beat
    function bit add_beat(ptg_message m, stream_sample_t s);
      int count;
      m.beat_data.push_back(s.data);
      m.beat_keep.push_back(s.keep);
      m.beat_cycle.push_back(s.cycle);
      count = m.beat_data.size();
      if (s.user != 6'(m.session)) set_fault(m, "tuser changed", s.cycle);
      if (!s.last) begin
        if (s.keep != 8'hff) set_fault(m, "partial tkeep before tlast", s.cycle);
        if (count == MaxBeats) set_fault(m, "24th beat without tlast", s.cycle);
      end else if (!contiguous(s.keep)) begin
        set_fault(m, "bad tkeep on the last beat", s.cycle);
      end
      if (!m.fault)
        for (int j = 0; j < 8; j++) if (s.keep[j]) m.bytes.push_back(s.data[8*j+:8]);
      if (s.last) begin
        m.complete = 1'b1;
        m.last_cycle = s.cycle;
      end
      return s.last;
    endfunction

    function bit egress_waiting(longint cycle);
      return egress_expected.size() > 0 && egress_expected[0].arrival + HoldLatency <= cycle;
    endfunction

    function void order_sample(stream_sample_t s);
      if (in_reset) return;
      if (!init_seen && s.ready) mark_init(s.cycle);
      if (order_open != null) begin
        if (!s.ready) ptg_log::error($sformatf("s_order_tready low inside a message in cycle %0d", s.cycle));
        if (!s.valid) set_fault(order_open, "tvalid gap", s.cycle);
        else if (s.ready && add_beat(order_open, s)) order_open = null;
        return;
      end
      if (s.ready) begin
        if (have_first_beat && s.cycle < last_first_beat + FirstBeatSpacing)
          ptg_log::error($sformatf("s_order_tready high in cycle %0d, %0d cycles after the previous first beat",
                                   s.cycle, s.cycle - last_first_beat));
        if (egress_waiting(s.cycle - 1))
          ptg_log::error($sformatf("s_order_tready high in cycle %0d while a released beat waits past its time",
                                   s.cycle));
      end
      if (s.valid && !s.ready && init_seen) begin
        boundary_stalls++;
        if (!(have_first_beat && s.cycle < last_first_beat + FirstBeatSpacing) &&
            !egress_waiting(s.cycle - 1)) begin
          if (holds_unexplained == 0) first_unexplained_hold = s.cycle;
          holds_unexplained++;
        end
      end
      if (s.valid && s.ready) begin
        ptg_message m = new();
        m.id = next_id++;
        m.session = int'(s.user);
        m.c0 = s.cycle;
        m.time_ns = s.time_ns;
        order_commit_cycle[s.cycle+CommitOffset] = 1'b1;
        last_first_beat = s.cycle;
        have_first_beat = 1'b1;
        last_activity = s.cycle;
        order_waiting.push_back(m);
        if (!add_beat(m, s)) order_open = m;
      end
    endfunction

    function void report_sample(stream_sample_t s);
      if (in_reset) return;
      if (report_open != null && !s.valid) report_gap_cycles++;
      if (s.valid && !s.ready && init_seen) report_stalls++;
      if (!(s.valid && s.ready)) return;
      last_activity = s.cycle;
      if (report_open == null) begin
        report_open = new();
        report_open.report = 1'b1;
        report_open.id = next_id++;
        report_open.session = int'(s.user);
        report_open.c0 = s.cycle;
        report_open.time_ns = s.time_ns;
      end
      if (add_beat(report_open, s)) begin
        ptg_verdict v = model.evaluate_report(report_open);
        ptg_stimulus intent = null;
        service_t op;
        longint sched = s.cycle;
        if (have_report_sched && last_report_sched + ReportSpacing > sched)
          sched = last_report_sched + ReportSpacing;
        last_report_sched = sched;
        have_report_sched = 1'b1;
        v.ready = sched + ReportReady;
        op.ready = v.ready;
        op.report = 1'b1;
        op.verdict = v;
        add_service(op);
        while (report_stimuli.size() > 0 && report_stimuli[0].c0 < report_open.c0)
          void'(report_stimuli.pop_front());
        if (report_stimuli.size() > 0 && report_stimuli[0].c0 == report_open.c0)
          intent = report_stimuli.pop_front();
        if (intent != null && intent.expect_reason >= 0 && intent.expect_reason != int'(v.reason)) begin
          model_intent_mismatches++;
          ptg_log::error($sformatf("model gives %s for report '%s', the test intends %0d (%s)",
                                   v.describe(), intent.label, intent.expect_reason,
                                   reason_e'(intent.expect_reason)));
        end
        reports++;
        if (!v.report_valid) reports_invalid++;
        if (v.framing) reports_framing++;
        report_open = null;
      end
    endfunction

    function void output_protocol(string name, stream_sample_t previous, stream_sample_t s);
      if (previous.reset || previous.cycle != s.cycle - 1 || !previous.valid || previous.ready) return;
      if (!s.valid)
        ptg_log::error($sformatf("%s tvalid fell in cycle %0d before the beat was taken", name, s.cycle));
      else if (s.data != previous.data || s.keep != previous.keep || s.last != previous.last ||
               s.user != previous.user)
        ptg_log::error($sformatf("%s beat changed in cycle %0d while stalled", name, s.cycle));
    endfunction

    static function bit [63:0] lane_mask(bit [7:0] keep);
      bit [63:0] mask;
      for (int j = 0; j < 8; j++) mask[8*j+:8] = {8{keep[j]}};
      return mask;
    endfunction

    function void egress_sample(stream_sample_t s);
      egress_beat_t e;
      longint due;
      longint leave;
      if (in_reset) begin
        egress_previous = s;
        return;
      end
      ready_history[s.cycle] = s.ready;
      output_protocol("egress", egress_previous, s);
      egress_previous = s;
      if (s.valid && !presenting) begin
        presenting = 1'b1;
        present_cycle = s.cycle;
      end
      if (s.valid && !s.ready && !stalling) begin
        stalling = 1'b1;
        stall_start = s.cycle;
      end
      if (!(s.valid && s.ready)) return;
      presenting = 1'b0;
      last_activity = s.cycle;
      if (stalling) begin
        interval_t stall = '{stall_start, s.cycle};
        egress_stalls.push_back(stall);
        stalling = 1'b0;
      end
      if (egress_expected.size() == 0) begin
        ptg_log::error($sformatf("egress beat in cycle %0d (session %0d, data 0x%016h) with no released message due",
                                 s.cycle, s.user, s.data));
      end else begin
        e = egress_expected.pop_front();
        if (s.user != 6'(e.session) || s.keep != e.keep || s.last != e.last ||
            ((s.data ^ e.data) & lane_mask(e.keep)) != 0)
          ptg_log::error($sformatf("egress beat of message %0d in cycle %0d: session %0d keep %02h last %0d data %016h, expected session %0d keep %02h last %0d data %016h",
                                   e.message, s.cycle, s.user, s.keep, s.last, s.data, e.session,
                                   e.keep, e.last, e.data));
        due = e.arrival + HoldLatency;
        if (have_departure && last_departure + 1 > due) due = last_departure + 1;
        if (present_cycle != due)
          ptg_log::error($sformatf("egress beat of message %0d (ingress cycle %0d) presented in cycle %0d, expected %0d",
                                   e.message, e.arrival, present_cycle, due));
        leave = due;
        while (leave < s.cycle && ready_history.exists(leave) && !ready_history[leave]) leave++;
        if (leave != s.cycle)
          ptg_log::error($sformatf("egress beat of message %0d (ingress cycle %0d) departed in cycle %0d, expected %0d",
                                   e.message, e.arrival, s.cycle, leave));
        latency[int'(s.cycle-e.arrival)]++;
        if (s.cycle > present_cycle)
          stall_cover[stall_key(e.length, e.position, int'(s.cycle - present_cycle))]++;
        note_departure(e, s.cycle);
        for (int j = 0; j < 8; j++) if (s.keep[j]) egress_bytes.push_back(s.data[8*j+:8]);
        if (s.last) begin
          if (listener != null) listener.egress_message(int'(s.user), egress_bytes, s.cycle);
          egress_bytes.delete();
        end
        released_beats++;
        if (e.last) egress_messages[e.session]++;
      end
      last_departure = s.cycle;
      have_departure = 1'b1;
      if (ready_history.size() > 4096) begin
        longint first;
        void'(ready_history.first(first));
        while (first < last_departure - 64) begin
          ready_history.delete(first);
          void'(ready_history.first(first));
        end
      end
    endfunction

    function void note_departure(egress_beat_t e, longint cycle);
      int delay = int'(cycle - e.arrival);
      if (e.position == 0) begin
        departing.message = e.message;
        departing.session = e.session;
        departing.c0 = e.arrival;
        departing.first_departure = cycle;
        departing.worst = 0;
        departing.exact = 1'b1;
      end
      if (delay > departing.worst) departing.worst = delay;
      if (delay != HoldLatency) departing.exact = 1'b0;
      departing.last_arrival = e.arrival;
      departing.last_departure = cycle;
      if (e.last) departed.push_back(departing);
    endfunction

    // records are matched by their time field, which is unique per message
    function void match_record(string name, ref ptg_verdict expected[$], input bit [63:0] beats[$],
                               input bit [5:0] user, input int time_beat);
      int found = -1;
      bit [63:0] stamp = beats[time_beat];
      foreach (expected[i])
        if (expected[i].time_ns == stamp) begin
          found = i;
          break;
        end
      if (found < 0) begin
        if (by_time.exists(stamp))
          ptg_log::error($sformatf("%s %016h for %s not expected by the model",
                                   name, beats[0], by_time[stamp].describe()));
        else
          ptg_log::error($sformatf("%s %016h %016h %016h with unknown time stamp",
                                   name, beats[0], beats[1], stamp));
        return;
      end
      for (int i = 0; i < found; i++)
        ptg_log::error($sformatf("%s missing (or out of order) for %s", name,
                                 expected[i].describe()));
      for (int i = 0; i < found; i++) void'(expected.pop_front());
      begin
        ptg_verdict v = expected.pop_front();
        bit mismatch = 1'b0;
        string seen = "";
        for (int b = 0; b < beats.size(); b++) begin
          bit [63:0] want = time_beat == 2 ? v.notice[b] : v.audit[b];
          if (beats[b] != want) mismatch = 1'b1;
          seen = {seen, $sformatf(" %016h/%016h", beats[b], want)};
        end
        if (time_beat == 2 && user != 6'(v.session)) mismatch = 1'b1;
        if (mismatch)
          ptg_log::error($sformatf("%s content for %s, tuser %0d, seen/expected:%s", name,
                                   v.describe(), user, seen));
      end
    endfunction

    function void notice_sample(stream_sample_t s);
      if (in_reset) begin
        notice_previous = s;
        return;
      end
      output_protocol("notice", notice_previous, s);
      notice_previous = s;
      if (!(s.valid && s.ready)) return;
      last_activity = s.cycle;
      if (s.keep != 8'hff) ptg_log::error($sformatf("notice tkeep %02h in cycle %0d", s.keep, s.cycle));
      if (notice_beats.size() == 0) notice_user = s.user;
      else if (s.user != notice_user)
        ptg_log::error($sformatf("notice tuser changed inside a record in cycle %0d", s.cycle));
      notice_beats.push_back(s.data);
      if (s.last || notice_beats.size() == NOTICE_BEATS) begin
        if (!s.last || notice_beats.size() != NOTICE_BEATS)
          ptg_log::error($sformatf("notice record of %0d beats with tlast %0d in cycle %0d",
                                   notice_beats.size(), s.last, s.cycle));
        else match_record("notice", notice_expected, notice_beats, notice_user, 2);
        notices++;
        notice_beats.delete();
      end
    endfunction

    function void audit_sample(stream_sample_t s);
      if (in_reset) begin
        audit_previous = s;
        return;
      end
      output_protocol("audit", audit_previous, s);
      audit_previous = s;
      if (!model.audit_en) begin
        if (s.valid) ptg_log::error($sformatf("audit tvalid high in cycle %0d with AUDIT_EN = 0", s.cycle));
        return;
      end
      if (!(s.valid && s.ready)) return;
      last_activity = s.cycle;
      if (s.keep != 8'hff) ptg_log::error($sformatf("audit tkeep %02h in cycle %0d", s.keep, s.cycle));
      audit_beats.push_back(s.data);
      if (s.last || audit_beats.size() == AUDIT_BEATS) begin
        if (!s.last || audit_beats.size() != AUDIT_BEATS)
          ptg_log::error($sformatf("audit record of %0d beats with tlast %0d in cycle %0d",
                                   audit_beats.size(), s.last, s.cycle));
        else match_record("audit record", audit_expected, audit_beats, 6'h0, 4);
        audits++;
        audit_beats.delete();
      end
    endfunction

    function void evaluate(ptg_message m);
      ptg_verdict v = model.evaluate_order(m);
      ptg_stimulus s = null;
      while (stimuli.size() > 0 && stimuli[0].c0 < m.c0) void'(stimuli.pop_front());
      if (stimuli.size() > 0 && stimuli[0].c0 == m.c0) s = stimuli.pop_front();
      if (s != null && s.expect_reason >= 0 && s.expect_reason != int'(v.reason) &&
          !(s.state_allowed && v.reason >= REASON_DUPLICATE)) begin
        model_intent_mismatches++;
        ptg_log::error($sformatf("model gives %s for '%s', the test intends %0d (%s)",
                                 v.describe(), s.label, s.expect_reason,
                                 reason_e'(s.expect_reason)));
      end
      if (s != null && s.state_allowed && v.reason >= REASON_DUPLICATE) state_held++;
      by_time[v.time_ns] = v;
      ingress_messages[v.session]++;
      reasons[v.reason]++;
      if (v.ref_read && !v.framing) ref_read_cycle[m.c0+RefReadCycle] = 1'b1;
      if (v.reason == REASON_NONE) begin
        for (int b = 0; b < m.beat_data.size(); b++) begin
          egress_beat_t e;
          e.message = m.id;
          e.session = m.session;
          e.position = b;
          e.length = m.byte_count();
          e.data = m.beat_data[b];
          e.keep = m.beat_keep[b];
          e.last = b == m.beat_data.size() - 1;
          e.arrival = m.beat_cycle[b];
          egress_expected.push_back(e);
        end
      end else begin
        rejected_messages[v.session]++;
        notice_expected.push_back(v);
      end
      if (model.audit_en) audit_expected.push_back(v);
      if (listener != null) listener.order_committed(v);
      if (keep_commits) committed_orders.push_back(v);
    endfunction

    // reports first on a tie of ready cycles
    function void add_service(service_t op);
      int at = service.size();
      while (at > 0 && (service[at-1].ready > op.ready ||
                        (service[at-1].ready == op.ready && op.report && !service[at-1].report)))
        at--;
      service.insert(at, op);
    endfunction

    // first cycle at or after ready that keeps 2 cycles from every order commit and from the
    // previous served commit
    function longint service_cycle(longint ready);
      longint t = ready;
      if (t < last_served + CommitGap) t = last_served + CommitGap;
      while (order_commit_cycle.exists(t - 1) || order_commit_cycle.exists(t) ||
             order_commit_cycle.exists(t + 1))
        t++;
      return t;
    endfunction

    // every operation that commits up to this cycle, in commit order
    function void commit_through(longint cycle);
      forever begin
        longint order_next = order_waiting.size() > 0 ? order_waiting[0].c0 + CommitOffset : LongintMax;
        longint service_next = service.size() > 0 ? service_cycle(service[0].ready) : LongintMax;
        if (order_next <= service_next && order_next <= cycle) begin
          ptg_message m = order_waiting.pop_front();
          if (!(m.complete || m.fault))
            ptg_log::error($sformatf("message with c0 %0d still open at its commit cycle", m.c0));
          evaluate(m);
        end else if (service_next <= cycle) begin
          service_t op = service.pop_front();
          last_served = service_next;
          if (service_next - op.ready > worst_service_delay)
            worst_service_delay = int'(service_next - op.ready);
          if (op.report) begin
            model.report_commit(op.verdict, service_next);
            reports_committed++;
            if (keep_commits) committed_reports.push_back(op.verdict);
            if (listener != null) listener.report_committed(op.verdict);
          end else begin
            model.host_state_commit(op.write, service_next);
            host_commits++;
          end
        end else begin
          break;
        end
      end
      if (order_commit_cycle.size() > 256) begin
        longint first;
        void'(order_commit_cycle.first(first));
        while (first < cycle - 16) begin
          order_commit_cycle.delete(first);
          void'(order_commit_cycle.first(first));
        end
      end
    endfunction

    function bit in_host_window(longint cycle);
      foreach (ref_host_windows[i])
        if (cycle >= ref_host_windows[i] && cycle <= ref_host_windows[i] + TableAccessLimit + ShadowHoldCycles)
          return 1'b1;
      return 1'b0;
    endfunction

    function void end_cycle(longint cycle);
      if (in_reset) return;
      commit_through(cycle);

      // a backlog runs from the first cycle that ends with a beat waiting past its time to the
      // first cycle that ends with none
      if (egress_waiting(cycle) != backlog) begin
        if (backlog) begin
          interval_t b = '{backlog_start, cycle};
          backlogs.push_back(b);
        end else begin
          backlog_start = cycle;
        end
        backlog = !backlog;
      end

      while (ref_pending.size() > 0) begin
        ref_sample_t r = ref_pending[0];
        longint oldest = r.cycle - RefReadCycle;
        bit expected;
        if (order_open != null && !order_open.fault && order_open.c0 <= oldest) break;
        if (order_waiting.size() > 0 && order_waiting[0].c0 <= oldest) break;
        void'(ref_pending.pop_front());
        if (ref_skip_cycle.exists(r.cycle) || in_host_window(r.cycle)) continue;
        expected = !ref_read_cycle.exists(r.cycle);
        if (r.ready != expected)
          ptg_log::error($sformatf("s_ref_ready %0d in cycle %0d, expected %0d", r.ready, r.cycle,
                                   expected));
      end
      while (ref_host_windows.size() > 0 &&
             ref_host_windows[0] + TableAccessLimit + ShadowHoldCycles < cycle - 64)
        void'(ref_host_windows.pop_front());

      if (!init_seen && !init_late_reported && cycle > reset_end + init_limit) begin
        init_late_reported = 1'b1;
        ptg_log::error($sformatf("no stream port ready %0d cycles after reset", cycle - reset_end));
      end
    endfunction

    function bit idle();
      return order_open == null && order_waiting.size() == 0 && report_open == null &&
          service.size() == 0 &&
          egress_expected.size() == 0 && notice_expected.size() == 0 &&
          audit_expected.size() == 0 && notice_beats.size() == 0 && audit_beats.size() == 0;
    endfunction

    function string pending_text();
      return $sformatf("%0d messages open or waiting, %0d egress beats, %0d notices, %0d audit records outstanding",
                       order_waiting.size() + (order_open != null), egress_expected.size(),
                       notice_expected.size(), audit_expected.size());
    endfunction

    function void final_check();
      if (!idle()) ptg_log::error({"at the end of the test: ", pending_text()});
      for (int s = 0; s < NUM_SESSIONS; s++)
        if (egress_messages[s] != ingress_messages[s] - rejected_messages[s])
          ptg_log::error($sformatf("session %0d: %0d messages in, %0d rejected, %0d left on the egress",
                                   s, ingress_messages[s], rejected_messages[s], egress_messages[s]));
    endfunction

    function void summary();
      string text = "";
      int total = 0;
      foreach (ingress_messages[i]) total += ingress_messages[i];
      $display("messages %0d, released beats %0d, notices %0d, audit records %0d, reports %0d (%0d invalid)",
               total, released_beats, notices, audits, reports, reports_invalid);
      for (int r = 0; r < NUM_REASONS; r++)
        if (reasons[r] > 0) text = {text, $sformatf(" %s=%0d", reason_e'(r), reasons[r])};
      $display("verdicts:%s", text);
      text = "";
      foreach (latency[l]) text = {text, $sformatf(" %0d:%0d", l, latency[l])};
      $display("egress latency histogram (cycles:beats):%s", text);
    endfunction
  endclass

endpackage
