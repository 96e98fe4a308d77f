module tb_ptg_cancel_gen;
  import ptg_pkg::*;

  parameter int NUM_ACCOUNTS = 128;
  parameter int NUM_ORDERS = 4096;

  localparam int ResetCycles = 5;
  localparam int InitLimit = 2 * NUM_ORDERS + 200;
  localparam int StoreLatency = 4;
  localparam int FailPrintLimit = 20;
  localparam int VisitIntervalLimit = CANCEL_INTERVAL;
  localparam int SparseSessions = 4;
  localparam int SparseOrders = 48;
  localparam int SparseSpacing = 20;
  localparam int PassDelay = KILL_PASS_DELAY;
  localparam int DrainLimit = 400_000;
  localparam int None = -1;
  localparam int Never = 32'h7fff_ffff;

  typedef enum int {
    SlotFree,
    SlotLive,
    SlotEnded
  } slot_state_e;

  typedef struct {
    int cycle;
    int scope;
    int id;
    bit set;
    bit pass;
    int request;
  } kill_write_t;

  // dut
  logic clk;
  logic rst_n;

  ptg_list_if list ();
  ptg_table_if table_access ();
  ptg_parity_if parity ();
  ptg_ctrl_if ctrl ();
  ptg_walk_list_if walk_list ();
  ptg_walk_kill_if walk_kill ();
  ptg_walk_order_if walk_order ();
  ptg_cancel_order_if cancel ();
  ptg_kill_if kill_pipeline ();
  ptg_kill_host_if kill_host ();
  ptg_frame_if order_frame ();
  ptg_drain_if drain ();
  ptg_pass_status_if pass_status ();

  ptg_scope_lists #(
      .NUM_ACCOUNTS(NUM_ACCOUNTS),
      .NUM_ORDERS  (NUM_ORDERS)
  ) u_lists (
      .clk         (clk),
      .rst_n       (rst_n),
      .list        (list),
      .table_access(table_access),
      .parity      (parity),
      .ctrl        (ctrl),
      .walk        (walk_list)
  );

  ptg_kill #(
      .NUM_ACCOUNTS(NUM_ACCOUNTS)
  ) u_kill (
      .clk        (clk),
      .rst_n      (rst_n),
      .pipeline   (kill_pipeline),
      .host       (kill_host),
      .order_frame(order_frame),
      .drain      (drain),
      .walk       (walk_kill),
      .pass_status(pass_status)
  );

  ptg_cancel_gen #(
      .NUM_ACCOUNTS(NUM_ACCOUNTS),
      .NUM_ORDERS  (NUM_ORDERS)
  ) u_walker (
      .clk   (clk),
      .rst_n (rst_n),
      .pass  (walk_kill),
      .list  (walk_list),
      .store (walk_order),
      .cancel(cancel)
  );

  // ports this bench leaves idle
  assign table_access.request = 1'b0;
  assign table_access.write = 1'b0;
  assign table_access.inject = 1'b0;
  assign table_access.bank = 1'b0;
  assign table_access.table_id = TABLE_SCOPE_LIST;
  assign table_access.index = '0;
  assign table_access.write_data = '0;
  assign kill_pipeline.account = '0;
  assign kill_host.status_account = '0;
  assign kill_host.raise = 1'b0;
  assign kill_host.raise_global = 1'b0;
  assign kill_host.raise_account = '0;
  assign order_frame.start_session = '0;
  assign order_frame.start_time = '0;
  assign order_frame.start_bank = 1'b0;
  assign order_frame.done = 1'b0;
  assign order_frame.byte_count = '0;
  assign order_frame.fault = 1'b0;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // settings
  int seed;
  int live_target;
  int session_count;
  int account_count;
  int random_rounds;

  // traffic modes, changed by the phases
  bit full_load;
  int operation_percent;
  int target_percent;
  int store_ready_percent;
  int builder_ready_percent;
  bit traffic_on;
  bit egress_stalls;

  int cycle;
  int failures;

  task automatic fail(input string text);
    failures++;
    if (failures <= FailPrintLimit) begin
      $display("ERROR cycle %0d: %s", cycle, text);
    end
  endtask

  // reference order store and lists
  slot_state_e slot_state[NUM_ORDERS];
  int slot_order[NUM_ORDERS];
  order_entry_t model_entry[NUM_ORDERS];
  int session_next[NUM_ORDERS];
  int session_previous[NUM_ORDERS];
  int account_next[NUM_ORDERS];
  int account_previous[NUM_ORDERS];
  int session_head[NUM_SESSIONS];
  int account_head[NUM_ACCOUNTS];
  int free_slots[$];
  int live_slots[$];
  int live_position[NUM_ORDERS];
  int ended_slots[$];
  int ended_due[$];

  // every order ever inserted, by client order ID
  int order_slot[int];
  int order_session[int];
  int order_account[int];
  int order_insert[int];
  int order_end[int];
  int next_clordid;
  int last_operation;
  int aimed_deletes;
  int cursor_deletes;

  function automatic bit in_scope(int clordid, int scope, int id);
    case (scope)
      int'(KILL_SESSION): return order_session[clordid] == id;
      int'(KILL_ACCOUNT): return order_account[clordid] == id;
      default: return 1'b1;
    endcase
  endfunction

  // sessions that hold every order while the sparse book is kept
  int sparse_sessions[$];
  bit sparse_member[NUM_SESSIONS];

  function automatic int pick_session();
    if (sparse_sessions.size() != 0)
      return sparse_sessions[$urandom_range(sparse_sessions.size()-1)];
    if ($urandom_range(99) < 3) return $urandom_range(NUM_SESSIONS - 1);
    return $urandom_range(session_count - 1);
  endfunction

  function automatic int pick_account();
    if ($urandom_range(99) < 5) return $urandom_range(NUM_ACCOUNTS - 1);
    return $urandom_range(account_count - 1);
  endfunction

  function automatic void live_add(int slot);
    live_position[slot] = live_slots.size();
    live_slots.push_back(slot);
  endfunction

  function automatic void live_drop(int slot);
    int position;
    int last;
    position = live_position[slot];
    last = live_slots[live_slots.size()-1];
    live_slots[position] = last;
    live_position[last] = position;
    void'(live_slots.pop_back());
  endfunction

  task automatic do_insert();
    do_insert_to(pick_session(), pick_account());
  endtask

  task automatic do_insert_to(int session, int account);
    int slot;
    order_entry_t entry;
    if (free_slots.size() == 0) return;
    // recently freed slots are reused at once half of the time
    if ($urandom_range(1) == 0) slot = free_slots.pop_back();
    else slot = free_slots.pop_front();
    next_clordid++;

    entry = '0;
    entry.live = 1'b1;
    entry.session = SESSION_WIDTH'(session);
    entry.account = ACCOUNT_ID_WIDTH'(account);
    entry.clordid = CLORDID_WIDTH'(next_clordid);
    entry.instrument = INSTRUMENT_ID_WIDTH'($urandom);
    entry.side = side_e'($urandom_range(2));
    entry.open_quantity = QUANTITY_WIDTH'($urandom_range(1, 100_000));
    entry.price = PRICE_WIDTH'($urandom);
    entry.open_notional = NOTIONAL_WIDTH'($urandom);
    model_entry[slot] = entry;
    if (bad_entry.exists(slot)) bad_entry.delete(slot);

    slot_state[slot] = SlotLive;
    slot_order[slot] = next_clordid;
    live_add(slot);
    order_slot[next_clordid] = slot;
    order_session[next_clordid] = session;
    order_account[next_clordid] = account;
    order_insert[next_clordid] = cycle;
    order_end[next_clordid] = Never;

    session_next[slot] = session_head[session];
    session_previous[slot] = None;
    if (session_head[session] != None) session_previous[session_head[session]] = slot;
    session_head[session] = slot;
    account_next[slot] = account_head[account];
    account_previous[slot] = None;
    if (account_head[account] != None) account_previous[account_head[account]] = slot;
    account_head[account] = slot;

    list.insert = 1'b1;
    list.remove = 1'b0;
    list.slot = slot_t'(slot);
    list.session = SESSION_WIDTH'(session);
    list.account = ACCOUNT_ID_WIDTH'(account);
  endtask

  task automatic do_remove(int slot);
    int clordid;
    int session;
    int account;
    clordid = slot_order[slot];
    session = order_session[clordid];
    account = order_account[clordid];
    order_end[clordid] = cycle;
    live_drop(slot);

    if (session_previous[slot] != None) session_next[session_previous[slot]] = session_next[slot];
    else session_head[session] = session_next[slot];
    if (session_next[slot] != None) session_previous[session_next[slot]] = session_previous[slot];
    if (account_previous[slot] != None) account_next[account_previous[slot]] = account_next[slot];
    else account_head[account] = account_next[slot];
    if (account_next[slot] != None) account_previous[account_next[slot]] = account_previous[slot];

    // an order ending with a replace pending keeps its slot for a while
    model_entry[slot].live = 1'b0;
    if (bad_entry.exists(slot)) bad_entry.delete(slot);
    if ($urandom_range(3) == 0) begin
      model_entry[slot].ended = 1'b1;
      slot_state[slot] = SlotEnded;
      ended_slots.push_back(slot);
      ended_due.push_back(cycle + $urandom_range(10, 300));
    end else begin
      slot_state[slot] = SlotFree;
      free_slots.push_back(slot);
    end

    list.insert = 1'b0;
    list.remove = 1'b1;
    list.slot = slot_t'(slot);
    list.session = SESSION_WIDTH'(session);
    list.account = ACCOUNT_ID_WIDTH'(account);
  endtask

  task automatic do_delete_ended();
    int slot;
    slot = ended_slots.pop_front();
    void'(ended_due.pop_front());
    model_entry[slot].ended = 1'b0;
    slot_state[slot] = SlotFree;
    free_slots.push_back(slot);
  endtask

  // walker state used to aim deletes at its cursor and at the next order
  function automatic int walked_next(int slot);
    if (slot == None || slot_state[slot] != SlotLive) return None;
    if (u_walker.walk_account) return account_next[slot];
    return session_next[slot];
  endfunction

  function automatic int aimed_slot();
    int candidates[$];
    int current;
    int cursor;
    int start;
    if (int'(u_walker.pass_state) != 1) return None;
    cursor = u_walker.cursor.valid ? int'(u_walker.cursor.slot) : None;
    current = int'(u_walker.walk_state) == 1 && !u_walker.request_head
        ? int'(u_walker.current) : None;
    if (cursor != None) candidates.push_back(cursor);
    if (current != None) candidates.push_back(current);
    if (walk_list.head_link.valid) candidates.push_back(int'(walk_list.head_link.slot));
    candidates.push_back(walked_next(cursor));
    candidates.push_back(walked_next(current));
    candidates.push_back(walked_next(walked_next(current)));
    start = $urandom_range(candidates.size() - 1);
    for (int step = 0; step < candidates.size(); step++) begin
      int candidate;
      candidate = candidates[(start+step)%candidates.size()];
      if (candidate != None && slot_state[candidate] == SlotLive) return candidate;
    end
    return None;
  endfunction

  function automatic int outside_slot();
    foreach (live_slots[index]) begin
      if (!sparse_member[order_session[slot_order[live_slots[index]]]]) return live_slots[index];
    end
    return None;
  endfunction

  // scripted book for the list shapes: queued inserts, or every live order removed
  bit scripted;
  bit remove_all;
  int insert_session[$];
  int insert_account[$];

  task automatic drive_script();
    if (insert_session.size() != 0 && free_slots.size() != 0) begin
      do_insert_to(insert_session.pop_front(), insert_account.pop_front());
    end else if (remove_all && live_slots.size() != 0) begin
      do_remove(live_slots[$urandom_range(live_slots.size()-1)]);
    end else if (ended_slots.size() != 0 && ended_due[0] <= cycle) begin
      do_delete_ended();
    end
  endtask

  // one commit per cycle at most, two cycles apart
  task automatic drive_operation();
    bit want;
    int slot;
    list.insert = 1'b0;
    list.remove = 1'b0;
    if (scripted) begin
      if (cycle - last_operation >= 3) begin
        last_operation = cycle;
        drive_script();
      end
      return;
    end
    if (!traffic_on || cycle - last_operation < 2) return;
    if (full_load) want = cycle - last_operation >= 3;
    else want = $urandom_range(99) < operation_percent;
    if (!want) return;
    last_operation = cycle;

    if (ended_slots.size() != 0 && ended_due[0] <= cycle && $urandom_range(1) == 0) begin
      do_delete_ended();
      return;
    end
    slot = None;
    if ($urandom_range(99) < target_percent) begin
      slot = aimed_slot();
      if (slot != None) aimed_deletes++;
      if (slot != None && u_walker.cursor.valid && slot == int'(u_walker.cursor.slot)) begin
        cursor_deletes++;
      end
    end
    if (slot == None && sparse_sessions.size() != 0) slot = outside_slot();
    if (slot == None && live_slots.size() != 0
        && (live_slots.size() >= live_target || $urandom_range(
            99
        ) < 30)) begin
      slot = live_slots[$urandom_range(live_slots.size()-1)];
    end
    if (slot != None) do_remove(slot);
    else do_insert();
  endtask

  // order store answers, as left by every commit before the answer cycle
  int visit_cycle[$];
  int visit_order[$];
  int visit_session[$];
  int visit_account[$];
  bit visit_killed[int];
  bit visit_counted[int];
  bit read_bad[int];
  int store_answer_cycle[$];
  int store_answer_slot[$];
  int window_ready[6];

  // order-store entries answered with bad parity, and those read so
  bit bad_entry[int];
  int bad_reads[int];

  task automatic drive_store();
    bit ready;
    walk_order.answer = 1'b0;
    walk_order.entry_error = 1'b0;
    if (store_answer_cycle.size() != 0 && store_answer_cycle[0] == cycle) begin
      walk_order.answer = 1'b1;
      walk_order.entry = model_entry[store_answer_slot[0]];
      walk_order.entry_error = bad_entry.exists(store_answer_slot[0]);
      if (walk_order.entry_error) begin
        if (!bad_reads.exists(store_answer_slot[0])) bad_reads[store_answer_slot[0]] = 0;
        bad_reads[store_answer_slot[0]]++;
      end
      read_bad[int'(walk_order.entry.clordid)] = walk_order.entry_error;
      if (walk_order.entry_error && pass_running) pass_bad_read[int'(walk_order.entry.clordid)] = 1;
      visit_cycle.push_back(cycle);
      visit_order.push_back(int'(walk_order.entry.clordid));
      visit_session.push_back(int'(walk_order.entry.session));
      visit_account.push_back(int'(walk_order.entry.account));
      void'(store_answer_cycle.pop_front());
      void'(store_answer_slot.pop_front());
    end

    // Under full load the order store has two free cycles in six.
    if (full_load) begin
      if (cycle % 6 == 0) begin
        window_ready = '{0, 0, 0, 0, 0, 0};
        window_ready[$urandom_range(5)] = 1;
        window_ready[$urandom_range(5)] = 1;
      end
      ready = window_ready[cycle%6] != 0;
    end else begin
      ready = $urandom_range(99) < store_ready_percent;
    end
    walk_order.ready = ready;
    if (walk_order.read && ready) begin
      store_answer_cycle.push_back(cycle + StoreLatency);
      store_answer_slot.push_back(int'(walk_order.slot));
    end
  endtask

  // order-side messages for the start rule
  int message_start[$];
  int message_done [$];
  int done_pointer;
  int last_start;
  int stall_until;
  int quiet_until;

  task automatic drive_messages();
    int done_cycle;
    order_frame.start  = 1'b0;
    drain.message_done = 1'b0;
    if (done_pointer < message_done.size() && message_done[done_pointer] == cycle) begin
      drain.message_done = 1'b1;
      done_pointer++;
    end
    if (egress_stalls && $urandom_range(9999) < 3) begin
      stall_until = cycle + $urandom_range(50, 400);
    end
    // quiet spells leave the start delay as the only rule
    if ($urandom_range(9999) < 5) quiet_until = cycle + $urandom_range(200, 3000);
    if (cycle >= quiet_until && cycle - last_start >= 6 && $urandom_range(99) < 40) begin
      last_start = cycle;
      order_frame.start = 1'b1;
      done_cycle = cycle + $urandom_range(32, 45);
      if (done_cycle < stall_until) done_cycle = stall_until;
      if (message_done.size() != 0 && done_cycle <= message_done[message_done.size()-1]) begin
        done_cycle = message_done[message_done.size()-1] + 1;
      end
      message_start.push_back(cycle);
      message_done.push_back(done_cycle);
    end
  endtask

  // earliest start of a pass for a kill written in cycle w
  function automatic int earliest_start(int written);
    int earliest;
    earliest = written + PassDelay;
    for (int index = message_start.size() - 1; index >= 0; index--) begin
      if (message_start[index] <= written + KILL_VISIBLE_DELAY) begin
        if (message_done[index] + 1 > earliest) earliest = message_done[index] + 1;
        break;
      end
    end
    return earliest;
  endfunction

  // kill writes and the register view of the kills
  kill_write_t kill_queue[$];
  kill_write_t kill_applied[$];
  kill_write_t waiting_pass[$];
  int clears_in_pass;
  bit kill_global;
  bit kill_session[NUM_SESSIONS];
  bit kill_account[NUM_ACCOUNTS];
  int last_kill_write;

  int latest_request[int];
  int extra_passes;

  function automatic int scope_key(int scope, int id);
    if (scope == int'(KILL_SESSION)) return 1 + id;
    if (scope == int'(KILL_ACCOUNT)) return 1 + NUM_SESSIONS + id;
    return 0;
  endfunction

  task automatic write_kill(int scope, int id, bit set, bit pass);
    kill_write_t write;
    write = '{cycle: cycle, scope: scope, id: id, set: set, pass: pass, request: None};
    kill_queue.push_back(write);
  endtask

  function automatic bit id_in_range(int scope, int id);
    if (scope == int'(KILL_SESSION)) return id < NUM_SESSIONS;
    if (scope == int'(KILL_ACCOUNT)) return id < NUM_ACCOUNTS;
    return 1'b1;
  endfunction

  // request queue and overflow set
  localparam int QueuePlaces = 32;
  int request_cycle[$];
  int request_release[$];
  int queue_release[$];
  int overflow_members[$];
  int requests_settled;

  // A request's release is settled from w + 4, once every message it waits for has started.
  task automatic settle_requests();
    while (requests_settled < request_cycle.size()
           && request_cycle[requests_settled] + KILL_VISIBLE_DELAY <= cycle) begin
      int written;
      int due;
      int last;
      written = request_cycle[requests_settled];
      due = earliest_start(written);
      last = queue_release.size();
      if (last >= QueuePlaces && queue_release[last-QueuePlaces] > written + 3) begin
        if (overflow_members.size() != 0
            && request_release[overflow_members[0]] <= written + 3) begin
          overflow_members.delete();
        end
        overflow_members.push_back(requests_settled);
        foreach (overflow_members[index]) request_release[overflow_members[index]] = due;
      end else begin
        if (last != 0 && queue_release[last-1] + 1 > due) due = queue_release[last-1] + 1;
        queue_release.push_back(due);
        request_release[requests_settled] = due;
      end
      requests_settled++;
    end
  endtask

  // the request behind a shown kill, and whether it was released before cycle u
  int source_global;
  int source_session[NUM_SESSIONS];
  int source_account[NUM_ACCOUNTS];

  function automatic bit released_before(int request, int visit);
    return request != None && request < requests_settled && request_release[request] < visit;
  endfunction

  // a set of a kill already set keeps the request it counts from
  function automatic int shown_source(bit shown, int source, kill_write_t write);
    if (!write.set) return None;
    if (!shown) return write.request;
    return source;
  endfunction

  // Kill writes are three cycles apart or more. The account passes of one order each space them
  // by 40 cycles, because the kill unit starts its pass search again at every release, and
  // releases that follow each other closely hold its offer back longer than its checker allows.
  int kill_spacing = 3;

  task automatic drive_kill();
    kill_write_t write;
    kill_host.write = 1'b0;
    kill_host.write_data = '0;
    if (kill_queue.size() != 0 && cycle - last_kill_write >= kill_spacing) begin
      write = kill_queue.pop_front();
      write.cycle = cycle;
      last_kill_write = cycle;
      if (pass_running && !write.set) clears_in_pass++;
      kill_host.write = 1'b1;
      kill_host.write_data = {16'(write.id), 12'd0, write.pass, 2'(write.scope), write.set};
      if (id_in_range(write.scope, write.id)) begin
        if (write.set || write.pass) begin
          write.request = request_cycle.size();
          request_cycle.push_back(cycle);
          request_release.push_back(Never);
        end
        kill_applied.push_back(write);
        if (write.pass) begin
          waiting_pass.push_back(write);
          latest_request[scope_key(write.scope, write.id)] = write.cycle;
        end
      end
    end

    // a write of cycle w shows from w + 4
    while (kill_applied.size() != 0 && kill_applied[0].cycle + KILL_VISIBLE_DELAY <= cycle) begin
      write = kill_applied.pop_front();
      case (write.scope)
        int'(KILL_SESSION): begin
          source_session[write.id] = shown_source(kill_session[write.id], source_session[write.id],
                                                  write);
          kill_session[write.id] = write.set;
        end
        int'(KILL_ACCOUNT): begin
          source_account[write.id] = shown_source(kill_account[write.id], source_account[write.id],
                                                  write);
          kill_account[write.id] = write.set;
        end
        default: begin
          source_global = shown_source(kill_global, source_global, write);
          kill_global = write.set;
        end
      endcase
    end
    settle_requests();
  endtask

  // pass reference
  bit pass_running;
  int pass_scope;
  int pass_id;
  int pass_start_cycle;
  int pass_required[$];
  int pass_handed[int];
  bit always_global;
  bit always_session[NUM_SESSIONS];
  bit always_account[NUM_ACCOUNTS];
  int always_source_global;
  int always_source_session[NUM_SESSIONS];
  int always_source_account[NUM_ACCOUNTS];
  int pass_visit[int];
  bit pass_bad_read[int];
  int pass_visits;
  int passes;
  int scan_passes;
  int handed_total;
  int required_total;
  int done_strobes;
  int built_strobes;

  // visit interval of the measured passes
  bit measure;
  int measured_cycles;
  int measured_visits;
  int first_visit_cycle;
  int last_visit_cycle;
  int longest_gap;

  task automatic start_pass();
    int served;
    int keep[$];
    pass_running = 1'b1;
    pass_scope = int'(walk_kill.pass_scope);
    pass_id = int'(walk_kill.pass_id);
    pass_start_cycle = cycle;
    pass_visits = 0;
    pass_cancel_cycles.delete();
    bad_words.delete();
    longest_gap = 0;
    passes++;
    if (u_lists.untrusted) scan_passes++;

    // every waiting request of this scope whose start rule is met is served by this pass
    served = 0;
    foreach (waiting_pass[index]) begin
      if (waiting_pass[index].scope == pass_scope
          && (pass_scope == int'(KILL_GLOBAL) || waiting_pass[index].id == pass_id)
          && earliest_start(
              waiting_pass[index].cycle
          ) <= cycle) begin
        served++;
      end else begin
        keep.push_back(index);
      end
    end
    // A bank of requests is released once its last request is due, so a scope can get one more
    // pass than the bench asks for. Such a pass must still be due for the latest request.
    if (served == 0) begin
      if (!latest_request.exists(
              scope_key(pass_scope, pass_id)
          ) || earliest_start(
              latest_request[scope_key(pass_scope, pass_id)]
          ) > cycle) begin
        fail($sformatf("pass of %0d/%0d without a due request", pass_scope, pass_id));
      end else begin
        extra_passes++;
      end
    end
    begin
      kill_write_t kept[$];
      foreach (keep[index]) kept.push_back(waiting_pass[keep[index]]);
      waiting_pass = kept;
    end

    pass_required.delete();
    pass_handed.delete();
    foreach (live_slots[index]) begin
      if (in_scope(slot_order[live_slots[index]], pass_scope, pass_id)) begin
        pass_required.push_back(slot_order[live_slots[index]]);
      end
    end
    pass_visit.delete();
    pass_bad_read.delete();
    always_global = kill_global;
    always_source_global = source_global;
    for (int session = 0; session < NUM_SESSIONS; session++) begin
      always_session[session] = kill_session[session];
      always_source_session[session] = source_session[session];
    end
    for (int account = 0; account < NUM_ACCOUNTS; account++) begin
      always_account[account] = kill_account[account];
      always_source_account[account] = source_account[account];
    end
  endtask

  task automatic track_kills();
    always_global &= kill_global;
    for (int session = 0; session < NUM_SESSIONS; session++) begin
      always_session[session] &= kill_session[session];
    end
    for (int account = 0; account < NUM_ACCOUNTS; account++) begin
      always_account[account] &= kill_account[account];
    end
  endtask

  // The walker takes the kill state of a visit as the registers show it two cycles after the
  // order-store answer.
  task automatic record_visit_kills();
    while (visit_cycle.size() != 0 && visit_cycle[0] + 2 <= cycle) begin
      if (visit_session[0] < NUM_SESSIONS && visit_account[0] < NUM_ACCOUNTS) begin
        visit_killed[visit_order[0]] = kill_global || kill_session[visit_session[0]]
            || kill_account[visit_account[0]];
        visit_counted[visit_order[0]] = (kill_global && released_before(source_global, cycle))
            || (kill_session[visit_session[0]]
                && released_before(source_session[visit_session[0]], cycle))
            || (kill_account[visit_account[0]]
                && released_before(source_account[visit_account[0]], cycle));
      end
      if (pass_running) pass_visit[visit_order[0]] = cycle;
      void'(visit_cycle.pop_front());
      void'(visit_order.pop_front());
      void'(visit_session.pop_front());
      void'(visit_account.pop_front());
    end
  endtask

  task automatic check_handed(order_entry_t order);
    int clordid;
    clordid = int'(order.clordid);
    handed_total++;
    if (!order_slot.exists(clordid)) begin
      fail($sformatf("handed order %0d was never inserted", clordid));
      return;
    end
    if (!order.live || order.ended) fail($sformatf("handed order %0d is not live", clordid));
    if (int'(order.session) != order_session[clordid]
        || int'(order.account) != order_account[clordid]) begin
      fail($sformatf("handed order %0d carries another order's session or account", clordid));
    end
    if (order_insert[clordid] > cycle || order_end[clordid] < pass_start_cycle) begin
      fail($sformatf("handed order %0d not live in the pass", clordid));
    end
    if (read_bad.exists(clordid) && read_bad[clordid]) begin
      fail($sformatf("cancel built from order %0d, whose entry was read with bad parity", clordid));
    end
    pass_cancel_cycles.push_back(cycle);
    if (!in_scope(clordid, pass_scope, pass_id)) begin
      fail($sformatf("handed order %0d is outside the pass scope", clordid));
    end
    if (!visit_killed.exists(clordid) || !visit_killed[clordid]) begin
      fail($sformatf("handed order %0d had no kill set at its visit", clordid));
    end else if (!visit_counted[clordid]) begin
      fail($sformatf("handed order %0d had no released kill at its visit", clordid));
    end
    if (pass_handed.exists(clordid)) begin
      fail($sformatf("order %0d handed twice in one pass", clordid));
    end else begin
      pass_handed[clordid] = 1;
    end
  endtask

  // A kill shown all pass counts at a visit only after the release of the request that set it.
  // An order the pass did not visit is held to the kills released before the pass start.
  function automatic bit killed_all_pass(int clordid);
    int visit;
    int session;
    int account;
    visit = pass_visit.exists(clordid) ? pass_visit[clordid] : pass_start_cycle;
    session = order_session[clordid];
    account = order_account[clordid];
    return (always_global && released_before(always_source_global, visit))
        || (always_session[session] && released_before(always_source_session[session], visit))
        || (always_account[account] && released_before(always_source_account[account], visit));
  endfunction

  task automatic end_pass();
    int missing;
    missing = 0;
    foreach (pass_required[index]) begin
      int clordid;
      clordid = pass_required[index];
      if (order_end[clordid] == Never && !pass_bad_read.exists(clordid)
          && !bad_words.exists(order_slot[clordid] / MarkBits)
          && killed_all_pass(clordid)) begin
        required_total++;
        if (!pass_handed.exists(clordid)) begin
          missing++;
          if (missing <= 5) begin
            fail($sformatf("order %0d live and killed all pass not handed", clordid));
          end
        end
      end
    end
    if (measure) begin
      measured_cycles += cycle - pass_start_cycle;
      measured_visits += pass_visits;
    end
    if (shape_measure) record_intervals();
    pass_running = 1'b0;
  endtask

  // parity injection into the next link of an order ahead of the walker
  bit injected[int];
  int parity_events;

  task automatic inject_ahead();
    int target;
    int ahead;
    int taken;
    // far enough ahead that many orders are handed before the walk meets it
    target = u_walker.cursor.valid ? int'(u_walker.cursor.slot) : None;
    ahead  = $urandom_range(3, 400);
    taken  = 0;
    for (int step = 0; step < ahead && walked_next(target) != None; step++) begin
      target = walked_next(target);
      taken++;
    end
    // a short list leaves no orders to hand over before the error, so the attempt is repeated
    if (target == None || taken < 3) return;
    if (u_walker.walk_account) begin
      u_lists.u_account_next.u_ram.g_flop.mem[target][LINK_WIDTH] ^= 1'b1;
    end else begin
      u_lists.u_session_next.u_ram.g_flop.mem[target][LINK_WIDTH] ^= 1'b1;
    end
    injected[target] = 1'b1;
  endtask

  // words of the mark RAM given bad parity, and their events
  localparam int MarkBits = NUM_ORDERS < 64 ? NUM_ORDERS : 64;
  bit bad_words[int];
  bit spoiled_words[int];
  int store_events[int];
  int mark_events[int];
  int words_spoiled;

  // inverts the stored parity of a word marked in this pass, ahead of the scan if one runs
  task automatic spoil_mark_word(int lowest);
    int words[$];
    int word;
    for (int index = lowest; index < NUM_ORDERS / MarkBits; index++) begin
      if (u_walker.u_marks.dirty[index]) words.push_back(index);
    end
    if (words.size() == 0) return;
    word = words[$urandom_range(words.size()-1)];
    u_walker.u_marks.u_ram.g_flop.mem[word][MarkBits] ^= 1'b1;
    bad_words[word] = 1'b1;
    spoiled_words[word] = 1'b1;
    words_spoiled++;
  endtask

  // order-store entries of live orders given bad parity
  int entries_spoiled;

  task automatic spoil_entry();
    int slot;
    if (live_slots.size() == 0) return;
    slot = live_slots[$urandom_range(live_slots.size()-1)];
    bad_entry[slot] = 1'b1;
    entries_spoiled++;
  endtask

  task automatic check_parity();
    if (!parity.event_valid) return;
    case (parity.table_id)
      TABLE_SCOPE_LIST: begin
        parity_events++;
        if (!injected.exists(int'(parity.index))) begin
          fail($sformatf("parity event of index %0d, which was not injected", parity.index));
        end
      end
      TABLE_ORDER_STORE: begin
        if (!bad_reads.exists(int'(parity.index))) begin
          fail($sformatf("order-store event of slot %0d, not read with bad parity", parity.index));
        end
        if (!store_events.exists(int'(parity.index))) store_events[int'(parity.index)] = 0;
        store_events[int'(parity.index)]++;
      end
      TABLE_CANCEL_MARKS: begin
        if (!spoiled_words.exists(int'(parity.index))) begin
          fail($sformatf("mark event of word %0d, which was not injected", parity.index));
        end
        if (!mark_events.exists(int'(parity.index))) mark_events[int'(parity.index)] = 0;
        mark_events[int'(parity.index)]++;
      end
      default: fail("parity event of another table");
    endcase
  endtask

  // builder
  // A paced builder takes cancel k of a pass no earlier than the first + 8k, as the egress does.
  bit paced;

  task automatic drive_builder();
    if (paced) begin
      cancel.ready = !pass_running || pass_cancel_cycles.size() == 0
          || cycle >= pass_cancel_cycles[0] + CANCEL_INTERVAL * pass_cancel_cycles.size();
    end else begin
      cancel.ready = $urandom_range(99) < builder_ready_percent;
    end
  endtask

  // cancel intervals of the passes of one list shape
  int pass_cancel_cycles[$];
  bit shape_measure;
  int shape_passes;
  int shape_cancels;
  int shape_intervals;
  int shape_span;
  int shape_longest;
  int shape_late;
  int shape_worst_late;

  int shape_first;
  int shape_last;

  task automatic record_intervals();
    int count;
    count = pass_cancel_cycles.size();
    if (count != 0 && shape_cancels == 0) shape_first = pass_cancel_cycles[0];
    if (count != 0) shape_last = pass_cancel_cycles[count-1];
    shape_passes++;
    shape_cancels += count;
    for (int index = 0; index < count; index++) begin
      int late;
      late = pass_cancel_cycles[index] - pass_cancel_cycles[0] - CANCEL_INTERVAL * index;
      if (late > 0) shape_late++;
      if (late > shape_worst_late) shape_worst_late = late;
      if (index != 0) begin
        shape_intervals++;
        if (pass_cancel_cycles[index] - pass_cancel_cycles[index-1] > shape_longest) begin
          shape_longest = pass_cancel_cycles[index] - pass_cancel_cycles[index-1];
        end
      end
    end
    if (count > 1) shape_span += pass_cancel_cycles[count-1] - pass_cancel_cycles[0];
  endtask

  task automatic shape_clear();
    shape_passes = 0;
    shape_cancels = 0;
    shape_intervals = 0;
    shape_span = 0;
    shape_longest = 0;
    shape_late = 0;
    shape_worst_late = 0;
  endtask

  // Reports the shape and fails it when a cancel came later than the first + 8k or when fewer
  // than the expected cancels were built.
  task automatic shape_report(string name, int expected, bit required);
    int hundredths;
    hundredths = shape_intervals == 0 ? 0 : 100 * shape_span / shape_intervals;
    $display("shape %s: %0d passes, %0d cancels, %0d.%02d cycles per cancel over %0d intervals",
             name, shape_passes, shape_cancels, hundredths / 100, hundredths % 100,
             shape_intervals);
    $display("shape %s: longest interval %0d, %0d cancels late (worst %0d cycles)", name,
             shape_longest, shape_late, shape_worst_late);
    if (shape_passes > 1 && shape_cancels > 1) begin
      hundredths = 100 * (shape_last - shape_first) / (shape_cancels - 1);
      $display("shape %s: %0d.%02d cycles per cancel across the passes", name, hundredths / 100,
               hundredths % 100);
    end
    if (shape_cancels < expected) begin
      fail($sformatf("shape %s: %0d cancels, %0d expected", name, shape_cancels, expected));
    end
    if (shape_late != 0 && required) begin
      fail($sformatf("shape %s: %0d cancels later than the first + 8k", name, shape_late));
    end
  endtask

  always @(negedge clk) begin
    if (rst_n) begin
      cycle++;
      drive_store();
      drive_operation();
      drive_messages();
      drive_kill();
      drive_builder();
      record_visit_kills();
      if (pass_running) track_kills();
      if (pass_status.pass_active != pass_running) fail("pass active differs from the bench");

      if (cancel.pass_start != walk_kill.pass_take) fail("pass start strobe apart from the take");
      if (walk_kill.pass_take) begin
        if (pass_running) fail("pass starts while one runs");
        start_pass();
      end
      if (pass_running && walk_list.read && walk_list.ready && !walk_list.read_head) begin
        if (pass_visits != 0 && cycle - last_visit_cycle > longest_gap) begin
          longest_gap = cycle - last_visit_cycle;
        end
        if (pass_visits == 0) first_visit_cycle = cycle;
        last_visit_cycle = cycle;
        pass_visits++;
      end
      // session heads come from the prefetch, so a session list head is read only after bad parity
      if (walk_list.read && walk_list.ready && walk_list.read_head && !walk_list.read_account) begin
        if (!head_spoiled) fail("session head read through the list port");
        head_reads++;
      end
      if (cancel.valid && cancel.ready) begin
        if (!pass_running) fail("order handed outside a pass");
        else check_handed(cancel.order);
      end
      if (pass_status.pass_done) begin
        done_strobes++;
        if (!pass_running) fail("pass done without a pass");
        else end_pass();
      end
      check_parity();
      check_pending();
      if (int'(u_walker.pass_state) == 3 && previous_pass_state == 1) scan_switches++;
      previous_pass_state = int'(u_walker.pass_state);
      if (u_walker.scan_step && !u_walker.scan_push) marked_skips++;
    end
  end

  int scan_switches;
  int marked_skips;
  int previous_pass_state;

  // pass pending from two cycles after a request until its pass is taken
  task automatic check_pending();
    foreach (waiting_pass[index]) begin
      if (cycle - waiting_pass[index].cycle >= 2 && !pass_status.pass_pending) begin
        fail("pass pending low with a request waiting");
        break;
      end
    end
  endtask


  // the strobe follows the bench's own ready, so it is read once that has settled
  always @(negedge clk) begin
    #0.5;
    if (rst_n && pass_status.cancel_built) built_strobes++;
  end

  // the kill of the running pass's own scope flips now and then
  bit toggle_kills;

  always @(negedge clk) begin
    if (rst_n && toggle_kills && pass_running && kill_queue.size() == 0 && $urandom_range(
            999
        ) < 4) begin
      case (pass_scope)
        int'(KILL_SESSION): write_kill(pass_scope, pass_id, !kill_session[pass_id], 1'b0);
        int'(KILL_ACCOUNT): write_kill(pass_scope, pass_id, !kill_account[pass_id], 1'b0);
        default: write_kill(pass_scope, pass_id, !kill_global, 1'b0);
      endcase
    end
  end

  task automatic wait_cycles(int count);
    repeat (count) @(negedge clk);
  endtask

  task automatic wait_idle(int limit);
    int start;
    start = cycle;
    while ((kill_queue.size() != 0 || waiting_pass.size() != 0 || pass_running
            || pass_status.pass_pending || pass_status.pass_active) && cycle - start < limit) begin
      @(negedge clk);
    end
    if (cycle - start >= limit) begin
      fail($sformatf("%0d requests still waiting after %0d cycles", waiting_pass.size(), limit));
      // nothing after a stuck pass can be judged
      $display("TEST FAILED (%0d failures)", failures);
      $finish;
    end
  endtask

  task automatic fill(int target);
    int start;
    int percent;
    start = cycle;
    percent = operation_percent;
    operation_percent = 60;
    while (live_slots.size() < target && cycle - start < 40 * target) @(negedge clk);
    operation_percent = percent;
  endtask

  // one pass over a killed scope, with its kill cleared afterwards
  task automatic kill_and_wait(int scope, int id);
    write_kill(scope, id, 1'b1, 1'b1);
    wait_cycles(10);
    wait_idle(DrainLimit);
    write_kill(scope, id, 1'b0, 1'b0);
    wait_cycles(10);
  endtask

  task automatic random_kill();
    int scope;
    int id;
    scope = $urandom_range(99) < 10 ? int'(KILL_GLOBAL) :
        $urandom_range(1) == 0 ? int'(KILL_SESSION) : int'(KILL_ACCOUNT);
    id = 0;
    if (scope == int'(KILL_SESSION)) id = pick_session();
    if (scope == int'(KILL_ACCOUNT)) id = pick_account();
    // a few writes name a scope beyond the table and must start nothing
    if ($urandom_range(99) < 3) id = scope == int'(KILL_SESSION) ? NUM_SESSIONS + 1 : NUM_ACCOUNTS;
    write_kill(scope, id, $urandom_range(99) < 75, $urandom_range(99) < 85);
  endtask

  // list shapes
  task automatic wait_script();
    int start;
    start = cycle;
    while ((insert_session.size() != 0 || (remove_all && live_slots.size() != 0)
            || ended_slots.size() != 0) && cycle - start < 100 * NUM_ORDERS) begin
      @(negedge clk);
    end
    if (cycle - start >= 100 * NUM_ORDERS) fail("scripted book not reached");
  endtask

  task automatic empty_book();
    remove_all = 1'b1;
    wait_script();
    remove_all = 1'b0;
  endtask

  task automatic place(int session, int account);
    insert_session.push_back(session);
    insert_account.push_back(account);
  endtask

  task automatic measure_pass(string name, int scope, int id, int expected, bit required);
    shape_clear();
    shape_measure = 1'b1;
    kill_and_wait(scope, id);
    shape_measure = 1'b0;
    shape_report(name, expected, required);
  endtask

  task automatic fill_book();
    while (free_slots.size() != 0 || ended_slots.size() != 0) begin
      for (int count = free_slots.size(); count > 0; count--) begin
        place($urandom_range(NUM_SESSIONS - 1), $urandom_range(account_count - 1));
      end
      wait_script();
    end
  endtask

  // a session head with bad parity, which the walker must read through the list port
  bit head_spoiled;
  int head_reads;

  task automatic spoil_session_head(int session);
    u_lists.session_head_word[session][LINK_WIDTH] ^= 1'b1;
    injected[NUM_ORDERS+session] = 1'b1;
    head_spoiled = 1'b1;
  endtask

  task automatic run_shapes(bit scan_scope);
    scripted = 1'b1;
    full_load = 1'b1;
    paced = 1'b1;

    empty_book();
    for (int session = 0; session < NUM_SESSIONS; session++) begin
      place(session, $urandom_range(account_count - 1));
    end
    wait_script();
    measure_pass("global, 64 sessions of one order", int'(KILL_GLOBAL), 0, NUM_SESSIONS, 1'b1);

    empty_book();
    for (int session = 0; session < NUM_SESSIONS; session++) place(session, 9);
    wait_script();
    measure_pass("account, one order in each of 64 sessions", int'(KILL_ACCOUNT), 9, NUM_SESSIONS,
                 1'b1);

    empty_book();
    for (int account = 0; account < NUM_SESSIONS; account++) place(account, account);
    wait_script();
    shape_clear();
    shape_measure = 1'b1;
    kill_spacing  = 40;
    for (int account = 0; account < NUM_SESSIONS; account++) begin
      write_kill(int'(KILL_ACCOUNT), account, 1'b1, 1'b1);
    end
    wait_cycles(10);
    wait_idle(DrainLimit);
    shape_measure = 1'b0;
    for (int account = 0; account < NUM_SESSIONS; account++) begin
      write_kill(int'(KILL_ACCOUNT), account, 1'b0, 1'b0);
    end
    wait_idle(DrainLimit);
    kill_spacing = 3;
    shape_report("account passes, 64 accounts of one order", NUM_SESSIONS, 1'b1);

    empty_book();
    fill_book();
    $display("cycle %0d: full book of %0d orders", cycle, live_slots.size());
    measure_pass("session 7, full book", int'(KILL_SESSION), 7, NUM_ORDERS / NUM_SESSIONS / 2,
                 1'b1);
    measure_pass("account 3, full book", int'(KILL_ACCOUNT), 3, NUM_ORDERS / account_count / 2,
                 1'b1);
    measure_pass("global, full book", int'(KILL_GLOBAL), 0, NUM_ORDERS, 1'b1);

    spoil_session_head(20);
    measure_pass("global, full book, bad head of session 20, walk then scan", int'(KILL_GLOBAL), 0,
                 NUM_ORDERS, 1'b1);
    if (!u_lists.untrusted) fail("lists trusted after the head error");
    measure_pass("global scan, full book", int'(KILL_GLOBAL), 0, NUM_ORDERS, 1'b1);
    measure_pass("session 5 scan, full book", int'(KILL_SESSION), 5, NUM_ORDERS / NUM_SESSIONS / 2,
                 scan_scope);
    measure_pass("account 3 scan, full book", int'(KILL_ACCOUNT), 3, NUM_ORDERS / account_count / 2,
                 scan_scope);

    if (head_reads != 1) fail($sformatf("%0d session head reads, one expected", head_reads));
    paced = 1'b0;
    scripted = 1'b0;
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("live=%d", live_target)) live_target = NUM_ORDERS * 3 / 4;
    if (!$value$plusargs("sessions=%d", session_count)) session_count = 4;
    if (!$value$plusargs("accounts=%d", account_count)) account_count = 8;
    if (!$value$plusargs("rounds=%d", random_rounds)) random_rounds = 40;
    void'($urandom(seed));
    $display("seed %0d, %0d orders, %0d accounts, live target %0d", seed, NUM_ORDERS, NUM_ACCOUNTS,
             live_target);

    for (int slot = 0; slot < NUM_ORDERS; slot++) begin
      slot_state[slot]  = SlotFree;
      model_entry[slot] = '0;
      free_slots.push_back(slot);
    end
    foreach (session_head[session]) session_head[session] = None;
    foreach (account_head[account]) account_head[account] = None;
    last_operation = -10;
    last_kill_write = -10;
    last_start = -10;
    stall_until = 0;
    quiet_until = 0;
    store_ready_percent = 90;
    builder_ready_percent = 100;
    target_percent = 0;
    operation_percent = 0;

    list.insert = 1'b0;
    list.remove = 1'b0;
    list.slot = '0;
    list.session = '0;
    list.account = '0;
    walk_order.ready = 1'b0;
    walk_order.answer = 1'b0;
    walk_order.entry = '0;
    walk_order.entry_error = 1'b0;
    cancel.ready = 1'b0;
    kill_host.write = 1'b0;
    kill_host.write_data = '0;
    order_frame.start = 1'b0;
    drain.message_done = 1'b0;
    ctrl.init_start = 1'b0;

    rst_n = 1'b0;
    repeat (ResetCycles) @(negedge clk);
    rst_n = 1'b1;
    ctrl.init_start = 1'b1;
    @(negedge clk);
    ctrl.init_start = 1'b0;
    begin
      int start;
      start = cycle;
      while (!ctrl.init_done && cycle - start < InitLimit) @(negedge clk);
      if (!ctrl.init_done) fail("lists init did not end");
    end

    if ($test$plusargs("shapes")) run_shapes($test$plusargs("scan_scope"));
    else run_random();

    if (failures == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d failures)", failures);
    $finish;
  end

  task automatic run_random();
    // fill the lists
    traffic_on = 1'b1;
    fill(live_target);
    $display("cycle %0d: %0d live orders", cycle, live_slots.size());

    // visit interval under full load with a builder that never stalls
    full_load = 1'b1;
    measure   = 1'b1;
    kill_and_wait(int'(KILL_SESSION), 1);
    kill_and_wait(int'(KILL_ACCOUNT), 2);
    kill_and_wait(int'(KILL_GLOBAL), 0);
    measure = 1'b0;
    $display("cycle %0d: measured %0d visits in %0d cycles", cycle, measured_visits,
             measured_cycles);
    if (measured_visits < 1000) fail("too few visits measured");
    else if (measured_cycles > VisitIntervalLimit * measured_visits) begin
      fail($sformatf("visit interval above %0d cycles", VisitIntervalLimit));
    end

    // Global pass over a book whose orders sit in a few sessions far apart. The walker must skip
    // the empty session lists between them to keep up one visit per cancel interval.
    begin
      int saved_target;
      int start;
      int span;
      int sparse_live;
      saved_target = live_target;
      for (int band = 0; band < SparseSessions; band++) begin
        int session;
        session = band * SparseSpacing + $urandom_range(1, 3);
        sparse_sessions.push_back(session);
        sparse_member[session] = 1'b1;
      end
      live_target = SparseOrders;
      start = cycle;
      while ((outside_slot() != None || live_slots.size() > SparseOrders)
             && cycle - start < 40 * NUM_ORDERS) begin
        @(negedge clk);
      end
      if (outside_slot() != None) fail("orders left outside the sparse sessions");
      // the removals that emptied the other sessions can leave the book small, so it grows again
      start = cycle;
      while (live_slots.size() < SparseOrders / 2 && cycle - start < 40 * SparseOrders) begin
        @(negedge clk);
      end
      $display("cycle %0d: %0d live orders in sessions %p", cycle, live_slots.size(),
               sparse_sessions);
      sparse_live = live_slots.size();
      kill_and_wait(int'(KILL_GLOBAL), 0);
      span = last_visit_cycle - first_visit_cycle;
      $display("cycle %0d: sparse global pass, %0d visits in %0d cycles, longest gap %0d cycles",
               cycle, pass_visits, span, longest_gap);
      // removals go on while the outer sessions empty, so the book can end below its target
      if (sparse_live < 8 || pass_visits < sparse_live / 2) begin
        fail($sformatf("%0d visits in the sparse pass over %0d orders", pass_visits, sparse_live));
      end else if (span > VisitIntervalLimit * (pass_visits - 1)) begin
        fail($sformatf("sparse visit interval above %0d cycles", VisitIntervalLimit));
      end
      sparse_sessions.delete();
      foreach (sparse_member[session]) sparse_member[session] = 1'b0;
      live_target = saved_target;
    end

    // random kills, aimed deletes, builder stalls and egress stalls
    full_load = 1'b0;
    operation_percent = 35;
    target_percent = 40;
    store_ready_percent = 60;
    builder_ready_percent = 60;
    egress_stalls = 1'b1;
    toggle_kills = 1'b1;
    fill(live_target / 2);
    for (int round = 0; round < random_rounds; round++) begin
      random_kill();
      if ($urandom_range(1) == 0) random_kill();
      if ($urandom_range(3) == 0) spoil_entry();
      wait_cycles($urandom_range(3, 3000));
      if (pass_running && int'(u_walker.pass_state) == 1 && $urandom_range(1) == 0) begin
        spoil_mark_word(0);
      end
      if (live_slots.size() < live_target / 3) fill(live_target / 2);
    end
    toggle_kills = 1'b0;
    wait_idle(DrainLimit);
    for (int session = 0; session < NUM_SESSIONS; session++) begin
      if (kill_session[session]) write_kill(int'(KILL_SESSION), session, 1'b0, 1'b0);
    end
    for (int account = 0; account < NUM_ACCOUNTS; account++) begin
      if (kill_account[account]) write_kill(int'(KILL_ACCOUNT), account, 1'b0, 1'b0);
    end
    write_kill(int'(KILL_GLOBAL), 0, 1'b0, 1'b0);
    wait_idle(DrainLimit);
    $display("cycle %0d: %0d passes, %0d orders handed, %0d required", cycle, passes, handed_total,
             required_total);

    // a global pass over one more spoiled entry, since the random rounds may visit none
    fill(live_target / 2);
    spoil_entry();
    kill_and_wait(int'(KILL_GLOBAL), 0);

    // a link with bad parity ahead of the walker
    fill(live_target / 2);
    for (int attempt = 0; attempt < 10 && parity_events == 0; attempt++) begin
      int scope;
      int id;
      scope = attempt % 2 == 0 ? int'(KILL_SESSION) : int'(KILL_ACCOUNT);
      id = attempt % 2 == 0 ? 0 : 1;
      write_kill(scope, id, 1'b1, 1'b1);
      begin
        int start;
        start = cycle;
        while (!(pass_running && int'(u_walker.pass_state) == 1 && u_walker.cursor.valid)
               && cycle - start < 20_000) begin
          @(negedge clk);
        end
      end
      inject_ahead();
      begin
        int start;
        start = cycle;
        while (pass_running && int'(u_walker.pass_state) != 3 && cycle - start < 200_000) begin
          @(negedge clk);
        end
        if (pass_running && int'(u_walker.pass_state) == 3) begin
          spoil_mark_word(int'(u_walker.scan_slot) / MarkBits + 1);
        end
      end
      wait_idle(DrainLimit);
      write_kill(scope, id, 1'b0, 1'b0);
      wait_cycles(10);
    end
    if (parity_events == 0) fail("no injected link error reached the walker");
    if (!u_lists.untrusted) fail("lists trusted after a link error");

    // later passes scan the order store
    begin
      int scans;
      scans = scan_passes;
      kill_and_wait(int'(KILL_ACCOUNT), 3);
      kill_and_wait(int'(KILL_SESSION), 2);
      if (scan_passes != scans + 2) fail("passes after a link error did not scan");
    end

    traffic_on = 1'b0;
    wait_idle(DrainLimit);
    wait_cycles(100);
    if (pass_status.pass_pending || pass_status.pass_active) fail("pass bits set at the end");
    if (done_strobes != passes)
      fail($sformatf("%0d done strobes, %0d passes", done_strobes, passes));
    if (built_strobes != handed_total) begin
      fail($sformatf("%0d cancel-built strobes, %0d orders handed", built_strobes, handed_total));
    end
    if (required_total < 1000) fail($sformatf("only %0d required hand-overs", required_total));

    $display("%0d passes (%0d scans), %0d handed, %0d required, %0d parity events", passes,
             scan_passes, handed_total, required_total, parity_events);
    $display("%0d aimed deletes (%0d at the cursor), %0d kill clears during passes", aimed_deletes,
             cursor_deletes, clears_in_pass);
    $display("%0d walks switched to a scan, %0d slots skipped as already handed", scan_switches,
             marked_skips);
    $display("%0d passes beyond the requests", extra_passes);
    if (extra_passes * 5 > passes) fail("more than one pass in five beyond the requests");
    if (aimed_deletes < 100 || cursor_deletes < 10) fail("too few deletes at the walker");
    if (clears_in_pass == 0) fail("no kill cleared during a pass");
    if (scan_switches == 0 || marked_skips == 0) fail("no walk switched to a scan with marks");
    begin
      int reads;
      int events;
      reads  = 0;
      events = 0;
      foreach (bad_reads[slot]) begin
        reads += bad_reads[slot];
        if (!store_events.exists(slot) || store_events[slot] != bad_reads[slot]) begin
          fail($sformatf(
               "slot %0d read %0d times with bad parity, %0d events",
               slot,
               bad_reads[slot],
               store_events.exists(
                   slot
               ) ? store_events[slot] : 0
               ));
        end
      end
      foreach (mark_events[word]) events += mark_events[word];
      $display(
          "%0d entries spoiled, read %0d times with bad parity; %0d mark words spoiled, %0d events",
          entries_spoiled, reads, words_spoiled, events);
      if (reads == 0) fail("no order-store entry was read with bad parity");
      if (events == 0) fail("no mark word with bad parity was read");
    end
    if (measured_visits != 0) begin
      $display("visit interval %0d.%02d cycles over %0d visits", measured_cycles / measured_visits,
               (100 * measured_cycles / measured_visits) % 100, measured_visits);
    end
  endtask

endmodule
