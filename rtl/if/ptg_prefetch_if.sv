interface ptg_prefetch_if;
  import ptg_pkg::*;

  // the order a report names, as the book found it, one strobe per report in report order
  logic                             valid;
  logic                             found;
  logic [   ACCOUNT_ID_WIDTH-1:0]   account;
  logic [INSTRUMENT_ID_WIDTH-1:0]   instrument;
  side_e                            side;

  modport book(output valid, output found, output account, output instrument, output side);
  modport sink(input valid, input found, input account, input instrument, input side);
endinterface
