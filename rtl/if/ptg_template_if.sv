interface ptg_template_if;
  import ptg_pkg::*;

  logic                                   bank;
  ptg_pkg::template_t [NUM_TEMPLATES-1:0] entry;
  logic               [NUM_TEMPLATES-1:0] parity;

  modport table_side(input bank, output entry, output parity);
  modport reader(output bank, input entry, input parity);
endinterface
