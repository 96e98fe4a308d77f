interface ptg_kill_host_if;
  import ptg_pkg::*;

  // KILL_CONTROL write accepted in this cycle, and the account shown by ACCOUNT_KILL_STATE
  logic                        write;
  logic [                31:0] write_data;
  logic [ACCOUNT_ID_WIDTH-1:0] status_account;

  // kill state for the registers, as a message starting now would see it
  logic                        global_kill;
  logic [    NUM_SESSIONS-1:0] session_kill;
  logic                        account_kill;
  logic                        changed;

  // kill raised by a report with a bad state entry, in the cycle it takes effect as a write
  logic                        raise;
  logic                        raise_global;
  logic [ACCOUNT_ID_WIDTH-1:0] raise_account;

  modport control(
      output write,
      output write_data,
      output status_account,
      input global_kill,
      input session_kill,
      input account_kill,
      input changed
  );
  modport raiser(output raise, output raise_global, output raise_account);
  modport kill(
      input write,
      input write_data,
      input status_account,
      output global_kill,
      output session_kill,
      output account_kill,
      output changed,
      input raise,
      input raise_global,
      input raise_account
  );
endinterface
