interface ptg_account_read_if;
  import ptg_pkg::*;

  // ratio fields of one account config entry for a report, answered in request order within 6
  // cycles, with the parity of the whole entry
  logic                        request;
  logic                        bank;
  logic [ACCOUNT_ID_WIDTH-1:0] account;
  logic                        response;
  logic                        ratio_enable;
  logic [                 5:0] window_shift;
  logic [                15:0] base_allowance;
  logic [                15:0] fill_ratio;
  logic                        parity_error;

  modport requester(
      output request,
      output bank,
      output account,
      input response,
      input ratio_enable,
      input window_shift,
      input base_allowance,
      input fill_ratio,
      input parity_error
  );
  modport table_side(
      input request,
      input bank,
      input account,
      output response,
      output ratio_enable,
      output window_shift,
      output base_allowance,
      output fill_ratio,
      output parity_error
  );
endinterface
