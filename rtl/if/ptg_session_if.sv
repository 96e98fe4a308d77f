interface ptg_session_if;
  import ptg_pkg::*;

  logic                                bank;
  logic            [SESSION_WIDTH-1:0] session;
  session_config_t                     entry;
  logic                                parity;

  modport table_side(input bank, input session, output entry, output parity);
  modport reader(output bank, output session, input entry, input parity);
endinterface
