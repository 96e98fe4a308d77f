module ptg_cancel_gen
  import ptg_pkg::*;
#(
    parameter int NUM_ACCOUNTS = DEFAULT_ACCOUNTS,
    parameter int NUM_ORDERS   = DEFAULT_ORDERS
) (
    input logic clk,
    input logic rst_n,

    ptg_walk_kill_if.walker    pass,
    ptg_walk_list_if.walker    list,
    ptg_walk_order_if.walker   store,
    ptg_cancel_order_if.walker cancel
);

  localparam int VISIT_DEPTH = 8;
  localparam int VISIT_COUNT_WIDTH = $clog2(VISIT_DEPTH) + 1;
  localparam int SLOT_ADDRESS_WIDTH = $clog2(NUM_ORDERS);
  localparam int MARK_BITS = NUM_ORDERS < 64 ? NUM_ORDERS : 64;
  localparam int MARK_BIT_WIDTH = $clog2(MARK_BITS);
  localparam int MARK_WORDS = NUM_ORDERS / MARK_BITS;
  localparam int MARK_WORD_WIDTH = MARK_WORDS > 1 ? $clog2(MARK_WORDS) : 1;
  localparam int AGE_WIDTH = 2;

  // The first head read waits until every list change that arrived by the pass start has reached
  // the lists update stage, so that the walk holds every order inserted by then.
  localparam logic [1:0] SETTLE_CYCLES = 2'd2;

  // The prefetched session head follows the occupied sessions of three cycles before and the
  // heads of two cycles before. At a pass start it waits until those cycles hold every list
  // change that arrived by the start (update stage five cycles after arrival), and after a list
  // change of the walk until the new search has passed through.
  localparam int AHEAD_WAIT_WIDTH = 4;
  localparam logic [AHEAD_WAIT_WIDTH-1:0] AHEAD_SETTLE = AHEAD_WAIT_WIDTH'(8);
  localparam logic [AHEAD_WAIT_WIDTH-1:0] AHEAD_REFRESH = AHEAD_WAIT_WIDTH'(3);

  // a list answer holds every unlink up to two cycles after its read
  localparam logic [AGE_WIDTH-1:0] SNAPSHOT_AGE = AGE_WIDTH'(3);

  if (NUM_ORDERS < 2 || NUM_ORDERS > 2 ** SLOT_WIDTH || NUM_ORDERS != 2 ** SLOT_ADDRESS_WIDTH)
  begin : g_bad_orders
    $error("ptg_cancel_gen NUM_ORDERS must be a power of two from 2 to 2^SLOT_WIDTH");
  end

  if (NUM_ACCOUNTS < 2 || NUM_ACCOUNTS > 2 ** ACCOUNT_ID_WIDTH) begin : g_bad_accounts
    $error("ptg_cancel_gen NUM_ACCOUNTS must be 2 to %0d", 2 ** ACCOUNT_ID_WIDTH);
  end

  typedef enum logic [2:0] {
    PASS_IDLE   = 3'd0,
    PASS_WALK   = 3'd1,
    PASS_SCAN   = 3'd3,
    PASS_FINISH = 3'd4
  } pass_state_e;

  typedef enum logic {
    WALK_REQUEST,
    WALK_WAIT
  } walk_state_e;

  pass_state_e                         pass_state;
  kill_scope_e                         scope;
  logic        [ ACCOUNT_ID_WIDTH-1:0] scope_id;
  logic        [    SESSION_WIDTH-1:0] walk_session;
  logic                                take;
  logic                                finish;
  logic                                switch_to_scan;
  logic                                scan_done;
  logic                                walk_done;
  logic        [VISIT_COUNT_WIDTH-1:0] visit_count;
  logic                                visit_space;
  logic                                marks_idle;

  assign visit_space = visit_count < VISIT_COUNT_WIDTH'(unsigned'(VISIT_DEPTH));

  // the list being walked
  logic walk_account;

  assign walk_account = scope == KILL_ACCOUNT;

  // pass sequence
  assign take = pass_state == PASS_IDLE && pass.pass_valid;
  assign pass.pass_take = take;
  assign finish = pass_state == PASS_FINISH && visit_count == '0 && marks_idle;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pass_state <= PASS_IDLE;
      scope      <= KILL_GLOBAL;
      scope_id   <= '0;
    end else begin
      case (pass_state)
        PASS_IDLE: begin
          if (take) begin
            scope      <= pass.pass_scope;
            scope_id   <= pass.pass_id;
            pass_state <= list.untrusted ? PASS_SCAN : PASS_WALK;
          end
        end
        PASS_WALK: begin
          if (switch_to_scan) begin
            pass_state <= PASS_SCAN;
          end else if (walk_done) begin
            pass_state <= PASS_FINISH;
          end
        end
        PASS_SCAN: begin
          if (scan_done) begin
            pass_state <= PASS_FINISH;
          end
        end
        PASS_FINISH: begin
          if (finish) begin
            pass_state <= PASS_IDLE;
          end
        end
        default: pass_state <= PASS_IDLE;
      endcase
    end
  end

  assign pass.pass_active = pass_state != PASS_IDLE;
  assign pass.pass_done   = finish;

  // unlink of this cycle, seen in the list being walked
  link_t removed_next;
  link_t removed_previous;
  logic  removed_in_list;

  assign removed_next = walk_account ? list.remove_links.account_next
      : list.remove_links.session_next;
  assign removed_previous = walk_account ? list.remove_links.account_prev
      : list.remove_links.session_prev;
  assign removed_in_list = walk_account ? list.remove_account == scope_id
      : list.remove_session == walk_session;

  // List walk. The cursor is the next slot to read, kept on the list by every unlink until its
  // read issues. While a read is in flight the answer is corrected by the unlinks it cannot hold:
  // the unlink of the slot being read gives its next link at that commit, a later unlink of that
  // replacement moves it on, and from the snapshot age an unlink whose previous link is the slot
  // read (or that has none, for a head) replaces the successor.
  walk_state_e                 walk_state;
  logic                        request_head;
  link_t                       cursor;
  slot_t                       current;
  logic                        current_removed;
  logic        [AGE_WIDTH-1:0] flight_age;
  link_t                       replacement;
  logic                        replacement_valid;
  link_t                       replacement_next;
  logic                        replacement_valid_next;
  logic                        current_removed_next;
  logic                        issue;
  link_t                       successor;
  logic                        list_ended;
  logic                        lists_left;
  logic        [          1:0] settle;
  logic                        next_list;

  assign list.read = pass_state == PASS_WALK && walk_state == WALK_REQUEST && settle == '0
      && (request_head || (cursor.valid && visit_space));
  assign list.read_head = request_head;
  assign list.read_account = walk_account;
  assign list.read_index = !request_head ? ACCOUNT_ID_WIDTH'(cursor.slot)
      : walk_account ? scope_id : ACCOUNT_ID_WIDTH'(walk_session);
  assign issue = list.read && list.ready;

  always_comb begin
    replacement_next = replacement;
    replacement_valid_next = replacement_valid;
    current_removed_next = current_removed;
    if (list.remove) begin
      if (!request_head && !current_removed && list.remove_slot == current) begin
        current_removed_next = 1'b1;
        replacement_next = removed_next;
        replacement_valid_next = 1'b1;
      end else if (replacement_valid && replacement.valid
          && list.remove_slot == replacement.slot) begin
        replacement_next = removed_next;
      end else if (!current_removed && flight_age >= SNAPSHOT_AGE && (request_head
          ? !removed_previous.valid && removed_in_list
          : removed_previous.valid && removed_previous.slot == current)) begin
        replacement_next = removed_next;
        replacement_valid_next = 1'b1;
      end
    end
  end

  assign successor = replacement_valid_next ? replacement_next : list.answer_link;

  // Next session list, prefetched so that a list end is followed by the read of the next head's
  // link without a head read. The occupied sessions above the last one taken give the candidate,
  // and the lists answer its head from the flops a cycle later.
  logic  [    NUM_SESSIONS-1:0] search_mask;
  logic  [    NUM_SESSIONS-1:0] candidates;
  logic  [   SESSION_WIDTH-1:0] first_candidate;
  logic  [   SESSION_WIDTH-1:0] next_session;
  logic                         next_found;
  logic  [   SESSION_WIDTH-1:0] ahead_session;
  logic                         ahead_found;
  logic  [AHEAD_WAIT_WIDTH-1:0] ahead_wait;
  logic                         ahead_ready;
  link_t                        ahead_link;

  always_comb begin
    first_candidate = '0;
    for (int session = NUM_SESSIONS - 1; session >= 0; session--) begin
      if (candidates[session]) begin
        first_candidate = SESSION_WIDTH'(unsigned'(session));
      end
    end
  end

  always_ff @(posedge clk) begin
    candidates    <= list.session_occupied & search_mask;
    next_session  <= scope == KILL_GLOBAL ? first_candidate : scope_id[SESSION_WIDTH-1:0];
    next_found    <= scope != KILL_GLOBAL || candidates != '0;
    ahead_session <= next_session;
    ahead_found   <= next_found;
  end

  assign list.head_session = next_session;
  assign ahead_ready = ahead_wait == '0;

  // the unlink of this cycle moves the head on
  assign ahead_link = list.remove && list.head_link.valid && list.remove_slot == list.head_link.slot
      ? list.remove_links.session_next : list.head_link;

  assign list_ended = (walk_state == WALK_WAIT && list.answer && !list.answer_error
      && !successor.valid) || (walk_state == WALK_REQUEST && !request_head && !cursor.valid);
  assign next_list = list_ended && lists_left && ahead_ready && ahead_found;
  assign walk_done = list_ended && (!lists_left || (ahead_ready && !ahead_found));
  assign switch_to_scan = (walk_state == WALK_WAIT && list.answer && list.answer_error)
      || list.untrusted;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      search_mask <= '0;
      ahead_wait  <= '0;
      lists_left  <= 1'b0;
    end else if (take) begin
      search_mask <= '1;
      ahead_wait  <= AHEAD_SETTLE;
      lists_left  <= pass.pass_scope != KILL_ACCOUNT;
    end else begin
      if (ahead_wait != '0) begin
        ahead_wait <= ahead_wait - 1'b1;
      end
      if (pass_state == PASS_WALK && next_list) begin
        search_mask <= {NUM_SESSIONS{1'b1}} << (int'(ahead_session) + 1);
        ahead_wait  <= AHEAD_REFRESH;
        lists_left  <= scope == KILL_GLOBAL;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      walk_state        <= WALK_REQUEST;
      request_head      <= 1'b0;
      cursor            <= '0;
      current           <= '0;
      current_removed   <= 1'b0;
      flight_age        <= '0;
      replacement       <= '0;
      replacement_valid <= 1'b0;
      walk_session      <= '0;
      settle            <= '0;
    end else if (take) begin
      settle       <= SETTLE_CYCLES;
      walk_state   <= WALK_REQUEST;
      request_head <= pass.pass_scope == KILL_ACCOUNT;
      cursor       <= '0;
      walk_session <= pass.pass_scope == KILL_SESSION ? pass.pass_id[SESSION_WIDTH-1:0] : '0;
    end else if (pass_state == PASS_WALK) begin
      if (settle != '0) begin
        settle <= settle - 1'b1;
      end
      case (walk_state)
        WALK_REQUEST: begin
          if (issue) begin
            walk_state        <= WALK_WAIT;
            current           <= cursor.slot;
            flight_age        <= AGE_WIDTH'(1);
            current_removed   <= 1'b0;
            replacement       <= '0;
            replacement_valid <= 1'b0;
            // the unlink of this cycle already counts against the read
            if (list.remove && !request_head && list.remove_slot == cursor.slot) begin
              current_removed   <= 1'b1;
              replacement       <= removed_next;
              replacement_valid <= 1'b1;
            end
          end else if (next_list) begin
            walk_session <= ahead_session;
            cursor       <= ahead_link;
            // a head with bad parity is read through the list port, which logs it
            request_head <= list.head_error;
          end else if (list.remove && cursor.valid && list.remove_slot == cursor.slot) begin
            cursor <= removed_next;
          end
        end
        WALK_WAIT: begin
          if (flight_age != '1) begin
            flight_age <= flight_age + 1'b1;
          end
          current_removed   <= current_removed_next;
          replacement       <= replacement_next;
          replacement_valid <= replacement_valid_next;
          if (list.answer) begin
            walk_state   <= WALK_REQUEST;
            request_head <= 1'b0;
            cursor       <= successor;
            if (next_list) begin
              walk_session <= ahead_session;
              cursor       <= ahead_link;
              request_head <= list.head_error;
            end
          end
        end
        default: walk_state <= WALK_REQUEST;
      endcase
    end
  end

  // visit signals
  logic                         visit_push;
  slot_t                        visit_slot;
  logic                         mark;
  slot_t                        mark_slot;
  logic                         mark_space;
  logic                         handed;
  logic                         visit_parity_event;
  slot_t                        visit_parity_slot;
  logic                         marks_parity_event;
  logic  [ MARK_WORD_WIDTH-1:0] marks_parity_word;

  // scan of every slot, skipping slots already handed over by the walk of this pass
  logic                         scan_marked_pass;
  logic  [SLOT_ADDRESS_WIDTH:0] scan_slot;
  logic                         scan_marks_valid;
  logic  [       MARK_BITS-1:0] scan_marks;
  logic                         scan_marks_wait;
  logic                         scan_read;
  logic  [ MARK_WORD_WIDTH-1:0] scan_word;
  logic                         scan_answer;
  logic  [       MARK_BITS-1:0] scan_answer_marks;
  logic                         scan_step;
  logic                         scan_push;
  logic  [  MARK_BIT_WIDTH-1:0] scan_bit;

  assign scan_bit = scan_slot[MARK_BIT_WIDTH-1:0];
  if (MARK_WORDS > 1) begin : g_scan_word
    assign scan_word = scan_slot[MARK_BIT_WIDTH+:MARK_WORD_WIDTH];
  end else begin : g_scan_one_word
    assign scan_word = '0;
  end

  // The scan starts while the walked orders still wait in the visit queue. Such an order is
  // skipped by the probe of the queue, and one handed after the read of its mark word by the
  // overlay of that word.
  logic                      mark_in_scan_word;
  logic [MARK_BIT_WIDTH-1:0] mark_bit;
  logic [     MARK_BITS-1:0] mark_overlay;
  logic [     MARK_BITS-1:0] mark_now;
  logic                      walk_pending;

  assign mark_bit = mark_slot[MARK_BIT_WIDTH-1:0];
  if (MARK_WORDS > 1) begin : g_mark_word
    assign mark_in_scan_word = mark && mark_slot[MARK_BIT_WIDTH+:MARK_WORD_WIDTH] == scan_word;
  end else begin : g_one_mark_word
    assign mark_in_scan_word = mark;
  end
  assign mark_now = mark_in_scan_word ? MARK_BITS'(1) << mark_bit : '0;

  always_ff @(posedge clk) begin
    if (take || scan_read) begin
      mark_overlay <= mark_now;
    end else begin
      mark_overlay <= mark_overlay | mark_now;
    end
  end

  assign scan_read = pass_state == PASS_SCAN && !scan_marks_valid && !scan_marks_wait
      && scan_marked_pass && marks_idle;
  assign scan_step = pass_state == PASS_SCAN && scan_marks_valid && visit_space;
  assign scan_push = scan_step && !scan_marks[scan_bit] && !mark_overlay[scan_bit] && !walk_pending;
  assign scan_done = scan_step && scan_slot[SLOT_ADDRESS_WIDTH-1:0] == '1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      scan_marked_pass <= 1'b0;
      scan_slot        <= '0;
      scan_marks_valid <= 1'b0;
      scan_marks_wait  <= 1'b0;
      scan_marks       <= '0;
    end else if (take) begin
      scan_marked_pass <= 1'b0;
      scan_slot        <= '0;
      scan_marks       <= '0;
      scan_marks_valid <= list.untrusted;
      scan_marks_wait  <= 1'b0;
    end else if (pass_state == PASS_WALK && switch_to_scan) begin
      scan_marked_pass <= 1'b1;
    end else if (pass_state == PASS_SCAN) begin
      if (scan_read) begin
        scan_marks_wait <= 1'b1;
      end
      if (scan_answer) begin
        scan_marks_wait  <= 1'b0;
        scan_marks_valid <= 1'b1;
        scan_marks       <= scan_answer_marks;
      end
      if (scan_step) begin
        scan_slot <= scan_slot + 1'b1;
        if (scan_bit == '1 && scan_marked_pass) begin
          scan_marks_valid <= 1'b0;
        end
      end
    end
  end

  // visits
  assign visit_push = (issue && !request_head) || scan_push;
  assign visit_slot = scan_push ? slot_t'(scan_slot[SLOT_ADDRESS_WIDTH-1:0]) : cursor.slot;

  ptg_cancel_gen_visit #(
      .DEPTH(VISIT_DEPTH)
  ) u_visit (
      .clk          (clk),
      .rst_n        (rst_n),
      .pass_start   (take),
      .pass_pushed  (pass_state == PASS_FINISH),
      .scope        (scope),
      .scope_id     (scope_id),
      .push         (visit_push),
      .push_slot    (visit_slot),
      .push_walk    (!scan_push),
      .count        (visit_count),
      .probe_slot   (slot_t'(scan_slot[SLOT_ADDRESS_WIDTH-1:0])),
      .probe_walked (walk_pending),
      .remove       (list.remove),
      .remove_slot  (list.remove_slot),
      .store        (store),
      .visit_session(pass.visit_session),
      .visit_account(pass.visit_account),
      .visit_killed (pass.visit_killed),
      .mark         (mark),
      .mark_slot    (mark_slot),
      .mark_space   (mark_space),
      .parity_event (visit_parity_event),
      .parity_slot  (visit_parity_slot),
      .parity_ready (list.parity_ready),
      .cancel       (cancel),
      .handed       (handed)
  );

  assign pass.cancel_built = handed;

  ptg_cancel_gen_marks #(
      .NUM_ORDERS(NUM_ORDERS)
  ) u_marks (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (take),
      .mark        (mark),
      .mark_slot   (mark_slot),
      .mark_space  (mark_space),
      .idle        (marks_idle),
      .scan_read   (scan_read),
      .scan_word   (scan_word),
      .scan_answer (scan_answer),
      .scan_marks  (scan_answer_marks),
      .parity_event(marks_parity_event),
      .parity_word (marks_parity_word),
      .parity_ready(list.parity_ready && !visit_parity_event)
  );

  // parity events of the walker's reads, order-store entries first
  assign list.parity_event = visit_parity_event || marks_parity_event;
  assign list.parity_table = visit_parity_event ? TABLE_ORDER_STORE : TABLE_CANCEL_MARKS;
  assign list.parity_index = visit_parity_event ? TABLE_INDEX_WIDTH'(visit_parity_slot)
      : TABLE_INDEX_WIDTH'(marks_parity_word);

endmodule
