interface ptg_cancel_order_if;
  import ptg_pkg::*;

  // a pass starting, then each visited order in scope, taken when valid and ready are high
  logic         pass_start;
  logic         valid;
  logic         ready;
  order_entry_t order;

  modport walker(output pass_start, output valid, input ready, output order);
  modport builder(input pass_start, input valid, output ready, input order);
endinterface
