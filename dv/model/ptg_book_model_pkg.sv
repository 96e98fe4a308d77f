package ptg_book_model_pkg;
  import ptg_pkg::*;
  import ptg_hash_pkg::*;

  localparam bit [63:0] NotionalMax = 64'h7fff_ffff_ffff_ffff;
  localparam int Ways = 8;
  localparam int SideBuy = 0;
  localparam int SideSell = 1;
  localparam int SideShort = 2;

  typedef struct {
    bit        valid;
    int        slot;
  } book_link_t;

  typedef struct {
    bit        live;
    bit        ended;
    bit        pending;
    int        side;
    int        session;
    int        account;
    int        instrument;
    bit [63:0] clordid;
    bit [31:0] open_quantity;
    bit [63:0] price;
    bit [63:0] open_notional;
    bit [31:0] pending_quantity;
    bit [63:0] pending_price;
    bit [63:0] pending_notional;
    longint    inserted;
    longint    replaced;
    bit        fast_ack;
  } book_order_t;

  typedef struct {
    bit        valid;
    int        session;
    bit [63:0] clordid;
    int        slot;
  } book_way_model_t;

  typedef struct {
    bit        valid;
    bit [15:0] account;
    bit [15:0] instrument;
    bit [15:0] live_count;
    bit [63:0] net;
    bit [47:0] open_sell;
    bit        bad;
  } book_pair_t;

  typedef struct {
    bit [47:0] quantity[2];
    bit [63:0] notional[2];
    bit        bad;
  } book_exposure_t;

  // quantity x abs(price), saturated to 2^63 - 1
  function automatic bit [63:0] notional_of(bit [63:0] quantity, bit [63:0] price);
    bit [63:0] negated = ~price + 64'h1;
    bit [127:0] magnitude = price[63] ? {64'h0, negated} : {64'h0, price};
    bit [127:0] product = {64'h0, quantity} * magnitude;
    return product > 128'(NotionalMax) ? NotionalMax : product[63:0];
  endfunction

  function automatic int side_group(int side);
    return side == SideBuy ? 0 : 1;
  endfunction

  // book, order store, scope lists, account exposure and positions
  class ptg_book_model;
    int num_orders;
    int num_accounts;
    int num_position_buckets;
    int num_book_buckets;
    int book_bits;
    int position_bits;

    book_way_model_t index[];
    book_order_t store[];
    int free_list[$];
    book_link_t session_next[];
    book_link_t session_prev[];
    book_link_t account_next[];
    book_link_t account_prev[];
    book_link_t session_head[NUM_SESSIONS];
    book_link_t account_head[];
    book_exposure_t exposure[];
    book_pair_t position[];
    bit position_used[];

    function new(int num_orders, int num_accounts, int num_position_buckets, int num_book_buckets);
      this.num_orders = num_orders;
      this.num_accounts = num_accounts;
      this.num_position_buckets = num_position_buckets;
      this.num_book_buckets = num_book_buckets;
      book_bits = 0;
      while ((1 << book_bits) < num_book_buckets) book_bits++;
      position_bits = 0;
      while ((1 << position_bits) < num_position_buckets) position_bits++;
      reset();
    endfunction

    function void reset();
      book_link_t empty = '{1'b0, 0};
      index = new[2 * num_book_buckets * Ways];
      store = new[num_orders];
      session_next = new[num_orders];
      session_prev = new[num_orders];
      account_next = new[num_orders];
      account_prev = new[num_orders];
      account_head = new[num_accounts];
      exposure = new[num_accounts];
      position = new[num_position_buckets * Ways];
      position_used = new[num_position_buckets * Ways];
      foreach (index[i]) index[i] = '{1'b0, 0, 64'h0, 0};
      foreach (store[i]) store[i] = '{default: '0};
      foreach (session_next[i]) begin
        session_next[i] = empty;
        session_prev[i] = empty;
        account_next[i] = empty;
        account_prev[i] = empty;
      end
      foreach (session_head[i]) session_head[i] = empty;
      foreach (account_head[i]) account_head[i] = empty;
      foreach (exposure[i]) exposure[i] = '{'{0, 0}, '{0, 0}, 1'b0};
      foreach (position[i]) position[i] = '{default: '0};
      free_list.delete();
      for (int s = 0; s < num_orders; s++) free_list.push_back(s);
    endfunction

    // hashing
    function int book_bucket(int half, int session, bit [63:0] clordid);
      bit [69:0] key = {6'(session), clordid};
      int bucket = 0;
      for (int r = 0; r < book_bits; r++)
        bucket |= int'(^(key & (half == 0 ? BOOK_LEFT_ROWS[r] : BOOK_RIGHT_ROWS[r]))) << r;
      return bucket;
    endfunction

    function int position_bucket(int account, int instrument);
      bit [27:0] key = {12'(account), 16'(instrument)};
      int bucket = 0;
      for (int r = 0; r < position_bits; r++) bucket |= int'(^(key & POSITION_ROWS[r])) << r;
      return bucket;
    endfunction

    function int way_base(int half, int bucket);
      return (half * num_book_buckets + bucket) * Ways;
    endfunction

    function int bucket_fill(int half, int bucket);
      int count = 0;
      for (int w = 0; w < Ways; w++) if (index[way_base(half, bucket) + w].valid) count++;
      return count;
    endfunction

    // index entry holding the key, or -1
    function int find_way(int session, bit [63:0] clordid);
      for (int half = 0; half < 2; half++) begin
        int base = way_base(half, book_bucket(half, session, clordid));
        for (int w = 0; w < Ways; w++)
          if (index[base+w].valid && index[base+w].session == session &&
              index[base+w].clordid == clordid)
            return base + w;
      end
      return -1;
    endfunction

    function int find_slot(int session, bit [63:0] clordid);
      int position_found = find_way(session, clordid);
      return position_found < 0 ? -1 : index[position_found].slot;
    endfunction

    function bit insert_possible(int session, bit [63:0] clordid);
      if (free_list.size() == 0) return 1'b0;
      return bucket_fill(0, book_bucket(0, session, clordid)) < Ways ||
          bucket_fill(1, book_bucket(1, session, clordid)) < Ways;
    endfunction

    function int pair_index(int account, int instrument);
      int base = position_bucket(account, instrument) * Ways;
      for (int w = 0; w < Ways; w++)
        if (position[base+w].valid && position[base+w].account == 16'(account) &&
            position[base+w].instrument == 16'(instrument))
          return base + w;
      return -1;
    endfunction

    function int free_pair_way(int account, int instrument);
      int base = position_bucket(account, instrument) * Ways;
      for (int w = 0; w < Ways; w++) if (!position[base+w].valid) return base + w;
      return -1;
    endfunction

    function bit position_bucket_bad(int account, int instrument, output int first);
      int base = position_bucket(account, instrument) * Ways;
      first = -1;
      for (int w = 0; w < Ways; w++)
        if (position[base+w].bad) begin
          first = base + w;
          return 1'b1;
        end
      return 1'b0;
    endfunction

    // reservation of an order: max of open and pending while a replace is pending
    function void reservation(int slot, output bit [63:0] quantity, output bit [63:0] notional);
      book_order_t o = store[slot];
      quantity = 0;
      notional = 0;
      if (!o.live) return;
      quantity = 64'(o.open_quantity);
      notional = o.open_notional;
      if (o.pending) begin
        if (64'(o.pending_quantity) > quantity) quantity = 64'(o.pending_quantity);
        if (o.pending_notional > notional) notional = o.pending_notional;
      end
    endfunction

    // exposure and open sell quantity follow the reservation by its difference
    function void move_reservation(int slot, bit [63:0] old_quantity, bit [63:0] old_notional);
      bit [63:0] new_quantity;
      bit [63:0] new_notional;
      book_order_t o = store[slot];
      int group = side_group(o.side);
      int pair = pair_index(o.account, o.instrument);
      reservation(slot, new_quantity, new_notional);
      exposure[o.account].quantity[group] += 48'(new_quantity - old_quantity);
      exposure[o.account].notional[group] += new_notional - old_notional;
      if (pair >= 0 && o.side != SideBuy) position[pair].open_sell += 48'(new_quantity - old_quantity);
    endfunction

    function void release_pair(int pair);
      if (pair < 0) return;
      if (position[pair].live_count == 0 && position[pair].net == 0) position[pair] = '{default: '0};
    endfunction

    // scope lists, newest first
    function void link(int slot);
      book_order_t o = store[slot];
      book_link_t here = '{1'b1, slot};
      book_link_t empty = '{1'b0, 0};
      session_next[slot] = session_head[o.session];
      session_prev[slot] = empty;
      if (session_head[o.session].valid) session_prev[session_head[o.session].slot] = here;
      session_head[o.session] = here;
      account_next[slot] = account_head[o.account];
      account_prev[slot] = empty;
      if (account_head[o.account].valid) account_prev[account_head[o.account].slot] = here;
      account_head[o.account] = here;
    endfunction

    function void unlink(int slot);
      book_order_t o = store[slot];
      if (session_prev[slot].valid) session_next[session_prev[slot].slot] = session_next[slot];
      else session_head[o.session] = session_next[slot];
      if (session_next[slot].valid) session_prev[session_next[slot].slot] = session_prev[slot];
      if (account_prev[slot].valid) account_next[account_prev[slot].slot] = account_next[slot];
      else account_head[o.account] = account_next[slot];
      if (account_next[slot].valid) account_prev[account_next[slot].slot] = account_prev[slot];
    endfunction

    function void delete_order(int slot);
      int way = find_way(store[slot].session, store[slot].clordid);
      if (way >= 0) index[way].valid = 1'b0;
      store[slot].live = 1'b0;
      store[slot].ended = 1'b0;
      free_list.push_back(slot);
    endfunction

    // the order ends: no reservation, unlinked, kept while a replace is pending
    function void end_order(int slot);
      bit [63:0] old_quantity;
      bit [63:0] old_notional;
      int pair = pair_index(store[slot].account, store[slot].instrument);
      reservation(slot, old_quantity, old_notional);
      unlink(slot);
      store[slot].live = 1'b0;
      move_reservation(slot, old_quantity, old_notional);
      if (pair >= 0) begin
        position[pair].live_count -= 16'h1;
        release_pair(pair);
      end
      if (store[slot].pending) store[slot].ended = 1'b1;
      else delete_order(slot);
    endfunction

    // a released new order
    function void insert(int session, bit [63:0] clordid, int account, int instrument, int side,
                         bit [31:0] quantity, bit [63:0] price, longint cycle);
      int slot = free_list.pop_front();
      int left = book_bucket(0, session, clordid);
      int right = book_bucket(1, session, clordid);
      int half = bucket_fill(1, right) < bucket_fill(0, left) ? 1 : 0;
      int base = way_base(half, half == 0 ? left : right);
      int pair = pair_index(account, instrument);
      book_order_t o = '{default: '0};
      for (int w = 0; w < Ways; w++)
        if (!index[base+w].valid) begin
          index[base+w] = '{1'b1, session, clordid, slot};
          break;
        end
      o.live = 1'b1;
      o.side = side;
      o.session = session;
      o.account = account;
      o.instrument = instrument;
      o.clordid = clordid;
      o.open_quantity = quantity;
      o.price = price;
      o.open_notional = notional_of(64'(quantity), price);
      o.inserted = cycle;
      o.replaced = cycle;
      store[slot] = o;
      if (pair < 0) begin
        pair = free_pair_way(account, instrument);
        if (pair >= 0) begin
          position[pair] = '{1'b1, 16'(account), 16'(instrument), 16'h0, 64'h0, 48'h0, 1'b0};
          position_used[pair] = 1'b1;
        end
      end
      if (pair >= 0) position[pair].live_count += 16'h1;
      link(slot);
      move_reservation(slot, 0, 0);
    endfunction

    function void replace(int slot, bit [31:0] quantity, bit [63:0] price, longint cycle);
      bit [63:0] old_quantity;
      bit [63:0] old_notional;
      reservation(slot, old_quantity, old_notional);
      store[slot].pending = 1'b1;
      store[slot].pending_quantity = quantity;
      store[slot].pending_price = price;
      store[slot].pending_notional = notional_of(64'(quantity), price);
      store[slot].replaced = cycle;
      move_reservation(slot, old_quantity, old_notional);
    endfunction

    // an applied report on a found order
    function void report(int slot, int kind, bit [63:0] fill);
      bit [63:0] old_quantity;
      bit [63:0] old_notional;
      book_order_t o = store[slot];
      reservation(slot, old_quantity, old_notional);
      case (kind)
        REPORT_FILL: begin
          bit [63:0] open = 64'(o.open_quantity);
          bit [63:0] done = fill < open ? fill : open;
          int pair = pair_index(o.account, o.instrument);
          if (pair >= 0) begin
            if (o.side == SideBuy) position[pair].net += done;
            else position[pair].net -= done;
          end
          if (fill >= open) begin
            end_order(slot);
          end else begin
            bit [63:0] less = notional_of(fill, o.price);
            store[slot].open_quantity = 32'(open - fill);
            store[slot].open_notional = o.open_notional > less ? o.open_notional - less : 64'h0;
            move_reservation(slot, old_quantity, old_notional);
          end
        end
        REPORT_REPLACE_ACK, REPORT_REPLACE_REJ: begin
          if (o.ended) begin
            delete_order(slot);
          end else if (o.pending) begin
            if (kind == REPORT_REPLACE_ACK) begin
              store[slot].open_quantity = o.pending_quantity;
              store[slot].price = o.pending_price;
              store[slot].open_notional = o.pending_notional;
            end
            store[slot].pending = 1'b0;
            move_reservation(slot, old_quantity, old_notional);
          end
        end
        REPORT_CANCEL, REPORT_REJECT: end_order(slot);
        default: ;
      endcase
    endfunction

    function int live_orders();
      int count = 0;
      foreach (store[s]) if (store[s].live) count++;
      return count;
    endfunction
  endclass

endpackage
