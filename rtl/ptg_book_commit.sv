module ptg_book_commit
  import ptg_pkg::*;
  import ptg_book_pkg::*;
#(
    parameter int NUM_BOOK_BUCKETS = DEFAULT_BOOK_BUCKETS
) (
    input  logic                                   clk,
    input  logic                                   rst_n,
           ptg_commit_if.unit                      commit,
           ptg_check_if.sink                       check,
    input  book_context_t                          order_state,
    input  book_match_t                            order_same,
    input  book_context_t                          report_state,
    input  book_match_t                            report_same,
    input  logic              [NOTIONAL_WIDTH-1:0] product_open,
    input  logic              [NOTIONAL_WIDTH-1:0] product_pending,
    input  logic                                   free_valid,
    input  slot_t                                  free_slot,
    input  logic                                   free_ring_empty,
           ptg_book_if.book                        book_out,
           ptg_list_if.book                        list,
           ptg_result_if.unit                      result,
    output logic                                   c1_valid,
    output book_key_t                              c1_key,
    output bucket_t           [               1:0] c1_bucket,
    output logic                                   apply,
    output book_candidate_t                        candidate
);

  localparam int BucketIndexWidth = $clog2(NUM_BOOK_BUCKETS);
  localparam int WayCountWidth = $clog2(BOOK_WAYS + 1);

  typedef struct packed {
    logic [QUANTITY_WIDTH-1:0] quantity;
    logic [NOTIONAL_WIDTH-1:0] notional;
  } replace_max_t;

  typedef struct packed {
    logic [QUANTITY_WIDTH-1:0] reserved_quantity;
    logic [NOTIONAL_WIDTH-1:0] reserved_notional;
    logic                      fill_ends;
    logic [QUANTITY_WIDTH-1:0] fill_left;
    logic [NOTIONAL_WIDTH-1:0] notional_left;
    logic [QUANTITY_WIDTH-1:0] fill_quantity_new;
    logic [NOTIONAL_WIDTH-1:0] fill_notional_new;
    logic                      price_other;
  } report_math_t;

  // new reservation of a replace
  function automatic replace_max_t replace_max(
      logic [QUANTITY_WIDTH-1:0] open_quantity, logic [NOTIONAL_WIDTH-1:0] open_notional,
      logic [QUANTITY_WIDTH-1:0] quantity, logic [NOTIONAL_WIDTH-1:0] notional);
    replace_max_t larger;
    larger.quantity = quantity > open_quantity ? quantity : open_quantity;
    larger.notional = notional > open_notional ? notional : open_notional;
    return larger;
  endfunction

  // A partial fill keeps max(open - f, pending) and max(open notional - f x price, pending). The
  // pending value wins when open - f - pending - 1 is negative, which is the sign of one
  // three-input sum (open + ~f + ~pending + 1), so no compare waits for the subtract.
  function automatic report_math_t report_math(
      order_entry_t held, price_tag_e price_tag, logic [QUANTITY_WIDTH-1:0] quantity,
      logic [NOTIONAL_WIDTH-1:0] at_open, logic [NOTIONAL_WIDTH-1:0] at_pending);
    report_math_t                      outcome;
    logic         [NOTIONAL_WIDTH-1:0] product;
    logic         [  NOTIONAL_WIDTH:0] difference;
    logic         [QUANTITY_WIDTH+1:0] quantity_over;
    logic         [NOTIONAL_WIDTH+1:0] notional_over;
    logic                              pending;

    pending = held.pending_valid;
    outcome.reserved_quantity = pending && held.pending_quantity > held.open_quantity
        ? held.pending_quantity : held.open_quantity;
    outcome.reserved_notional = pending && held.pending_notional > held.open_notional
        ? held.pending_notional : held.open_notional;

    product = price_tag == PRICE_PENDING ? at_pending : at_open;
    outcome.price_other = price_tag == PRICE_OTHER;
    outcome.fill_ends = quantity >= held.open_quantity;
    outcome.fill_left = held.open_quantity - quantity;
    difference = {1'b0, held.open_notional} - {1'b0, product};
    outcome.notional_left = difference[NOTIONAL_WIDTH] ? '0 : difference[NOTIONAL_WIDTH-1:0];
    quantity_over = {2'b00, held.open_quantity} + ~{2'b00, quantity}
        + ~{2'b00, held.pending_quantity} + 1'b1;
    notional_over = {2'b00, held.open_notional} + ~{2'b00, product}
        + ~{2'b00, held.pending_notional} + 1'b1;
    outcome.fill_quantity_new = pending && quantity_over[QUANTITY_WIDTH+1]
        ? held.pending_quantity : outcome.fill_left;
    outcome.fill_notional_new = pending && notional_over[NOTIONAL_WIDTH+1]
        ? held.pending_notional : outcome.notional_left;
    return outcome;
  endfunction

  // C0 strobes and the candidate of the operation two cycles earlier
  logic order_c0;
  logic report_c0;

  assign order_c0 = commit.c0 && commit.source == SOURCE_ORDER;
  assign report_c0 = commit.c0 && commit.source == SOURCE_REPORT;
  assign apply = commit.apply_valid && commit.apply;

  // free-list head, with a slot freed in this cycle when the list is empty
  logic  head_valid;
  slot_t head_slot;

  // A slot freed in this cycle stands in for the head only when the free list passes it straight
  // to its prefetch stage. After dropped parity words the stage can run dry with slots still in
  // the RAM, and the pop two cycles on would then take one of those instead.
  assign head_valid = free_valid || (apply && candidate.push && free_ring_empty);
  assign head_slot  = free_valid ? free_slot : candidate.slot;

  // Contexts as of this cycle. The report arithmetic runs on the registered entry here and on
  // the candidate entry a cycle ahead, so that the apply multiplexer picks between finished
  // results and no synthesis sharing can move it in front of an adder.
  book_context_t order;
  book_context_t report;
  logic          order_hit;
  logic          report_hit;

  assign order = book_snoop(order_state, apply, candidate, order_same);
  assign report = book_snoop(report_state, apply, candidate, report_same);
  assign order_hit = apply && candidate.entry_write && order_same.key;
  assign report_hit = apply && candidate.entry_write && report_same.key;

  // order checks and reservations
  logic         order_valid;
  logic         order_new;
  logic         order_cancel;
  logic         order_replace;
  logic         order_live;
  logic         order_pending;
  logic         order_mismatch;
  logic         order_room;
  logic         order_insert;
  logic         order_replace_ok;
  replace_max_t order_max_state;
  replace_max_t order_max_candidate;
  replace_max_t order_max;
  order_entry_t order_fresh;
  order_entry_t order_renewed;

  assign order_valid = check.matched && !check.fail[int'(REASON_FRAMING)]
      && order.clordid_present && check.kind <= 3'(ORDER_REPLACE);
  assign order_new = order_valid && check.kind == 3'(ORDER_NEW);
  assign order_cancel = order_valid && check.kind == 3'(ORDER_CANCEL);
  assign order_replace = order_valid && check.kind == 3'(ORDER_REPLACE);
  assign order_live = order.found && order.entry.live;
  assign order_pending = order.entry.pending_valid;
  // An order keeps its account, instrument and side until it is deleted, so the held entry
  // serves even when the operation two cycles back rewrote it, and no compare waits for apply.
  assign order_mismatch = order_state.entry.account != check.account
      || order_state.entry.instrument != check.instrument || order_state.entry.side != check.side;
  assign order_room = !(&order.view[0].valid && &order.view[1].valid) && head_valid;
  assign order_insert = order_new && !order.found && order_room;
  assign order_replace_ok = order_replace && order_live && !order_pending && !order_mismatch;

  assign order_max_state = replace_max(
      order_state.entry.open_quantity,
      order_state.entry.open_notional,
      check.quantity,
      check.notional
  );
  assign order_max_candidate = replace_max(
      candidate.entry.open_quantity, candidate.entry.open_notional, check.quantity, check.notional
  );
  assign order_max = order_hit ? order_max_candidate : order_max_state;

  always_comb begin
    order_fresh                    = '0;
    order_fresh.live               = 1'b1;
    order_fresh.session            = order.key.session;
    order_fresh.clordid            = order.key.clordid;
    order_fresh.account            = check.account;
    order_fresh.instrument         = check.instrument;
    order_fresh.side               = check.side;
    order_fresh.open_quantity      = check.quantity;
    order_fresh.price              = check.price;
    order_fresh.open_notional      = check.notional;

    order_renewed                  = order.entry;
    order_renewed.pending_valid    = 1'b1;
    order_renewed.pending_quantity = check.quantity;
    order_renewed.pending_price    = check.price;
    order_renewed.pending_notional = check.notional;
  end

  // report effects
  order_entry_t entry;
  report_math_t math_state;
  report_math_t math_candidate;
  report_math_t math;
  logic         report_fill;
  logic         report_cancel;
  logic         report_reject;
  logic         report_ack;
  logic         report_refused;
  logic         report_live;
  logic         report_pending;
  logic         report_unknown;
  logic         report_active;
  logic         report_ends;
  logic         report_partial;
  logic         report_takes_pending;
  logic         report_drops_pending;
  logic         report_ended_delete;
  logic         report_delete;
  logic         report_mark_ended;
  logic         report_effective;
  order_entry_t report_entry;

  assign entry = report.entry;
  assign math_state = report_math(
      report_state.entry,
      report_state.price_tag,
      report_state.quantity,
      product_open,
      product_pending
  );
  assign math = report_hit ? math_candidate : math_state;

  assign report_fill = report.kind == 3'(REPORT_FILL);
  assign report_cancel = report.kind == 3'(REPORT_CANCEL);
  assign report_reject = report.kind == 3'(REPORT_REJECT);
  assign report_ack = report.kind == 3'(REPORT_REPLACE_ACK);
  assign report_refused = report.kind == 3'(REPORT_REPLACE_REJ);
  assign report_live = report.found && entry.live;
  assign report_pending = entry.pending_valid;

  // A report that races its own order (found or moved only after the prefetch, or priced at
  // neither of the two products) is counted unknown, as allowed for orders younger than 32 cycles.
  assign report_unknown = !report.invalid && (!report.found
      || (!report_live && !(report_ack || report_refused)) || report.raced
      || (report_fill && report_live && !math.fill_ends && math.price_other));
  assign report_active = !report.invalid && !report_unknown;
  assign report_ends = report_active && report_live
      && ((report_fill && math.fill_ends) || report_cancel || report_reject);
  assign report_partial = report_active && report_live && report_fill && !math.fill_ends;
  assign report_takes_pending = report_active && report_live && report_ack && report_pending;
  assign report_drops_pending = report_active && report_live && report_refused && report_pending;
  assign report_ended_delete = report_active && !report_live && (report_ack || report_refused);
  assign report_delete = (report_ends && !report_pending) || report_ended_delete;
  assign report_mark_ended = report_ends && report_pending;
  assign report_effective = report_ends || report_partial || report_takes_pending
      || report_drops_pending;

  always_comb begin
    report_entry = entry;
    if (report_partial) begin
      report_entry.open_quantity = math.fill_left;
      report_entry.open_notional = math.notional_left;
    end
    if (report_takes_pending) begin
      report_entry.open_quantity = entry.pending_quantity;
      report_entry.price         = entry.pending_price;
      report_entry.open_notional = entry.pending_notional;
      report_entry.pending_valid = 1'b0;
    end
    if (report_drops_pending) begin
      report_entry.pending_valid = 1'b0;
    end
    if (report_mark_ended) begin
      report_entry.live  = 1'b0;
      report_entry.ended = 1'b1;
    end
    if (report_delete) begin
      report_entry.live  = 1'b0;
      report_entry.ended = 1'b0;
    end
  end

  // book result in C1
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      book_out.valid <= 1'b0;
    end else begin
      book_out.valid <= commit.c0;
    end
  end

  always_ff @(posedge clk) begin
    if (commit.c0) begin
      book_out.source               <= commit.source;
      book_out.kind                 <= '0;
      book_out.effective            <= 1'b0;
      book_out.account              <= '0;
      book_out.instrument           <= '0;
      book_out.side                 <= SIDE_BUY;
      book_out.reserve_quantity_old <= '0;
      book_out.reserve_quantity_new <= '0;
      book_out.reserve_notional_old <= '0;
      book_out.reserve_notional_new <= '0;
      book_out.inserts              <= 1'b0;
      book_out.ends                 <= 1'b0;
      book_out.filled               <= '0;
      if (order_c0) begin
        book_out.kind       <= check.kind;
        book_out.effective  <= order_insert || order_replace_ok;
        book_out.account    <= check.account;
        book_out.instrument <= check.instrument;
        book_out.side       <= check.side;
        book_out.inserts    <= order_insert;
        if (order_insert) begin
          book_out.reserve_quantity_new <= check.quantity;
          book_out.reserve_notional_new <= check.notional;
        end else if (order_replace_ok) begin
          book_out.reserve_quantity_old <= order.entry.open_quantity;
          book_out.reserve_notional_old <= order.entry.open_notional;
          book_out.reserve_quantity_new <= order_max.quantity;
          book_out.reserve_notional_new <= order_max.notional;
        end
      end else if (report_c0) begin
        book_out.kind       <= report.kind;
        book_out.effective  <= report_effective;
        book_out.account    <= entry.account;
        book_out.instrument <= entry.instrument;
        book_out.side       <= entry.side;
        book_out.ends       <= report_ends;
        if (report_effective) begin
          book_out.reserve_quantity_old <= math.reserved_quantity;
          book_out.reserve_notional_old <= math.reserved_notional;
        end
        if (report_partial) begin
          book_out.reserve_quantity_new <= math.fill_quantity_new;
          book_out.reserve_notional_new <= math.fill_notional_new;
        end else if (report_takes_pending) begin
          book_out.reserve_quantity_new <= entry.pending_quantity;
          book_out.reserve_notional_new <= entry.pending_notional;
        end else if (report_drops_pending) begin
          book_out.reserve_quantity_new <= entry.open_quantity;
          book_out.reserve_notional_new <= entry.open_notional;
        end
        if (report_active && report_live && report_fill) begin
          book_out.filled <= math.fill_ends ? entry.open_quantity : report.quantity;
        end
      end
    end
  end

  // C1 stage
  typedef struct packed {
    source_e                     source;
    logic                        order_valid;
    logic                        order_new;
    logic                        order_cancel;
    logic                        order_replace;
    logic                        found;
    logic                        live;
    logic                        pending;
    logic                        mismatch;
    logic                        insert;
    logic                        replace_ok;
    logic [2:0]                  kind;
    logic                        report_valid;
    logic                        unknown;
    logic                        removal;
    logic                        entry_write;
    logic                        list_remove;
    logic                        price_from_pending;
    logic [1:0][BOOK_WAYS-1:0]   valid;
    logic [1:0][BOOK_WAYS-1:0]   bad;
    logic                        entry_bad;
    logic                        found_half;
    way_index_t                  found_way;
    slot_t                       slot;
    logic                        head_valid;
    logic [ACCOUNT_ID_WIDTH-1:0] account;
    order_entry_t                entry;
  } stage_t;

  stage_t stage;

  // Candidate side of the report arithmetic, formed in C0 - 1 from the entry that the operation
  // in C1 is about to offer. With an operation two cycles back no apply falls in C0 - 1 and the
  // report queue does not move, so the head report, its products and its tags are those of C0.
  price_tag_e ahead_tag;

  always_comb begin
    ahead_tag = report_state.price_tag;
    if (stage.insert) begin
      ahead_tag = PRICE_OTHER;
    end else if (stage.price_from_pending) begin
      ahead_tag = report_state.pending_tag ? PRICE_PENDING : PRICE_OTHER;
    end
  end

  always_ff @(posedge clk) begin
    math_candidate <=
        report_math(stage.entry, ahead_tag, report_state.quantity, product_open, product_pending);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      c1_valid <= 1'b0;
    end else begin
      c1_valid <= commit.c0;
    end
  end

  always_ff @(posedge clk) begin
    if (commit.c0) begin
      stage <= '0;
      stage.source <= commit.source;
      c1_key <= '0;
      c1_bucket <= '0;
      if (order_c0) begin
        c1_key              <= order.key;
        c1_bucket           <= order.bucket;
        stage.order_valid   <= order_valid;
        stage.order_new     <= order_new;
        stage.order_cancel  <= order_cancel;
        stage.order_replace <= order_replace;
        stage.found         <= order.found;
        stage.live          <= order_live;
        stage.pending       <= order_pending;
        stage.mismatch      <= order_mismatch;
        stage.insert        <= order_insert;
        stage.replace_ok    <= order_replace_ok;
        stage.entry_write   <= order_insert || order_replace_ok;
        stage.valid         <= {order.view[1].valid, order.view[0].valid};
        stage.bad           <= {order.view[1].bad, order.view[0].bad};
        stage.entry_bad     <= order.found && order.entry_bad;
        stage.slot          <= order_insert ? head_slot : order.slot;
        stage.head_valid    <= head_valid;
        stage.account       <= check.account;
        stage.entry         <= order_insert ? order_fresh : order_renewed;
      end else if (report_c0) begin
        c1_key                   <= report.key;
        c1_bucket                <= report.bucket;
        stage.kind               <= report.kind;
        stage.report_valid       <= !report.invalid;
        stage.unknown            <= report_unknown;
        stage.found              <= report.found;
        stage.live               <= report_live;
        stage.removal            <= report_delete;
        stage.entry_write        <= report_effective || report_ended_delete;
        stage.list_remove        <= report_ends;
        stage.price_from_pending <= report_takes_pending;
        stage.bad                <= {report.view[1].bad, report.view[0].bad};
        stage.entry_bad          <= report.found && report.entry_bad;
        stage.found_half         <= report.found_half;
        stage.found_way          <= report.found_way;
        stage.slot               <= report.slot;
        stage.account            <= entry.account;
        stage.entry              <= report_entry;
      end
    end
  end

  // insert place: the half with fewer keys, the left one on a tie, and its lowest empty way
  logic       [WayCountWidth-1:0] left_count;
  logic       [WayCountWidth-1:0] right_count;
  logic                           insert_half;
  way_index_t                     insert_way;
  logic                           both_full;

  always_comb begin
    left_count  = '0;
    right_count = '0;
    for (int way = 0; way < BOOK_WAYS; way++) begin
      left_count  = left_count + WayCountWidth'(stage.valid[0][way]);
      right_count = right_count + WayCountWidth'(stage.valid[1][way]);
    end
    insert_half = right_count < left_count;
    insert_way  = '0;
    for (int way = BOOK_WAYS - 1; way >= 0; way--) begin
      if (!stage.valid[insert_half][way]) begin
        insert_way = way_index_t'(way);
      end
    end
    both_full = &stage.valid[0] && &stage.valid[1];
  end

  // lowest bad entry: the order store, then the index ways
  logic                           any_bad_way;
  logic   [TABLE_INDEX_WIDTH-1:0] bad_way_index;
  logic                           parity_bad;
  table_e                         parity_table;
  logic   [TABLE_INDEX_WIDTH-1:0] parity_index;

  always_comb begin
    any_bad_way   = |stage.bad;
    bad_way_index = '0;
    for (int half = 1; half >= 0; half--) begin
      for (int way = BOOK_WAYS - 1; way >= 0; way--) begin
        if (stage.bad[half][way]) begin
          bad_way_index = TABLE_INDEX_WIDTH'({
            half[0], c1_bucket[half][BucketIndexWidth-1:0], way_index_t'(way)
          });
        end
      end
    end
    parity_bad   = stage.entry_bad || any_bad_way;
    parity_table = TABLE_BOOK_INDEX;
    parity_index = bad_way_index;
    if (stage.entry_bad) begin
      parity_table = TABLE_ORDER_STORE;
      parity_index = TABLE_INDEX_WIDTH'(stage.slot);
    end
  end

  // results in C0 + 2
  reason_vector_t fail;
  logic           parity_counts;

  always_comb begin
    fail = '0;
    fail[int'(REASON_DUPLICATE)] = stage.order_new && stage.found;
    fail[int'(REASON_BOOK_FULL)] = stage.order_new && (both_full || !stage.head_valid);
    fail[int'(REASON_UNKNOWN_ORDER)] = (stage.order_cancel || stage.order_replace) && !stage.live;
    fail[int'(REASON_REPLACE_PENDING)] = stage.order_replace && stage.live && stage.pending;
    fail[int'(REASON_REPLACE_MISMATCH)] = stage.order_replace && stage.live && stage.mismatch;
    fail[int'(REASON_PARITY)] = stage.order_valid && parity_bad;
    parity_counts = (stage.order_valid || stage.report_valid) && parity_bad;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      result.valid <= 1'b0;
    end else begin
      result.valid <= c1_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (c1_valid) begin
      result.source       <= stage.source;
      result.fail         <= fail;
      result.parity_error <= parity_counts;
      result.parity_table <= parity_counts ? parity_table : TABLE_ORDER_TEMPLATE;
      result.parity_index <= parity_counts ? parity_index : '0;
      result.kind         <= stage.kind;
      result.invalid      <= stage.source == SOURCE_REPORT && !stage.report_valid;
      result.unknown      <= stage.unknown;
      result.account      <= stage.account;
    end
  end

  // candidate writes
  always_ff @(posedge clk) begin
    if (c1_valid) begin
      candidate                    <= '0;
      candidate.key                <= c1_key;
      candidate.entry_write        <= stage.entry_write;
      candidate.entry              <= stage.entry;
      candidate.slot               <= stage.slot;
      candidate.price_from_pending <= stage.price_from_pending;
      candidate.pending_renewed    <= stage.replace_ok;
      candidate.list_remove        <= stage.list_remove;
      if (stage.insert) begin
        candidate.way_write   <= 1'b1;
        candidate.way_valid   <= 1'b1;
        candidate.half        <= insert_half;
        candidate.way         <= insert_way;
        candidate.bucket      <= c1_bucket[insert_half];
        candidate.fresh       <= 1'b1;
        candidate.pop         <= 1'b1;
        candidate.list_insert <= 1'b1;
      end else if (stage.removal) begin
        candidate.way_write <= 1'b1;
        candidate.half      <= stage.found_half;
        candidate.way       <= stage.found_way;
        candidate.bucket    <= c1_bucket[stage.found_half];
        candidate.push      <= 1'b1;
      end
    end
  end

  // list change of an applied operation
  assign list.insert  = apply && candidate.list_insert;
  assign list.remove  = apply && candidate.list_remove;
  assign list.slot    = candidate.slot;
  assign list.session = candidate.key.session;
  assign list.account = candidate.entry.account;

endmodule
