module ptg_kill_pass
  import ptg_pkg::*;
#(
    parameter int NUM_ACCOUNTS = DEFAULT_ACCOUNTS
) (
    input logic clk,
    input logic rst_n,

    ptg_kill_state_if.pass    state,
    ptg_frame_if.sink         order_frame,
    ptg_drain_if.sink         drain,
    ptg_walk_kill_if.kill     walk,
    ptg_pass_status_if.source pass_status
);

  localparam int AccountBits = $clog2(NUM_ACCOUNTS);
  localparam int SessionBits = $clog2(NUM_SESSIONS);
  localparam int IdBits = AccountBits > SessionBits ? AccountBits : SessionBits;
  localparam int GroupWidth = NUM_ACCOUNTS < 64 ? NUM_ACCOUNTS : 64;
  localparam int Groups = (NUM_ACCOUNTS + GroupWidth - 1) / GroupWidth;
  localparam int GroupBits = Groups > 1 ? $clog2(Groups) : 1;
  localparam int BitBits = $clog2(GroupWidth);
  localparam int CountWidth = 16;
  localparam int QueueDepth = 32;
  localparam int QueueBits = $clog2(QueueDepth);
  localparam logic [QueueBits:0] QueueFull = (QueueBits + 1)'(QueueDepth);
  localparam int PassWaitWidth = QueueBits + 1;

  // A request enters the queue in w + 3, with the write's kill state, and is present from
  // w + 4 at age 0, so w + 36 is age 32.
  localparam int DueAge = KILL_PASS_DELAY - KILL_VISIBLE_DELAY;
  localparam int AgeWidth = $clog2(DueAge + 1);
  localparam logic [AgeWidth-1:0] DueAgeValue = AgeWidth'(DueAge);

  typedef logic [Groups-1:0][GroupWidth-1:0] account_bits_t;

  if (Groups * GroupWidth != NUM_ACCOUNTS) begin : g_bad_accounts
    $error("ptg_kill_pass NUM_ACCOUNTS must be below 64 or a multiple of 64");
  end

  function automatic logic [GroupBits-1:0] group_of(input logic [AccountBits-1:0] id);
    return GroupBits'(id >> BitBits);
  endfunction

  typedef struct packed {
    logic                    global_scope;
    logic [NUM_SESSIONS-1:0] session;
    account_bits_t           account;
  } scope_bits_t;

  localparam scope_bits_t NoScopes = '0;

  function automatic scope_bits_t scope_bit(input logic valid, input kill_scope_e scope,
                                            input logic [IdBits-1:0] id);
    scope_bits_t bits;
    bits = '0;
    if (valid) begin
      case (scope)
        KILL_GLOBAL: bits.global_scope = 1'b1;
        KILL_SESSION: bits.session[id[SessionBits-1:0]] = 1'b1;
        KILL_ACCOUNT: bits.account[group_of(id[AccountBits-1:0])][id[BitBits-1:0]] = 1'b1;
        default: bits = '0;
      endcase
    end
    return bits;
  endfunction

  function automatic logic names_scope(
      input kill_scope_e scope, input logic [ACCOUNT_ID_WIDTH-1:0] id, input kill_scope_e other,
      input logic [ACCOUNT_ID_WIDTH-1:0] other_id);
    return scope == other && (scope == KILL_GLOBAL || id == other_id);
  endfunction

  // A set that finds its kill clear starts the run that the walker waits on. A clear of the
  // kill ends the run, so it withdraws the set from the queue and the overflow set.
  typedef struct packed {
    logic                        pass;
    logic                        host_starts;
    kill_scope_e                 host_scope;
    logic [ACCOUNT_ID_WIDTH-1:0] host_id;
    logic                        raise_starts;
    kill_scope_e                 raise_scope;
    logic [ACCOUNT_ID_WIDTH-1:0] raise_id;
  } request_t;

  typedef enum logic [1:0] {
    SELECT_IDLE,
    SELECT_BIT,
    SELECT_ACCOUNT,
    SELECT_OFFER
  } select_e;

  // message counts for the due rule
  logic [CountWidth-1:0] started_count;
  logic [CountWidth-1:0] done_count;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      started_count <= '0;
      done_count    <= '0;
    end else begin
      started_count <= started_count + CountWidth'(order_frame.start);
      done_count    <= done_count + CountWidth'(drain.message_done);
    end
  end

  // request of the writes of cycle now - 3
  request_t    push_request;
  logic        push;
  logic        push_queue;
  logic        push_overflow;
  logic        host_clear;
  scope_bits_t host_bits;
  scope_bits_t raise_bits;

  assign push_request.pass = state.host_valid && state.host_mass_cancel;
  assign push_request.host_starts = state.host_starts;
  assign push_request.host_scope = state.host_scope;
  assign push_request.host_id = state.host_id;
  assign push_request.raise_starts = state.raise_starts;
  assign push_request.raise_scope = state.raise_scope;
  assign push_request.raise_id = state.raise_id;

  assign push = (state.host_valid && (state.host_set || state.host_mass_cancel))
      || state.raise_valid;
  assign host_clear = state.host_valid && !state.host_set;
  assign host_bits = scope_bit(1'b1, state.host_scope, state.host_id[IdBits-1:0]);
  assign raise_bits = scope_bit(1'b1, state.raise_scope, state.raise_id[IdBits-1:0]);

  // request queue
  request_t                        queue        [QueueDepth];
  logic        [     AgeWidth-1:0] queue_age    [QueueDepth];
  logic        [   CountWidth-1:0] queue_target [QueueDepth];
  logic        [    QueueBits-1:0] queue_head;
  logic        [    QueueBits-1:0] queue_tail;
  logic        [      QueueBits:0] queue_count;
  logic        [PassWaitWidth-1:0] queue_passes;
  logic                            head_pass;
  kill_scope_e                     head_scope;
  logic        [       IdBits-1:0] head_id;
  logic        [   CountWidth-1:0] head_lead;
  logic                            release_head;

  assign head_pass = queue[queue_head].pass;
  assign head_scope = queue[queue_head].host_scope;
  assign head_id = queue[queue_head].host_id[IdBits-1:0];
  assign head_lead = done_count - queue_target[queue_head];

  // the counts wrap, and fewer than 2^15 messages are ever in flight
  assign release_head = queue_count != '0 && queue_age[queue_head] == DueAgeValue
      && !head_lead[CountWidth-1];

  assign push_queue = push && (queue_count != QueueFull || release_head);
  assign push_overflow = push && !push_queue;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queue_head   <= '0;
      queue_tail   <= '0;
      queue_count  <= '0;
      queue_passes <= '0;
      for (int entry = 0; entry < QueueDepth; entry++) begin
        queue[entry].host_starts  <= 1'b0;
        queue[entry].raise_starts <= 1'b0;
        queue_age[entry]          <= '0;
      end
    end else begin
      for (int entry = 0; entry < QueueDepth; entry++) begin
        if (queue_age[entry] != DueAgeValue) begin
          queue_age[entry] <= queue_age[entry] + 1'b1;
        end
        if (host_clear && names_scope(
                queue[entry].host_scope, queue[entry].host_id, state.host_scope, state.host_id
            )) begin
          queue[entry].host_starts <= 1'b0;
        end
        if (host_clear && names_scope(
                queue[entry].raise_scope, queue[entry].raise_id, state.host_scope, state.host_id
            )) begin
          queue[entry].raise_starts <= 1'b0;
        end
      end

      // a released entry keeps no run, so it never matches a visit
      if (release_head) begin
        queue[queue_head].host_starts  <= 1'b0;
        queue[queue_head].raise_starts <= 1'b0;
        queue_head                     <= queue_head + 1'b1;
      end
      if (push_queue) begin
        queue[queue_tail]     <= push_request;
        queue_age[queue_tail] <= '0;
        queue_tail            <= queue_tail + 1'b1;
      end
      queue_count <= queue_count + (QueueBits + 1)'(push_queue) - (QueueBits + 1)'(release_head);
      queue_passes <= queue_passes + PassWaitWidth'(push_queue && push_request.pass)
          - PassWaitWidth'(release_head && head_pass);
    end
  end

  // overflow set, released with the rule of its newest request
  scope_bits_t                  overflow_pass;
  scope_bits_t                  overflow_set;
  logic                         overflow_any;
  logic                         overflow_passes;
  logic        [  AgeWidth-1:0] overflow_age;
  logic        [CountWidth-1:0] overflow_target;
  logic        [CountWidth-1:0] overflow_lead;
  logic                         overflow_release;
  scope_bits_t                  overflow_kept;

  assign overflow_lead = done_count - overflow_target;
  assign overflow_release = overflow_any && overflow_age == DueAgeValue
      && !overflow_lead[CountWidth-1];
  assign overflow_kept = overflow_release ? NoScopes : overflow_set;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      overflow_pass   <= '0;
      overflow_set    <= '0;
      overflow_any    <= 1'b0;
      overflow_passes <= 1'b0;
      overflow_age    <= '0;
    end else begin
      overflow_pass <= (overflow_release ? NoScopes : overflow_pass)
          | (push_overflow && push_request.pass ? host_bits : NoScopes);
      overflow_set <= (overflow_kept & ~(host_clear ? host_bits : NoScopes))
          | (push_overflow && push_request.host_starts ? host_bits : NoScopes)
          | (push_overflow && push_request.raise_starts ? raise_bits : NoScopes);
      overflow_any <= (overflow_any && !overflow_release) || push_overflow;
      overflow_passes <= (overflow_passes && !overflow_release)
          || (push_overflow && push_request.pass);
      if (push_overflow) begin
        overflow_age <= '0;
      end else if (overflow_any && overflow_age != DueAgeValue) begin
        overflow_age <= overflow_age + 1'b1;
      end
    end
  end

  // Message counts are taken two cycles after the push, in w + 5, when the count holds every
  // message with c0 <= w + 3.
  logic [1:0] capture_valid;
  logic [1:0] capture_overflow;
  logic [QueueBits-1:0] capture_entry[2];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      capture_valid    <= '0;
      capture_overflow <= '0;
    end else begin
      capture_valid    <= {capture_valid[0], push};
      capture_overflow <= {capture_overflow[0], push_overflow};
    end
  end

  always_ff @(posedge clk) begin
    capture_entry[0] <= queue_tail;
    capture_entry[1] <= capture_entry[0];
    if (capture_valid[1] && capture_overflow[1]) begin
      overflow_target <= started_count;
    end
    if (capture_valid[1] && !capture_overflow[1]) begin
      queue_target[capture_entry[1]] <= started_count;
    end
  end

  // pending-pass bits
  scope_bits_t                 ready_scopes;
  scope_bits_t                 released;
  scope_bits_t                 taken;
  logic                        take;
  logic        [   Groups-1:0] ready_groups;
  logic        [GroupBits-1:0] ready_first_group;

  assign released = scope_bit(
      release_head && head_pass, head_scope, head_id
  ) | (overflow_release ? overflow_pass : NoScopes);

  // a pass taken in the cycle of a release serves the released request as well
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ready_scopes <= '0;
    end else begin
      ready_scopes <= (ready_scopes | released) & ~taken;
    end
  end

  always_comb begin
    for (int group = 0; group < Groups; group++) begin
      ready_groups[group] = |ready_scopes.account[group];
    end
  end

  if (Groups > 1) begin : g_groups
    ptg_find_first #(
        .WIDTH(Groups)
    ) u_first_group (
        .bits (ready_groups),
        .index(ready_first_group)
    );
  end else begin : g_one_group
    assign ready_first_group = '0;
  end

  // The choice reads the bits of the cycle before, reduced to the global and session bits, the
  // group flags and the first ready group's word. These copies are held while the account search
  // runs, so releases during the search do not change it. Bits are cleared only by a take, so
  // the offered scope is still ready when the walker takes it.
  logic                               choice_global;
  logic        [    NUM_SESSIONS-1:0] choice_session;
  logic        [          Groups-1:0] choice_groups;
  logic        [       GroupBits-1:0] choice_group;
  logic        [      GroupWidth-1:0] choice_word;
  logic                               choice_any;
  logic                               choose;
  select_e                            select_state;
  logic        [         BitBits-1:0] select_bit;
  kill_scope_e                        offer_scope;
  logic        [ACCOUNT_ID_WIDTH-1:0] offer_id;
  logic        [     SessionBits-1:0] first_session;
  logic        [         BitBits-1:0] first_bit;

  assign choice_any = choice_global || |choice_session || |choice_groups;
  assign choose = select_state == SELECT_IDLE && !walk.pass_active && choice_any;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      choice_global  <= 1'b0;
      choice_session <= '0;
      choice_groups  <= '0;
      choice_group   <= '0;
      choice_word    <= '0;
    end else if (select_state == SELECT_IDLE && !choose) begin
      choice_global  <= ready_scopes.global_scope;
      choice_session <= ready_scopes.session;
      choice_groups  <= ready_groups;
      choice_group   <= ready_first_group;
      choice_word    <= ready_scopes.account[ready_first_group];
    end
  end

  ptg_find_first #(
      .WIDTH(NUM_SESSIONS)
  ) u_first_session (
      .bits (choice_session),
      .index(first_session)
  );

  ptg_find_first #(
      .WIDTH(GroupWidth)
  ) u_first_bit (
      .bits (choice_word),
      .index(first_bit)
  );

  assign take  = select_state == SELECT_OFFER && walk.pass_take;
  assign taken = scope_bit(take, offer_scope, offer_id[IdBits-1:0]);

  // an account offer keeps the three-cycle search of the specification
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      select_state <= SELECT_IDLE;
      offer_scope  <= KILL_GLOBAL;
      offer_id     <= '0;
      select_bit   <= '0;
    end else begin
      case (select_state)
        SELECT_IDLE: begin
          if (choose) begin
            if (choice_global) begin
              select_state <= SELECT_OFFER;
              offer_scope  <= KILL_GLOBAL;
              offer_id     <= '0;
            end else if (|choice_session) begin
              select_state <= SELECT_OFFER;
              offer_scope  <= KILL_SESSION;
              offer_id     <= ACCOUNT_ID_WIDTH'(first_session);
            end else begin
              select_state <= SELECT_BIT;
            end
          end
        end
        SELECT_BIT: begin
          select_state <= SELECT_ACCOUNT;
          select_bit   <= first_bit;
        end
        SELECT_ACCOUNT: begin
          select_state <= SELECT_OFFER;
          offer_scope <= KILL_ACCOUNT;
          offer_id <= (ACCOUNT_ID_WIDTH'(choice_group) << BitBits) | ACCOUNT_ID_WIDTH'(select_bit);
        end
        SELECT_OFFER: begin
          if (walk.pass_take) begin
            select_state <= SELECT_IDLE;
          end
        end
        default: select_state <= SELECT_IDLE;
      endcase
    end
  end

  assign walk.pass_valid = select_state == SELECT_OFFER;
  assign walk.pass_scope = offer_scope;
  assign walk.pass_id    = offer_id;

  // status, where the lines ahead of the queue and the lag of the ready flags are covered
  logic              release_passes;
  logic [       1:0] released_q;
  logic              ready_global_q;
  logic              ready_session_q;
  logic [Groups-1:0] ready_groups_q;
  logic              pending_q;

  assign release_passes = (release_head && head_pass) || (overflow_release && overflow_passes);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      released_q      <= '0;
      ready_global_q  <= 1'b0;
      ready_session_q <= 1'b0;
      ready_groups_q  <= '0;
      pending_q       <= 1'b0;
    end else begin
      released_q <= {released_q[0], release_passes};
      ready_global_q <= ready_scopes.global_scope;
      ready_session_q <= |ready_scopes.session;
      ready_groups_q <= ready_groups;
      pending_q <= state.passes_written || queue_passes != '0 || overflow_passes
          || release_passes || |released_q || ready_global_q || ready_session_q
          || |ready_groups_q;
    end
  end

  assign pass_status.pass_active  = walk.pass_active;
  assign pass_status.pass_pending = pending_q;
  assign pass_status.pass_done    = walk.pass_done;
  assign pass_status.cancel_built = walk.cancel_built;

  // Kill state of a visit of cycle c, answered in c + 3 from the register view of c + 2. The
  // queue is compared with the visit's scopes in c + 1, and the changes of that cycle are applied
  // in c + 2: a release drops the head entry, and a push or an overflow join adds its runs. A
  // clear withdraws runs as well, but then the kill itself reads clear in c + 2.
  logic [   SESSION_WIDTH-1:0] visit_session_q;
  logic [ACCOUNT_ID_WIDTH-1:0] visit_account_q;
  logic [   SESSION_WIDTH-1:0] visit_word_session;
  logic [ACCOUNT_ID_WIDTH-1:0] visit_word_account;
  logic [      GroupWidth-1:0] visit_overflow_word;
  logic                        visit_killed_q;

  always_ff @(posedge clk) begin
    visit_session_q     <= walk.visit_session;
    visit_account_q     <= walk.visit_account;
    visit_word_session  <= visit_session_q;
    visit_word_account  <= visit_account_q;
    visit_overflow_word <= overflow_set.account[group_of(visit_account_q[AccountBits-1:0])];
  end

  assign state.view_account = visit_account_q;

  // runs in the queue per scope of the visit, the head entry apart
  typedef struct packed {
    logic global_scope;
    logic session;
    logic account;
  } visit_waits_t;

  function automatic visit_waits_t run_waits(input logic starts, input kill_scope_e scope,
                                             input logic [ACCOUNT_ID_WIDTH-1:0] id);
    visit_waits_t waits;
    waits.global_scope = starts && scope == KILL_GLOBAL;
    waits.session = starts &&
        names_scope(scope, id, KILL_SESSION, ACCOUNT_ID_WIDTH'(visit_session_q));
    waits.account = starts && names_scope(scope, id, KILL_ACCOUNT, visit_account_q);
    return waits;
  endfunction

  visit_waits_t                        entry_waits          [QueueDepth];
  visit_waits_t                        others_wait;
  visit_waits_t                        others_wait_q;
  visit_waits_t                        head_waits_q;
  logic                                head_released_q;
  logic                                overflow_released_q;
  logic                                pushed_host_q;
  logic                                pushed_raise_q;
  kill_scope_e                         pushed_host_scope_q;
  kill_scope_e                         pushed_raise_scope_q;
  logic         [ACCOUNT_ID_WIDTH-1:0] pushed_host_id_q;
  logic         [ACCOUNT_ID_WIDTH-1:0] pushed_raise_id_q;

  always_comb begin
    others_wait = '0;
    for (int entry = 0; entry < QueueDepth; entry++) begin
      entry_waits[entry] =
          run_waits(queue[entry].host_starts, queue[entry].host_scope, queue[entry].host_id) |
          run_waits(queue[entry].raise_starts, queue[entry].raise_scope, queue[entry].raise_id);
      if (QueueBits'(unsigned'(entry)) != queue_head) begin
        others_wait |= entry_waits[entry];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_released_q     <= 1'b0;
      overflow_released_q <= 1'b0;
      pushed_host_q       <= 1'b0;
      pushed_raise_q      <= 1'b0;
    end else begin
      head_released_q     <= release_head;
      overflow_released_q <= overflow_release;
      pushed_host_q       <= push && push_request.host_starts;
      pushed_raise_q      <= push && push_request.raise_starts;
    end
  end

  always_ff @(posedge clk) begin
    others_wait_q        <= others_wait;
    head_waits_q         <= entry_waits[queue_head];
    pushed_host_scope_q  <= push_request.host_scope;
    pushed_host_id_q     <= push_request.host_id;
    pushed_raise_scope_q <= push_request.raise_scope;
    pushed_raise_id_q    <= push_request.raise_id;
  end

  function automatic logic pushed_run(input kill_scope_e scope,
                                      input logic [ACCOUNT_ID_WIDTH-1:0] id);
    return (pushed_host_q && names_scope(pushed_host_scope_q, pushed_host_id_q, scope, id)) ||
        (pushed_raise_q && names_scope(pushed_raise_scope_q, pushed_raise_id_q, scope, id));
  endfunction

  visit_waits_t queue_waits;
  logic         global_waits;
  logic         session_waits;
  logic         account_waits;

  assign queue_waits = head_released_q ? others_wait_q : others_wait_q | head_waits_q;

  assign global_waits = overflow_set.global_scope || queue_waits.global_scope || pushed_run(
      KILL_GLOBAL, '0
  );
  assign session_waits = overflow_set.session[visit_word_session] || queue_waits.session
      || pushed_run(
      KILL_SESSION, ACCOUNT_ID_WIDTH'(visit_word_session)
  );
  assign account_waits = (visit_overflow_word[visit_word_account[BitBits-1:0]]
      && !overflow_released_q) || queue_waits.account
      || pushed_run(
      KILL_ACCOUNT, visit_word_account
  );

  always_ff @(posedge clk) begin
    visit_killed_q <= (state.global_kill && !global_waits)
        || (state.session_kill[visit_word_session] && !session_waits)
        || (state.view_account_kill && !account_waits);
  end

  assign walk.visit_killed = visit_killed_q;

endmodule
