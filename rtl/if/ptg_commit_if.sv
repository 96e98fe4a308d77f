interface ptg_commit_if;
  import ptg_pkg::*;

  // commit cycle C0 of one operation, at least 2 cycles after the previous one
  logic    c0;
  source_e source;
  table_e  host_table;

  // C0 + 2 of every operation: whether its candidates are written
  logic    apply_valid;
  logic    apply;

  modport sequencer(
      output c0,
      output source,
      output host_table,
      output apply_valid,
      output apply
  );
  modport unit(
      input c0,
      input source,
      input host_table,
      input apply_valid,
      input apply
  );
endinterface
