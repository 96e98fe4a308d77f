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

  // The register view holds the writes of stage 4 and older, and a visit also sees stage 3,
  // because its answer is registered once more.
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
  kill_cycle_t line[1:LineDepth];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int k = 1; k <= LineDepth; k++) begin
        line[k] <= '0;
      end
    end else begin
      line[1] <= '{host: host_write, raise: raise_write};
      for (int k = 2; k <= LineDepth; k++) begin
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

  // One account's pipeline bit corrected by the writes of line stages LineDepth down to newest,
  // oldest first. The register view ends at stage 4 and a visit at stage 3.
  function automatic logic account_view(input logic [ACCOUNT_ID_WIDTH-1:0] account,
                                        input int newest);
    logic value;
    value = {1'b0, account} < IdLimitAccount && pipeline_account[account[AccountBits-1:0]];
    for (int k = LineDepth; k > 0; k--) begin
      if (k >= newest && hits_account(
              line[k].host.valid, line[k].host.scope, line[k].host.id, account
          )) begin
        value = line[k].host.set;
      end
      if (k >= newest && hits_account(
              line[k].raise.valid, line[k].raise.scope, line[k].raise.id, account
          )) begin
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
      KILL_ACCOUNT: host_before = account_view(visible.host.id, KILL_VISIBLE_DELAY);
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
      raise_before = account_view(visible.raise.id, KILL_VISIBLE_DELAY);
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
  assign host.account_kill = account_view(host.status_account, KILL_VISIBLE_DELAY);
  assign host.changed = changed_q;

  // mass-cancel passes
  if (MASS_CANCEL_EN) begin : g_pass
    ptg_kill_state_if state ();

    logic view_account_kill_q;

    assign state.host_valid       = visible.host.valid;
    assign state.host_set         = visible.host.set;
    assign state.host_mass_cancel = visible.host.mass_cancel;
    assign state.host_scope       = visible.host.scope;
    assign state.host_id          = visible.host.id;
    assign state.host_starts      = host_changes && visible.host.set;
    assign state.raise_valid      = visible.raise.valid;
    assign state.raise_scope      = visible.raise.scope;
    assign state.raise_id         = visible.raise.id;
    assign state.raise_starts     = raise_changes;
    assign state.global_kill      = register_global;
    assign state.session_kill     = register_session;

    always_comb begin
      state.passes_written = 1'b0;
      for (int k = 1; k <= RegisterStage; k++) begin
        state.passes_written |= line[k].host.valid && line[k].host.mass_cancel;
      end
    end

    always_ff @(posedge clk) begin
      view_account_kill_q <= account_view(state.view_account, RegisterStage);
    end

    assign state.view_account_kill = view_account_kill_q;

    ptg_kill_pass #(
        .NUM_ACCOUNTS(NUM_ACCOUNTS)
    ) u_pass (
        .clk        (clk),
        .rst_n      (rst_n),
        .state      (state),
        .order_frame(order_frame),
        .drain      (drain),
        .walk       (walk),
        .pass_status(pass_status)
    );
  end else begin : g_no_pass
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
