module tb_ptg_kill;
  import ptg_pkg::*;

  parameter int NUM_ACCOUNTS = 256;

  localparam int ResetCycles = 5;
  localparam int QueuePlaces = 32;
  localparam int DueDelay = 36;
  localparam int DrainOffset = 3;
  localparam int PlaceDelay = 3;
  localparam int ViewDelay = 4;
  localparam int ChoiceLag = 2;
  localparam int VisitLead = 2;
  localparam int FailPrintLimit = 30;
  localparam int None = -1;
  localparam int Scopes = 1 + NUM_SESSIONS + NUM_ACCOUNTS;
  localparam int ScopeGlobal = 0;
  localparam int ScopeSession = 1;
  localparam int ScopeAccount = 2;

  typedef struct {
    int write;
    int host_scope;
    int host_id;
    bit host_valid;
    bit host_set;
    bit pass;
    bit raise_valid;
    int raise_scope;
    int raise_id;
    int release_cycle;
    bit served;
  } request_t;

  typedef struct {
    bit write;
    logic [31:0] data;
    bit raise;
    bit raise_global;
    int raise_account;
  } stimulus_t;

  // dut
  logic clk;
  logic rst_n;

  ptg_kill_if kill_pipeline ();
  ptg_kill_host_if kill_host ();
  ptg_frame_if order_frame ();
  ptg_drain_if drain ();
  ptg_walk_kill_if walk ();
  ptg_pass_status_if pass_status ();

  ptg_kill #(
      .NUM_ACCOUNTS(NUM_ACCOUNTS)
  ) u_kill (
      .clk        (clk),
      .rst_n      (rst_n),
      .pipeline   (kill_pipeline),
      .host       (kill_host),
      .order_frame(order_frame),
      .drain      (drain),
      .walk       (walk),
      .pass_status(pass_status)
  );

  logic [ACCOUNT_ID_WIDTH-1:0] status_account;

  assign kill_pipeline.account = '0;
  assign kill_host.status_account = status_account;
  assign order_frame.start_session = '0;
  assign order_frame.start_time = '0;
  assign order_frame.start_bank = 1'b0;
  assign order_frame.done = 1'b0;
  assign order_frame.byte_count = '0;
  assign order_frame.fault = 1'b0;
  assign walk.cancel_built = 1'b0;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  int cycle;

  always @(posedge clk) begin
    if (!rst_n) cycle <= 0;
    else cycle <= cycle + 1;
  end

  int failures;

  function automatic void fail(string text);
    failures++;
    if (failures <= FailPrintLimit) $display("FAIL cycle %0d: %s", cycle, text);
  endfunction

  // cycles in which the unit takes a host clear and a raise of the same kill bit
  int clear_raise_cycles[$];

  always @(posedge clk) begin
    if (rst_n && kill_host.write && !kill_host.write_data[0] && kill_host.raise
        && (kill_host.raise_global ? kill_host.write_data[2:1] == 2'(ScopeGlobal) :
            kill_host.write_data[2:1] == 2'(ScopeAccount)
            && kill_host.write_data[31:16] == kill_host.raise_account)) begin
      clear_raise_cycles.push_back(cycle);
    end
  end

  // schedule, written before the run
  int total_cycles;
  stimulus_t stimulus[];
  bit start_at[];
  bit drain_at[];
  int drained_by[];
  int message_c0[$];
  int message_drain[$];

  // The drain of message m follows d(m) = max(e(m), d(m - 1)) + 1, and the bench acts as the
  // egress, so it chooses e(m) and sends the strobe in cycle d(m).
  function automatic void plan_messages(int first, int last, int gap_max, int stall_from,
                                        int stall_to, int stall_extra);
    int c0;
    int previous_drain;
    c0 = first;
    previous_drain = message_drain.size() == 0 ? 0 : message_drain[$];
    while (c0 < last) begin
      int ends;
      int extra;
      extra = $urandom_range(0, 12);
      if (c0 >= stall_from && c0 < stall_to) extra += stall_extra;
      ends = c0 + 33 + extra;
      previous_drain = (ends > previous_drain ? ends : previous_drain) + 1;
      message_c0.push_back(c0);
      message_drain.push_back(previous_drain);
      c0 += 6 + ($urandom_range(0, 3) == 0 ? $urandom_range(0, 60) : $urandom_range(0, 8));
    end
  endfunction

  function automatic void finish_schedule();
    int m;
    foreach (message_c0[i]) begin
      if (message_c0[i] + 1 < total_cycles) start_at[message_c0[i]+1] = 1'b1;
      if (message_drain[i] < total_cycles) drain_at[message_drain[i]] = 1'b1;
    end
    m = 0;
    for (int x = 0; x < total_cycles; x++) begin
      drained_by[x] = x == 0 ? None : drained_by[x-1];
      while (m < message_c0.size() && message_c0[m] <= x) begin
        drained_by[x] = message_drain[m];
        m++;
      end
    end
  endfunction

  function automatic logic [31:0] kill_data(int scope, int id, bit set, bit pass);
    return {16'(id), 12'b0, pass, 2'(scope), set};
  endfunction

  // a request of cycle w is due in t when t >= w + 36 and every message with c0 <= w + 3 was
  // drained before t
  function automatic bit due(int write, int t);
    int x;
    x = write + DrainOffset;
    if (t < write + DueDelay) return 1'b0;
    if (x >= total_cycles) x = total_cycles - 1;
    return drained_by[x] < t;
  endfunction

  // model state
  request_t requests[$];
  int request_of_cycle[int];
  int queue[$];
  int overflow[$];
  bit kill_bit[Scopes];
  int run_request[Scopes];
  int pending_since[Scopes];
  int chosen_scope;
  int offer_cycle;
  bit walker_busy;
  int pass_end;
  int last_take;
  int overflow_joins;
  int queue_releases;
  int overflow_releases;
  int passes_taken;
  int second_passes;
  int visits_killed;
  int visits_spared;
  int worst_wait;
  int served_scope_release[Scopes];
  int taken_scopes[$];

  function automatic int scope_index(int scope, int id);
    case (scope)
      ScopeGlobal: return 0;
      ScopeSession: return 1 + id;
      default: return 1 + NUM_SESSIONS + id;
    endcase
  endfunction

  function automatic bit write_takes_effect(logic [31:0] data);
    int scope;
    int id;
    scope = int'(data[2:1]);
    id = int'(data[31:16]);
    if (scope == 3) return 1'b0;
    if (scope == ScopeSession && id >= NUM_SESSIONS) return 1'b0;
    if (scope == ScopeAccount && id >= NUM_ACCOUNTS) return 1'b0;
    return 1'b1;
  endfunction

  function automatic void model_reset();
    requests.delete();
    request_of_cycle.delete();
    queue.delete();
    overflow.delete();
    for (int k = 0; k < Scopes; k++) begin
      kill_bit[k] = 1'b0;
      run_request[k] = None;
      pending_since[k] = None;
      served_scope_release[k] = None;
    end
    chosen_scope = None;
    offer_cycle = None;
    walker_busy = 1'b0;
    pass_end = None;
    last_take = -100;
  endfunction

  // requests of the writes of cycle t, in the order of their cycles
  function automatic void model_requests(int t);
    stimulus_t s;
    request_t  r;
    s = stimulus[t];
    r = '{
        write: t,
        host_scope: int'(s.data[2:1]),
        host_id: int'(s.data[31:16]),
        host_valid: 1'b0,
        host_set: s.data[0],
        pass: 1'b0,
        raise_valid: s.raise,
        raise_scope: s.raise_global ? ScopeGlobal : ScopeAccount,
        raise_id: s.raise_global ? 0 : s.raise_account,
        release_cycle: None,
        served: 1'b0
    };
    r.host_valid = s.write && write_takes_effect(s.data);
    if (r.host_scope == ScopeGlobal) r.host_id = 0;
    r.pass = r.host_valid && s.data[3];
    if ((r.host_valid && (r.host_set || r.pass)) || r.raise_valid) begin
      request_of_cycle[t] = requests.size();
      requests.push_back(r);
    end
  endfunction

  function automatic void release_request(int index, int t);
    int k;
    requests[index].release_cycle = t;
    if (requests[index].pass) begin
      k = scope_index(requests[index].host_scope, requests[index].host_id);
      if (pending_since[k] == None) pending_since[k] = t;
    end
  endfunction

  // releases of cycle t, then the placing of the request of cycle t - 3
  function automatic void model_queue(int t);
    if (queue.size() != 0 && due(requests[queue[0]].write, t)) begin
      int wait_cycles;
      release_request(queue[0], t);
      wait_cycles = t - first_due(requests[queue[0]].write);
      if (wait_cycles > worst_wait) worst_wait = wait_cycles;
      if (wait_cycles > QueuePlaces - 1)
        fail($sformatf("model released a request %0d cycles after it was due", wait_cycles));
      void'(queue.pop_front());
      queue_releases++;
    end
    if (overflow.size() != 0 && due(requests[overflow[$]].write, t)) begin
      foreach (overflow[i]) release_request(overflow[i], t);
      overflow.delete();
      overflow_releases++;
    end
    if (request_of_cycle.exists(t - PlaceDelay)) begin
      if (queue.size() < QueuePlaces) begin
        queue.push_back(request_of_cycle[t-PlaceDelay]);
      end else begin
        overflow.push_back(request_of_cycle[t-PlaceDelay]);
        overflow_joins++;
      end
    end
  endfunction

  function automatic int first_due(int write);
    int t;
    t = write + DueDelay;
    while (!due(write, t)) t++;
    return t;
  endfunction

  // kill state after the writes of cycle t - 4, host write first and raise last
  function automatic void model_kills(int t);
    stimulus_t s;
    int request;
    int k;
    if (t - ViewDelay < 0) return;
    s = stimulus[t-ViewDelay];
    request = request_of_cycle.exists(t - ViewDelay) ? request_of_cycle[t-ViewDelay] : None;
    if (s.write && write_takes_effect(s.data)) begin
      k = scope_index(int'(s.data[2:1]), int'(s.data[31:16]));
      if (s.data[0]) begin
        if (!kill_bit[k]) run_request[k] = request;
        kill_bit[k] = 1'b1;
      end else begin
        kill_bit[k] = 1'b0;
        run_request[k] = None;
      end
    end
    if (s.raise) begin
      k = s.raise_global ? 0 : scope_index(ScopeAccount, s.raise_account);
      if (!kill_bit[k]) run_request[k] = request;
      kill_bit[k] = 1'b1;
    end
  endfunction

  // a kill counts at view cycle u when it is set and the request that started its run was
  // released before u
  function automatic bit counts(int k, int u);
    int request;
    if (!kill_bit[k]) return 1'b0;
    request = run_request[k];
    if (request == None) begin
      fail($sformatf("model kill %0d set without a run", k));
      return 1'b0;
    end
    return requests[request].release_cycle != None && requests[request].release_cycle < u;
  endfunction

  function automatic int first_pending(int s);
    for (int k = 0; k < Scopes; k++) begin
      if (pending_since[k] != None && pending_since[k] <= s - ChoiceLag) return k;
    end
    return None;
  endfunction

  // bench walker and visits
  int visit_session_at[int];
  int visit_account_at[int];
  bit expected_killed [int];
  int pass_length_max;
  int focus_session;
  int focus_account;
  bit random_visits;

  function automatic void choose_visit(int t);
    int session;
    int account;
    if (!random_visits || $urandom_range(0, 2) != 0) begin
      session = focus_session;
      account = focus_account;
    end else begin
      session = $urandom_range(0, NUM_SESSIONS - 1);
      account = $urandom_range(0, 9) == 0 ? $urandom_range(0, 65535) :
          $urandom_range(0, NUM_ACCOUNTS - 1);
    end
    visit_session_at[t] = session;
    visit_account_at[t] = account;
  endfunction

  function automatic int offer_index();
    return scope_index(int'(walk.pass_scope), int'(walk.pass_id));
  endfunction

  // one cycle: check the outputs of cycle t, drive its inputs and step the model
  task automatic step();
    int t;
    int k;
    bit take;
    t = cycle;

    model_queue(t);

    // choice and offer
    take = 1'b0;
    if (walk.pass_valid) begin
      if (offer_cycle != t) begin
        fail($sformatf(
             "offer of scope %0d id %0d, expected %s",
             walk.pass_scope,
             walk.pass_id,
             offer_cycle == None ? "none" : $sformatf(
                 "in cycle %0d", offer_cycle
             )
             ));
      end else if (offer_index() != chosen_scope) begin
        fail($sformatf("offer of scope index %0d, expected %0d", offer_index(), chosen_scope));
      end
      take = 1'b1;
    end else if (offer_cycle == t) begin
      fail($sformatf("no offer, expected scope index %0d", chosen_scope));
    end
    if (offer_cycle == t) begin
      k = chosen_scope;
      if (served_scope_release[k] != None) second_passes++;
      served_scope_release[k] = pending_since[k];
      pending_since[k] = None;
      foreach (requests[i]) begin
        if (requests[i].pass && !requests[i].served && requests[i].release_cycle != None
            && scope_index(
                requests[i].host_scope, requests[i].host_id
            ) == k) begin
          requests[i].served = 1'b1;
        end
      end
      taken_scopes.push_back(k);
      chosen_scope = None;
      offer_cycle = None;
      walker_busy = 1'b1;
      last_take = t;
      passes_taken++;
      pass_end = t + 2 +
          ($urandom_range(0, 3) == 0 ? $urandom_range(0, pass_length_max) : $urandom_range(0, 20));
    end
    walk.pass_take   = take;
    walk.pass_active = walker_busy && t > last_take;
    walk.pass_done   = walker_busy && t == pass_end;
    if (walker_busy && t == pass_end) walker_busy = 1'b0;
    if (!walker_busy && t > pass_end && chosen_scope == None && !take) begin
      k = first_pending(t);
      if (k != None) begin
        chosen_scope = k;
        offer_cycle  = t + (k > NUM_SESSIONS ? 3 : 1);
      end
    end

    // pass pending from w + 4 until the pass that serves the request
    begin
      bit waiting;
      bit recent;
      waiting = 1'b0;
      recent  = 1'b0;
      foreach (requests[i]) begin
        if (requests[i].pass && !requests[i].served && requests[i].write + 4 <= t) waiting = 1'b1;
        if (requests[i].pass && requests[i].write + 6 > t) recent = 1'b1;
      end
      if (waiting && !pass_status.pass_pending) fail("pass pending low while a request waits");
      if (!waiting && !recent && t > last_take + 4 && queue.size() == 0 && overflow.size() == 0
          && pass_status.pass_pending) begin
        bit any;
        any = 1'b0;
        for (int j = 0; j < Scopes; j++) any |= pending_since[j] != None;
        if (!any) fail("pass pending high with nothing waiting");
      end
    end

    // walker view: the visit of cycle t - 2 uses view cycle t and answers in t + 1
    model_kills(t);
    if (visit_session_at.exists(t - VisitLead)) begin
      int session;
      int account;
      bit killed;
      session = visit_session_at[t-VisitLead];
      account = visit_account_at[t-VisitLead];
      killed = counts(0, t) || counts(scope_index(ScopeSession, session), t) ||
          (account < NUM_ACCOUNTS && counts(scope_index(ScopeAccount, account), t));
      expected_killed[t+1] = killed;
      if (killed) visits_killed++;
      else if (kill_bit[0] || kill_bit[scope_index(
              ScopeSession, session
          )] || (account < NUM_ACCOUNTS && kill_bit[scope_index(
              ScopeAccount, account
          )]))
        visits_spared++;
    end
    if (expected_killed.exists(t)) begin
      if (walk.visit_killed !== expected_killed[t]) begin
        fail($sformatf(
             "visit of session %0d account %0d answered %b, expected %b",
             visit_session_at[t-VisitLead-1],
             visit_account_at[t-VisitLead-1],
             walk.visit_killed,
             expected_killed[t]
             ));
      end
      expected_killed.delete(t);
    end

    // inputs of cycle t
    model_requests(t);
    kill_host.write = stimulus[t].write;
    kill_host.write_data = stimulus[t].data;
    kill_host.raise = stimulus[t].raise;
    kill_host.raise_global = stimulus[t].raise_global;
    kill_host.raise_account = 16'(stimulus[t].raise_account);
    order_frame.start = start_at[t];
    drain.message_done = drain_at[t];
    if (random_visits && stimulus[t].write && write_takes_effect(
            stimulus[t].data
        ) && stimulus[t].data[2:1] != 2'(ScopeGlobal) && $urandom_range(
            0, 1
        ) == 0) begin
      if (stimulus[t].data[2:1] == 2'(ScopeSession)) focus_session = int'(stimulus[t].data[31:16]);
      else focus_account = int'(stimulus[t].data[31:16]);
    end
    choose_visit(t);
    walk.visit_session = 6'(visit_session_at[t]);
    walk.visit_account = 16'(visit_account_at[t]);
  endtask

  // stimulus
  function automatic void plan_stream(int first, int last, int spacing_min, int spacing_max,
                                      int pass_percent, int clear_percent, int raise_percent);
    int t;
    t = first;
    while (t < last) begin
      int scope;
      int id;
      int pick;
      pick = $urandom_range(0, 99);
      scope = pick < 5 ? ScopeGlobal : pick < 40 ? ScopeSession : ScopeAccount;
      id = scope == ScopeSession ? $urandom_range(0, NUM_SESSIONS - 1) :
          scope == ScopeAccount ? $urandom_range(0, NUM_ACCOUNTS - 1) : 0;
      if ($urandom_range(0, 99) < 3) begin
        scope = $urandom_range(0, 1) == 0 ? 3 : ScopeAccount;
        if (scope == ScopeAccount) id = NUM_ACCOUNTS + $urandom_range(0, 100);
      end
      stimulus[t].write = 1'b1;
      stimulus[t].data = kill_data(scope, id, $urandom_range(0, 99) >= clear_percent,
                                   $urandom_range(0, 99) < pass_percent);
      if ($urandom_range(0, 99) < raise_percent) begin
        int raise_cycle;
        raise_cycle = $urandom_range(0, 1) == 0 ? t : t + 1;
        stimulus[raise_cycle].raise = 1'b1;
        stimulus[raise_cycle].raise_global = $urandom_range(0, 19) == 0;
        stimulus[raise_cycle].raise_account = $urandom_range(0, NUM_ACCOUNTS - 1);
      end
      t += $urandom_range(spacing_min, spacing_max);
    end
  endfunction

  function automatic void plan_write(int t, int scope, int id, bit set, bit pass);
    stimulus[t].write = 1'b1;
    stimulus[t].data  = kill_data(scope, id, set, pass);
  endfunction

  task automatic run_cycles(int count);
    repeat (count) begin
      @(negedge clk);
      step();
    end
  endtask

  task automatic start_run(int cycles);
    total_cycles = cycles;
    stimulus = new[cycles + 8];
    start_at = new[cycles + 8];
    drained_by = new[cycles + 8];
    drain_at = new[cycles + 8];
    foreach (stimulus[i])
      stimulus[i] = '{
          write: 1'b0,
          data: '0,
          raise: 1'b0,
          raise_global: 1'b0,
          raise_account: 0
      };
    message_c0.delete();
    message_drain.delete();
  endtask

  task automatic reset_dut();
    rst_n = 1'b0;
    kill_host.write = 1'b0;
    kill_host.write_data = '0;
    kill_host.raise = 1'b0;
    kill_host.raise_global = 1'b0;
    kill_host.raise_account = '0;
    order_frame.start = 1'b0;
    drain.message_done = 1'b0;
    walk.pass_take = 1'b0;
    walk.pass_active = 1'b0;
    walk.pass_done = 1'b0;
    walk.visit_session = '0;
    walk.visit_account = '0;
    repeat (ResetCycles) @(negedge clk);
    rst_n = 1'b1;
    model_reset();
    @(posedge clk);
  endtask

  task automatic run_until(int last);
    while (cycle < last) begin
      @(negedge clk);
      step();
    end
  endtask

  // T3: session 5 killed with mass cancel, cleared during its pass, then the global kill set
  // without mass cancel while an order of c0 = w + 3 is still in the egress. T17: after the
  // global kill is cleared, session 9 is set, cleared and set again while an order of the second
  // set's cycle is still in the egress.
  task automatic run_t3();
    int global_write;
    int late_c0;
    int late_drain;
    int rerun_write;
    int rerun_drain;
    int killed_before;
    start_run(1200);
    global_write = 120;
    late_c0 = global_write + DrainOffset;
    late_drain = global_write + 110;
    rerun_write = 320;
    rerun_drain = rerun_write + 110;
    plan_messages(10, global_write - 10, 10, 0, 0, 0);
    message_c0.push_back(late_c0);
    message_drain.push_back(late_drain);
    plan_messages(global_write + 8, rerun_write - 5, 10, 0, 0, 0);
    message_c0.push_back(rerun_write + 2);
    message_drain.push_back(rerun_drain);
    plan_messages(rerun_write + 8, 600, 10, 0, 0, 0);
    foreach (message_drain[i]) begin
      if (i > 0 && message_drain[i] <= message_drain[i-1])
        message_drain[i] = message_drain[i-1] + 1;
    end
    finish_schedule();
    plan_write(20, ScopeSession, 5, 1'b1, 1'b1);
    plan_write(80, ScopeSession, 5, 1'b0, 1'b0);
    plan_write(global_write, ScopeGlobal, 0, 1'b1, 1'b0);
    plan_write(260, ScopeGlobal, 0, 1'b0, 1'b0);
    plan_write(300, ScopeSession, 9, 1'b1, 1'b0);
    plan_write(310, ScopeSession, 9, 1'b0, 1'b0);
    plan_write(rerun_write, ScopeSession, 9, 1'b1, 1'b0);
    plan_write(640, ScopeAccount, 140, 1'b1, 1'b1);
    plan_write(642, ScopeSession, 63, 1'b1, 1'b1);
    pass_length_max = 400;
    focus_session   = 7;
    focus_account   = 3;
    random_visits   = 1'b0;
    reset_dut();

    killed_before = visits_killed;
    run_until(late_drain);
    if (visits_killed != killed_before)
      fail("T3: a visit counted the global kill before the drain");
    if (first_due(global_write) != late_drain + 1)
      fail($sformatf(
           "T3: global kill due in %0d, expected the cycle after the drain %0d",
           first_due(
               global_write
           ),
           late_drain + 1
           ));
    killed_before = visits_killed;
    run_until(late_drain + 30);
    if (visits_killed == killed_before) fail("T3: the global kill never counted after the drain");
    $display(
        "T3: global kill of cycle %0d with an order of c0 %0d drained in %0d, counted from %0d",
        global_write, late_c0, late_drain, first_due(global_write) + 1);

    run_until(295);
    focus_session = 9;
    killed_before = visits_killed;
    run_until(rerun_drain);
    if (visits_killed != killed_before)
      fail("T17: a visit counted session 9 before the drain of its second set");
    killed_before = visits_killed;
    run_until(rerun_drain + 30);
    if (visits_killed == killed_before) fail("T17: session 9 never counted after the drain");
    $display("T17: session 9 set in %0d, cleared in 310, set in %0d, counted from %0d", 300,
             rerun_write, first_due(rerun_write) + 1);
    // an account request and a session request written two cycles later: the account request
    // is released alone and chosen before the session request is released
    taken_scopes.delete();
    run_until(total_cycles - 10);
    if (taken_scopes.size() != 2 || taken_scopes[0] != scope_index(
            ScopeAccount, 140
        ) || taken_scopes[1] != scope_index(
            ScopeSession, 63
        ))
      fail($sformatf(
           "passes %p after the account and session requests, expected account 140 then session 63",
           taken_scopes
           ));
  endtask

  // Releases during an account search and releases racing a take. With nothing in flight a
  // request of cycle w is released in w + 36, so the first request of a case is released in r,
  // chosen in r + 2 and offered in r + 3 (session) or r + 5 (account). The second request of the
  // case is written gap cycles after the first.
  typedef struct {
    int first_scope;
    int first_id;
    int second_scope;
    int second_id;
    int gap;
    bit second_pass;
  } race_t;

  localparam int RaceSpacing = 120;

  task automatic run_search_races();
    race_t races[$];
    int base;
    int expected[$];
    // a lower account of the same group, released from the cycle before the choice to the take
    for (int gap = 1; gap <= 5; gap++)
      races.push_back('{ScopeAccount, 10, ScopeAccount, 3, gap, 1'b1});
    // a lower group and a session, released in the cycle of the choice
    races.push_back('{ScopeAccount, 70, ScopeAccount, 3, 2, 1'b1});
    races.push_back('{ScopeAccount, 70, ScopeSession, 5, 2, 1'b1});
    // the chosen account again during its search, in the take cycle and in the cycle after
    races.push_back('{ScopeAccount, 20, ScopeAccount, 20, 2, 1'b0});
    races.push_back('{ScopeAccount, 20, ScopeAccount, 20, 5, 1'b0});
    races.push_back('{ScopeAccount, 20, ScopeAccount, 20, 6, 1'b1});
    // the same race for a session pass, taken in r + 3
    races.push_back('{ScopeSession, 7, ScopeSession, 7, 3, 1'b0});
    races.push_back('{ScopeSession, 7, ScopeSession, 7, 4, 1'b1});

    start_run(RaceSpacing * (races.size() + 1));
    finish_schedule();
    foreach (races[i]) begin
      base = 20 + RaceSpacing * i;
      plan_write(base, races[i].first_scope, races[i].first_id, 1'b1, 1'b1);
      plan_write(base + races[i].gap, races[i].second_scope, races[i].second_id, 1'b1, 1'b1);
    end
    pass_length_max = 20;
    focus_session   = 5;
    focus_account   = 3;
    random_visits   = 1'b0;
    reset_dut();

    foreach (races[i]) begin
      base = 20 + RaceSpacing * i;
      taken_scopes.delete();
      run_until(base + RaceSpacing);
      expected = '{scope_index(races[i].first_scope, races[i].first_id)};
      if (races[i].second_pass) begin
        expected.push_back(scope_index(races[i].second_scope, races[i].second_id));
      end
      if (taken_scopes != expected) begin
        fail($sformatf(
             "race %0d (second request %0d cycles later): passes %p, expected %p",
             i,
             races[i].gap,
             taken_scopes,
             expected
             ));
      end
    end
    $display("%0d release races checked", races.size());
  endtask

  // A host clear and a raise of the same bit in one cycle w: the clear applies first and the
  // raise last, so the bit stays set in the register view and the kill starts a new run, which a
  // visit counts only after the request of cycle w is released in w + 36. The clear of the first
  // account case has MASS_CANCEL and shares its place with the raise, so one account pass follows.
  typedef struct {
    int scope;
    int id;
    bit was_set;
    bit pass;
  } clear_raise_t;

  localparam int ClearRaiseSpacing = 150;

  task automatic run_clear_raise();
    clear_raise_t cases[$];
    int expected_cycles[$];
    cases.push_back('{ScopeGlobal, 0, 1'b1, 1'b0});
    cases.push_back('{ScopeGlobal, 0, 1'b0, 1'b0});
    cases.push_back('{ScopeAccount, 3, 1'b1, 1'b1});
    cases.push_back('{ScopeAccount, 3, 1'b0, 1'b0});
    start_run(ClearRaiseSpacing * (cases.size() + 1));
    finish_schedule();
    foreach (cases[i]) begin
      int write;
      write = 100 + ClearRaiseSpacing * i;
      if (cases[i].was_set) plan_write(write - 80, cases[i].scope, cases[i].id, 1'b1, 1'b0);
      plan_write(write, cases[i].scope, cases[i].id, 1'b0, cases[i].pass);
      stimulus[write].raise = 1'b1;
      stimulus[write].raise_global = cases[i].scope == ScopeGlobal;
      stimulus[write].raise_account = cases[i].id;
      plan_write(write + 60, cases[i].scope, cases[i].id, 1'b0, 1'b0);
      expected_cycles.push_back(write);
    end
    pass_length_max = 20;
    focus_session   = 7;
    focus_account   = 3;
    random_visits   = 1'b0;
    status_account  = 3;
    clear_raise_cycles.delete();
    reset_dut();

    foreach (cases[i]) begin
      int write;
      int killed_before;
      string name;
      write = 100 + ClearRaiseSpacing * i;
      name = $sformatf(
          "%s %0d %s before%s",
          cases[i].scope == ScopeGlobal ? "global" : "account",
          cases[i].id,
          cases[i].was_set ? "set" : "clear",
          cases[i].pass ? ", clear with MASS_CANCEL" : ""
      );
      taken_scopes.delete();

      // the earlier set counts up to the clear, the new run only after its release
      killed_before = visits_killed;
      run_until(write);
      if ((visits_killed != killed_before) != cases[i].was_set)
        fail($sformatf(
             "clear beside a raise, %s: visits before w counted %0d kills",
             name,
             visits_killed - killed_before
             ));
      while (cycle < write + 59) begin
        bit view;
        run_until(cycle + 1);
        view = cases[i].scope == ScopeGlobal ? kill_host.global_kill : kill_host.account_kill;
        if (cycle >= write + ViewDelay && view !== 1'b1)
          fail($sformatf(
               "clear beside a raise, %s: register view %b in w + %0d", name, view, cycle - write));
        if (cycle == write + ViewDelay && kill_host.changed !== 1'b1)
          fail($sformatf("clear beside a raise, %s: no change strobe in w + 4", name));
        if (cycle == write + ViewDelay + VisitLead) killed_before = visits_killed;
        if (cycle == first_due(write) && visits_killed != killed_before)
          fail($sformatf("clear beside a raise, %s: a visit counted the kill before w + 36", name));
      end
      if (visits_killed == killed_before)
        fail($sformatf("clear beside a raise, %s: the raised kill never counted", name));
      run_until(write + 80);
      if (taken_scopes.size() != int'(cases[i].pass)
          || (cases[i].pass && taken_scopes[0] != scope_index(
              cases[i].scope, cases[i].id
          )))
        fail($sformatf("clear beside a raise, %s: passes %p", name, taken_scopes));
    end
    if (clear_raise_cycles != expected_cycles)
      fail($sformatf(
           "clears beside a raise of the same bit in cycles %p, planned %p",
           clear_raise_cycles,
           expected_cycles
           ));
    $display("%0d clears beside a raise of the same bit, in cycles %p", clear_raise_cycles.size(),
             clear_raise_cycles);
    status_account = '0;
  endtask

  task automatic run_stream(int cycles);
    start_run(cycles);
    plan_messages(8, cycles / 3, 20, cycles / 6, cycles / 6 + 400, 250);
    plan_messages(cycles / 3 + 10, cycles - 200, 20, cycles * 3 / 8, cycles * 3 / 8 + 300, 200);
    finish_schedule();
    plan_stream(30, cycles / 4, 2, 10, 60, 20, 4);
    plan_stream(cycles / 4 + 3, cycles / 2, 2, 2, 70, 25, 2);
    plan_stream(cycles / 2 + 5, cycles - 400, 2, 10, 50, 30, 6);
    pass_length_max = 300;
    focus_session   = 0;
    focus_account   = 0;
    random_visits   = 1'b1;
    reset_dut();
    run_cycles(cycles);
  endtask

  int seed;
  int stream_cycles;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", stream_cycles)) stream_cycles = 12000;
    void'($urandom(seed));
    failures = 0;
    overflow_joins = 0;
    queue_releases = 0;
    overflow_releases = 0;
    passes_taken = 0;
    second_passes = 0;
    visits_killed = 0;
    visits_spared = 0;
    worst_wait = 0;
    rst_n = 1'b0;
    status_account = '0;

    run_t3();
    run_search_races();
    run_clear_raise();
    run_stream(stream_cycles);

    $display("%0d requests released from the queue, %0d overflow releases after %0d joins",
             queue_releases, overflow_releases, overflow_joins);
    $display(
        "%0d passes taken, %0d of them over a scope served before, longest wait after due %0d cycles",
        passes_taken, second_passes, worst_wait);
    $display("%0d visits counted a kill, %0d found a kill set that had not yet counted",
             visits_killed, visits_spared);
    if (overflow_joins == 0) fail("the stream never filled the queue");
    if (second_passes == 0) fail("the stream never caused a second pass");
    if (visits_spared == 0) fail("no visit met a kill that had not yet counted");
    if (failures != 0) begin
      $display("%0d failures", failures);
      $display("TEST FAILED");
    end else begin
      $display("TEST PASSED");
    end
    $finish;
  end

endmodule
