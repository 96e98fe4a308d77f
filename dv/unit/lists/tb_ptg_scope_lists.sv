module tb_ptg_scope_lists;
  import ptg_pkg::*;

  parameter int NUM_ACCOUNTS = DEFAULT_ACCOUNTS;
  parameter int NUM_ORDERS = DEFAULT_ORDERS;

  localparam int SessionHeadBase = NUM_ORDERS;
  localparam int AccountHeadBase = NUM_ORDERS + NUM_SESSIONS;
  localparam int TableEntries = AccountHeadBase + NUM_ACCOUNTS;
  localparam int ResetCycles = 5;
  localparam int InitLimit = 2 * 65_536 + 64;
  localparam int HostLimit = 50;
  localparam int EventLimit = 16;
  localparam int QuietCycles = 40;
  localparam int FailPrintLimit = 20;
  localparam int OrderSpacing = 6;
  localparam int ReportDelayLimit = 8;

  typedef enum int {
    TrafficSequencer,
    TrafficRandom,
    TrafficBurst
  } traffic_e;

  typedef enum int {
    WordSessionNext,
    WordSessionPrevious,
    WordAccountNext,
    WordAccountPrevious
  } word_e;

  typedef struct {
    logic [STAGING_WIDTH-1:0] data;
    bit                       error;
    bit                       care;
  } entry_t;

  typedef struct {
    int cycle;
    int index;
  } expected_event_t;

  // dut
  logic clk;
  logic rst_n;

  ptg_list_if list ();
  ptg_table_if table_access ();
  ptg_parity_if parity ();
  ptg_ctrl_if ctrl ();
  ptg_walk_list_if walk ();

  // no list walk here, only walker parity events and head requests
  assign walk.read = 1'b0;
  assign walk.read_head = 1'b0;
  assign walk.read_account = 1'b0;
  assign walk.read_index = '0;

  ptg_scope_lists #(
      .NUM_ACCOUNTS(NUM_ACCOUNTS),
      .NUM_ORDERS  (NUM_ORDERS)
  ) dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .list        (list),
      .table_access(table_access),
      .parity      (parity),
      .ctrl        (ctrl),
      .walk        (walk)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // settings
  int seed;
  int operation_limit;
  int session_count;
  int account_count;
  int live_target;
  int injection_rounds;
  int host_percent;

  // reference lists, newest first
  int session_list[NUM_SESSIONS][$];
  int account_list[NUM_ACCOUNTS][$];

  // reference links, written by the same rules as the lists
  link_t model_session_next[NUM_ORDERS];
  link_t model_session_previous[NUM_ORDERS];
  link_t model_account_next[NUM_ORDERS];
  link_t model_account_previous[NUM_ORDERS];
  link_t model_session_head[NUM_SESSIONS];
  link_t model_account_head[NUM_ACCOUNTS];

  // words whose stored parity the bench inverted and that no operation has rewritten since
  bit bad_session_next[NUM_ORDERS];
  bit bad_session_previous[NUM_ORDERS];
  bit bad_account_next[NUM_ORDERS];
  bit bad_account_previous[NUM_ORDERS];
  bit bad_session_head[NUM_SESSIONS];
  bit bad_account_head[NUM_ACCOUNTS];

  bit live[NUM_ORDERS];
  bit used[NUM_ORDERS];
  int slot_session[NUM_ORDERS];
  int slot_account[NUM_ORDERS];
  int live_pool[$];
  int free_pool[$];
  int live_position[NUM_ORDERS];
  int free_position[NUM_ORDERS];

  // run state
  int cycle;
  int failures;
  int operations;
  int inserts;
  int removes;
  int last_operation_cycle;
  int last_inserted;
  int last_touched;
  int last_session;
  int last_account;
  bit last_was_insert;
  int insert_then_remove;
  int same_account_inserts;
  int same_session_inserts;
  int neighbour_removes;
  int spacing_two;
  int last_neighbours[$];
  expected_event_t expected_events[$];
  int events_seen;
  int injected;

  // traffic state
  traffic_e traffic;
  bit traffic_on;
  int order_phase;
  int next_report_ready;
  int report_ready[$];
  int last_commit;
  int operation_percent;
  int credit;
  int credit_limit;
  int burst_left;
  int burst_idle;

  // directed operation
  bit forced_valid;
  bit forced_insert;
  int forced_slot;
  int forced_session;
  int forced_account;

  // host state
  bit host_busy;
  bit host_release;
  int host_index;
  int host_start;
  int host_idle;
  bit host_random;
  int host_directed[$];
  entry_t host_candidates[$];
  entry_t host_result;
  int host_reads;
  int host_longest;
  int history_most;

  task automatic fail(input string text);
    failures++;
    if (failures <= FailPrintLimit) begin
      $display("ERROR cycle %0d: %s", cycle, text);
    end
  endtask

  function automatic link_t make_link(int slot);
    return '{valid: 1'b1, slot: slot_t'(slot)};
  endfunction

  function automatic string link_text(link_t link);
    return link.valid ? $sformatf("%0d", link.slot) : "none";
  endfunction

  // pools of live and free slots, with swap removal
  function automatic void live_pool_remove(int slot);
    int moved;
    moved = live_pool[live_pool.size()-1];
    live_pool[live_position[slot]] = moved;
    live_position[moved] = live_position[slot];
    void'(live_pool.pop_back());
  endfunction

  function automatic void free_pool_remove(int slot);
    int moved;
    moved = free_pool[free_pool.size()-1];
    free_pool[free_position[slot]] = moved;
    free_position[moved] = free_position[slot];
    void'(free_pool.pop_back());
  endfunction

  function automatic void expect_event(int index);
    expected_events.push_back('{cycle: cycle, index: index});
  endfunction

  // reference operations, as the specification states them
  function automatic void model_insert(int slot, int session, int account);
    link_t old_session;
    link_t old_account;

    if (bad_session_head[session]) begin
      expect_event(SessionHeadBase + session);
    end else if (bad_account_head[account]) begin
      expect_event(AccountHeadBase + account);
    end

    old_session = model_session_head[session];
    old_account = model_account_head[account];
    model_session_next[slot] = old_session;
    model_session_previous[slot] = '0;
    model_account_next[slot] = old_account;
    model_account_previous[slot] = '0;
    bad_session_next[slot] = 1'b0;
    bad_session_previous[slot] = 1'b0;
    bad_account_next[slot] = 1'b0;
    bad_account_previous[slot] = 1'b0;
    if (old_session.valid) begin
      model_session_previous[int'(old_session.slot)] = make_link(slot);
      bad_session_previous[int'(old_session.slot)]   = 1'b0;
    end
    if (old_account.valid) begin
      model_account_previous[int'(old_account.slot)] = make_link(slot);
      bad_account_previous[int'(old_account.slot)]   = 1'b0;
    end
    model_session_head[session] = make_link(slot);
    model_account_head[account] = make_link(slot);
    bad_session_head[session]   = 1'b0;
    bad_account_head[account]   = 1'b0;

    session_list[session].push_front(slot);
    account_list[account].push_front(slot);
    live[slot] = 1'b1;
    used[slot] = 1'b1;
    slot_session[slot] = session;
    slot_account[slot] = account;
    free_pool_remove(slot);
    live_position[slot] = live_pool.size();
    live_pool.push_back(slot);
  endfunction

  function automatic void model_remove(int slot);
    int session;
    int account;
    link_t next;
    link_t previous;
    int found[$];

    session = slot_session[slot];
    account = slot_account[slot];
    if (bad_session_next[slot] || bad_session_previous[slot] || bad_account_next[slot]
        || bad_account_previous[slot]) begin
      expect_event(slot);
    end

    next = model_session_next[slot];
    previous = model_session_previous[slot];
    if (previous.valid) begin
      model_session_next[int'(previous.slot)] = next;
      bad_session_next[int'(previous.slot)]   = 1'b0;
    end else begin
      model_session_head[session] = next;
      bad_session_head[session]   = 1'b0;
    end
    if (next.valid) begin
      model_session_previous[int'(next.slot)] = previous;
      bad_session_previous[int'(next.slot)]   = 1'b0;
    end

    next = model_account_next[slot];
    previous = model_account_previous[slot];
    if (previous.valid) begin
      model_account_next[int'(previous.slot)] = next;
      bad_account_next[int'(previous.slot)]   = 1'b0;
    end else begin
      model_account_head[account] = next;
      bad_account_head[account]   = 1'b0;
    end
    if (next.valid) begin
      model_account_previous[int'(next.slot)] = previous;
      bad_account_previous[int'(next.slot)]   = 1'b0;
    end

    found = session_list[session].find_first_index(item) with (item == slot);
    if (found.size() == 1) session_list[session].delete(found[0]);
    found = account_list[account].find_first_index(item) with (item == slot);
    if (found.size() == 1) account_list[account].delete(found[0]);
    live[slot] = 1'b0;
    live_pool_remove(slot);
    free_position[slot] = free_pool.size();
    free_pool.push_back(slot);
  endfunction

  function automatic entry_t expected_entry(int index);
    entry_t entry;
    scope_links_t links;
    entry.data  = '0;
    entry.error = 1'b0;
    entry.care  = 1'b1;
    if (index < NUM_ORDERS) begin
      links = '{
          account_prev: model_account_previous[index],
          account_next: model_account_next[index],
          session_prev: model_session_previous[index],
          session_next: model_session_next[index]
      };
      entry.data = STAGING_WIDTH'(links);
      entry.error = bad_session_next[index] || bad_session_previous[index]
          || bad_account_next[index] || bad_account_previous[index];
      // the links of a slot in no list carry no meaning, except that they start at zero
      entry.care = live[index] || !used[index];
    end else if (index < AccountHeadBase) begin
      entry.data  = STAGING_WIDTH'(model_session_head[index-SessionHeadBase]);
      entry.error = bad_session_head[index-SessionHeadBase];
    end else if (index < TableEntries) begin
      entry.data  = STAGING_WIDTH'(model_account_head[index-AccountHeadBase]);
      entry.error = bad_account_head[index-AccountHeadBase];
    end
    return entry;
  endfunction

  // operation choice
  function automatic int pick_session();
    if ($urandom_range(99) < 5) return $urandom_range(NUM_SESSIONS - 1);
    return $urandom_range(session_count - 1);
  endfunction

  function automatic int pick_account();
    int pick;
    pick = $urandom_range(99);
    if (pick < 3) return NUM_ACCOUNTS - 1;
    if (pick < 8) return $urandom_range(NUM_ACCOUNTS - 1);
    return $urandom_range(account_count - 1);
  endfunction

  function automatic void live_neighbours(int slot, ref int found[$]);
    link_t choices[4];
    found.delete();
    choices[0] = model_session_next[slot];
    choices[1] = model_session_previous[slot];
    choices[2] = model_account_next[slot];
    choices[3] = model_account_previous[slot];
    foreach (choices[k]) begin
      if (choices[k].valid && live[int'(choices[k].slot)]) found.push_back(int'(choices[k].slot));
    end
  endfunction

  task automatic do_operation(input bit insert, input int slot, input int session,
                              input int account);
    int neighbours[$];
    if (cycle - last_operation_cycle == 2) begin
      spacing_two++;
      if (!insert && last_was_insert && slot == last_inserted) insert_then_remove++;
      if (insert && last_was_insert && account == last_account) same_account_inserts++;
      if (insert && last_was_insert && session == last_session) same_session_inserts++;
      if (!insert && !last_was_insert) begin
        foreach (last_neighbours[k]) begin
          if (last_neighbours[k] == slot) neighbour_removes++;
        end
      end
    end

    list.insert = insert;
    list.remove = !insert;
    list.slot = slot_t'(slot);
    list.session = SESSION_WIDTH'(insert ? session : slot_session[slot]);
    list.account = ACCOUNT_ID_WIDTH'(insert ? account : slot_account[slot]);

    if (insert) begin
      model_insert(slot, session, account);
      inserts++;
      last_inserted = slot;
      last_neighbours.delete();
    end else begin
      session = slot_session[slot];
      account = slot_account[slot];
      live_neighbours(slot, neighbours);
      last_neighbours = neighbours;
      model_remove(slot);
      removes++;
    end
    operations++;
    last_operation_cycle = cycle;
    last_was_insert = insert;
    last_touched = slot;
    last_session = session;
    last_account = account;

    if (host_busy) begin
      host_candidates.push_back(expected_entry(host_index));
    end
  endtask

  task automatic random_operation();
    int pick;
    int neighbours[$];
    int insert_percent;

    insert_percent = live_pool.size() < live_target ? 70 : 30;
    if (free_pool.size() > 0 && (live_pool.size() == 0 || $urandom_range(
            99
        ) < insert_percent)) begin
      if ($urandom_range(99) < 30 && last_was_insert) begin
        // same session or account as the insert before
        do_operation(1'b1, free_pool[$urandom_range(free_pool.size()-1)], $urandom_range(1
                     ) == 1 ? last_session : pick_session(), $urandom_range(1
                     ) == 1 ? last_account : pick_account());
      end else begin
        do_operation(1'b1, free_pool[$urandom_range(free_pool.size()-1)], pick_session(),
                     pick_account());
      end
      return;
    end

    // removal of the slot just inserted, of a neighbour of the last slot, or of any live slot
    pick = $urandom_range(99);
    if (pick < 25 && last_was_insert && live[last_inserted]) begin
      do_operation(1'b0, last_inserted, 0, 0);
      return;
    end
    if (pick < 50 && last_touched >= 0) begin
      live_neighbours(last_touched, neighbours);
      if (neighbours.size() > 0) begin
        do_operation(1'b0, neighbours[$urandom_range(neighbours.size()-1)], 0, 0);
        return;
      end
    end
    do_operation(1'b0, live_pool[$urandom_range(live_pool.size()-1)], 0, 0);
  endtask

  // traffic: whether an operation may be sent in this cycle
  function automatic bit order_commit_cycle(int at);
    return ((at - order_phase) % OrderSpacing) == 0;
  endfunction

  task automatic traffic_cycle();
    bit commit;
    int phase_offset;

    list.insert = 1'b0;
    list.remove = 1'b0;
    if (forced_valid) begin
      do_operation(forced_insert, forced_slot, forced_session, forced_account);
      forced_valid = 1'b0;
      return;
    end
    if (!traffic_on || operations >= operation_limit) return;

    commit = 1'b0;
    case (traffic)
      TrafficSequencer: begin
        // commit slots of orders every six cycles and of reports as the sequencer serves them
        if (cycle >= next_report_ready) begin
          report_ready.push_back(cycle);
          next_report_ready = cycle + OrderSpacing +
              ($urandom_range(3) == 0 ? $urandom_range(3) : 0);
        end
        phase_offset = (cycle - order_phase) % OrderSpacing;
        if (order_commit_cycle(cycle)) begin
          commit = 1'b1;
          last_commit = cycle;
        end else if (report_ready.size() > 0 && cycle - last_commit >= 2 && phase_offset >= 2
                     && phase_offset <= OrderSpacing - 2) begin
          if (cycle - report_ready[0] > ReportDelayLimit) begin
            fail($sformatf("bench sequencer delayed a report by %0d", cycle - report_ready[0]));
          end
          void'(report_ready.pop_front());
          commit = 1'b1;
          last_commit = cycle;
        end
        if (commit && $urandom_range(99) < operation_percent) random_operation();
      end
      TrafficRandom: begin
        // at most one operation every 2 cycles and on average one every 3
        if (credit < credit_limit) credit++;
        if (cycle - last_operation_cycle >= 2 && credit >= 3 && $urandom_range(
                99
            ) < operation_percent) begin
          credit -= 3;
          random_operation();
        end
      end
      default: begin
        // bursts every 2 cycles, then a gap that brings the average back to one every 3
        if (credit < credit_limit) credit++;
        if (burst_idle > 0) begin
          burst_idle--;
        end else if (cycle - last_operation_cycle >= 2 && credit >= 3) begin
          credit -= 3;
          random_operation();
          if (--burst_left == 0) begin
            burst_left = $urandom_range(8, 2);
            burst_idle = $urandom_range(30, 6);
          end
        end
      end
    endcase
  endtask

  // host reads
  function automatic int random_host_index();
    int pick;
    pick = $urandom_range(99);
    if (pick < 50 && live_pool.size() > 0) return live_pool[$urandom_range(live_pool.size()-1)];
    if (pick < 60) return $urandom_range(NUM_ORDERS - 1);
    if (pick < 75) return SessionHeadBase + pick_session();
    if (pick < 90) return AccountHeadBase + pick_account();
    return $urandom_range(TableEntries - 1);
  endfunction

  task automatic host_observe();
    entry_t seen;
    bit matched;
    if (!host_busy) return;
    if (!table_access.ack) begin
      if (cycle - host_start > HostLimit && !host_release) begin
        fail($sformatf("host read of %0d not answered in %0d cycles", host_index, HostLimit));
        host_release = 1'b1;
      end
      return;
    end

    seen.data = table_access.read_data;
    seen.error = table_access.parity_error;
    matched = 1'b0;
    foreach (host_candidates[k]) begin
      if (seen.error == host_candidates[k].error
          && (!host_candidates[k].care || seen.data == host_candidates[k].data)) begin
        matched = 1'b1;
      end
    end
    if (!matched) begin
      fail($sformatf(
           "host read of %0d returned %h error %0d, expected %h error %0d (%0d candidates)",
           host_index,
           seen.data[67:0],
           seen.error,
           host_candidates[0].data[67:0],
           host_candidates[0].error,
           host_candidates.size()
           ));
    end
    host_result = seen;
    host_reads++;
    if (cycle - host_start > host_longest) host_longest = cycle - host_start;
    host_release = 1'b1;
  endtask

  task automatic host_drive();
    if (host_release) begin
      // the request drops in the cycle after the ack, as the table access does it
      table_access.request = 1'b0;
      host_busy = 1'b0;
      host_release = 1'b0;
      host_idle = $urandom_range(12, 1);
      return;
    end
    if (host_busy) return;
    if (host_idle > 0) begin
      host_idle--;
      return;
    end
    if (host_directed.size() > 0) begin
      host_index = host_directed.pop_front();
    end else if (host_random && $urandom_range(99) < host_percent) begin
      host_index = random_host_index();
    end else begin
      return;
    end
    host_busy  = 1'b1;
    host_start = cycle;
    host_candidates.delete();
    host_candidates.push_back(expected_entry(host_index));
    table_access.request = 1'b1;
    table_access.write   = 1'b0;
    table_access.index   = TABLE_INDEX_WIDTH'(host_index);
  endtask

  // Walker parity events, offered now and then and held until taken. They keep their own order
  // and wait behind list events.
  int walker_events_sent;
  int walker_events_seen;
  int walker_expected_table[$];
  int walker_expected_index[$];
  int walker_expected_cycle[$];

  bit walker_taken;

  task automatic walker_event_take();
    if (walk.parity_event && walk.parity_ready) begin
      walker_expected_table.push_back(int'(walk.parity_table));
      walker_expected_index.push_back(int'(walk.parity_index));
      walker_expected_cycle.push_back(cycle);
      walker_events_sent++;
      walker_taken = 1'b1;
    end
  endtask

  task automatic walker_event_drive();
    if (walker_taken) begin
      walk.parity_event = 1'b0;
      walker_taken = 1'b0;
    end
    if (!walk.parity_event && $urandom_range(999) < 3) begin
      walk.parity_event = 1'b1;
      walk.parity_table = $urandom_range(1) == 0 ? TABLE_ORDER_STORE : TABLE_CANCEL_MARKS;
      walk.parity_index = TABLE_INDEX_WIDTH'($urandom_range(NUM_ORDERS - 1));
    end
    walk.head_session = SESSION_WIDTH'($urandom_range(NUM_SESSIONS - 1));
  endtask

  task automatic walker_event_observe();
    walker_events_seen++;
    if (walker_expected_table.size() == 0) begin
      fail($sformatf("walker event of table %0d not sent", parity.table_id));
      return;
    end
    if (int'(parity.table_id) != walker_expected_table[0]
        || int'(parity.index) != walker_expected_index[0]) begin
      fail($sformatf(
           "walker event %0d/%0d, expected %0d/%0d",
           parity.table_id,
           parity.index,
           walker_expected_table[0],
           walker_expected_index[0]
           ));
    end
    void'(walker_expected_table.pop_front());
    void'(walker_expected_index.pop_front());
    void'(walker_expected_cycle.pop_front());
  endtask

  // parity events
  task automatic event_observe();
    expected_event_t expected;
    if (dut.untrusted && events_seen == 0 && !parity.event_valid) begin
      fail("lists untrusted without a parity event");
    end
    if (walker_expected_cycle.size() != 0 && cycle - walker_expected_cycle[0] > EventLimit) begin
      fail("walker event not logged in time");
      void'(walker_expected_table.pop_front());
      void'(walker_expected_index.pop_front());
      void'(walker_expected_cycle.pop_front());
    end
    if (!parity.event_valid) return;
    if (parity.table_id != TABLE_SCOPE_LIST) begin
      walker_event_observe();
      return;
    end
    events_seen++;
    if (expected_events.size() == 0) begin
      fail($sformatf("unexpected parity event, index %0d", parity.index));
      return;
    end
    expected = expected_events.pop_front();
    if (int'(parity.index) != expected.index) begin
      fail($sformatf("parity event index %0d, expected %0d", parity.index, expected.index));
    end
  endtask

  task automatic event_deadline();
    if (expected_events.size() > 0 && cycle - expected_events[0].cycle > EventLimit) begin
      fail($sformatf("parity event of index %0d missing", expected_events[0].index));
      void'(expected_events.pop_front());
    end
  endtask

  // ring distance of the history pointers, which are 5 bits wide for 16 entries
  function automatic int distance(logic [4:0] tail, logic [4:0] retire);
    logic [4:0] difference;
    difference = tail - retire;
    return int'(difference);
  endfunction

  // peak history occupancy of the five tables, read through the hierarchy for the report
  function automatic void history_peak();
    int occupancy[5];
    occupancy[0] = distance(dut.u_session_next.tail, dut.u_session_next.retire_pointer);
    occupancy[1] = distance(dut.u_session_previous.tail, dut.u_session_previous.retire_pointer);
    occupancy[2] = distance(dut.u_account_next.tail, dut.u_account_next.retire_pointer);
    occupancy[3] = distance(dut.u_account_previous.tail, dut.u_account_previous.retire_pointer);
    occupancy[4] = distance(dut.u_account_head.tail, dut.u_account_head.retire_pointer);
    foreach (occupancy[k]) begin
      if (occupancy[k] > history_most) history_most = occupancy[k];
    end
  endfunction

  // Every cycle samples at the rising edge and drives after the falling edge. The sequence below
  // only sets requests and waits for edges, because Verilator would otherwise inline the whole
  // per-cycle code at every wait and the build would take minutes.
  bit running;

  always @(posedge clk) begin
    if (running) begin
      walker_event_take();
      event_observe();
      host_observe();
      history_peak();
      cycle++;
      event_deadline();
    end
  end

  always @(negedge clk) begin
    if (running) begin
      host_drive();
      traffic_cycle();
      walker_event_drive();
    end
  end

  task automatic idle(int cycles);
    repeat (cycles) @(posedge clk);
  endtask

  task automatic host_read(input int index, output entry_t result);
    host_directed.push_back(index);
    host_idle = 0;
    do @(posedge clk); while (host_busy || host_directed.size() > 0);
    result = host_result;
  endtask

  // parity faults, written straight into the stored words
  // The scope lists are read only for the host, so the table access cannot inject parity here.
  // The bench inverts the parity bit of a word in the behavioural RAM or the session head flops
  // through their hierarchical paths, which exist in the build without fakeram7 macros. Every
  // flip waits for the falling edge, because a flip at the rising edge races the checkers that
  // sample the stored words there.
  task automatic invert_link_parity(word_e word, int slot);
    @(negedge clk);
    case (word)
      WordSessionNext: begin
        dut.u_session_next.u_ram.g_flop.mem[slot][LINK_WIDTH] ^= 1'b1;
        bad_session_next[slot] = 1'b1;
      end
      WordSessionPrevious: begin
        dut.u_session_previous.u_ram.g_flop.mem[slot][LINK_WIDTH] ^= 1'b1;
        bad_session_previous[slot] = 1'b1;
      end
      WordAccountNext: begin
        dut.u_account_next.u_ram.g_flop.mem[slot][LINK_WIDTH] ^= 1'b1;
        bad_account_next[slot] = 1'b1;
      end
      default: begin
        dut.u_account_previous.u_ram.g_flop.mem[slot][LINK_WIDTH] ^= 1'b1;
        bad_account_previous[slot] = 1'b1;
      end
    endcase
    injected++;
  endtask

  task automatic invert_account_head_parity(int account);
    @(negedge clk);
    dut.u_account_head.u_ram.g_flop.mem[account][LINK_WIDTH] ^= 1'b1;
    bad_account_head[account] = 1'b1;
    injected++;
  endtask

  task automatic invert_session_head_parity(int session);
    @(negedge clk);
    dut.session_head_word[session][LINK_WIDTH] ^= 1'b1;
    bad_session_head[session] = 1'b1;
    injected++;
  endtask

  // wait until no operation or host read is in flight
  task automatic quiesce();
    bit saved;
    saved = traffic_on;
    traffic_on = 1'b0;
    host_random = 1'b0;
    do @(posedge clk); while (host_busy);
    idle(QuietCycles);
    traffic_on = saved;
  endtask

  task automatic single_operation(input bit insert, input int slot, input int session,
                                  input int account);
    forced_valid = 1'b1;
    forced_insert = insert;
    forced_slot = slot;
    forced_session = session;
    forced_account = account;
    do @(posedge clk); while (forced_valid);
    idle(QuietCycles);
  endtask

  task automatic parity_round();
    entry_t result;
    int slot;
    int session;
    int account;
    int free_slot;

    quiesce();

    // a link word of a live slot, read by the host and then by its removal
    if (live_pool.size() > 0) begin
      slot = live_pool[$urandom_range(live_pool.size()-1)];
      invert_link_parity(word_e'($urandom_range(3)), slot);
      host_read(slot, result);
      if (!result.error) fail($sformatf("host read of slot %0d missed its parity error", slot));
      single_operation(1'b0, slot, 0, 0);
    end

    // an account head, read by an insert
    if (free_pool.size() > 1) begin
      account = pick_account();
      session = pick_session();
      invert_account_head_parity(account);
      host_read(AccountHeadBase + account, result);
      if (!result.error)
        fail($sformatf("host read of account head %0d missed its parity error", account));
      free_slot = free_pool[$urandom_range(free_pool.size()-1)];
      single_operation(1'b1, free_slot, session, account);

      // a session head and an account head together, the session head being the lower index
      account = pick_account();
      session = pick_session();
      invert_account_head_parity(account);
      invert_session_head_parity(session);
      host_read(SessionHeadBase + session, result);
      if (!result.error)
        fail($sformatf("host read of session head %0d missed its parity error", session));
      free_slot = free_pool[$urandom_range(free_pool.size()-1)];
      single_operation(1'b1, free_slot, session, account);
    end
  endtask

  // Only this bench reaches the range check of the lists, because the table access answers SLVERR
  // to an index past the table and never passes it on. One index repeats the low bits of a linked
  // slot to catch an answer with that slot's links.
  task automatic reads_past_table();
    entry_t result;
    entry_t linked;
    int power;
    int indexes[$];

    quiesce();
    power = 1;
    while (power < TableEntries) power *= 2;
    indexes = '{TableEntries, TableEntries + 1, power, power + 64, (1 << TABLE_INDEX_WIDTH) - 1};
    foreach (live_pool[k]) begin
      linked = expected_entry(live_pool[k]);
      if (linked.data != '0) begin
        indexes.push_back(power + live_pool[k]);
        break;
      end
    end
    if (indexes.size() < 6) fail("no linked slot to alias past the table");

    foreach (indexes[k]) begin
      host_read(indexes[k], result);
      if (result.data != '0 || result.error) begin
        fail($sformatf("host read of %0d past the table returned %h error %0d", indexes[k],
                       result.data[67:0], result.error));
      end
    end
    $display("lists: %0d host reads past the table of %0d entries", indexes.size(), TableEntries);
  endtask

  // final walk of every list through the host port
  task automatic walk_list(input string name, input bit by_session, input int owner,
                           input int expected[$]);
    entry_t result;
    link_t cursor;
    link_t previous;
    scope_links_t links;
    int head_index;

    head_index = by_session ? SessionHeadBase + owner : AccountHeadBase + owner;
    host_read(head_index, result);
    cursor   = result.data[LINK_WIDTH-1:0];
    previous = '0;
    foreach (expected[k]) begin
      if (!cursor.valid || int'(cursor.slot) != expected[k]) begin
        fail($sformatf(
             "%s %0d position %0d holds %s, expected %0d",
             name,
             owner,
             k,
             link_text(
                 cursor
             ),
             expected[k]
             ));
        return;
      end
      host_read(int'(cursor.slot), result);
      links = result.data[$bits(scope_links_t)-1:0];
      if (by_session) begin
        if (links.session_prev != previous) begin
          fail($sformatf(
               "%s %0d slot %0d previous %s, expected %s",
               name,
               owner,
               cursor.slot,
               link_text(
                   links.session_prev
               ),
               link_text(
                   previous
               )
               ));
        end
        previous = cursor;
        cursor   = links.session_next;
      end else begin
        if (links.account_prev != previous) begin
          fail($sformatf(
               "%s %0d slot %0d previous %s, expected %s",
               name,
               owner,
               cursor.slot,
               link_text(
                   links.account_prev
               ),
               link_text(
                   previous
               )
               ));
        end
        previous = cursor;
        cursor   = links.account_next;
      end
    end
    if (cursor.valid) begin
      fail($sformatf(
           "%s %0d runs on to slot %0d after %0d slots", name, owner, cursor.slot, expected.size()
           ));
    end
  endtask

  task automatic final_walk();
    entry_t result;
    int walked;
    int unused_checked;
    int sample;

    quiesce();
    walked = 0;
    for (int session = 0; session < NUM_SESSIONS; session++) begin
      walk_list("session", 1'b1, session, session_list[session]);
      walked += session_list[session].size();
    end
    for (int account = 0; account < NUM_ACCOUNTS; account++) begin
      walk_list("account", 1'b0, account, account_list[account]);
      walked += account_list[account].size();
    end
    if (walked != 2 * live_pool.size()) begin
      fail($sformatf("walked %0d list entries for %0d live slots", walked, live_pool.size()));
    end

    // slots never used still read as zero
    unused_checked = 0;
    for (int probe = 0; probe < 512 && unused_checked < 256; probe++) begin
      sample = NUM_ORDERS <= 256 ? probe : $urandom_range(NUM_ORDERS - 1);
      if (sample < NUM_ORDERS && !used[sample]) begin
        host_read(sample, result);
        if (result.data != '0 || result.error) begin
          fail($sformatf("unused slot %0d reads %h", sample, result.data[67:0]));
        end
        unused_checked++;
      end
    end
    $display("lists: walked %0d entries of %0d live slots, %0d unused slots read", walked,
             live_pool.size(), unused_checked);
  endtask

  function automatic void clear_model();
    for (int slot = 0; slot < NUM_ORDERS; slot++) begin
      model_session_next[slot] = '0;
      model_session_previous[slot] = '0;
      model_account_next[slot] = '0;
      model_account_previous[slot] = '0;
      bad_session_next[slot] = 1'b0;
      bad_session_previous[slot] = 1'b0;
      bad_account_next[slot] = 1'b0;
      bad_account_previous[slot] = 1'b0;
      live[slot] = 1'b0;
      used[slot] = 1'b0;
      free_position[slot] = slot;
      free_pool.push_back(slot);
    end
    for (int session = 0; session < NUM_SESSIONS; session++) begin
      model_session_head[session] = '0;
      bad_session_head[session]   = 1'b0;
    end
    for (int account = 0; account < NUM_ACCOUNTS; account++) begin
      model_account_head[account] = '0;
      bad_account_head[account]   = 1'b0;
    end
  endfunction

  task automatic run_phase(input traffic_e kind, input int count);
    int stop;
    traffic = kind;
    order_phase = $urandom_range(OrderSpacing - 1);
    next_report_ready = cycle + $urandom_range(OrderSpacing - 1);
    report_ready.delete();
    last_commit = cycle - 2;
    operation_percent = kind == TrafficSequencer ? $urandom_range(100, 70) :
        $urandom_range(100, 40);
    credit = 0;
    credit_limit = kind == TrafficBurst ? 24 : 12;
    burst_left = $urandom_range(8, 2);
    burst_idle = 0;
    host_random = 1'b1;
    traffic_on = 1'b1;
    stop = operations + count;
    while (operations < stop && operations < operation_limit) begin
      @(posedge clk);
    end
    traffic_on = 1'b0;
  endtask

  initial begin
    int init_cycles;
    int phase_operations;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("operations=%d", operation_limit)) operation_limit = 20_000;
    if (!$value$plusargs("sessions=%d", session_count)) session_count = 4;
    if (!$value$plusargs("accounts=%d", account_count)) account_count = 3;
    if (!$value$plusargs("live=%d", live_target)) live_target = NUM_ORDERS / 2;
    if (!$value$plusargs("injections=%d", injection_rounds)) injection_rounds = 4;
    if (!$value$plusargs("host_percent=%d", host_percent)) host_percent = 40;
    if (session_count < 1) session_count = 1;
    if (session_count > NUM_SESSIONS) session_count = NUM_SESSIONS;
    if (account_count < 1) account_count = 1;
    if (account_count > NUM_ACCOUNTS) account_count = NUM_ACCOUNTS;
    void'($urandom(seed));
    $display("lists: %0d orders, %0d accounts, seed %0d, %0d operations", NUM_ORDERS, NUM_ACCOUNTS,
             seed, operation_limit);

    clear_model();
    cycle = 0;
    failures = 0;
    last_operation_cycle = -10;
    last_inserted = -1;
    last_touched = -1;
    traffic_on = 1'b0;
    running = 1'b0;
    host_busy = 1'b0;
    host_release = 1'b0;
    forced_valid = 1'b0;
    host_random = 1'b0;
    host_idle = 0;
    host_longest = 0;
    history_most = 0;

    list.insert = 1'b0;
    list.remove = 1'b0;
    list.slot = '0;
    list.session = '0;
    list.account = '0;
    table_access.request = 1'b0;
    table_access.write = 1'b0;
    table_access.inject = 1'b0;
    table_access.bank = 1'b0;
    table_access.table_id = TABLE_SCOPE_LIST;
    table_access.index = '0;
    table_access.write_data = '0;
    ctrl.init_start = 1'b0;
    walk.head_session = '0;
    walk.parity_event = 1'b0;
    walk.parity_table = TABLE_ORDER_STORE;
    walk.parity_index = '0;
    walker_taken = 1'b0;

    // reset and init sweep
    rst_n = 1'b0;
    repeat (ResetCycles) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    ctrl.init_start = 1'b1;
    @(negedge clk);
    ctrl.init_start = 1'b0;
    init_cycles = 0;
    while (!ctrl.init_done && init_cycles < InitLimit) begin
      @(negedge clk);
      init_cycles++;
    end
    if (!ctrl.init_done) fail("init sweep did not finish");
    $display("lists: init sweep took %0d cycles", init_cycles);
    @(posedge clk);
    running = 1'b1;

    // traffic phases, with parity rounds between them
    phase_operations = operation_limit / (3 * (injection_rounds + 1)) + 1;
    for (int round = 0; round <= injection_rounds && failures <= FailPrintLimit; round++) begin
      run_phase(TrafficSequencer, phase_operations);
      run_phase(TrafficBurst, phase_operations);
      run_phase(TrafficRandom, phase_operations);
      if (round < injection_rounds) parity_round();
    end

    reads_past_table();
    final_walk();
    idle(QuietCycles);
    if (expected_events.size() != 0)
      fail($sformatf("%0d parity events missing", expected_events.size()));
    if (dut.untrusted != (events_seen > 0)) begin
      fail($sformatf("lists untrusted %0d after %0d parity events", dut.untrusted, events_seen));
    end

    // the run has to contain the hazards it was written for
    if (insert_then_remove == 0) fail("no removal 2 cycles after the insert of its slot");
    if (same_account_inserts == 0) fail("no two inserts into one account 2 cycles apart");
    if (same_session_inserts == 0) fail("no two inserts into one session 2 cycles apart");
    if (neighbour_removes == 0) fail("no removal of a neighbour 2 cycles after a removal");
    if (host_reads == 0) fail("no host read");
    if (events_seen < 3 * injection_rounds) fail($sformatf("only %0d parity events", events_seen));
    if (walker_events_seen != walker_events_sent || walker_events_sent < 10) begin
      fail($sformatf("%0d walker events sent, %0d logged", walker_events_sent, walker_events_seen));
    end

    $display("lists: %0d cycles, %0d operations (%0d inserts, %0d removes), %0d 2 cycles apart",
             cycle, operations, inserts, removes, spacing_two);
    $display(
        "lists: hazards %0d insert then remove, %0d same account, %0d same session, %0d neighbours",
        insert_then_remove, same_account_inserts, same_session_inserts, neighbour_removes);
    $display("lists: %0d host reads, longest %0d cycles, %0d words inverted, %0d parity events",
             host_reads, host_longest, injected, events_seen);
    $display("lists: at most %0d writes held in one table history", history_most);
    $display("lists: %0d walker events logged", walker_events_seen);
    if (failures != 0) begin
      $display("%0d errors", failures);
      $display("TEST FAILED");
      $fatal(1);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
