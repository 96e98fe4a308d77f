package ptg_cancel_model_pkg;
  import ptg_pkg::*;
  import ptg_model_pkg::*;
  import ptg_book_model_pkg::*;

  localparam int CancelSpacing = 8;
  localparam int PassStartDelay = 36;
  localparam int PassDrainOffset = 3;
  localparam int KillMassCancelBit = 3;
  localparam int KillStatusGlobal = 0;
  localparam int KillStatusActive = 1;
  localparam int KillStatusPending = 2;
  localparam int IrqPassDone = 2;
  localparam bit [1:0] RecordGenerated = 2'd1;
  localparam int ImageLengthBit = 512;
  localparam int ImageTemplateBit = 520;
  localparam int TableCancelMarks = 15;
  localparam int MarksWordSlots = 64;

  typedef byte unsigned cancel_bytes_t[$];

  typedef struct {
    int     scope;
    int     id;
    bit     set;
    bit     mass;
    longint write;
    longint released;
  } pass_request_t;

  // a generated cancel as the model builds it
  class ptg_cancel;
    int        pass;
    int        position;
    int        scope;
    int        scope_id;
    int        slot;
    int        session;
    int        account;
    int        instrument;
    int        side;
    bit [63:0] clordid;
    bit [31:0] quantity;
    bit [63:0] price;
    int        layout;
    int        template_index;
    int        kind;
    int        length;
    byte unsigned bytes[$];
    bit [63:0] audit[4];

    function int beats();
      return (length + 7) / 8;
    endfunction

    function string describe();
      return $sformatf("cancel %0d of pass %0d (scope %0d id %0d): session %0d clordid %016h slot %0d account %0d instrument %0d side %0d quantity %0d price %0d, layout %0d template %0d, %0d bytes",
                       position, pass, scope, scope_id, session, clordid, slot, account, instrument,
                       side, quantity, signed'(price), layout, template_index, length);
    endfunction
  endclass

  // pending passes, the orders a pass visits and the cancel each visit builds
  class ptg_cancel_model;
    ptg_model model;
    pass_request_t requests[$];
    bit [31:0] cancels_generated;
    int passes_planned;
    int bad_entries;

    // order-store slots and words of the record of cancelled slots with inverted parity
    bit store_bad[int];
    bit marks_bad[int];
    local bit marks_reported[int];

    function new(ptg_model model);
      this.model = model;
      reset();
    endfunction

    function void reset();
      requests.delete();
      cancels_generated = '0;
      passes_planned = 0;
      bad_entries = 0;
    endfunction

    // a KILL_CONTROL write in cycle w, true when it marks a scope for a pass
    function bit kill_write(longint accept, bit [31:0] data);
      pass_request_t r;
      r.scope = int'(data[2:1]);
      r.id = r.scope == KILL_GLOBAL ? 0 : int'(data[31:16]);
      r.set = data[0];
      r.mass = data[KillMassCancelBit];
      r.write = accept;
      r.released = -1;
      if (!model.mass_cancel_en || !data[KillMassCancelBit]) return 1'b0;
      if (r.scope > KILL_ACCOUNT) return 1'b0;
      if (r.scope == KILL_SESSION && r.id >= NUM_SESSIONS) return 1'b0;
      if (r.scope == KILL_ACCOUNT && r.id >= model.num_accounts) return 1'b0;
      requests.push_back(r);
      return 1'b1;
    endfunction

    // global first, then sessions, then accounts, each by number
    static function int service_rank(int scope, int id);
      case (scope)
        KILL_GLOBAL: return 0;
        KILL_SESSION: return 1 + id;
        default: return 1 + NUM_SESSIONS + id;
      endcase
    endfunction

    // pending scopes in the order the walker serves them when all are pending at once
    static function void service_order(ref pass_request_t pending[$]);
      for (int i = 1; i < pending.size(); i++) begin
        pass_request_t r = pending[i];
        int j = i;
        while (j > 0 && service_rank(pending[j-1].scope, pending[j-1].id) > service_rank(r.scope, r.id)) begin
          pending[j] = pending[j-1];
          j--;
        end
        pending[j] = r;
      end
      for (int i = 1; i < pending.size(); i++)
        if (service_rank(pending[i].scope, pending[i].id) ==
            service_rank(pending[i-1].scope, pending[i-1].id)) begin
          pending.delete(i);
          i--;
        end
    endfunction

    function bit in_scope(int slot, int scope, int id);
      book_order_t o = model.book.store[slot];
      if (!o.live) return 1'b0;
      case (scope)
        KILL_GLOBAL: return 1'b1;
        KILL_SESSION: return o.session == id;
        default: return o.account == id;
      endcase
    endfunction

    function bit kill_set(int slot, longint cycle);
      book_order_t o = model.book.store[slot];
      return model.killed(cycle, o.session, 1'b1, o.account);
    endfunction

    // the slots a pass visits: its list newest first, every session list in turn for a global
    // pass, or every slot in order for a scan
    function void visit_order(int scope, int id, bit scan, output int slots[$]);
      slots.delete();
      if (scan) begin
        for (int s = 0; s < model.num_orders; s++) if (in_scope(s, scope, id)) slots.push_back(s);
        return;
      end
      if (scope == KILL_GLOBAL) begin
        for (int session = 0; session < NUM_SESSIONS; session++) walk(KILL_SESSION, session, slots);
      end else begin
        walk(scope, id, slots);
      end
    endfunction

    function void walk(int scope, int id, ref int slots[$]);
      book_link_t next = scope == KILL_SESSION ? model.book.session_head[id] : model.book.account_head[id];
      int guard = 0;
      while (next.valid && guard <= model.num_orders) begin
        slots.push_back(next.slot);
        next = scope == KILL_SESSION ? model.book.session_next[next.slot] : model.book.account_next[next.slot];
        guard++;
      end
    endfunction

    static function void put(ref byte unsigned bytes[$], input int offset, input int length,
                             input bit big_endian, input bit [63:0] value);
      for (int i = 0; i < length; i++) begin
        int position = big_endian ? offset + length - 1 - i : offset + i;
        if (position < bytes.size()) bytes[position] = value[8*i+:8];
      end
    endfunction

    function void note_entry(int table_id, int index, bit bad);
      if (!bad) return;
      bad_entries++;
      model.parity_event(table_id, index);
    endfunction

    // the cancel of one visited order, from the tables of the bank active in the build cycle
    function ptg_cancel build(int slot, longint cycle);
      ptg_cancel c = new();
      book_order_t o = model.book.store[slot];
      version_t session_entry = model.tables.message_entry(TableSessionConfig, o.session, cycle);
      version_t image_entry;
      version_t template_entry;
      template_t t;
      bit [63:0] value[8];
      c.slot = slot;
      c.session = o.session;
      c.account = o.account;
      c.instrument = o.instrument;
      c.side = o.side;
      c.clordid = o.clordid;
      c.quantity = o.open_quantity;
      c.price = o.price;
      c.layout = int'(decode_session(session_entry.image).layout);
      image_entry = model.tables.message_entry(TableCancelImage, c.layout, cycle);
      c.length = int'(image_entry.image[ImageLengthBit+:8]);
      c.template_index = int'(image_entry.image[ImageTemplateBit+:4]);
      template_entry = model.tables.message_entry(TableOrderTemplate, c.template_index, cycle);
      t = decode_template(template_entry.image);
      c.kind = int'(t.kind);
      note_entry(TableSessionConfig, o.session, session_entry.bad);
      note_entry(TableCancelImage, c.layout, image_entry.bad);
      note_entry(TableOrderTemplate, c.template_index, template_entry.bad);

      for (int i = 0; i < c.length && i < WindowBytes; i++) c.bytes.push_back(image_entry.image[8*i+:8]);
      value[FIELD_ACCOUNT] = 64'(o.account);
      value[FIELD_INSTRUMENT] = 64'(o.instrument);
      value[FIELD_CLORDID] = o.clordid;
      case (o.side)
        SideBuy: value[FIELD_SIDE] = 64'(t.side_buy);
        SideSell: value[FIELD_SIDE] = 64'(t.side_sell);
        default: value[FIELD_SIDE] = 64'(t.side_short);
      endcase
      value[FIELD_QUANTITY] = 64'(o.open_quantity);
      value[FIELD_PRICE] = o.price;
      value[FIELD_LENGTH] = 64'(c.length);
      for (int f = 0; f < NUM_FIELDS; f++)
        if (f != FIELD_LOCATE && t.fields[f].present)
          put(c.bytes, int'(t.fields[f].offset), int'(t.fields[f].width_m1) + 1,
              t.fields[f].big_endian, value[f]);

      c.audit[0] = {30'b0, RecordGenerated, 8'(c.length), 3'(c.kind), 1'b1, 4'(c.template_index),
                    2'b00, 6'(c.session), 8'(REASON_NONE)};
      c.audit[1] = o.clordid;
      c.audit[2] = {16'(o.account), 16'(o.instrument), o.open_quantity};
      c.audit[3] = o.price;
      return c;
    endfunction

    // one pass over the book as it stands, every visit with its kill set building a cancel
    function void plan_pass(int scope, int id, longint cycle, bit scan, ref ptg_cancel planned[$]);
      int slots[$];
      int position = 0;
      marks_reported.delete();
      visit_order(scope, id, scan, slots);
      foreach (slots[i]) begin
        ptg_cancel c;
        if (!store_good(slots[i])) continue;
        if (!kill_set(slots[i], cycle)) continue;
        if (!scan && !marks_good(slots[i])) continue;
        c = build(slots[i], cycle);
        c.pass = passes_planned;
        c.position = position++;
        c.scope = scope;
        c.scope_id = id;
        planned.push_back(c);
        cancels_generated++;
      end
      passes_planned++;
    endfunction

    // a visit that reads a bad order-store entry builds no cancel
    function bit store_good(int slot);
      if (!store_bad.exists(slot)) return 1'b1;
      model.parity_event(TableOrderStore, slot);
      return 1'b0;
    endfunction

    // A bad word counts every slot in it as cancelled when a walk records a cancel in it. A pass
    // that starts as a scan reads no record. The tests keep one live order of the pass in such a
    // word, so one event stands for every read of it.
    function bit marks_good(int slot);
      int word = slot / MarksWordSlots;
      if (!marks_bad.exists(word)) return 1'b1;
      if (!marks_reported.exists(word)) model.parity_event(TableCancelMarks, word);
      marks_reported[word] = 1'b1;
      return 1'b0;
    endfunction

    // a list prefix, then the scan in slot order that skips the cancelled and the bad words
    function void scan_after_error(int scope, int id, int prefix, output int slots[$]);
      int list_slots[$];
      int scan_slots[$];
      bit taken[int];
      slots.delete();
      visit_order(scope, id, 1'b0, list_slots);
      visit_order(scope, id, 1'b1, scan_slots);
      for (int i = 0; i < prefix && i < list_slots.size(); i++) begin
        slots.push_back(list_slots[i]);
        taken[list_slots[i]] = 1'b1;
      end
      foreach (scan_slots[i])
        if (!taken.exists(scan_slots[i]) && !marks_bad.exists(scan_slots[i] / MarksWordSlots))
          slots.push_back(scan_slots[i]);
    endfunction

    // Release cycles of queued requests while no order-side message is in flight: due at w + 36,
    // the oldest first and one per cycle.
    static function void release_cycles(ref pass_request_t queued[$]);
      longint previous = LongintMin;
      foreach (queued[i]) begin
        longint due = queued[i].write + PassStartDelay;
        queued[i].released = due > previous + 1 ? due : previous + 1;
        previous = queued[i].released;
      end
    endfunction

    // KILL_STATUS once every pass has ended
    function bit [31:0] kill_status_idle(longint cycle);
      return {31'b0, model.kill_bit(KILL_GLOBAL, 0, cycle)};
    endfunction
  endclass

endpackage
