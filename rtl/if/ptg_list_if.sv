interface ptg_list_if;
  import ptg_pkg::*;

  // one applied list change, in the cycle its operation is applied (C0 + 2)
  logic                        insert;
  logic                        remove;
  slot_t                       slot;
  logic [   SESSION_WIDTH-1:0] session;
  logic [ACCOUNT_ID_WIDTH-1:0] account;

  modport book(output insert, output remove, output slot, output session, output account);
  modport lists(input insert, input remove, input slot, input session, input account);
endinterface
