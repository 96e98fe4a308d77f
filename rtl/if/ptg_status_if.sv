interface ptg_status_if;
  // block state broadcast by control
  logic ports_ready;
  logic ports_ready_next;
  logic active_bank;

  modport control(output ports_ready, output ports_ready_next, output active_bank);
  modport unit(input ports_ready, input ports_ready_next, input active_bank);
endinterface
