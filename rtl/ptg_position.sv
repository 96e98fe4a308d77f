module ptg_position
  import ptg_pkg::*;
#(
    parameter int NUM_ACCOUNTS         = DEFAULT_ACCOUNTS,
    parameter int NUM_INSTRUMENTS      = DEFAULT_INSTRUMENTS,
    parameter int NUM_POSITION_BUCKETS = DEFAULT_POSITION_BUCKETS
) (
    input logic clk,
    input logic rst_n,

    ptg_record_if.sink   order_record,
    ptg_check_if.sink    check,
    ptg_prefetch_if.sink prefetch,
    ptg_commit_if.unit   commit,
    ptg_book_if.sink     book,
    ptg_result_if.unit   result,
    ptg_table_if.owner   table_access,
    ptg_ctrl_if.unit     ctrl
);

  localparam int BucketWidth = $clog2(NUM_POSITION_BUCKETS);
  localparam int WayWidth = $clog2(POSITION_WAYS);
  localparam int KeyAccountWidth = ptg_hash_pkg::POSITION_KEY_BITS - INSTRUMENT_ID_WIDTH;
  localparam int TagWidth = 1 + ACCOUNT_ID_WIDTH + INSTRUMENT_ID_WIDTH;
  localparam int ExcessWidth = 68;

  if (NUM_POSITION_BUCKETS < 2 || NUM_POSITION_BUCKETS > 2 ** ptg_hash_pkg::POSITION_HASH_BITS
      || NUM_POSITION_BUCKETS != 2 ** BucketWidth) begin : g_bad_buckets
    $error("NUM_POSITION_BUCKETS must be a power of two from 2 to 2^POSITION_HASH_BITS");
  end

  if (NUM_ACCOUNTS > 2 ** KeyAccountWidth || NUM_INSTRUMENTS > 2 ** INSTRUMENT_ID_WIDTH)
  begin : g_bad_key
    $error(
        "the position key holds %0d account bits and %0d instrument bits",
        KeyAccountWidth,
        INSTRUMENT_ID_WIDTH
    );
  end

  function automatic logic [BucketWidth-1:0] bucket_of(
      logic [ptg_hash_pkg::POSITION_KEY_BITS-1:0] key);
    logic [BucketWidth-1:0] bucket;
    for (int row = 0; row < BucketWidth; row++) begin
      bucket[row] = ^(key & ptg_hash_pkg::POSITION_ROWS[row]);
    end
    return bucket;
  endfunction

  // slot payload: whether the operation uses the bucket, its side, and a new order
  typedef struct packed {
    logic  in_use;
    side_e side;
    logic  new_order;
  } payload_t;

  // order keys in c14
  logic                       order_uses;
  payload_t                   order_payload;
  payload_t                   report_payload;
  logic     [   TagWidth-1:0] order_tag;
  logic     [   TagWidth-1:0] report_tag;
  logic     [BucketWidth-1:0] order_bucket;
  logic     [BucketWidth-1:0] report_bucket;

  assign order_uses = order_record.matched
      && (order_record.kind == 3'(ORDER_NEW) || order_record.kind == 3'(ORDER_REPLACE))
      && order_record.present[FIELD_ACCOUNT] && order_record.account_in_range
      && order_record.present[FIELD_INSTRUMENT] && order_record.instrument_in_range;
  assign order_payload.in_use = order_uses;
  assign order_payload.side = order_record.side;
  assign order_payload.new_order = order_record.kind == 3'(ORDER_NEW);
  assign order_tag = {order_record.instrument, order_record.account, 1'b1};
  assign order_bucket = bucket_of(
      {order_record.account[KeyAccountWidth-1:0], order_record.instrument}
  );
  assign report_bucket = bucket_of({prefetch.account[KeyAccountWidth-1:0], prefetch.instrument});
  assign report_payload.in_use = prefetch.found;
  assign report_payload.side = prefetch.side;
  assign report_payload.new_order = 1'b0;
  assign report_tag = {prefetch.instrument, prefetch.account, 1'b1};

  // bucket store
  logic      [  BucketWidth-1:0]                           c0_address;
  logic      [     TagWidth-1:0]                           c0_tag;
  payload_t                                                c0_payload;
  logic      [POSITION_WAYS-1:0][POSITION_ENTRY_WIDTH-1:0] c0_data;
  logic      [POSITION_WAYS-1:0]                           c0_bad;
  logic      [POSITION_WAYS-1:0]                           c0_match;
  logic      [POSITION_WAYS-1:0][POSITION_ENTRY_WIDTH-1:0] c0_merged_data;
  logic      [POSITION_WAYS-1:0]                           c0_merged_bad;
  logic      [POSITION_WAYS-1:0]                           c0_merged_match;
  logic                                                    c0_merged;
  logic      [  BucketWidth-1:0]                           c1_address;
  logic      [     TagWidth-1:0]                           c1_tag;
  logic                                                    c1_write;
  logic      [     WayWidth-1:0]                           c1_way;
  position_t                                               c1_data;
  logic                                                    c1_bad;
  logic                                                    c1_tag_kept;

  ptg_exposure_store #(
      .TABLE_ID     (TABLE_POSITION),
      .WAYS         (POSITION_WAYS),
      .DEPTH        (NUM_POSITION_BUCKETS),
      .ENTRY_WIDTH  (POSITION_ENTRY_WIDTH),
      .TAG_WIDTH    (TagWidth),
      .PAYLOAD_WIDTH($bits(payload_t))
  ) u_store (
      .clk            (clk),
      .rst_n          (rst_n),
      .commit         (commit),
      .table_access   (table_access),
      .ctrl           (ctrl),
      .order_push     (order_record.key_valid),
      .order_read     (order_uses),
      .order_address  (order_bucket),
      .order_tag      (order_tag),
      .order_payload  (order_payload),
      .report_push    (prefetch.valid),
      .report_read    (prefetch.found),
      .report_address (report_bucket),
      .report_tag     (report_tag),
      .report_payload (report_payload),
      .c0_address     (c0_address),
      .c0_tag         (c0_tag),
      .c0_payload     (c0_payload),
      .c0_data        (c0_data),
      .c0_bad         (c0_bad),
      .c0_match       (c0_match),
      .c0_merged_data (c0_merged_data),
      .c0_merged_bad  (c0_merged_bad),
      .c0_merged_match(c0_merged_match),
      .c0_merged      (c0_merged),
      .c1_address     (c1_address),
      .c1_tag         (c1_tag),
      .c1_write       (c1_write),
      .c1_way         (c1_way),
      .c1_data        (c1_data),
      .c1_bad         (c1_bad),
      .c1_tag_kept    (c1_tag_kept)
  );

  // C0: the pair's way or a free one, and the lowest bad way
  typedef struct packed {
    logic                found;
    logic                any_empty;
    logic                any_bad;
    logic [WayWidth-1:0] entry_way;
    logic [WayWidth-1:0] bad_way;
    position_t           entry;
  } bucket_view_t;

  function automatic bucket_view_t view_of(
      logic [POSITION_WAYS-1:0][POSITION_ENTRY_WIDTH-1:0] data, logic [POSITION_WAYS-1:0] bad,
      logic [POSITION_WAYS-1:0] match, logic [TagWidth-1:1] pair);
    bucket_view_t view;
    position_t way_entry;
    logic [WayWidth-1:0] matched_way;
    logic [WayWidth-1:0] empty_way;
    logic [POSITION_WAYS-1:0] lowest_match;
    view = '0;
    matched_way = '0;
    empty_way = '0;
    lowest_match = '0;
    for (int way = POSITION_WAYS - 1; way >= 0; way--) begin
      if (match[way]) begin
        view.found = 1'b1;
        matched_way = WayWidth'(unsigned'(way));
        lowest_match = '0;
        lowest_match[way] = 1'b1;
      end
      way_entry = position_t'(data[way]);
      if (!way_entry.valid) begin
        view.any_empty = 1'b1;
        empty_way = WayWidth'(unsigned'(way));
      end
      if (bad[way]) begin
        view.any_bad = 1'b1;
        view.bad_way = WayWidth'(unsigned'(way));
      end
    end
    view.entry_way = view.found ? matched_way : empty_way;

    // the matched entry, or a fresh one for the pair
    for (int way = 0; way < POSITION_WAYS; way++) begin
      way_entry = position_t'(data[way]);
      if (lowest_match[way]) begin
        view.entry = view.entry | way_entry;
      end
    end
    if (!view.found) begin
      view.entry.valid = 1'b1;
      view.entry.account = pair[ACCOUNT_ID_WIDTH:1];
      view.entry.instrument = pair[TagWidth-1:ACCOUNT_ID_WIDTH+1];
    end

    return view;
  endfunction

  // The held bucket and the bucket with the pending candidate are both summarized, and the late
  // apply only picks one. The summary holds no arithmetic, which waits for C1.
  bucket_view_t c0_view   [2];
  bucket_view_t c0_picked;
  logic         c0_in_use;

  assign c0_view[0] = view_of(c0_data, c0_bad, c0_match, c0_tag[TagWidth-1:1]);
  assign c0_picked = c0_merged ? c0_view[1] : c0_view[0];
  assign c0_view[1] = view_of(c0_merged_data, c0_merged_bad, c0_merged_match, c0_tag[TagWidth-1:1]);

  assign c0_in_use = commit.source == SOURCE_ORDER
      ? c0_payload.in_use && !check.fail[int'(REASON_FRAMING)] : c0_payload.in_use;

  logic                     c1_valid;
  source_e                  c1_source;
  logic                     c1_in_use;
  side_e                    c1_side;
  logic                     c1_new_order;
  logic                     c1_found;
  logic                     c1_any_empty;
  logic                     c1_any_bad;
  logic      [WayWidth-1:0] c1_bad_way;
  logic      [WayWidth-1:0] c1_entry_way;
  position_t                c1_entry;
  logic                     c1_host;
  position_t                c1_host_data;
  logic                     c1_host_bad;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      c1_valid <= 1'b0;
    end else begin
      c1_valid <= commit.c0;
    end
  end

  always_ff @(posedge clk) begin
    if (commit.c0) begin
      c1_source <= commit.source;
      c1_in_use <= commit.source != SOURCE_HOST && c0_in_use;
      c1_side <= c0_payload.side;
      c1_new_order <= c0_payload.new_order;
      c1_found <= c0_picked.found;
      c1_any_empty <= c0_picked.any_empty;
      c1_any_bad <= c0_picked.any_bad;
      c1_bad_way <= c0_picked.bad_way;
      c1_entry_way <= c0_picked.entry_way;
      c1_entry <= c0_picked.entry;
      c1_host <= commit.source == SOURCE_HOST && commit.host_table == TABLE_POSITION;
      c1_host_data <= table_access.write_data[POSITION_ENTRY_WIDTH-1:0];
      c1_host_bad <= table_access.inject;
      if (commit.source == SOURCE_HOST) begin
        c1_address <= table_access.index[WayWidth+:BucketWidth];
        c1_tag <= table_access.write_data[TagWidth-1:0];
      end else begin
        c1_address <= c0_address;
        c1_tag <= c0_tag;
      end
    end
  end

  // C1: checks
  logic                   order_in_use;
  logic                   report_in_use;
  logic                   sell_side;
  logic [ExcessWidth-1:0] excess;
  logic                   short_sell;
  logic                   full;

  assign order_in_use = c1_source == SOURCE_ORDER && c1_in_use;
  assign report_in_use = c1_source == SOURCE_REPORT && c1_in_use;
  assign sell_side = c1_side != SIDE_BUY;

  // new - old - (net - open sell) - 1 is not negative exactly when the increase passes the net
  // position less the open sells. It is formed with a 4:2 carry-save step and one adder.
  assign excess = ExcessWidth'(book.reserve_quantity_new) - ExcessWidth'(book.reserve_quantity_old)
      - {{(ExcessWidth - 64) {c1_entry.net_position[63]}}, c1_entry.net_position}
      + ExcessWidth'(c1_entry.open_sell_quantity) - 1'b1;
  assign short_sell = c1_side == SIDE_SELL
      && book.reserve_quantity_new > book.reserve_quantity_old && !excess[ExcessWidth-1];
  assign full = c1_new_order && !c1_found && !c1_any_empty;

  // C1: candidate entry
  logic      [                   63:0] filled;
  logic      [                   63:0] new_net;
  logic      [OPEN_QUANTITY_WIDTH-1:0] new_open_sell;
  logic      [   LIVE_COUNT_WIDTH-1:0] new_live;
  logic                                net_ends_zero;
  logic                                freed;
  position_t                           updated_entry;
  logic                                pair_written;

  assign filled = 64'(book.filled);

  always_comb begin
    new_net = unsigned'(c1_entry.net_position);
    new_live = c1_entry.live_count;
    net_ends_zero = 1'b0;
    if (c1_source == SOURCE_REPORT) begin
      if (sell_side) begin
        new_net = unsigned'(c1_entry.net_position) - filled;
        net_ends_zero = unsigned'(c1_entry.net_position) == filled;
      end else begin
        new_net = unsigned'(c1_entry.net_position) + filled;
        // net + filled is zero exactly when net ^ filled equals (net | filled) << 1
        net_ends_zero = (unsigned'(c1_entry.net_position) ^ filled)
            == (unsigned'(c1_entry.net_position) | filled) << 1;
      end
      if (book.ends) begin
        new_live = c1_entry.live_count - 1'b1;
      end
    end else if (book.inserts) begin
      new_live = c1_entry.live_count + 1'b1;
    end
  end

  assign new_open_sell = sell_side
      ? c1_entry.open_sell_quantity - OPEN_QUANTITY_WIDTH'(book.reserve_quantity_old)
          + OPEN_QUANTITY_WIDTH'(book.reserve_quantity_new)
      : c1_entry.open_sell_quantity;

  // Only a report that ends an order frees the entry, so that neither a partial fill nor an insert
  // that wraps the live count to zero loses the pair.
  assign freed = c1_source == SOURCE_REPORT && book.ends
      && c1_entry.live_count == LIVE_COUNT_WIDTH'(1'b1) && net_ends_zero;

  always_comb begin
    updated_entry = c1_entry;
    updated_entry.net_position = signed'(new_net);
    updated_entry.open_sell_quantity = new_open_sell;
    updated_entry.live_count = new_live;
    if (freed) begin
      updated_entry = '0;
    end
  end

  // a replace of a pair not in the table leaves the table as it is
  assign pair_written = c1_found || (order_in_use && c1_new_order && c1_any_empty);

  assign c1_write = c1_host || (c1_in_use && book.effective && !c1_any_bad && pair_written);
  assign c1_way = c1_host ? table_access.index[WayWidth-1:0] : c1_entry_way;
  assign c1_data = c1_host ? c1_host_data : updated_entry;
  assign c1_bad = c1_host && c1_host_bad;
  assign c1_tag_kept = c1_host || !freed;

  // result in C0 + 2
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      result.valid <= 1'b0;
    end else begin
      result.valid <= c1_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (c1_valid) begin
      result.source <= c1_source;
      result.fail <= '0;
      result.fail[int'(REASON_PARITY)] <= order_in_use && c1_any_bad;
      result.fail[int'(REASON_POSITION_FULL)] <= order_in_use && full;
      result.fail[int'(REASON_SHORT_SELL)] <= order_in_use && short_sell;
      result.parity_error <= (order_in_use || report_in_use) && c1_any_bad;
      result.parity_table <= TABLE_POSITION;
      result.parity_index <= TABLE_INDEX_WIDTH'({c1_address, c1_bad_way});
      result.kind <= '0;
      result.invalid <= 1'b0;
      result.unknown <= 1'b0;
      result.account <= '0;
    end
  end

endmodule
