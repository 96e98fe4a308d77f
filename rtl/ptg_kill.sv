module ptg_kill
  import ptg_pkg::*;
#(
    parameter int NUM_ACCOUNTS   = DEFAULT_ACCOUNTS,
    parameter bit MASS_CANCEL_EN = 1'b1
) (
    input logic clk,
    input logic rst_n,

    ptg_kill_if.kill          pipeline,
    ptg_kill_host_if.kill     host,
    ptg_frame_if.sink         order_frame,
    ptg_drain_if.sink         drain,
    ptg_walk_kill_if.kill     walk,
    ptg_pass_status_if.source pass_status
);

  localparam int AccountBits = $clog2(NUM_ACCOUNTS);
  localparam int SessionBits = $clog2(NUM_SESSIONS);
  localparam int IdWidth = ACCOUNT_ID_WIDTH + 1;
  localparam logic [IdWidth-1:0] IdLimitSession = IdWidth'(unsigned'(NUM_SESSIONS));
  localparam logic [IdWidth-1:0] IdLimitAccount = IdWidth'(unsigned'(NUM_ACCOUNTS));

  // A write of cycle w is seen by a message with c0 >= w + 4, whose kill state is sampled in c14,
  // so the pipeline view holds the writes of cycles up to now - 18.
  localparam int PipelineDelay = C_KEYS + KILL_VISIBLE_DELAY;
  localparam int LineDepth = PipelineDelay - 1;

  // the walker view needs the writes one cycle older than the pipeline view has applied
  localparam int LineStages = MASS_CANCEL_EN ? LineDepth + 1 : LineDepth;
  localparam int RegisterStage = KILL_VISIBLE_DELAY - 1;

  typedef struct packed {
    logic                        valid;
    logic                        set;
    logic                        mass_cancel;
    kill_scope_e                 scope;
    logic [ACCOUNT_ID_WIDTH-1:0] id;
  } kill_write_t;

  // a cycle can carry a host write and a raise, applied in that order
  typedef struct packed {
    kill_write_t host;
    kill_write_t raise;
  } kill_cycle_t;

  // writes that name a session or account beyond the table, or no scope, are dropped here
  kill_write_t host_write;
  kill_write_t raise_write;
  logic host_scope_known;
  logic host_id_in_range;

  always_comb begin
    case (kill_scope_e'(host.write_data[2:1]))
      KILL_GLOBAL: host_id_in_range = 1'b1;
      KILL_SESSION: host_id_in_range = {1'b0, host.write_data[31:16]} < IdLimitSession;
      KILL_ACCOUNT: host_id_in_range = {1'b0, host.write_data[31:16]} < IdLimitAccount;
      default: host_id_in_range = 1'b0;
    endcase
  end

  assign host_scope_known = host.write_data[2:1] != 2'd3;

  assign host_write.valid = host.write && host_scope_known && host_id_in_range;
  assign host_write.set = host.write_data[0];
  assign host_write.mass_cancel = MASS_CANCEL_EN && host.write_data[3];
  assign host_write.scope = kill_scope_e'(host.write_data[2:1]);
  assign host_write.id = host.write_data[31:16];

  assign raise_write.valid = host.raise
      && (host.raise_global || {1'b0, host.raise_account} < IdLimitAccount);
  assign raise_write.set = 1'b1;
  assign raise_write.mass_cancel = 1'b0;
  assign raise_write.scope = host.raise_global ? KILL_GLOBAL : KILL_ACCOUNT;
  assign raise_write.id = host.raise_account;

  // writes of the last cycles, line[k] holding the writes of cycle now - k
  kill_cycle_t line[1:LineStages];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int k = 1; k <= LineStages; k++) begin
        line[k] <= '0;
      end
    end else begin
      line[1] <= '{host: host_write, raise: raise_write};
      for (int k = 2; k <= LineStages; k++) begin
        line[k] <= line[k-1];
      end
    end
  end

  // pipeline view, every write up to now - 18
  logic                    pipeline_global;
  logic [NUM_SESSIONS-1:0] pipeline_session;
  logic [NUM_ACCOUNTS-1:0] pipeline_account;

  function automatic logic hits_global(input logic valid, input kill_scope_e scope);
    return valid && scope == KILL_GLOBAL;
  endfunction

  function automatic logic hits_session(input logic valid, input kill_scope_e scope);
    return valid && scope == KILL_SESSION;
  endfunction

  function automatic logic hits_account(input logic valid, input kill_scope_e scope,
                                        input logic [ACCOUNT_ID_WIDTH-1:0] id,
                                        input logic [ACCOUNT_ID_WIDTH-1:0] account);
    return valid && scope == KILL_ACCOUNT && id == account;
  endfunction

  kill_cycle_t oldest;

  assign oldest = line[LineDepth];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pipeline_global  <= 1'b0;
      pipeline_session <= '0;
      pipeline_account <= '0;
    end else begin
      if (hits_global(oldest.raise.valid, oldest.raise.scope)) begin
        pipeline_global <= 1'b1;
      end else if (hits_global(oldest.host.valid, oldest.host.scope)) begin
        pipeline_global <= oldest.host.set;
      end
      if (hits_session(oldest.host.valid, oldest.host.scope)) begin
        pipeline_session[oldest.host.id[SessionBits-1:0]] <= oldest.host.set;
      end
      if (oldest.host.valid && oldest.host.scope == KILL_ACCOUNT) begin
        pipeline_account[oldest.host.id[AccountBits-1:0]] <= oldest.host.set;
      end
      if (oldest.raise.valid && oldest.raise.scope == KILL_ACCOUNT) begin
        pipeline_account[oldest.raise.id[AccountBits-1:0]] <= 1'b1;
      end
    end
  end

  assign pipeline.global_kill = pipeline_global;
  assign pipeline.session_kill = pipeline_session;
  assign pipeline.account_kill = {1'b0, pipeline.account} < IdLimitAccount
      && pipeline_account[pipeline.account[AccountBits-1:0]];

  // register view of one account: the pipeline bit corrected by the writes of cycles
  // now - 17 to now - 4, oldest first
  function automatic logic account_view(input logic [ACCOUNT_ID_WIDTH-1:0] account);
    logic value;
    value = pipeline_account[account[AccountBits-1:0]];
    for (int k = LineDepth; k > RegisterStage; k--) begin
      if (hits_account(line[k].host.valid, line[k].host.scope, line[k].host.id, account)) begin
        value = line[k].host.set;
      end
      if (hits_account(line[k].raise.valid, line[k].raise.scope, line[k].raise.id, account)) begin
        value = 1'b1;
      end
    end
    return value;
  endfunction

  // register view of the global and session kills, every write up to now - 4
  logic                           register_global;
  logic        [NUM_SESSIONS-1:0] register_session;
  kill_cycle_t                    visible;

  assign visible = line[RegisterStage];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      register_global  <= 1'b0;
      register_session <= '0;
    end else begin
      if (hits_global(visible.raise.valid, visible.raise.scope)) begin
        register_global <= 1'b1;
      end else if (hits_global(visible.host.valid, visible.host.scope)) begin
        register_global <= visible.host.set;
      end
      if (hits_session(visible.host.valid, visible.host.scope)) begin
        register_session[visible.host.id[SessionBits-1:0]] <= visible.host.set;
      end
    end
  end

  // a kill bit changes when the writes of cycle now - 3 become visible
  logic host_before;
  logic host_changes;
  logic raise_before;
  logic raise_changes;
  logic changed_q;

  always_comb begin
    case (visible.host.scope)
      KILL_GLOBAL: host_before = register_global;
      KILL_SESSION: host_before = register_session[visible.host.id[SessionBits-1:0]];
      KILL_ACCOUNT: host_before = account_view(visible.host.id);
      default: host_before = 1'b0;
    endcase
    host_changes = visible.host.valid && visible.host.set != host_before;

    // the raise sees the host write of the same cycle when both name the same bit
    if (visible.host.valid && visible.host.scope == visible.raise.scope
        && (visible.raise.scope == KILL_GLOBAL || visible.host.id == visible.raise.id)) begin
      raise_before = visible.host.set;
    end else if (visible.raise.scope == KILL_GLOBAL) begin
      raise_before = register_global;
    end else begin
      raise_before = account_view(visible.raise.id);
    end
    raise_changes = visible.raise.valid && !raise_before;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      changed_q <= 1'b0;
    end else begin
      changed_q <= host_changes || raise_changes;
    end
  end

  assign host.global_kill = register_global;
  assign host.session_kill = register_session;
  assign host.account_kill = {1'b0, host.status_account} < IdLimitAccount && account_view(
      host.status_account
  );
  assign host.changed = changed_q;

  // scopes released for service, read by the pass selector and its checker
  logic [NUM_SESSIONS+NUM_ACCOUNTS:0] ready_scopes;

  // mass-cancel passes
  if (MASS_CANCEL_EN) begin : g_pass
    localparam int GroupWidth = NUM_ACCOUNTS < 64 ? NUM_ACCOUNTS : 64;
    localparam int Groups = (NUM_ACCOUNTS + GroupWidth - 1) / GroupWidth;
    localparam int GroupBits = Groups > 1 ? $clog2(Groups) : 1;
    localparam int BitBits = $clog2(GroupWidth);
    localparam int CountWidth = 16;
    localparam int QueueDepth = 32;
    localparam int QueueBits = $clog2(QueueDepth);
    localparam logic [QueueBits:0] QueueFull = (QueueBits + 1)'(QueueDepth);
    localparam int PassWaitWidth = QueueBits + 1;
    localparam int IdBits = AccountBits > SessionBits ? AccountBits : SessionBits;

    // A request enters the queue in w + 3, with the write's kill state, and is present from
    // w + 4 at age 0, so w + 36 is age 32.
    localparam int DueAge = KILL_PASS_DELAY - KILL_VISIBLE_DELAY;
    localparam int AgeWidth = $clog2(DueAge + 1);
    localparam logic [AgeWidth-1:0] DueAgeValue = AgeWidth'(DueAge);

    typedef logic [Groups-1:0][GroupWidth-1:0] account_bits_t;

    if (Groups * GroupWidth != NUM_ACCOUNTS) begin : g_bad_accounts
      $error("ptg_kill NUM_ACCOUNTS must be below 64 or a multiple of 64");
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
      SELECT_GROUP,
      SELECT_WORD,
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

    assign push_request.pass = visible.host.valid && visible.host.mass_cancel;
    assign push_request.host_starts = host_changes && visible.host.set;
    assign push_request.host_scope = visible.host.scope;
    assign push_request.host_id = visible.host.id;
    assign push_request.raise_starts = raise_changes;
    assign push_request.raise_scope = visible.raise.scope;
    assign push_request.raise_id = visible.raise.id;

    assign push = (visible.host.valid && (visible.host.set || visible.host.mass_cancel))
        || visible.raise.valid;
    assign host_clear = visible.host.valid && !visible.host.set;
    assign host_bits = scope_bit(1'b1, visible.host.scope, visible.host.id[IdBits-1:0]);
    assign raise_bits = scope_bit(1'b1, visible.raise.scope, visible.raise.id[IdBits-1:0]);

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
                  queue[entry].host_scope, queue[entry].host_id, visible.host.scope, visible.host.id
              )) begin
            queue[entry].host_starts <= 1'b0;
          end
          if (host_clear && names_scope(
                  queue[entry].raise_scope,
                  queue[entry].raise_id,
                  visible.host.scope,
                  visible.host.id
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
    scope_bits_t ready_bank;
    scope_bits_t released;
    scope_bits_t taken;
    logic        take;

    assign ready_bank = scope_bits_t'(ready_scopes);
    assign released = scope_bit(
        release_head && head_pass, head_scope, head_id
    ) | (overflow_release ? overflow_pass : NoScopes);

    // a pass taken in the cycle of a release serves the released request as well
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        ready_scopes <= '0;
      end else begin
        ready_scopes <= (ready_bank | released) & ~taken;
      end
    end

    // The choice reads a copy of the bits of the cycle before, held while the account search
    // runs, so releases during the search do not change it.
    scope_bits_t                        snapshot;
    logic        [          Groups-1:0] group_any;
    logic                               snapshot_any;
    logic                               choose;
    select_e                            select_state;
    logic        [       GroupBits-1:0] select_group;
    logic        [      GroupWidth-1:0] select_word;
    kill_scope_e                        offer_scope;
    logic        [ACCOUNT_ID_WIDTH-1:0] offer_id;
    logic        [     SessionBits-1:0] first_session;
    logic        [       GroupBits-1:0] first_group;
    logic        [         BitBits-1:0] first_bit;

    assign snapshot_any = snapshot.global_scope || |snapshot.session || |group_any;
    assign choose = select_state == SELECT_IDLE && !walk.pass_active && snapshot_any;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        snapshot  <= '0;
        group_any <= '0;
      end else if (select_state == SELECT_IDLE && !choose) begin
        snapshot <= ready_bank;
        for (int group = 0; group < Groups; group++) begin
          group_any[group] <= |ready_bank.account[group];
        end
      end
    end

    ptg_find_first #(
        .WIDTH(NUM_SESSIONS)
    ) u_first_session (
        .bits (snapshot.session),
        .index(first_session)
    );

    if (Groups > 1) begin : g_groups
      ptg_find_first #(
          .WIDTH(Groups)
      ) u_first_group (
          .bits (group_any),
          .index(first_group)
      );
    end else begin : g_one_group
      assign first_group = '0;
    end

    ptg_find_first #(
        .WIDTH(GroupWidth)
    ) u_first_bit (
        .bits (select_word),
        .index(first_bit)
    );

    assign take  = select_state == SELECT_OFFER && walk.pass_take;
    assign taken = scope_bit(take, offer_scope, offer_id[IdBits-1:0]);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        select_state <= SELECT_IDLE;
        offer_scope  <= KILL_GLOBAL;
        offer_id     <= '0;
        select_group <= '0;
        select_word  <= '0;
      end else begin
        case (select_state)
          SELECT_IDLE: begin
            if (choose) begin
              if (snapshot.global_scope) begin
                select_state <= SELECT_OFFER;
                offer_scope  <= KILL_GLOBAL;
                offer_id     <= '0;
              end else if (|snapshot.session) begin
                select_state <= SELECT_OFFER;
                offer_scope  <= KILL_SESSION;
                offer_id     <= ACCOUNT_ID_WIDTH'(first_session);
              end else begin
                select_state <= SELECT_GROUP;
                select_group <= first_group;
              end
            end
          end
          SELECT_GROUP: begin
            select_state <= SELECT_WORD;
            select_word  <= snapshot.account[select_group];
          end
          SELECT_WORD: begin
            select_state <= SELECT_OFFER;
            offer_scope <= KILL_ACCOUNT;
            offer_id <= (ACCOUNT_ID_WIDTH'(select_group) << BitBits) | ACCOUNT_ID_WIDTH'(first_bit);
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

    // kill state of a visit, the register view of two cycles after the request
    logic          [   SESSION_WIDTH-1:0] visit_session_q;
    logic          [ACCOUNT_ID_WIDTH-1:0] visit_account_q;
    logic          [   SESSION_WIDTH-1:0] visit_word_session;
    logic          [ACCOUNT_ID_WIDTH-1:0] visit_word_account;
    logic          [      GroupWidth-1:0] visit_word;
    logic          [      GroupWidth-1:0] visit_overflow_word;
    account_bits_t                        pipeline_groups;
    logic                                 visit_killed_q;

    assign pipeline_groups = account_bits_t'(pipeline_account);

    always_ff @(posedge clk) begin
      visit_session_q     <= walk.visit_session;
      visit_account_q     <= walk.visit_account;
      visit_word_session  <= visit_session_q;
      visit_word_account  <= visit_account_q;
      visit_word          <= pipeline_groups[group_of(visit_account_q[AccountBits-1:0])];
      visit_overflow_word <= overflow_set.account[group_of(visit_account_q[AccountBits-1:0])];
    end

    // the word missed the write applied at the end of its cycle, which now sits one stage past
    // the pipeline end
    function automatic logic walker_account_view(input logic [ACCOUNT_ID_WIDTH-1:0] account,
                                                 input logic pipeline_value);
      logic value;
      value = pipeline_value;
      for (int k = LineStages; k > RegisterStage; k--) begin
        if (hits_account(line[k].host.valid, line[k].host.scope, line[k].host.id, account)) begin
          value = line[k].host.set;
        end
        if (hits_account(line[k].raise.valid, line[k].raise.scope, line[k].raise.id, account)) begin
          value = 1'b1;
        end
      end
      return value;
    endfunction

    // The overflow word likewise missed the changes at the end of its cycle: a release empties
    // the set and a join adds to it.
    logic                               overflow_released_q;
    logic                               join_host_q;
    logic                               join_raise_q;
    kill_scope_e                        join_host_scope_q;
    kill_scope_e                        join_raise_scope_q;
    logic        [ACCOUNT_ID_WIDTH-1:0] join_host_id_q;
    logic        [ACCOUNT_ID_WIDTH-1:0] join_raise_id_q;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        overflow_released_q <= 1'b0;
        join_host_q         <= 1'b0;
        join_raise_q        <= 1'b0;
      end else begin
        overflow_released_q <= overflow_release;
        join_host_q         <= push_overflow && push_request.host_starts;
        join_raise_q        <= push_overflow && push_request.raise_starts;
      end
    end

    always_ff @(posedge clk) begin
      join_host_scope_q  <= push_request.host_scope;
      join_host_id_q     <= push_request.host_id;
      join_raise_scope_q <= push_request.raise_scope;
      join_raise_id_q    <= push_request.raise_id;
    end

    // runs not yet released, for the three kills of the visited order
    function automatic logic run_waits(input kill_scope_e scope,
                                       input logic [ACCOUNT_ID_WIDTH-1:0] id);
      logic waits;
      waits = 1'b0;
      for (int entry = 0; entry < QueueDepth; entry++) begin
        if (queue[entry].host_starts && names_scope(
                queue[entry].host_scope, queue[entry].host_id, scope, id
            )) begin
          waits = 1'b1;
        end
        if (queue[entry].raise_starts && names_scope(
                queue[entry].raise_scope, queue[entry].raise_id, scope, id
            )) begin
          waits = 1'b1;
        end
      end
      return waits;
    endfunction

    logic global_waits;
    logic session_waits;
    logic account_waits;
    logic account_overflow;

    assign account_overflow = (visit_overflow_word[visit_word_account[BitBits-1:0]]
        && !overflow_released_q)
        || (join_host_q && names_scope(
        join_host_scope_q, join_host_id_q, KILL_ACCOUNT, visit_word_account
    )) || (join_raise_q && names_scope(
        join_raise_scope_q, join_raise_id_q, KILL_ACCOUNT, visit_word_account
    ));

    assign global_waits = overflow_set.global_scope || run_waits(KILL_GLOBAL, '0);
    assign session_waits = overflow_set.session[visit_word_session] || run_waits(
        KILL_SESSION, ACCOUNT_ID_WIDTH'(visit_word_session)
    );
    assign account_waits = account_overflow || run_waits(KILL_ACCOUNT, visit_word_account);

    always_ff @(posedge clk) begin
      visit_killed_q <= (register_global && !global_waits)
          || (register_session[visit_word_session] && !session_waits)
          || ({1'b0, visit_word_account} < IdLimitAccount && walker_account_view(
          visit_word_account, visit_word[visit_word_account[BitBits-1:0]]) && !account_waits);
    end

    assign walk.visit_killed = visit_killed_q;

    // status, where the lines ahead of the queue and the lag of the ready flags are covered
    logic              line_passes;
    logic              release_passes;
    logic [       1:0] released_q;
    logic              ready_global_q;
    logic              ready_session_q;
    logic [Groups-1:0] ready_groups_q;
    logic              pending_q;

    always_comb begin
      line_passes = 1'b0;
      for (int k = 1; k <= RegisterStage; k++) begin
        line_passes |= line[k].host.valid && line[k].host.mass_cancel;
      end
    end

    assign release_passes = (release_head && head_pass) || (overflow_release && overflow_passes);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        released_q      <= '0;
        ready_global_q  <= 1'b0;
        ready_session_q <= 1'b0;
        ready_groups_q  <= '0;
        pending_q       <= 1'b0;
      end else begin
        released_q      <= {released_q[0], release_passes};
        ready_global_q  <= ready_bank.global_scope;
        ready_session_q <= |ready_bank.session;
        for (int group = 0; group < Groups; group++) begin
          ready_groups_q[group] <= |ready_bank.account[group];
        end
        pending_q <= line_passes || queue_passes != '0 || overflow_passes || release_passes
            || |released_q || ready_global_q || ready_session_q || |ready_groups_q;
      end
    end

    assign pass_status.pass_active  = walk.pass_active;
    assign pass_status.pass_pending = pending_q;
    assign pass_status.pass_done    = walk.pass_done;
    assign pass_status.cancel_built = walk.cancel_built;
  end else begin : g_no_pass
    assign ready_scopes = '0;
    assign walk.pass_valid = 1'b0;
    assign walk.pass_scope = KILL_GLOBAL;
    assign walk.pass_id = '0;
    assign walk.visit_killed = 1'b0;
    assign pass_status.pass_active = 1'b0;
    assign pass_status.pass_pending = 1'b0;
    assign pass_status.pass_done = 1'b0;
    assign pass_status.cancel_built = 1'b0;
  end

endmodule
