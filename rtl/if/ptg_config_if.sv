interface ptg_config_if;
  import ptg_pkg::*;

  // config entries of one order, c18
  logic               valid;
  instrument_config_t instrument;
  logic               instrument_parity_error;
  account_config_t    account;
  logic               account_parity_error;
  reference_price_t   reference_price;
  logic               reference_parity_error;

  modport source(
      output valid,
      output instrument,
      output instrument_parity_error,
      output account,
      output account_parity_error,
      output reference_price,
      output reference_parity_error
  );
  modport sink(
      input valid,
      input instrument,
      input instrument_parity_error,
      input account,
      input account_parity_error,
      input reference_price,
      input reference_parity_error
  );
endinterface
