interface ptg_report_event_if;
  // counter strobes for reports decided at their commit
  logic unknown;
  logic invalid;

  modport source(output unknown, output invalid);
  modport sink(input unknown, input invalid);
endinterface
