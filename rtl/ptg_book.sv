module ptg_book
  import ptg_pkg::*;
  import ptg_book_pkg::*;
#(
    parameter int NUM_ACCOUNTS     = DEFAULT_ACCOUNTS,
    parameter int NUM_INSTRUMENTS  = DEFAULT_INSTRUMENTS,
    parameter int NUM_ORDERS       = DEFAULT_ORDERS,
    parameter int NUM_BOOK_BUCKETS = DEFAULT_BOOK_BUCKETS,
    parameter bit MASS_CANCEL_EN   = 1'b1
) (
    input logic clk,
    input logic rst_n,

    ptg_record_if.sink     order_record,
    ptg_check_if.sink      check,
    ptg_record_if.sink     report_record,
    ptg_commit_if.unit     commit,
    ptg_book_if.book       book_out,
    ptg_prefetch_if.book   prefetch,
    ptg_list_if.book       list,
    ptg_result_if.unit     result,
    ptg_table_if.owner     table_access,
    ptg_parity_if.source   free_parity,
    ptg_ctrl_if.unit       ctrl,
    ptg_walk_order_if.book walk
);

  localparam int BucketIndexWidth = $clog2(NUM_BOOK_BUCKETS);
  localparam int SlotIndexWidth = $clog2(NUM_ORDERS);
  localparam int Lookups = 2;

  // The book keeps account and instrument ids as given and needs their table sizes only here.
  if (NUM_ACCOUNTS < 1 || NUM_INSTRUMENTS < 1) begin : g_bad_sizes
    $error("ptg_book needs at least one account and one instrument");
  end

  // keys and buckets
  book_key_t       order_key;
  book_key_t       report_key;
  bucket_t   [1:0] order_bucket;
  bucket_t   [1:0] report_bucket;

  assign order_key.session  = order_record.session;
  assign order_key.clordid  = order_record.clordid;
  assign report_key.session = report_record.session;
  assign report_key.clordid = report_record.clordid;

  always_comb begin
    for (int half = 0; half < 2; half++) begin
      order_bucket[half]  = book_hash(order_key, half[0], BucketIndexWidth);
      report_bucket[half] = book_hash(report_key, half[0], BucketIndexWidth);
    end
  end

  // candidate of the operation two cycles back, and the key in C1 for the compares
  logic                                 apply;
  book_candidate_t                      candidate;
  logic                                 c1_valid;
  book_key_t                            c1_key;
  bucket_t         [1:0]                c1_bucket;

  // index
  logic                                 index_done;
  logic                                 index_valid;
  logic                                 index_report;
  book_word_t      [1:0][BOOK_WAYS-1:0] index_word;
  book_way_t                            index_write_entry;
  logic                                 index_host_read;
  logic                                 index_host_valid;
  book_word_t                           index_host_word;

  assign index_write_entry.valid   = candidate.way_valid;
  assign index_write_entry.session = candidate.key.session;
  assign index_write_entry.clordid = candidate.key.clordid;
  assign index_write_entry.slot    = candidate.slot;

  ptg_book_index #(
      .NUM_BOOK_BUCKETS(NUM_BOOK_BUCKETS)
  ) u_index (
      .clk          (clk),
      .rst_n        (rst_n),
      .init_start   (ctrl.init_start),
      .init_done    (index_done),
      .order_read   (order_record.key_valid),
      .order_bucket (order_bucket),
      .report_read  (report_record.key_valid),
      .report_bucket(report_bucket),
      .read_valid   (index_valid),
      .read_report  (index_report),
      .read_word    (index_word),
      .write        (apply && candidate.way_write),
      .write_half   (candidate.half),
      .write_way    (candidate.way),
      .write_bucket (candidate.bucket),
      .write_entry  (index_write_entry),
      .host_read    (index_host_read),
      .host_half    (table_access.index[BucketIndexWidth+WAY_INDEX_WIDTH]),
      .host_way     (table_access.index[WAY_INDEX_WIDTH-1:0]),
      .host_bucket  (bucket_t'(table_access.index[WAY_INDEX_WIDTH+:BucketIndexWidth])),
      .host_valid   (index_host_valid),
      .host_word    (index_host_word)
  );

  // order store
  logic        store_done;
  logic        store_valid;
  logic        store_report;
  order_word_t store_word;
  logic        order_entry_read;
  slot_t       order_entry_slot;
  logic        report_entry_read;
  slot_t       report_entry_slot;
  logic        store_host_read;
  slot_t       store_host_slot;
  logic        store_host_valid;
  order_word_t store_host_word;

  always_comb begin
    store_host_slot = '0;
    store_host_slot[SlotIndexWidth-1:0] = table_access.index[SlotIndexWidth-1:0];
  end

  ptg_book_store #(
      .NUM_ORDERS    (NUM_ORDERS),
      .MASS_CANCEL_EN(MASS_CANCEL_EN)
  ) u_store (
      .clk        (clk),
      .rst_n      (rst_n),
      .init_start (ctrl.init_start),
      .init_done  (store_done),
      .order_read (order_entry_read),
      .order_slot (order_entry_slot),
      .report_read(report_entry_read),
      .report_slot(report_entry_slot),
      .read_valid (store_valid),
      .read_report(store_report),
      .read_word  (store_word),
      .write      (apply && candidate.entry_write),
      .write_slot (candidate.slot),
      .write_entry(candidate.entry),
      .host_read  (store_host_read),
      .host_slot  (store_host_slot),
      .host_valid (store_host_valid),
      .host_word  (store_host_word),
      .walk_read  (walk.read),
      .walk_slot  (walk.slot),
      .walk_ready (walk.ready),
      .walk_valid (walk.answer),
      .walk_entry (walk.entry),
      .walk_error (walk.entry_error)
  );

  // free list
  logic  free_done;
  logic  free_valid;
  slot_t free_slot;
  logic  free_ring_empty;
  logic  free_parity_event;

  ptg_free_list #(
      .NUM_ORDERS(NUM_ORDERS)
  ) u_free_list (
      .clk         (clk),
      .rst_n       (rst_n),
      .init_start  (ctrl.init_start),
      .init_done   (free_done),
      .push        (apply && candidate.push),
      .push_slot   (candidate.slot),
      .pop         (apply && candidate.pop),
      .head_valid  (free_valid),
      .head_slot   (free_slot),
      .ring_empty  (free_ring_empty),
      .parity_event(free_parity_event)
  );

  assign free_parity.event_valid = free_parity_event;
  assign free_parity.table_id    = TABLE_FREE_LIST;
  assign free_parity.index       = '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ctrl.init_done <= 1'b0;
    end else begin
      ctrl.init_done <= index_done && store_done && free_done;
    end
  end

  // order lookups, used in turn; the older one commits first
  logic                        order_allocate_pointer;
  logic                        order_due_pointer;
  logic                        order_c0;
  logic          [Lookups-1:0] order_read;
  slot_t         [Lookups-1:0] order_read_slot;
  book_context_t [Lookups-1:0] order_state;
  book_match_t   [Lookups-1:0] order_same;

  assign order_c0 = commit.c0 && commit.source == SOURCE_ORDER;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      order_allocate_pointer <= 1'b0;
      order_due_pointer <= 1'b0;
    end else begin
      if (order_record.key_valid) begin
        order_allocate_pointer <= !order_allocate_pointer;
      end
      if (order_c0) begin
        order_due_pointer <= !order_due_pointer;
      end
    end
  end

  for (genvar lookup = 0; lookup < Lookups; lookup++) begin : g_order
    ptg_book_lookup u_lookup (
        .clk                     (clk),
        .rst_n                   (rst_n),
        .allocate                (order_record.key_valid && order_allocate_pointer == lookup[0]),
        .allocate_key            (order_key),
        .allocate_bucket         (order_bucket),
        .allocate_kind           (order_record.kind),
        .allocate_quantity       (order_record.quantity),
        .allocate_clordid_present(order_record.present[FIELD_CLORDID]),
        .mark_invalid            (1'b0),
        .invalid                 (1'b0),
        .release_context         (order_c0 && order_due_pointer == lookup[0]),
        .c1_valid                (c1_valid),
        .c1_key                  (c1_key),
        .c1_bucket               (c1_bucket),
        .apply                   (apply),
        .candidate               (candidate),
        .index_valid             (index_valid && !index_report),
        .index_word              (index_word),
        .entry_read              (order_read[lookup]),
        .entry_slot              (order_read_slot[lookup]),
        .entry_valid             (store_valid && !store_report),
        .entry_word              (store_word),
        // an order stays in its lookup until its commit
        .done                    (),
        .state_q                 (order_state[lookup]),
        .same                    (order_same[lookup]),
        .context_next            (),
        .same_next               ()
    );
  end

  assign order_entry_read = |order_read;
  assign order_entry_slot = order_read[1] ? order_read_slot[1] : order_read_slot[0];

  // report lookups, each handing its context to the report queue once the entry is read
  logic                        report_allocate_pointer;
  logic                        report_c0;
  logic          [Lookups-1:0] report_read;
  slot_t         [Lookups-1:0] report_read_slot;
  logic          [Lookups-1:0] report_done;
  book_context_t [Lookups-1:0] report_next;
  book_match_t   [Lookups-1:0] report_same_next;
  logic                        report_push;
  book_context_t               report_push_context;
  book_match_t                 report_push_same;

  assign report_c0 = commit.c0 && commit.source == SOURCE_REPORT;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      report_allocate_pointer <= 1'b0;
    end else if (report_record.key_valid) begin
      report_allocate_pointer <= !report_allocate_pointer;
    end
  end

  // validity arrives five cycles after the key, before the next report's key
  for (genvar lookup = 0; lookup < Lookups; lookup++) begin : g_report
    ptg_book_lookup u_lookup (
        .clk(clk),
        .rst_n(rst_n),
        .allocate(report_record.key_valid && report_allocate_pointer == lookup[0]),
        .allocate_key(report_key),
        .allocate_bucket(report_bucket),
        .allocate_kind(report_record.kind),
        .allocate_quantity(report_record.quantity),
        .allocate_clordid_present(report_record.present[FIELD_CLORDID]),
        .mark_invalid(report_record.price_valid && report_allocate_pointer != lookup[0]),
        .invalid(report_record.report_invalid),
        .release_context(report_done[lookup]),
        .c1_valid(c1_valid),
        .c1_key(c1_key),
        .c1_bucket(c1_bucket),
        .apply(apply),
        .candidate(candidate),
        .index_valid(index_valid && index_report),
        .index_word(index_word),
        .entry_read(report_read[lookup]),
        .entry_slot(report_read_slot[lookup]),
        .entry_valid(store_valid && store_report),
        .entry_word(store_word),
        .done(report_done[lookup]),
        // a report is read at its commit from the report queue
        .state_q(),
        .same(),
        .context_next(report_next[lookup]),
        .same_next(report_same_next[lookup])
    );
  end

  assign report_entry_read = |report_read;
  assign report_entry_slot = report_read[1] ? report_read_slot[1] : report_read_slot[0];
  assign report_push = |report_done;
  assign report_push_context = report_done[1] ? report_next[1] : report_next[0];
  assign report_push_same = report_done[1] ? report_same_next[1] : report_same_next[0];

  // report queue, products and prefetch
  book_context_t                      report_head;
  book_match_t                        report_head_same;
  logic          [NOTIONAL_WIDTH-1:0] product_open;
  logic          [NOTIONAL_WIDTH-1:0] product_pending;

  ptg_book_report u_report (
      .clk            (clk),
      .rst_n          (rst_n),
      .push           (report_push),
      .push_context   (report_push_context),
      .push_same      (report_push_same),
      .pop            (report_c0),
      .c1_valid       (c1_valid),
      .c1_key         (c1_key),
      .c1_bucket      (c1_bucket),
      .apply          (apply),
      .candidate      (candidate),
      .head_state     (report_head),
      .head_same      (report_head_same),
      .product_open   (product_open),
      .product_pending(product_pending),
      .prefetch       (prefetch)
  );

  // commit window
  ptg_book_commit #(
      .NUM_BOOK_BUCKETS(NUM_BOOK_BUCKETS)
  ) u_commit (
      .clk            (clk),
      .rst_n          (rst_n),
      .commit         (commit),
      .check          (check),
      .order_state    (order_state[order_due_pointer]),
      .order_same     (order_same[order_due_pointer]),
      .report_state   (report_head),
      .report_same    (report_head_same),
      .product_open   (product_open),
      .product_pending(product_pending),
      .free_valid     (free_valid),
      .free_slot      (free_slot),
      .free_ring_empty(free_ring_empty),
      .book_out       (book_out),
      .list           (list),
      .result         (result),
      .c1_valid       (c1_valid),
      .c1_key         (c1_key),
      .c1_bucket      (c1_bucket),
      .apply          (apply),
      .candidate      (candidate)
  );

  // host reads of the order store and the book index, one at a time
  logic host_busy;
  logic host_start;

  assign host_start = table_access.request && !host_busy;
  assign index_host_read = host_start && table_access.table_id == TABLE_BOOK_INDEX;
  assign store_host_read = host_start && table_access.table_id != TABLE_BOOK_INDEX;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      host_busy <= 1'b0;
      table_access.ack <= 1'b0;
    end else begin
      if (host_start) begin
        host_busy <= 1'b1;
      end else if (table_access.ack) begin
        host_busy <= 1'b0;
      end
      table_access.ack <= index_host_valid || store_host_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (index_host_valid) begin
      table_access.read_data    <= STAGING_WIDTH'(index_host_word[BOOK_WAY_WIDTH-1:0]);
      table_access.parity_error <= ^index_host_word;
    end else if (store_host_valid) begin
      table_access.read_data    <= STAGING_WIDTH'(store_host_word[ORDER_ENTRY_WIDTH-1:0]);
      table_access.parity_error <= ^store_host_word;
    end
  end

endmodule
