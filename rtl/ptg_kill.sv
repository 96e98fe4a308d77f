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
  assign host_write.scope = kill_scope_e'(host.write_data[2:1]);
  assign host_write.id = host.write_data[31:16];

  assign raise_write.valid = host.raise
      && (host.raise_global || {1'b0, host.raise_account} < IdLimitAccount);
  assign raise_write.set = 1'b1;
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
    localparam int AgeWidth = $clog2(KILL_PASS_DELAY + 1);
    localparam int TargetAge = KILL_VISIBLE_DELAY;
    localparam logic [AgeWidth-1:0] ReleaseAge = AgeWidth'(KILL_PASS_DELAY - 1);
    localparam logic [AgeWidth-1:0] CaptureAge = AgeWidth'(TargetAge);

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

    typedef enum logic [2:0] {
      SELECT_IDLE,
      SELECT_GROUP,
      SELECT_WORD,
      SELECT_OFFER,
      SELECT_SETTLE
    } select_e;

    // requests of this cycle
    scope_bits_t request;
    logic        request_valid;

    assign request_valid = host_write.valid && host.write_data[3];

    always_comb begin
      request = '0;
      if (request_valid) begin
        case (host_write.scope)
          KILL_GLOBAL: request.global_scope = 1'b1;
          KILL_SESSION: request.session[host_write.id[SessionBits-1:0]] = 1'b1;
          KILL_ACCOUNT:
          request.account[group_of(host_write.id[AccountBits-1:0])][host_write.id[BitBits-1:0]] =
              1'b1;
          default: request = '0;
        endcase
      end
    end

    // message counts for the start rule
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

    // Requests collect in the open bank, which is sealed while no other bank waits. Each bank ages
    // from its last write w: it is released to the ready bank from w + 36 on, once every message
    // that started by w + 4 (counted five cycles after the write) has drained.
    scope_bits_t                  open_bank;
    scope_bits_t                  sealed_bank;
    scope_bits_t                  ready_bank;
    logic                         open_any;
    logic        [  AgeWidth-1:0] open_age;
    logic        [CountWidth-1:0] open_target;
    logic                         open_target_valid;
    logic                         open_capture;
    logic                         sealed_any;
    logic        [  AgeWidth-1:0] sealed_age;
    logic        [CountWidth-1:0] sealed_target;
    logic                         sealed_target_valid;
    logic                         sealed_capture;
    logic        [CountWidth-1:0] done_lead;
    logic                         release_bank;
    logic                         seal;
    logic                         take;
    scope_bits_t                  taken;

    // the counts wrap, and fewer than 2^15 messages are ever in flight
    assign done_lead = done_count - sealed_target;
    assign open_capture = open_any && open_age == CaptureAge;
    assign sealed_capture = sealed_any && sealed_age == CaptureAge && !sealed_target_valid;
    assign release_bank = sealed_any && sealed_target_valid && sealed_age >= ReleaseAge
        && !done_lead[CountWidth-1];
    assign seal = open_any && (!sealed_any || release_bank);

    assign ready_bank = scope_bits_t'(ready_scopes);

    // A pass taken in the cycle its scope is released serves the released request as well.
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        open_bank    <= '0;
        ready_scopes <= '0;
        open_any     <= 1'b0;
      end else begin
        open_bank    <= (seal ? NoScopes : open_bank) | request;
        open_any     <= (open_any && !seal) || request_valid;
        ready_scopes <= (ready_bank | (release_bank ? sealed_bank : NoScopes)) & ~taken;
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        open_age          <= '0;
        open_target_valid <= 1'b0;
      end else if (request_valid) begin
        open_age          <= '0;
        open_target_valid <= 1'b0;
      end else if (open_any) begin
        if (open_age != ReleaseAge) begin
          open_age <= open_age + 1'b1;
        end
        if (open_capture) begin
          open_target_valid <= 1'b1;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (open_capture) begin
        open_target <= started_count;
      end
    end

    // the sealed bank keeps the age and count target of the open bank it was
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        sealed_bank         <= '0;
        sealed_any          <= 1'b0;
        sealed_age          <= '0;
        sealed_target_valid <= 1'b0;
      end else if (seal) begin
        sealed_bank         <= open_bank;
        sealed_any          <= 1'b1;
        sealed_age          <= open_age == ReleaseAge ? ReleaseAge : open_age + 1'b1;
        sealed_target_valid <= open_target_valid || open_capture;
      end else if (release_bank) begin
        sealed_bank <= '0;
        sealed_any  <= 1'b0;
      end else if (sealed_any) begin
        if (sealed_age != ReleaseAge) begin
          sealed_age <= sealed_age + 1'b1;
        end
        if (sealed_capture) begin
          sealed_target_valid <= 1'b1;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (seal) begin
        sealed_target <= open_capture ? started_count : open_target;
      end else if (sealed_capture) begin
        sealed_target <= started_count;
      end
    end

    // find-first over the ready bank, one level per cycle
    logic        [          Groups-1:0] group_any;
    select_e                            select_state;
    logic        [       GroupBits-1:0] select_group;
    logic        [      GroupWidth-1:0] select_word;
    kill_scope_e                        offer_scope;
    logic        [ACCOUNT_ID_WIDTH-1:0] offer_id;

    always_ff @(posedge clk) begin
      for (int group = 0; group < Groups; group++) begin
        group_any[group] <= |ready_bank.account[group];
      end
    end

    function automatic logic [5:0] first_session(input logic [NUM_SESSIONS-1:0] bits);
      logic [5:0] index;
      index = '0;
      for (int bit_index = NUM_SESSIONS - 1; bit_index >= 0; bit_index--) begin
        if (bits[bit_index]) index = 6'(unsigned'(bit_index));
      end
      return index;
    endfunction

    function automatic logic [GroupBits-1:0] first_group(input logic [Groups-1:0] bits);
      logic [GroupBits-1:0] index;
      index = '0;
      for (int group = Groups - 1; group >= 0; group--) begin
        if (bits[group]) index = GroupBits'(unsigned'(group));
      end
      return index;
    endfunction

    function automatic logic [BitBits-1:0] first_bit(input logic [GroupWidth-1:0] bits);
      logic [BitBits-1:0] index;
      index = '0;
      for (int bit_index = GroupWidth - 1; bit_index >= 0; bit_index--) begin
        if (bits[bit_index]) index = BitBits'(unsigned'(bit_index));
      end
      return index;
    endfunction

    assign take = select_state == SELECT_OFFER && walk.pass_take;

    always_comb begin
      taken = '0;
      if (take) begin
        case (offer_scope)
          KILL_GLOBAL: taken.global_scope = 1'b1;
          KILL_SESSION: taken.session[offer_id[SessionBits-1:0]] = 1'b1;
          KILL_ACCOUNT:
          taken.account[group_of(offer_id[AccountBits-1:0])][offer_id[BitBits-1:0]] = 1'b1;
          default: taken = '0;
        endcase
      end
    end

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
            if (ready_bank.global_scope) begin
              select_state <= SELECT_OFFER;
              offer_scope  <= KILL_GLOBAL;
              offer_id     <= '0;
            end else if (|ready_bank.session) begin
              select_state <= SELECT_OFFER;
              offer_scope  <= KILL_SESSION;
              offer_id     <= ACCOUNT_ID_WIDTH'(first_session(ready_bank.session));
            end else if (|group_any) begin
              select_state <= SELECT_GROUP;
              select_group <= first_group(group_any);
            end
          end
          SELECT_GROUP: begin
            select_state <= SELECT_WORD;
            select_word  <= ready_bank.account[select_group];
          end
          SELECT_WORD: begin
            select_state <= SELECT_OFFER;
            offer_scope <= KILL_ACCOUNT;
            offer_id <= (ACCOUNT_ID_WIDTH'(select_group) << BitBits) | ACCOUNT_ID_WIDTH'(first_bit(
                select_word
            ));
          end
          SELECT_OFFER: begin
            if (walk.pass_take) begin
              select_state <= SELECT_SETTLE;
            end
          end
          SELECT_SETTLE: select_state <= SELECT_IDLE;
          default: select_state <= SELECT_IDLE;
        endcase

        // A release can bring a scope that outranks the one being chosen or offered, so the
        // search starts again once the group flags hold the release. Only a release adds scopes,
        // so the offer is always the first scope of the ready bank.
        if (release_bank) begin
          select_state <= SELECT_SETTLE;
        end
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
    account_bits_t                        pipeline_groups;
    logic                                 visit_killed_q;

    assign pipeline_groups = account_bits_t'(pipeline_account);

    always_ff @(posedge clk) begin
      visit_session_q    <= walk.visit_session;
      visit_account_q    <= walk.visit_account;
      visit_word_session <= visit_session_q;
      visit_word_account <= visit_account_q;
      visit_word         <= pipeline_groups[group_of(visit_account_q[AccountBits-1:0])];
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

    always_ff @(posedge clk) begin
      visit_killed_q <= register_global || register_session[visit_word_session]
          || ({1'b0, visit_word_account} < IdLimitAccount && walker_account_view(
          visit_word_account, visit_word[visit_word_account[BitBits-1:0]]));
    end

    assign walk.visit_killed = visit_killed_q;

    // status, where the release of the last cycle covers the group flags that lag it by a cycle
    logic pending_q;
    logic released_q;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        pending_q  <= 1'b0;
        released_q <= 1'b0;
      end else begin
        released_q <= release_bank;
        pending_q <= open_any || sealed_any || released_q || ready_bank.global_scope
            || |ready_bank.session || |group_any || select_state == SELECT_OFFER;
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
