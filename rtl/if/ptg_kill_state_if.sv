interface ptg_kill_state_if;
  import ptg_pkg::*;

  // host write and raise of cycle now - 3, as the register view applies them at the end of this
  // cycle, and whether each sets a kill that was clear
  logic                               host_valid;
  logic                               host_set;
  logic                               host_mass_cancel;
  kill_scope_e                        host_scope;
  logic        [ACCOUNT_ID_WIDTH-1:0] host_id;
  logic                               host_starts;
  logic                               raise_valid;
  kill_scope_e                        raise_scope;
  logic        [ACCOUNT_ID_WIDTH-1:0] raise_id;
  logic                               raise_starts;

  // a write with MASS_CANCEL in cycles now - 3 to now - 1
  logic                               passes_written;

  // register view, every write up to now - 4
  logic                               global_kill;
  logic        [    NUM_SESSIONS-1:0] session_kill;

  // account kill of a visit, with the writes up to now - 3 applied, answered in the next cycle
  logic        [ACCOUNT_ID_WIDTH-1:0] view_account;
  logic                               view_account_kill;

  modport state(
      output host_valid,
      output host_set,
      output host_mass_cancel,
      output host_scope,
      output host_id,
      output host_starts,
      output raise_valid,
      output raise_scope,
      output raise_id,
      output raise_starts,
      output passes_written,
      output global_kill,
      output session_kill,
      input view_account,
      output view_account_kill
  );
  modport pass(
      input host_valid,
      input host_set,
      input host_mass_cancel,
      input host_scope,
      input host_id,
      input host_starts,
      input raise_valid,
      input raise_scope,
      input raise_id,
      input raise_starts,
      input passes_written,
      input global_kill,
      input session_kill,
      output view_account,
      input view_account_kill
  );
endinterface
