interface ptg_table_if;
  import ptg_pkg::*;

  // one host access at a time, request held until ack
  logic                           request;
  logic                           write;
  logic                           inject;
  logic                           bank;
  table_e                         table_id;
  logic   [TABLE_INDEX_WIDTH-1:0] index;
  logic   [    STAGING_WIDTH-1:0] write_data;
  logic                           ack;
  logic   [    STAGING_WIDTH-1:0] read_data;
  logic                           parity_error;

  modport host(
      output request,
      output write,
      output inject,
      output bank,
      output table_id,
      output index,
      output write_data,
      input ack,
      input read_data,
      input parity_error
  );
  modport owner(
      input request,
      input write,
      input inject,
      input bank,
      input table_id,
      input index,
      input write_data,
      output ack,
      output read_data,
      output parity_error
  );
  modport monitor(
      input request,
      input write,
      input inject,
      input bank,
      input table_id,
      input index,
      input write_data,
      input ack,
      input read_data,
      input parity_error
  );
endinterface
