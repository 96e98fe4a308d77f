interface ptg_walk_kill_if;
  import ptg_pkg::*;

  // next scope to serve, taken by the walker in the cycle its pass starts; the offer stays
  // unchanged until it is taken or withdrawn
  logic                               pass_valid;
  kill_scope_e                        pass_scope;
  logic        [ACCOUNT_ID_WIDTH-1:0] pass_id;
  logic                               pass_take;

  // kill state of a visited order, as the registers show it two cycles after the request and
  // answered three cycles after it
  logic        [   SESSION_WIDTH-1:0] visit_session;
  logic        [ACCOUNT_ID_WIDTH-1:0] visit_account;
  logic                               visit_killed;

  // pass progress for the status registers
  logic                               pass_active;
  logic                               pass_done;
  logic                               cancel_built;

  modport kill(
      output pass_valid,
      output pass_scope,
      output pass_id,
      input pass_take,
      input visit_session,
      input visit_account,
      output visit_killed,
      input pass_active,
      input pass_done,
      input cancel_built
  );
  modport walker(
      input pass_valid,
      input pass_scope,
      input pass_id,
      output pass_take,
      output visit_session,
      output visit_account,
      input visit_killed,
      output pass_active,
      output pass_done,
      output cancel_built
  );
endinterface
