interface ptg_parity_if;
  import ptg_pkg::*;

  // one parity event per message, with the bad entry of lowest table number
  logic                           event_valid;
  table_e                         table_id;
  logic   [TABLE_INDEX_WIDTH-1:0] index;

  modport source(output event_valid, output table_id, output index);
  modport sink(input event_valid, input table_id, input index);
endinterface
