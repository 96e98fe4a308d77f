interface ptg_kill_if;
  import ptg_pkg::*;

  // kill state as seen by the order pipeline
  logic                        global_kill;
  logic [    NUM_SESSIONS-1:0] session_kill;
  logic [ACCOUNT_ID_WIDTH-1:0] account;
  logic                        account_kill;

  modport kill(output global_kill, output session_kill, input account, output account_kill);
  modport pipeline(input global_kill, input session_kill, output account, input account_kill);
endinterface
