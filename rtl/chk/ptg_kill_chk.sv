module ptg_kill_chk
  import ptg_pkg::*;
#(
    parameter int NUM_ACCOUNTS = DEFAULT_ACCOUNTS
) (
    input logic                            clk,
    input logic                            rst_n,
    input logic                            write,
    input logic                            raise,
    input logic                            register_global,
    input logic [        NUM_SESSIONS-1:0] register_session,
    input logic                            pipeline_global,
    input logic [        NUM_SESSIONS-1:0] pipeline_session,
    input logic                            changed,
    input logic                            visible_raise_global,
    input logic                            visible_raise_account,
    input logic                            raised_account_kill,
    input logic                            oldest_raise_account,
    input logic [$clog2(NUM_ACCOUNTS)-1:0] oldest_raise_id,
    input logic [        NUM_ACCOUNTS-1:0] pipeline_account,
    input logic                            pass_valid,
    input logic                            pass_pending,
    input logic                            mass_cancel_write
);

  localparam int RegisterDelay = KILL_VISIBLE_DELAY;
  localparam int PipelineDelay = C_KEYS + KILL_VISIBLE_DELAY;
  localparam int ViewGap = PipelineDelay - RegisterDelay;

  // cycles since reset, saturating beyond the pipeline delay
  int reset_age;

  ptg_reset_age #(.LIMIT(PipelineDelay + 1)) u_reset_age (.clk, .rst_n, .age(reset_age));

  // views change only a fixed time after a write or a raise
  register_view_timing :
  assert property (@(posedge clk) disable iff (!rst_n) reset_age > RegisterDelay && ($changed(
      register_global
  ) || $changed(
      register_session
  )) |-> $past(
      write || raise, RegisterDelay
  ));

  // the 14 and 18-cycle $past are the kill timing under check
  /* verilator lint_off TICKCOUNT */
  pipeline_view_timing :
  assert property (@(posedge clk) disable iff (!rst_n) reset_age > PipelineDelay && ($changed(
      pipeline_global
  ) || $changed(
      pipeline_session
  )) |-> $past(
      write || raise, PipelineDelay
  ));

  // the pipeline view is the register view 14 cycles later
  pipeline_follows_register :
  assert property (@(posedge clk) disable iff (!rst_n)
      reset_age > ViewGap |-> pipeline_global == $past(
      register_global, ViewGap
  ) && pipeline_session == $past(
      register_session, ViewGap
  ));
  /* verilator lint_on TICKCOUNT */

  // a raise applies after a host write of the same cycle, so a global raise always leaves the
  // global kill set
  raise_applied_last :
  assert property (@(posedge clk) disable iff (!rst_n) visible_raise_global |=> register_global);

  // the same for an account raise, in the register view of the raised account one cycle later
  // and in the pipeline view when the raise leaves the line
  account_raise_applied_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      visible_raise_account |=> raised_account_kill);

  account_raise_reaches_pipeline :
  assert property (@(posedge clk) disable iff (!rst_n) oldest_raise_account |=> pipeline_account[
      $past(
      oldest_raise_id
  )]);

  // change strobe
  change_has_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      changed |-> reset_age > RegisterDelay && $past(
      write || raise, RegisterDelay
  ));

  register_change_strobed :
  assert property (@(posedge clk) disable iff (!rst_n) reset_age > 0 && ($changed(
      register_global
  ) || $changed(
      register_session
  )) |-> changed);

  changed_low_after_reset :
  assert property (@(posedge clk) !rst_n |=> !changed);

  pending_after_request :
  assert property (@(posedge clk) disable iff (!rst_n) mass_cancel_write |-> ##2 pass_pending
      || pass_valid);

endmodule

bind ptg_kill ptg_kill_chk #(
    .NUM_ACCOUNTS(NUM_ACCOUNTS)
) u_ptg_kill_chk (
    .clk                  (clk),
    .rst_n                (rst_n),
    .write                (host.write),
    .raise                (host.raise),
    .register_global      (register_global),
    .register_session     (register_session),
    .pipeline_global      (pipeline_global),
    .pipeline_session     (pipeline_session),
    .changed              (host.changed),
    .visible_raise_global (visible.raise.valid && visible.raise.scope == KILL_GLOBAL),
    .visible_raise_account(visible.raise.valid && visible.raise.scope == KILL_ACCOUNT),
    .raised_account_kill  (account_view(line[KILL_VISIBLE_DELAY].raise.id, KILL_VISIBLE_DELAY)),
    .oldest_raise_account (oldest.raise.valid && oldest.raise.scope == KILL_ACCOUNT),
    .oldest_raise_id      (oldest.raise.id[AccountBits-1:0]),
    .pipeline_account     (pipeline_account),
    .pass_valid           (walk.pass_valid),
    .pass_pending         (pass_status.pass_pending),
    .mass_cancel_write    (MASS_CANCEL_EN && host_write.valid && host.write_data[3])
);
