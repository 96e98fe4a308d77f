module ptg_book_lookup
  import ptg_pkg::*;
  import ptg_book_pkg::*;
(
    input  logic                                                clk,
    input  logic                                                rst_n,
    input  logic                                                allocate,
    input  book_key_t                                           allocate_key,
    input  bucket_t         [               1:0]                allocate_bucket,
    input  logic            [               2:0]                allocate_kind,
    input  logic            [QUANTITY_WIDTH-1:0]                allocate_quantity,
    input  logic                                                allocate_clordid_present,
    input  logic                                                mark_invalid,
    input  logic                                                invalid,
    input  logic                                                release_context,
    input  logic                                                c1_valid,
    input  book_key_t                                           c1_key,
    input  bucket_t         [               1:0]                c1_bucket,
    input  logic                                                apply,
    input  book_candidate_t                                     candidate,
    input  logic                                                index_valid,
    input  book_word_t      [               1:0][BOOK_WAYS-1:0] index_word,
    output logic                                                entry_read,
    output slot_t                                               entry_slot,
    input  logic                                                entry_valid,
    input  order_word_t                                         entry_word,
    output logic                                                done,
    output book_context_t                                       state_q,
    output book_match_t                                         same,
    output book_context_t                                       context_next,
    output book_match_t                                         same_next
);

  typedef enum logic [2:0] {
    LOOKUP_IDLE  = 3'd0,
    LOOKUP_INDEX = 3'd1,
    LOOKUP_ASK   = 3'd2,
    LOOKUP_ENTRY = 3'd3,
    LOOKUP_READY = 3'd4
  } lookup_state_e;

  lookup_state_e state;
  book_context_t context_q;

  // bucket capture, with ways already written since the key arrived kept as they are
  book_context_t indexed;

  always_comb begin
    indexed = context_q;
    for (int half = 0; half < 2; half++) begin
      for (int way = 0; way < BOOK_WAYS; way++) begin
        book_way_t entry;
        entry = index_word[half][way][BOOK_WAY_WIDTH-1:0];
        if (!context_q.view[half].written[way]) begin
          indexed.view[half].valid[way] = entry.valid;
          indexed.view[half].match[way] = entry.session == context_q.key.session
              && entry.clordid == context_q.key.clordid;
          indexed.view[half].bad[way] = ^index_word[half][way];
          indexed.view[half].slot[way] = entry.slot;
        end
      end
    end

    // the key is in at most one way
    indexed.found = 1'b0;
    indexed.found_half = 1'b0;
    indexed.found_way = '0;
    indexed.slot = '0;
    for (int half = 1; half >= 0; half--) begin
      for (int way = BOOK_WAYS - 1; way >= 0; way--) begin
        if (indexed.view[half].valid[way] && indexed.view[half].match[way]) begin
          indexed.found = 1'b1;
          indexed.found_half = half[0];
          indexed.found_way = way_index_t'(way);
          indexed.slot = indexed.view[half].slot[way];
        end
      end
    end
  end

  // entry capture, unless a write to our key has already replaced it
  book_context_t entered;

  always_comb begin
    entered = context_q;
    if (!context_q.entry_written) begin
      entered.entry = entry_word[ORDER_ENTRY_WIDTH-1:0];
      entered.entry_bad = ^entry_word;
    end
  end

  // next state of the context
  logic          index_capture;
  logic          entry_capture;
  book_context_t captured;
  book_context_t snooped;

  assign index_capture = state == LOOKUP_INDEX && index_valid;
  assign entry_capture = state == LOOKUP_ENTRY && entry_valid;

  always_comb begin
    captured = context_q;
    if (index_capture) begin
      captured = indexed;
    end else if (entry_capture) begin
      captured = entered;
    end
    snooped = book_snoop(captured, apply, candidate, same);

    // The prices handed to the multipliers are those of the snooped entry, so the tags start
    // here and only later candidates move them.
    if (entry_capture) begin
      snooped.prefetched  = 1'b1;
      snooped.price_tag   = PRICE_OPEN;
      snooped.pending_tag = 1'b1;
    end
  end

  assign context_next = snooped;
  assign state_q = context_q;

  // candidate compares for the next cycle
  always_comb begin
    if (allocate) begin
      same_next = book_compare(c1_key, c1_bucket, allocate_key, allocate_bucket);
    end else begin
      same_next = book_compare(c1_key, c1_bucket, context_q.key, context_q.bucket);
    end
    if (!c1_valid) begin
      same_next = '0;
    end
  end

  always_ff @(posedge clk) begin
    same <= same_next;
  end

  // control
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= LOOKUP_IDLE;
    end else if (allocate) begin
      state <= LOOKUP_INDEX;
    end else if (release_context) begin
      state <= LOOKUP_IDLE;
    end else begin
      case (state)
        LOOKUP_INDEX: if (index_valid) state <= LOOKUP_ASK;
        LOOKUP_ASK: state <= LOOKUP_ENTRY;
        LOOKUP_ENTRY: if (entry_valid) state <= LOOKUP_READY;
        LOOKUP_IDLE, LOOKUP_READY: ;
        default: state <= LOOKUP_IDLE;
      endcase
    end
  end

  // context registers
  always_ff @(posedge clk) begin
    if (allocate) begin
      context_q                 <= '0;
      context_q.key             <= allocate_key;
      context_q.bucket          <= allocate_bucket;
      context_q.kind            <= allocate_kind;
      context_q.quantity        <= allocate_quantity;
      context_q.clordid_present <= allocate_clordid_present;
    end else begin
      context_q <= snooped;
      if (mark_invalid) begin
        context_q.invalid <= invalid;
      end
    end
  end

  assign entry_read = state == LOOKUP_ASK;
  assign entry_slot = context_q.slot;
  assign done = entry_capture;

endmodule
