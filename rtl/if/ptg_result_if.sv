interface ptg_result_if;
  import ptg_pkg::*;

  // registered result of one state unit at the end of C1, seen in C0 + 2
  logic                                   valid;
  source_e                                source;
  reason_vector_t                         fail;
  logic                                   parity_error;
  table_e                                 parity_table;
  logic           [TABLE_INDEX_WIDTH-1:0] parity_index;

  // book only, for reports: kind, extraction fault, no order found, and the order's account
  logic           [                  2:0] kind;
  logic                                   invalid;
  logic                                   unknown;
  logic           [ ACCOUNT_ID_WIDTH-1:0] account;

  modport unit(
      output valid,
      output source,
      output fail,
      output parity_error,
      output parity_table,
      output parity_index,
      output kind,
      output invalid,
      output unknown,
      output account
  );
  modport merge(
      input valid,
      input source,
      input fail,
      input parity_error,
      input parity_table,
      input parity_index,
      input kind,
      input invalid,
      input unknown,
      input account
  );
endinterface
