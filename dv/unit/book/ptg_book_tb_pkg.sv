package ptg_book_tb_pkg;
  import ptg_pkg::*;
  import ptg_hash_pkg::*;

  localparam logic [NOTIONAL_WIDTH-1:0] NotionalMax = 64'h7fff_ffff_ffff_ffff;
  localparam int MaxHashBits = BOOK_HASH_BITS;

  typedef logic [BOOK_KEY_BITS-1:0] key_t;

  function automatic key_t make_key(logic [SESSION_WIDTH-1:0] session,
                                    logic [CLORDID_WIDTH-1:0] clordid);
    return {session, clordid};
  endfunction

  function automatic logic [NOTIONAL_WIDTH-1:0] magnitude(logic signed [PRICE_WIDTH-1:0] price);
    return price < 0 ? NOTIONAL_WIDTH'(-price) : NOTIONAL_WIDTH'(price);
  endfunction

  // quantity x abs(price), saturated
  function automatic logic [NOTIONAL_WIDTH-1:0] notional_of(logic [QUANTITY_WIDTH-1:0] quantity,
                                                            logic signed [PRICE_WIDTH-1:0] price);
    logic [127:0] product;
    product = 128'(quantity) * 128'(magnitude(price));
    return product > 128'(NotionalMax) ? NotionalMax : product[NOTIONAL_WIDTH-1:0];
  endfunction

  function automatic logic [63:0] max64(logic [63:0] a, logic [63:0] b);
    return a > b ? a : b;
  endfunction

  function automatic string store_text(order_entry_t entry);
    return $sformatf(
        "live %0b ended %0b key %0d/%h account %0d instrument %0d side %0d open %0d price %0d notional %0d pending %0b %0d %0d %0d",
        entry.live,
        entry.ended,
        entry.session,
        entry.clordid,
        entry.account,
        entry.instrument,
        entry.side,
        entry.open_quantity,
        entry.price,
        entry.open_notional,
        entry.pending_valid,
        entry.pending_quantity,
        entry.pending_price,
        entry.pending_notional
    );
  endfunction

  function automatic string way_text(book_way_t entry);
    return $sformatf("valid %0b key %0d/%h slot %0d", entry.valid, entry.session, entry.clordid,
                     entry.slot);
  endfunction

  // order-side message as the record and check stages present it
  class message_c;
    int                                        id;
    longint unsigned                           start;
    bit                                        framing;
    bit                                        matched;
    bit                                        clordid_present;
    bit                                        field_fault;
    bit                                        stateless_pass;
    reason_e                                   stateless_reason;
    order_kind_e                               kind;
    logic            [      SESSION_WIDTH-1:0] session;
    logic            [      CLORDID_WIDTH-1:0] clordid;
    logic            [   ACCOUNT_ID_WIDTH-1:0] account;
    logic            [INSTRUMENT_ID_WIDTH-1:0] instrument;
    side_e                                     side;
    logic            [     QUANTITY_WIDTH-1:0] quantity;
    logic signed     [        PRICE_WIDTH-1:0] price;
    logic            [     NOTIONAL_WIDTH-1:0] notional;
  endclass

  // what the book may answer on the prefetch port for one report
  typedef struct packed {
    logic                           found;
    logic                           fields;
    logic [ACCOUNT_ID_WIDTH-1:0]    account;
    logic [INSTRUMENT_ID_WIDTH-1:0] instrument;
    side_e                          side;
  } prefetch_t;

  // the book port as sampled in C1
  typedef struct packed {
    logic                           valid;
    source_e                        source;
    logic [2:0]                     kind;
    logic                           effective;
    logic [ACCOUNT_ID_WIDTH-1:0]    account;
    logic [INSTRUMENT_ID_WIDTH-1:0] instrument;
    side_e                          side;
    logic [QUANTITY_WIDTH-1:0]      reserve_quantity_old;
    logic [QUANTITY_WIDTH-1:0]      reserve_quantity_new;
    logic [NOTIONAL_WIDTH-1:0]      reserve_notional_old;
    logic [NOTIONAL_WIDTH-1:0]      reserve_notional_new;
    logic                           inserts;
    logic                           ends;
    logic [QUANTITY_WIDTH-1:0]      filled;
  } book_sample_t;

  localparam longint unsigned RaceCycles = 32;

  class report_c;
    int                                   id;
    longint unsigned                      sched;
    longint unsigned                      commit;
    bit                                   committed;
    bit                                   invalid;
    report_kind_e                         kind;
    logic            [ SESSION_WIDTH-1:0] session;
    logic            [ CLORDID_WIDTH-1:0] clordid;
    logic            [QUANTITY_WIDTH-1:0] quantity;
    bit                                   exposure_parity;
    bit                                   prefetch_seen;
    prefetch_t                            prefetch_allowed[$];
  endclass

  // expected answer of the book for one operation and its candidate writes
  class outcome_c;
    source_e                                   source;
    logic            [                    2:0] kind;
    longint unsigned                           commit;
    int                                        id;

    // result in C0 + 2
    bit                                        check_result;
    bit                                        check_reason;
    bit                                        check_report;
    bit                                        parity;
    table_e                                    parity_table;
    int                                        parity_indices  [$];
    reason_e                                   reason;
    bit                                        invalid;
    bit                                        unknown;
    logic            [   ACCOUNT_ID_WIDTH-1:0] account;

    // book port in C1
    bit                                        check_book;
    bit                                        effective;
    bit                                        inserts;
    bit                                        ends;
    bit                                        check_filled;
    logic            [     QUANTITY_WIDTH-1:0] filled;
    logic            [   ACCOUNT_ID_WIDTH-1:0] book_account;
    logic            [INSTRUMENT_ID_WIDTH-1:0] book_instrument;
    side_e                                     book_side;
    logic            [     QUANTITY_WIDTH-1:0] quantity_old;
    logic            [     QUANTITY_WIDTH-1:0] quantity_new;
    logic            [     NOTIONAL_WIDTH-1:0] notional_old;
    logic            [     NOTIONAL_WIDTH-1:0] notional_new;

    bit                                        apply;

    // a report that races its own order, which the book may apply or mark unknown
    bit                                        racy;
    book_sample_t                              book_sample;

    // candidate writes
    bit                                        write_store;
    int                                        store_slot;
    order_entry_t                              store_entry;
    bit                                        store_loose;
    bit                                        write_way;
    int                                        way_index;
    book_way_t                                 way_entry;
    bit                                        pop_free;
    bit                                        push_free;
    slot_t                                     push_slot;
    bit                                        list_insert;
    bit                                        list_remove;
    slot_t                                     list_slot;
    logic            [      SESSION_WIDTH-1:0] list_session;
    logic            [   ACCOUNT_ID_WIDTH-1:0] list_account;

    // what happened, for the stimulus bins
    string                                     event_name;
    string                                     extra_event;

    function new(source_e source, logic [2:0] kind, longint unsigned commit, int id);
      this.source = source;
      this.kind = kind;
      this.commit = commit;
      this.id = id;
      reason = REASON_NONE;
      parity_table = TABLE_BOOK_INDEX;
      event_name = "";
      extra_event = "";
    endfunction
  endclass

  // reference model of the order store, the book index and the free list
  class book_model_c;
    int num_orders;
    int num_buckets;
    int hash_bits;

    order_entry_t store[];
    bit store_written[];
    bit store_loose[];
    bit store_bad[];
    longint unsigned insert_commit[];
    longint unsigned replace_commit[];
    bit fast_ack[];
    book_way_t ways[];
    bit way_written[];
    bit way_bad[];
    slot_t free_list[$];

    function new(int num_orders, int num_buckets);
      this.num_orders = num_orders;
      this.num_buckets = num_buckets;
      hash_bits = $clog2(num_buckets);
      store = new[num_orders];
      store_written = new[num_orders];
      store_loose = new[num_orders];
      store_bad = new[num_orders];
      insert_commit = new[num_orders];
      replace_commit = new[num_orders];
      fast_ack = new[num_orders];
      ways = new[2 * num_buckets * BOOK_WAYS];
      way_written = new[2 * num_buckets * BOOK_WAYS];
      way_bad = new[2 * num_buckets * BOOK_WAYS];
      foreach (store[slot]) begin
        store[slot] = '0;
        free_list.push_back(slot_t'(slot));
      end
      foreach (ways[index]) ways[index] = '0;
    endfunction

    function int bucket_of(key_t key, int half);
      int bucket = 0;
      for (int row = 0; row < hash_bits; row++) begin
        logic [BOOK_KEY_BITS-1:0] mask;
        mask = half == 0 ? BOOK_LEFT_ROWS[row] : BOOK_RIGHT_ROWS[row];
        if (^(key & mask)) bucket |= 1 << row;
      end
      return bucket;
    endfunction

    function int way_index(int half, int bucket, int way);
      return (half * num_buckets + bucket) * BOOK_WAYS + way;
    endfunction

    function int keys_in(int half, int bucket);
      int count = 0;
      for (int way = 0; way < BOOK_WAYS; way++)
      count += int'(ways[way_index(half, bucket, way)].valid);
      return count;
    endfunction

    function bit lookup(key_t key, output int index, output int slot);
      index = -1;
      slot  = -1;
      for (int half = 0; half < 2; half++) begin
        int bucket = bucket_of(key, half);
        for (int way = 0; way < BOOK_WAYS; way++) begin
          book_way_t entry = ways[way_index(half, bucket, way)];
          if (entry.valid && {entry.session, entry.clordid} == key) begin
            index = way_index(half, bucket, way);
            slot  = int'(entry.slot);
            return 1'b1;
          end
        end
      end
      return 1'b0;
    endfunction

    // both buckets of the key, and the order-store entry when the key is found
    function void collect_parity(key_t key, int slot, outcome_c outcome);
      outcome.parity = 1'b0;
      outcome.parity_indices.delete();
      if (slot >= 0 && store_bad[slot]) begin
        outcome.parity = 1'b1;
        outcome.parity_table = TABLE_ORDER_STORE;
        outcome.parity_indices.push_back(slot);
        return;
      end
      for (int half = 0; half < 2; half++) begin
        int bucket = bucket_of(key, half);
        for (int way = 0; way < BOOK_WAYS; way++) begin
          int index = way_index(half, bucket, way);
          if (way_bad[index]) begin
            outcome.parity = 1'b1;
            outcome.parity_table = TABLE_BOOK_INDEX;
            outcome.parity_indices.push_back(index);
          end
        end
      end
    endfunction

    function void reservation(order_entry_t entry, output logic [QUANTITY_WIDTH-1:0] quantity,
                              output logic [NOTIONAL_WIDTH-1:0] notional);
      if (!entry.live) begin
        quantity = '0;
        notional = '0;
      end else if (entry.pending_valid) begin
        quantity = entry.open_quantity > entry.pending_quantity ? entry.open_quantity
                                                                : entry.pending_quantity;
        notional = max64(entry.open_notional, entry.pending_notional);
      end else begin
        quantity = entry.open_quantity;
        notional = entry.open_notional;
      end
    endfunction

    function outcome_c evaluate_order(message_c message, longint unsigned commit);
      outcome_c outcome = new(SOURCE_ORDER, 3'(message.kind), commit, message.id);
      key_t key = make_key(message.session, message.clordid);
      int index;
      int slot;
      bit found;
      order_entry_t entry;

      if (!message.matched) outcome.kind = '0;

      // a framing fault decides the verdict whatever the book says
      if (message.framing) begin
        outcome.event_name = "framing";
        return outcome;
      end
      outcome.check_result = 1'b1;
      if (!message.matched) begin
        outcome.check_reason = 1'b1;
        outcome.event_name   = "unmatched";
        return outcome;
      end
      if (!message.clordid_present) begin
        outcome.event_name = "no_clordid";
        return outcome;
      end

      found = lookup(key, index, slot);
      collect_parity(key, slot, outcome);
      outcome.check_reason = !outcome.parity && !message.field_fault;
      if (found) entry = store[slot];

      case (message.kind)
        ORDER_NEW: begin
          if (found) begin
            outcome.reason = REASON_DUPLICATE;
            outcome.event_name = entry.live ? "duplicate_live" : "duplicate_ended";
          end else begin
            int left = bucket_of(key, 0);
            int right = bucket_of(key, 1);
            int left_count = keys_in(0, left);
            int right_count = keys_in(1, right);
            if (left_count == BOOK_WAYS && right_count == BOOK_WAYS) begin
              outcome.reason = REASON_BOOK_FULL;
              outcome.event_name = "full_buckets";
            end else if (free_list.size() == 0) begin
              outcome.reason = REASON_BOOK_FULL;
              outcome.event_name = "full_free_list";
            end else begin
              int half = right_count < left_count ? 1 : 0;
              int bucket = half == 0 ? left : right;
              int way = 0;
              while (ways[way_index(half, bucket, way)].valid) way++;
              outcome.event_name = half == 0 ? "insert_left" : "insert_right";
              outcome.write_way = 1'b1;
              outcome.way_index = way_index(half, bucket, way);
              outcome.way_entry = '{
                  valid: 1'b1,
                  session: message.session,
                  clordid: message.clordid,
                  slot: free_list[0]
              };
              outcome.pop_free = 1'b1;
              outcome.write_store = 1'b1;
              outcome.store_slot = int'(free_list[0]);
              outcome.store_entry = '0;
              outcome.store_entry.live = 1'b1;
              outcome.store_entry.session = message.session;
              outcome.store_entry.clordid = message.clordid;
              outcome.store_entry.account = message.account;
              outcome.store_entry.instrument = message.instrument;
              outcome.store_entry.side = message.side;
              outcome.store_entry.open_quantity = message.quantity;
              outcome.store_entry.price = message.price;
              outcome.store_entry.open_notional = message.notional;
              outcome.list_insert = 1'b1;
              outcome.list_slot = free_list[0];
              outcome.list_session = message.session;
              outcome.list_account = message.account;
              outcome.effective = 1'b1;
              outcome.inserts = 1'b1;
              outcome.book_account = message.account;
              outcome.book_instrument = message.instrument;
              outcome.book_side = message.side;
              outcome.quantity_old = '0;
              outcome.notional_old = '0;
              outcome.quantity_new = message.quantity;
              outcome.notional_new = message.notional;
            end
          end
        end
        ORDER_CANCEL: begin
          if (!found || !entry.live) begin
            outcome.reason = REASON_UNKNOWN_ORDER;
            outcome.event_name = found ? "cancel_ended" : "cancel_unknown";
          end else begin
            outcome.event_name = "cancel_live";
          end
        end
        default: begin
          if (!found || !entry.live) begin
            outcome.reason = REASON_UNKNOWN_ORDER;
            outcome.event_name = found ? "replace_ended" : "replace_unknown";
          end else if (entry.pending_valid) begin
            outcome.reason = REASON_REPLACE_PENDING;
            outcome.event_name = "replace_pending";
          end else if (entry.account != message.account || entry.instrument != message.instrument
                       || entry.side != message.side) begin
            outcome.reason = REASON_REPLACE_MISMATCH;
            outcome.event_name = "replace_mismatch";
          end else begin
            outcome.event_name = "replace";
            outcome.write_store = 1'b1;
            outcome.store_slot = slot;
            outcome.store_entry = entry;
            outcome.store_entry.pending_valid = 1'b1;
            outcome.store_entry.pending_quantity = message.quantity;
            outcome.store_entry.pending_price = message.price;
            outcome.store_entry.pending_notional = message.notional;
            outcome.effective = 1'b1;
            outcome.book_account = entry.account;
            outcome.book_instrument = entry.instrument;
            outcome.book_side = entry.side;
            outcome.quantity_old = entry.open_quantity;
            outcome.notional_old = entry.open_notional;
            outcome.quantity_new = entry.open_quantity > message.quantity ? entry.open_quantity
                                                                          : message.quantity;
            outcome.notional_new = max64(entry.open_notional, message.notional);
          end
        end
      endcase

      outcome.apply = message.stateless_pass && !message.field_fault && !outcome.parity
          && outcome.reason == REASON_NONE;
      outcome.check_book = outcome.apply;
      if (!outcome.apply) outcome.event_name = {outcome.event_name, "_rejected"};
      return outcome;
    endfunction

    // the order ends: delete it, or keep the key while a replace is pending
    function void end_order(outcome_c outcome, int index, int slot, order_entry_t entry);
      outcome.ends = 1'b1;
      outcome.list_remove = 1'b1;
      outcome.list_slot = slot_t'(slot);
      outcome.list_session = entry.session;
      outcome.list_account = entry.account;
      outcome.write_store = 1'b1;
      outcome.store_slot = slot;
      outcome.store_entry = entry;
      outcome.store_entry.live = 1'b0;
      if (entry.pending_valid) begin
        outcome.store_entry.ended = 1'b1;
        outcome.store_loose = 1'b1;
      end else begin
        delete_order(outcome, index, slot);
      end
    endfunction

    function void delete_order(outcome_c outcome, int index, int slot);
      outcome.write_way = 1'b1;
      outcome.way_index = index;
      outcome.way_entry = ways[index];
      outcome.way_entry.valid = 1'b0;
      outcome.store_entry.live = 1'b0;
      outcome.store_entry.ended = 1'b0;
      outcome.push_free = 1'b1;
      outcome.push_slot = slot_t'(slot);
    endfunction

    function outcome_c evaluate_report(report_c report, longint unsigned commit);
      outcome_c outcome = new(SOURCE_REPORT, 3'(report.kind), commit, report.id);
      key_t key = make_key(report.session, report.clordid);
      int index;
      int slot;
      bit found;
      order_entry_t entry;

      outcome.check_result = 1'b1;
      outcome.check_report = 1'b1;
      if (report.invalid) begin
        outcome.invalid = 1'b1;
        outcome.event_name = "report_invalid";
        return outcome;
      end

      found = lookup(key, index, slot);
      collect_parity(key, slot, outcome);
      if (!found) begin
        outcome.unknown = 1'b1;
        outcome.event_name = "report_unknown";
        return outcome;
      end
      entry = store[slot];
      outcome.account = entry.account;
      outcome.racy = commit < insert_commit[slot] + RaceCycles
          || (report.kind == REPORT_FILL && fast_ack[slot]);
      if (entry.live && entry.pending_valid && commit < replace_commit[slot] + RaceCycles)
        outcome.extra_event = report.kind == REPORT_FILL ? "fill_after_recent_replace"
                                                         : "report_after_recent_replace";

      if (!entry.live) begin
        if (report.kind != REPORT_REPLACE_ACK && report.kind != REPORT_REPLACE_REJ) begin
          outcome.unknown = 1'b1;
          outcome.event_name = "report_ended";
          return outcome;
        end
        outcome.event_name  = "report_delete_ended";
        outcome.write_store = 1'b1;
        outcome.store_slot  = slot;
        outcome.store_entry = entry;
        outcome.store_loose = 1'b1;
        delete_order(outcome, index, slot);
      end else begin
        outcome.book_account = entry.account;
        outcome.book_instrument = entry.instrument;
        outcome.book_side = entry.side;
        reservation(entry, outcome.quantity_old, outcome.notional_old);
        case (report.kind)
          REPORT_FILL: begin
            outcome.effective = 1'b1;
            outcome.check_filled = 1'b1;
            if (report.quantity >= entry.open_quantity) begin
              outcome.filled = entry.open_quantity;
              outcome.event_name = entry.pending_valid ? "fill_end_pending" : "fill_end";
              end_order(outcome, index, slot, entry);
              outcome.quantity_new = '0;
              outcome.notional_new = '0;
            end else begin
              logic [NOTIONAL_WIDTH-1:0] fill_notional;
              outcome.filled = report.quantity;
              outcome.event_name = entry.pending_valid ? "fill_part_pending" : "fill_part";
              fill_notional = notional_of(report.quantity, entry.price);
              outcome.write_store = 1'b1;
              outcome.store_slot = slot;
              outcome.store_entry = entry;
              outcome.store_entry.open_quantity = entry.open_quantity - report.quantity;
              outcome.store_entry.open_notional = entry.open_notional >= fill_notional
                  ? entry.open_notional - fill_notional : '0;
              reservation(outcome.store_entry, outcome.quantity_new, outcome.notional_new);
            end
          end
          REPORT_CANCEL, REPORT_REJECT: begin
            outcome.effective  = 1'b1;
            outcome.event_name = entry.pending_valid ? "end_pending" : "end";
            end_order(outcome, index, slot, entry);
            outcome.quantity_new = '0;
            outcome.notional_new = '0;
          end
          REPORT_REPLACE_ACK: begin
            if (entry.pending_valid) begin
              outcome.effective = 1'b1;
              outcome.event_name = "replace_ack";
              outcome.write_store = 1'b1;
              outcome.store_slot = slot;
              outcome.store_entry = entry;
              outcome.store_entry.open_quantity = entry.pending_quantity;
              outcome.store_entry.price = entry.pending_price;
              outcome.store_entry.open_notional = entry.pending_notional;
              outcome.store_entry.pending_valid = 1'b0;
              outcome.quantity_new = entry.pending_quantity;
              outcome.notional_new = entry.pending_notional;
            end else begin
              outcome.event_name = "replace_ack_idle";
            end
          end
          REPORT_REPLACE_REJ: begin
            if (entry.pending_valid) begin
              outcome.effective = 1'b1;
              outcome.event_name = "replace_reject";
              outcome.write_store = 1'b1;
              outcome.store_slot = slot;
              outcome.store_entry = entry;
              outcome.store_entry.pending_valid = 1'b0;
              outcome.quantity_new = entry.open_quantity;
              outcome.notional_new = entry.open_notional;
            end else begin
              outcome.event_name = "replace_reject_idle";
            end
          end
          default: outcome.event_name = "report_no_effect";
        endcase
      end

      outcome.apply = !outcome.parity && !report.exposure_parity;
      outcome.check_book = !outcome.parity;
      if (outcome.parity) outcome.event_name = {outcome.event_name, "_parity"};
      else if (report.exposure_parity)
        outcome.event_name = {outcome.event_name, "_exposure_parity"};
      return outcome;
    endfunction

    function void commit(outcome_c outcome);
      if (!outcome.apply) return;
      if (outcome.list_insert) begin
        insert_commit[outcome.store_slot] = outcome.commit;
        fast_ack[outcome.store_slot] = 1'b0;
      end
      if (outcome.source == SOURCE_ORDER && outcome.kind == 3'(ORDER_REPLACE))
        replace_commit[outcome.store_slot] = outcome.commit;
      if (outcome.source == SOURCE_REPORT && outcome.kind == 3'(REPORT_REPLACE_ACK)
          && outcome.effective && outcome.commit < replace_commit[outcome.store_slot] + RaceCycles)
        fast_ack[outcome.store_slot] = 1'b1;
      if (outcome.write_store) begin
        store[outcome.store_slot] = outcome.store_entry;
        store_written[outcome.store_slot] = 1'b1;
        store_bad[outcome.store_slot] = 1'b0;
        if (outcome.list_insert) store_loose[outcome.store_slot] = 1'b0;
        if (outcome.store_loose) store_loose[outcome.store_slot] = 1'b1;
      end
      if (outcome.write_way) begin
        ways[outcome.way_index] = outcome.way_entry;
        way_written[outcome.way_index] = 1'b1;
        way_bad[outcome.way_index] = 1'b0;
      end
      if (outcome.pop_free) void'(free_list.pop_front());
      if (outcome.push_free) free_list.push_back(outcome.push_slot);
    endfunction

    // prefetch answers allowed by the current state
    function void prefetch_answers(report_c report);
      key_t key = make_key(report.session, report.clordid);
      int index;
      int slot;
      prefetch_t answer;
      answer = '0;
      if (lookup(key, index, slot)) begin
        answer.found = 1'b1;
        answer.fields = 1'b1;
        answer.account = store[slot].account;
        answer.instrument = store[slot].instrument;
        answer.side = store[slot].side;
        // an ended order may be reported found or not
        if (!store[slot].live) add_answer(report, '0);
      end
      add_answer(report, answer);
    endfunction

    function void add_answer(report_c report, prefetch_t answer);
      foreach (report.prefetch_allowed[position])
      if (report.prefetch_allowed[position] == answer) return;
      report.prefetch_allowed.push_back(answer);
    endfunction

    function bit live_key(key_t key);
      int index;
      int slot;
      if (!lookup(key, index, slot)) return 1'b0;
      return store[slot].live;
    endfunction

    function bit held_key(key_t key, output order_entry_t entry);
      int index;
      int slot;
      entry = '0;
      if (!lookup(key, index, slot)) return 1'b0;
      entry = store[slot];
      return 1'b1;
    endfunction

    function int live_orders();
      return num_orders - free_list.size();
    endfunction
  endclass

  // clordid values that put a key of a given session into chosen buckets, by solving the hash
  class key_solver_c;
    int hash_bits;
    logic [CLORDID_WIDTH-1:0] flip[2*MaxHashBits];
    bit solvable;

    function new(int hash_bits);
      logic [CLORDID_WIDTH-1:0] rows[2*MaxHashBits];
      logic [2*MaxHashBits-1:0] track[2*MaxHashBits];
      int pivot[2*MaxHashBits];
      int rank = 0;
      int equations = 2 * hash_bits;
      this.hash_bits = hash_bits;
      for (int row = 0; row < equations; row++) begin
        rows[row] = row < hash_bits ? BOOK_LEFT_ROWS[row][CLORDID_WIDTH-1:0]
                                    : BOOK_RIGHT_ROWS[row-hash_bits][CLORDID_WIDTH-1:0];
        track[row] = '0;
        track[row][row] = 1'b1;
      end
      for (int column = 0; column < CLORDID_WIDTH && rank < equations; column++) begin
        int found = -1;
        for (int row = rank; row < equations; row++)
        if (found < 0 && rows[row][column]) found = row;
        if (found < 0) continue;
        begin
          logic [CLORDID_WIDTH-1:0] swap_row = rows[found];
          logic [2*MaxHashBits-1:0] swap_track = track[found];
          rows[found]  = rows[rank];
          track[found] = track[rank];
          rows[rank]   = swap_row;
          track[rank]  = swap_track;
        end
        for (int row = 0; row < equations; row++) begin
          if (row != rank && rows[row][column]) begin
            rows[row] ^= rows[rank];
            track[row] ^= track[rank];
          end
        end
        pivot[rank] = column;
        rank++;
      end
      solvable = rank == equations;
      for (int target = 0; target < equations; target++) begin
        flip[target] = '0;
        for (int row = 0; row < rank; row++)
        if (track[row][target]) flip[target][pivot[row]] = 1'b1;
      end
    endfunction

    function logic [CLORDID_WIDTH-1:0] place(book_model_c model, logic [SESSION_WIDTH-1:0] session,
                                             logic [CLORDID_WIDTH-1:0] seed_value, int left,
                                             int right);
      logic [CLORDID_WIDTH-1:0] value = seed_value;
      int have_left = model.bucket_of(make_key(session, value), 0);
      int have_right = model.bucket_of(make_key(session, value), 1);
      for (int bit_index = 0; bit_index < hash_bits; bit_index++) begin
        if ((((have_left ^ left) >> bit_index) & 1) != 0) value ^= flip[bit_index];
        if ((((have_right ^ right) >> bit_index) & 1) != 0) value ^= flip[hash_bits+bit_index];
      end
      return value;
    endfunction
  endclass

endpackage
