interface ptg_kill_if;
  import ptg_pkg::*;

  // kill state for a message whose keys are ready in this cycle (c14), which holds every write of
  // cycle w <= now - 18, so that a write applies from c0 = w + 4
  logic                        global_kill;
  logic [    NUM_SESSIONS-1:0] session_kill;
  logic [ACCOUNT_ID_WIDTH-1:0] account;
  logic                        account_kill;

  modport kill(output global_kill, output session_kill, input account, output account_kill);
  modport pipeline(input global_kill, input session_kill, output account, input account_kill);
endinterface
