module ptg_kill_chk
  import ptg_pkg::*;
#(
    parameter int NUM_ACCOUNTS = DEFAULT_ACCOUNTS
) (
    input logic                               clk,
    input logic                               rst_n,
    input logic                               write,
    input logic                               raise,
    input logic                               register_global,
    input logic [           NUM_SESSIONS-1:0] register_session,
    input logic                               pipeline_global,
    input logic [           NUM_SESSIONS-1:0] pipeline_session,
    input logic                               changed,
    input logic                               visible_raise_global,
    input logic                               pass_valid,
    input logic [                        1:0] pass_scope,
    input logic [                       15:0] pass_id,
    input logic                               pass_take,
    input logic                               pass_pending,
    input logic                               mass_cancel_write,
    input logic [NUM_SESSIONS+NUM_ACCOUNTS:0] ready_scopes
);

  localparam int AccountBits = $clog2(NUM_ACCOUNTS);
  localparam int RegisterDelay = KILL_VISIBLE_DELAY;
  localparam int PipelineDelay = C_KEYS + KILL_VISIBLE_DELAY;
  localparam int ViewGap = PipelineDelay - RegisterDelay;

  // cycles since reset, saturating beyond the pipeline delay
  int reset_age;

  always_ff @(posedge clk) begin
    if (!rst_n) reset_age <= 0;
    else if (reset_age <= PipelineDelay) reset_age <= reset_age + 1;
  end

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

  // pass offers, held until taken
  take_of_offer :
  assert property (@(posedge clk) disable iff (!rst_n) pass_take |-> pass_valid);

  // an offer is held or withdrawn, never swapped for another scope
  offer_held :
  assert property (@(posedge clk) disable iff (!rst_n) pass_valid && !pass_take |=> !pass_valid
      || ($stable(
      pass_scope
  ) && $stable(
      pass_id
  )));

  // the offer is the first ready scope: global, then sessions, then accounts, each by number
  logic                    ready_global;
  logic [NUM_SESSIONS-1:0] ready_session;
  logic [NUM_ACCOUNTS-1:0] ready_account;
  logic                    offer_ready;
  logic                    offer_outranked;

  assign {ready_global, ready_session, ready_account} = ready_scopes;

  always_comb begin
    offer_ready = 1'b0;
    offer_outranked = 1'b0;
    case (kill_scope_e'(pass_scope))
      KILL_GLOBAL: offer_ready = ready_global;
      KILL_SESSION: begin
        offer_ready = int'(pass_id) < NUM_SESSIONS && ready_session[pass_id[SESSION_WIDTH-1:0]];
        offer_outranked = ready_global || |(ready_session & ~({NUM_SESSIONS{1'b1}} << pass_id));
      end
      KILL_ACCOUNT: begin
        offer_ready = int'(pass_id) < NUM_ACCOUNTS && ready_account[AccountBits'(pass_id)];
        offer_outranked = ready_global || |ready_session
            || |(ready_account & ~({NUM_ACCOUNTS{1'b1}} << pass_id));
      end
      default: offer_ready = 1'b0;
    endcase
  end

  offer_first_ready :
  assert property (@(posedge clk) disable iff (!rst_n) pass_valid |-> offer_ready
      && !offer_outranked);

  // After a take or a release the search runs again: a settle cycle, then up to three levels,
  // and two releases can follow each other.
  localparam int OfferGap = 8;

  int unoffered;

  always_ff @(posedge clk) begin
    if (!rst_n || pass_valid || ready_scopes == '0) unoffered <= 0;
    else unoffered <= unoffered + 1;
  end

  offer_follows_ready :
  assert property (@(posedge clk) disable iff (!rst_n) unoffered < OfferGap);

  pending_after_request :
  assert property (@(posedge clk) disable iff (!rst_n) mass_cancel_write |-> ##2 pass_pending
      || pass_valid);

endmodule

bind ptg_kill ptg_kill_chk #(
    .NUM_ACCOUNTS(NUM_ACCOUNTS)
) u_ptg_kill_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .write               (host.write),
    .raise               (host.raise),
    .register_global     (register_global),
    .register_session    (register_session),
    .pipeline_global     (pipeline_global),
    .pipeline_session    (pipeline_session),
    .changed             (host.changed),
    .visible_raise_global(visible.raise.valid && visible.raise.scope == KILL_GLOBAL),
    .pass_valid          (walk.pass_valid),
    .pass_scope          (walk.pass_scope),
    .pass_id             (walk.pass_id),
    .pass_take           (walk.pass_take),
    .pass_pending        (pass_status.pass_pending),
    .mass_cancel_write   (MASS_CANCEL_EN && host_write.valid && host.write_data[3]),
    .ready_scopes        (ready_scopes)
);
