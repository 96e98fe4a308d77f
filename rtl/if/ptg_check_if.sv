interface ptg_check_if;
  import ptg_pkg::*;

  // registered pass bits of one message, c25 for orders
  logic                                      valid;
  reason_vector_t                            fail;
  logic           [       SESSION_WIDTH-1:0] session;
  logic           [          TIME_WIDTH-1:0] timestamp;
  logic                                      matched;
  logic           [TEMPLATE_INDEX_WIDTH-1:0] template_index;
  logic           [                     2:0] kind;
  logic           [    BYTE_COUNT_WIDTH-1:0] byte_count;
  logic           [       CLORDID_WIDTH-1:0] clordid;
  logic           [    ACCOUNT_ID_WIDTH-1:0] account;
  logic           [ INSTRUMENT_ID_WIDTH-1:0] instrument;
  side_e                                     side;
  logic           [      QUANTITY_WIDTH-1:0] quantity;
  logic signed    [         PRICE_WIDTH-1:0] price;
  logic           [      NOTIONAL_WIDTH-1:0] notional;

  modport source(
      output valid,
      output fail,
      output session,
      output timestamp,
      output matched,
      output template_index,
      output kind,
      output byte_count,
      output clordid,
      output account,
      output instrument,
      output side,
      output quantity,
      output price,
      output notional
  );
  modport sink(
      input valid,
      input fail,
      input session,
      input timestamp,
      input matched,
      input template_index,
      input kind,
      input byte_count,
      input clordid,
      input account,
      input instrument,
      input side,
      input quantity,
      input price,
      input notional
  );
endinterface
