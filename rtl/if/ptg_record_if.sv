interface ptg_record_if;
  import ptg_pkg::*;

  // keys and fields, c14 for orders
  logic                                   key_valid;
  logic        [       SESSION_WIDTH-1:0] session;
  logic        [          TIME_WIDTH-1:0] timestamp;
  logic                                   bank;
  logic                                   matched;
  logic        [TEMPLATE_INDEX_WIDTH-1:0] template_index;
  logic        [                     2:0] kind;
  logic                                   template_parity_error;
  logic                                   session_parity_error;
  logic                                   session_enable;
  logic        [        LAYOUT_WIDTH-1:0] layout;
  logic                                   truncated;
  logic        [                     7:0] min_length;
  logic        [                     7:0] max_length;
  logic                                   length_present;
  logic        [                     8:0] length_value;
  logic        [          NUM_FIELDS-1:0] present;
  logic        [    ACCOUNT_ID_WIDTH-1:0] account;
  logic                                   account_in_range;
  logic        [ INSTRUMENT_ID_WIDTH-1:0] instrument;
  logic                                   instrument_in_range;
  logic        [       CLORDID_WIDTH-1:0] clordid;
  side_e                                  side;
  logic                                   side_valid;
  logic        [      QUANTITY_WIDTH-1:0] quantity;
  logic                                   quantity_valid;
  logic                                   locate;

  // scaled price, c19 for orders, and report validity
  logic                                   price_valid;
  logic signed [         PRICE_WIDTH-1:0] price;
  logic                                   price_saturated;
  logic                                   report_invalid;

  modport source(
      output key_valid,
      output session,
      output timestamp,
      output bank,
      output matched,
      output template_index,
      output kind,
      output template_parity_error,
      output session_parity_error,
      output session_enable,
      output layout,
      output truncated,
      output min_length,
      output max_length,
      output length_present,
      output length_value,
      output present,
      output account,
      output account_in_range,
      output instrument,
      output instrument_in_range,
      output clordid,
      output side,
      output side_valid,
      output quantity,
      output quantity_valid,
      output locate,
      output price_valid,
      output price,
      output price_saturated,
      output report_invalid
  );
  modport sink(
      input key_valid,
      input session,
      input timestamp,
      input bank,
      input matched,
      input template_index,
      input kind,
      input template_parity_error,
      input session_parity_error,
      input session_enable,
      input layout,
      input truncated,
      input min_length,
      input max_length,
      input length_present,
      input length_value,
      input present,
      input account,
      input account_in_range,
      input instrument,
      input instrument_in_range,
      input clordid,
      input side,
      input side_valid,
      input quantity,
      input quantity_valid,
      input locate,
      input price_valid,
      input price,
      input price_saturated,
      input report_invalid
  );
endinterface
