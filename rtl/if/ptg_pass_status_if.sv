interface ptg_pass_status_if;
  // mass-cancel state for KILL_STATUS, IRQ_STATUS.PASS_DONE and CANCELS_GENERATED
  logic pass_active;
  logic pass_pending;
  logic pass_done;
  logic cancel_built;

  modport source(output pass_active, output pass_pending, output pass_done, output cancel_built);
  modport control(input pass_active, input pass_pending, input pass_done, input cancel_built);
endinterface
