interface ptg_ctrl_if;
  // init sweep of one RAM owner
  logic init_start;
  logic init_done;

  modport control(output init_start, input init_done);
  modport unit(input init_start, output init_done);
endinterface
