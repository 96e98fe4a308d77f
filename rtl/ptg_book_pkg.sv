package ptg_book_pkg;
  import ptg_pkg::*;

  // wide enough for every supported bucket count
  localparam int BUCKET_WIDTH = 16;
  localparam int WAY_INDEX_WIDTH = $clog2(BOOK_WAYS);
  localparam int BOOK_WORD_WIDTH = BOOK_WAY_WIDTH + 1;
  localparam int ORDER_WORD_WIDTH = ORDER_ENTRY_WIDTH + 1;

  typedef logic [BUCKET_WIDTH-1:0] bucket_t;
  typedef logic [WAY_INDEX_WIDTH-1:0] way_index_t;
  typedef logic [BOOK_WORD_WIDTH-1:0] book_word_t;
  typedef logic [ORDER_WORD_WIDTH-1:0] order_word_t;

  typedef struct packed {
    logic [SESSION_WIDTH-1:0] session;
    logic [CLORDID_WIDTH-1:0] clordid;
  } book_key_t;

  // one bucket as seen by a lookup, with the key compare already done
  typedef struct packed {
    logic [BOOK_WAYS-1:0]  written;
    logic [BOOK_WAYS-1:0]  valid;
    logic [BOOK_WAYS-1:0]  match;
    logic [BOOK_WAYS-1:0]  bad;
    slot_t [BOOK_WAYS-1:0] slot;
  } bucket_view_t;

  // price of the order relative to the two prices a report multiplied
  typedef enum logic [1:0] {
    PRICE_OTHER   = 2'd0,
    PRICE_OPEN    = 2'd1,
    PRICE_PENDING = 2'd2
  } price_tag_e;

  // one operation between its key and its commit
  typedef struct packed {
    book_key_t                 key;
    bucket_t [1:0]             bucket;
    logic [2:0]                kind;
    logic [QUANTITY_WIDTH-1:0] quantity;
    logic                      clordid_present;
    logic                      invalid;
    bucket_view_t [1:0]        view;
    logic                      found;
    logic                      found_half;
    way_index_t                found_way;
    slot_t                     slot;
    logic                      entry_written;
    logic                      entry_bad;
    order_entry_t              entry;
    logic                      prefetched;
    logic                      raced;
    price_tag_e                price_tag;
    logic                      pending_tag;
  } book_context_t;

  // writes of one operation, registered at the end of its C1 and applied in C0 + 2
  typedef struct packed {
    book_key_t    key;
    bucket_t      bucket;
    logic         way_write;
    logic         way_valid;
    logic         half;
    way_index_t   way;
    slot_t        slot;
    logic         entry_write;
    order_entry_t entry;
    logic         fresh;
    logic         price_from_pending;
    logic         pending_renewed;
    logic         pop;
    logic         push;
    logic         list_insert;
    logic         list_remove;
  } book_candidate_t;

  // what a candidate has in common with a context, compared a cycle ahead
  typedef struct packed {
    logic       key;
    logic [1:0] bucket;
  } book_match_t;

  function automatic bucket_t book_hash(book_key_t key, logic right, int bits);
    bucket_t bucket;
    logic [ptg_hash_pkg::BOOK_KEY_BITS-1:0] key_bits;
    key_bits = key;
    bucket   = '0;
    for (int row = 0; row < ptg_hash_pkg::BOOK_HASH_BITS; row++) begin
      if (row < bits) begin
        bucket[row] = right ? ^(key_bits & ptg_hash_pkg::BOOK_RIGHT_ROWS[row])
            : ^(key_bits & ptg_hash_pkg::BOOK_LEFT_ROWS[row]);
      end
    end
    return bucket;
  endfunction

  function automatic book_match_t book_compare(book_key_t key, bucket_t [1:0] bucket,
                                               book_key_t other_key, bucket_t [1:0] other_bucket);
    book_match_t result;
    result.key = key == other_key;
    result.bucket[0] = bucket[0] == other_bucket[0];
    result.bucket[1] = bucket[1] == other_bucket[1];
    return result;
  endfunction

  // Applies one candidate to a context. The compares come from the cycle before, so this is
  // multiplexers only.
  function automatic book_context_t book_snoop(book_context_t state, logic apply,
                                               book_candidate_t candidate, book_match_t same);
    book_context_t result;
    result = state;

    // the way written, when it lies in one of our buckets
    if (apply && candidate.way_write && same.bucket[candidate.half]) begin
      result.view[candidate.half].written[candidate.way] = 1'b1;
      result.view[candidate.half].valid[candidate.way] = candidate.way_valid;
      result.view[candidate.half].match[candidate.way] = same.key;
      result.view[candidate.half].bad[candidate.way] = 1'b0;
      result.view[candidate.half].slot[candidate.way] = candidate.slot;
    end

    // insert or delete of our own key
    if (apply && candidate.way_write && same.key) begin
      result.found = candidate.way_valid;
      result.found_half = candidate.half;
      result.found_way = candidate.way;
      result.slot = candidate.slot;
      if (candidate.way_valid && state.prefetched) begin
        result.raced = 1'b1;
      end
    end

    // our own order's entry
    if (apply && candidate.entry_write && same.key) begin
      result.entry_written = 1'b1;
      result.entry_bad = 1'b0;
      result.entry = candidate.entry;
      if (candidate.fresh) begin
        result.price_tag   = PRICE_OTHER;
        result.pending_tag = 1'b0;
      end else if (candidate.price_from_pending) begin
        result.price_tag = state.pending_tag ? PRICE_PENDING : PRICE_OTHER;
      end
      if (candidate.pending_renewed) begin
        result.pending_tag = 1'b0;
      end
    end
    return result;
  endfunction

endpackage
