interface ptg_status_if;
  // block state broadcast by control
  logic ports_ready;
  logic active_bank;

  modport control(output ports_ready, output active_bank);
  modport unit(input ports_ready, input active_bank);
endinterface
