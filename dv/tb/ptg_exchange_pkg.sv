package ptg_exchange_pkg;
  import ptg_pkg::*;
  import ptg_model_pkg::*;
  import ptg_book_model_pkg::*;
  import ptg_tb_pkg::*;

  typedef bit [69:0] order_key_t;

  // the exchange's view of one order
  typedef struct {
    int        session;
    bit [63:0] clordid;
    bit [63:0] leaves;
    bit        live;
  } exchange_order_t;

  typedef struct {
    longint    due;
    int        session;
    bit [63:0] clordid;
    int        kind;
    bit [63:0] quantity;
    bit        unknown;
  } exchange_report_t;

  typedef struct {
    ptg_stimulus message;
    order_key_t  key;
  } message_lock_t;

  function automatic order_key_t order_key(int session, bit [63:0] clordid);
    return {6'(session), clordid};
  endfunction

  // answers released messages after random delays and sends unsolicited fills and cancels
  class ptg_exchange extends ptg_state_listener;
    ptg_model model;
    ptg_traffic traffic;
    ptg_random rng;
    ptg_stream_port port;

    exchange_order_t orders[order_key_t];
    order_key_t resting[$];
    exchange_report_t schedule[$];
    longint now;

    // keys with an order-side message inside the gate, and with a report on its way
    message_lock_t locks[$];
    longint last_order_commit[order_key_t];
    int reports_outside[order_key_t];

    int min_delay;
    int max_delay;
    int reject_percent;
    int ack_percent;
    int cancel_confirm_percent;
    int replace_ack_percent;
    int unknown_percent;
    int unsolicited_interval;
    int full_fill_percent;
    int overfill_percent;
    int unsolicited_cancel_percent;
    int forget_percent;
    bit enabled;
    bit holding;

    // statistics
    int parsed[3];
    int unparsed;
    int sent[NUM_REPORT_KINDS];
    int sent_unknown;
    int deferred;
    int forgotten;
    int egress_messages[NUM_SESSIONS];

    function new(ptg_model model, ptg_traffic traffic, ptg_stream_port port, bit [63:0] seed);
      this.model = model;
      this.traffic = traffic;
      this.port = port;
      rng = new(seed);
      min_delay = 1;
      max_delay = 200;
      reject_percent = 6;
      ack_percent = 70;
      cancel_confirm_percent = 85;
      replace_ack_percent = 75;
      unknown_percent = 3;
      unsolicited_interval = 40;
      full_fill_percent = 40;
      overfill_percent = 10;
      unsolicited_cancel_percent = 10;
      enabled = 1'b1;
    endfunction

    function bit idle();
      return schedule.size() == 0;
    endfunction

    // the lock follows the message itself, because its template may extract a different key
    function void note_order(ptg_stimulus message, int session, bit [63:0] clordid);
      message_lock_t entry;
      entry.message = message;
      entry.key = order_key(session, clordid);
      locks.push_back(entry);
    endfunction

    function void release_inside();
      for (int i = 0; i < locks.size(); i++)
        if (locks[i].message.c0 >= 0 && now >= locks[i].message.c0 + CommitOffset) begin
          order_key_t key = locks[i].key;
          longint commit = locks[i].message.c0 + CommitOffset;
          if (!last_order_commit.exists(key) || last_order_commit[key] < commit)
            last_order_commit[key] = commit;
          locks.delete(i);
          i--;
        end
    endfunction

    // a replace or a new order with a reused key waits while a report for the key is outside
    function bit key_quiet(int session, bit [63:0] clordid);
      order_key_t key = order_key(session, clordid);
      return !reports_outside.exists(key) || reports_outside[key] == 0;
    endfunction

    virtual function void order_committed(ptg_verdict v);
      order_key_t key;
      if (!v.matched || !v.present[FIELD_CLORDID]) return;
      key = order_key(v.session, v.value[FIELD_CLORDID]);
      if (!last_order_commit.exists(key) || last_order_commit[key] < v.commit)
        last_order_commit[key] = v.commit;
    endfunction

    virtual function void report_committed(ptg_verdict v);
      order_key_t key;
      if (!v.matched || !v.present[FIELD_CLORDID]) return;
      key = order_key(v.session, v.value[FIELD_CLORDID]);
      if (reports_outside.exists(key) && reports_outside[key] > 0) reports_outside[key]--;
    endfunction

    function void plan(int session, bit [63:0] clordid, int kind, bit [63:0] quantity,
                       int delay, bit unknown = 1'b0);
      exchange_report_t r;
      int at;
      if (!unknown && rng.chance(forget_percent)) begin
        forgotten++;
        return;
      end
      r.due = now + delay;
      r.session = session;
      r.clordid = clordid;
      r.kind = kind;
      r.quantity = quantity;
      r.unknown = unknown;
      at = schedule.size();
      while (at > 0 && schedule[at-1].due > r.due) at--;
      schedule.insert(at, r);
    endfunction

    function int delay();
      return rng.range(min_delay, max_delay);
    endfunction

    // parse a released message in its session's layout
    virtual function void egress_message(int session, byte_queue_t bytes, longint cycle);
      ptg_message m = new();
      ptg_verdict v = new();
      template_t t;
      int layout = traffic.session_layout(session);
      order_key_t key;
      now = cycle;
      egress_messages[session]++;
      m.session = session;
      m.c0 = cycle;
      foreach (bytes[i]) m.bytes.push_back(bytes[i]);
      t = '0;
      for (int i = 0; i < NUM_TEMPLATES; i++) begin
        template_t candidate = traffic.template_at(TableOrderTemplate, i);
        int type_length = int'(candidate.type_width_m1) + 1;
        int limit = m.byte_count() < 64 ? m.byte_count() : 64;
        if (!candidate.valid || int'(candidate.kind) > ORDER_REPLACE || int'(candidate.layout) != layout)
          continue;
        if (int'(candidate.type_offset) + type_length > limit) continue;
        if (ptg_model::read_field(m, int'(candidate.type_offset), type_length,
                                  candidate.type_big_endian) != 64'(candidate.type_value))
          continue;
        t = candidate;
        v.matched = 1'b1;
        break;
      end
      if (!v.matched) begin
        unparsed++;
        return;
      end
      model.extract(m, v, t);
      if (!v.present[FIELD_CLORDID]) begin
        unparsed++;
        return;
      end
      parsed[t.kind]++;
      if (!enabled) return;
      key = order_key(session, v.value[FIELD_CLORDID]);
      case (int'(t.kind))
        ORDER_NEW: begin
          exchange_order_t o;
          o.session = session;
          o.clordid = v.value[FIELD_CLORDID];
          o.leaves = v.value[FIELD_QUANTITY];
          o.live = 1'b1;
          orders[key] = o;
          if (rng.chance(reject_percent)) begin
            orders[key].live = 1'b0;
            plan(session, o.clordid, REPORT_REJECT, 0, delay());
          end else begin
            if (rng.chance(ack_percent)) plan(session, o.clordid, REPORT_NEW_ACK, 0, delay());
            resting.push_back(key);
          end
        end
        ORDER_CANCEL: begin
          if (orders.exists(key) && orders[key].live && rng.chance(cancel_confirm_percent)) begin
            orders[key].live = 1'b0;
            plan(session, v.value[FIELD_CLORDID], REPORT_CANCEL, 0, delay());
          end else begin
            plan(session, v.value[FIELD_CLORDID], REPORT_CANCEL_REJ, 0, delay());
          end
        end
        default: begin
          if (orders.exists(key) && orders[key].live && rng.chance(replace_ack_percent)) begin
            orders[key].leaves = v.value[FIELD_QUANTITY];
            plan(session, v.value[FIELD_CLORDID], REPORT_REPLACE_ACK, 0, delay());
          end else begin
            plan(session, v.value[FIELD_CLORDID], REPORT_REPLACE_REJ, 0, delay());
          end
        end
      endcase
    endfunction

    // fills and unsolicited cancels on resting orders
    function void unsolicited();
      order_key_t key;
      int pick;
      if (resting.size() == 0) return;
      pick = rng.below(resting.size());
      key = resting[pick];
      if (!orders[key].live) begin
        resting.delete(pick);
        return;
      end
      if (rng.chance(unsolicited_cancel_percent)) begin
        orders[key].live = 1'b0;
        plan(orders[key].session, orders[key].clordid, REPORT_CANCEL, 0, delay());
      end else if (rng.chance(full_fill_percent) || orders[key].leaves <= 1) begin
        bit [63:0] quantity = orders[key].leaves;
        if (rng.chance(overfill_percent)) quantity += 64'(rng.range(1, 50));
        if (quantity == 0) quantity = 1;
        orders[key].live = 1'b0;
        plan(orders[key].session, orders[key].clordid, REPORT_FILL, quantity, delay());
      end else begin
        bit [63:0] quantity = 64'(rng.range(1, int'(orders[key].leaves > 64'd100000 ? 64'd100000 :
                                                          orders[key].leaves - 1)));
        orders[key].leaves -= quantity;
        plan(orders[key].session, orders[key].clordid, REPORT_FILL, quantity, delay());
      end
      if (!orders[key].live) resting.delete(pick);
    endfunction

    function ptg_stimulus build(exchange_report_t r);
      int layout = traffic.session_layout(r.session);
      int index = traffic.find_template(TableReportTemplate, layout, r.kind);
      template_t t;
      bit [63:0] value[8];
      int length;
      ptg_stimulus s;
      if (index < 0) return null;
      t = traffic.template_at(TableReportTemplate, index);
      s = new(r.session);
      value[FIELD_ACCOUNT] = 64'(traffic.accounts[rng.below(traffic.accounts.size())]);
      value[FIELD_INSTRUMENT] = 64'(traffic.instruments[rng.below(traffic.instruments.size())]);
      value[FIELD_CLORDID] = r.clordid;
      value[FIELD_SIDE] = 64'(t.side_buy);
      value[FIELD_QUANTITY] = r.kind == REPORT_FILL ? r.quantity : 64'(rng.range(1, 1000));
      value[FIELD_PRICE] = 64'(rng.range(1, 100000));
      value[FIELD_LOCATE] = 0;
      length = int'(t.min_length);
      if (length < ptg_builder::fields_end(t)) length = ptg_builder::fields_end(t);
      value[FIELD_LENGTH] = 64'(length);
      s.bytes = ptg_builder::build(t, length, value, rng);
      s.filler = rng.next();
      s.idle_before = 0;
      s.expect_reason = REASON_NONE;
      s.label = $sformatf("exchange report kind %0d session %0d clordid %016h", r.kind, r.session,
                          r.clordid);
      return s;
    endfunction

    // answers dropped from now on, and the same share of those already planned
    function void forget(int percent);
      forget_percent = percent;
      for (int i = 0; i < schedule.size(); i++)
        if (!schedule[i].unknown && rng.chance(percent)) begin
          schedule.delete(i);
          i--;
          forgotten++;
        end
    endfunction

    // a report leaves only once no order-side message for its key is inside the gate
    function bit may_send(exchange_report_t r);
      order_key_t key = order_key(r.session, r.clordid);
      if (r.unknown) return 1'b1;
      foreach (locks[i]) if (locks[i].key == key) return 1'b0;
      if (last_order_commit.exists(key) && now < last_order_commit[key] + 8) return 1'b0;
      return 1'b1;
    endfunction

    // one call per cycle from the test
    function void step(longint cycle, int queue_limit);
      now = cycle;
      release_inside();
      if (enabled && unsolicited_interval > 0 && rng.below(unsolicited_interval) == 0) unsolicited();
      if (enabled && unknown_percent > 0 && rng.below(100 * unsolicited_interval) < unknown_percent * 10)
        plan(rng.below(NUM_SESSIONS), rng.next(), rng.below(NUM_REPORT_KINDS), 64'(rng.range(1, 500)),
             delay(), 1'b1);
      while (!holding && schedule.size() > 0 && port.queue.size() < queue_limit) begin
        exchange_report_t r = schedule[0];
        ptg_stimulus s;
        if (r.due > now) break;
        void'(schedule.pop_front());
        if (!may_send(r)) begin
          plan(r.session, r.clordid, r.kind, r.quantity, 4, r.unknown);
          deferred++;
          continue;
        end
        s = build(r);
        if (s == null) continue;
        if (!r.unknown) begin
          order_key_t key = order_key(r.session, r.clordid);
          if (!reports_outside.exists(key)) reports_outside[key] = 0;
          reports_outside[key]++;
        end
        if (r.unknown) sent_unknown++;
        sent[r.kind]++;
        port.queue.push_back(s);
      end
    endfunction

    function string summary();
      string text = $sformatf("exchange parsed %0d new, %0d cancels, %0d replaces (%0d unparsed), sent",
                              parsed[0], parsed[1], parsed[2], unparsed);
      for (int k = 0; k < NUM_REPORT_KINDS; k++) text = {text, $sformatf(" kind%0d=%0d", k, sent[k])};
      return {text, $sformatf(", %0d for unknown orders, %0d deferrals, %0d answers forgotten at the end",
                              sent_unknown, deferred, forgotten)};
    endfunction
  endclass

endpackage
