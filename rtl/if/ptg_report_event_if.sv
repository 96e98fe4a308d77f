interface ptg_report_event_if;
  // counter strobes of a report at its commit, in C0 + 2
  logic       extracted;
  logic [2:0] kind;
  logic       unknown;
  logic       invalid;

  modport source(output extracted, output kind, output unknown, output invalid);
  modport sink(input extracted, input kind, input unknown, input invalid);
endinterface
