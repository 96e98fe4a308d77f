interface ptg_book_if;
  import ptg_pkg::*;

  // book result of one operation, registered at the end of its C0 and seen in C1
  logic                                valid;
  source_e                             source;
  logic        [                  2:0] kind;
  logic                                effective;
  logic        [ ACCOUNT_ID_WIDTH-1:0] account;
  logic        [INSTRUMENT_ID_WIDTH-1:0] instrument;
  side_e                               side;
  logic        [   QUANTITY_WIDTH-1:0] reserve_quantity_old;
  logic        [   QUANTITY_WIDTH-1:0] reserve_quantity_new;
  logic        [   NOTIONAL_WIDTH-1:0] reserve_notional_old;
  logic        [   NOTIONAL_WIDTH-1:0] reserve_notional_new;
  logic                                inserts;
  logic                                ends;
  logic        [   QUANTITY_WIDTH-1:0] filled;

  modport book(
      output valid,
      output source,
      output kind,
      output effective,
      output account,
      output instrument,
      output side,
      output reserve_quantity_old,
      output reserve_quantity_new,
      output reserve_notional_old,
      output reserve_notional_new,
      output inserts,
      output ends,
      output filled
  );
  modport sink(
      input valid,
      input source,
      input kind,
      input effective,
      input account,
      input instrument,
      input side,
      input reserve_quantity_old,
      input reserve_quantity_new,
      input reserve_notional_old,
      input reserve_notional_new,
      input inserts,
      input ends,
      input filled
  );
endinterface
