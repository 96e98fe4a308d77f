module ptg_control_chk
  import ptg_pkg::*;
(
    input logic                           clk,
    input logic                           rst_n,
    input logic                           commit_write,
    input logic                           shadow_hold,
    input logic                           banked_write,
    input logic                           init_start,
    input logic                           init_done,
    input logic                           ports_ready,
    input logic                           command_valid,
    input logic                           table_busy,
    input logic                           request,
    input logic                           request_write,
    input logic                           request_inject,
    input logic                           request_bank,
    input table_e                         request_table,
    input logic   [TABLE_INDEX_WIDTH-1:0] request_index,
    input logic   [    STAGING_WIDTH-1:0] request_data,
    input logic                           ack,
    input logic   [                  5:0] owner_requests,
    input logic                           irq,
    input logic                           kill_changed,
    input logic                           irq_kill,
    input logic                           kill_write,
    input logic                           write_valid,
    input logic   [                 11:0] write_address,
    input logic                           flop_select,
    input logic                           flop_execute
);

  // banked writes never land during the hold
  no_banked_write_in_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_write |=> !banked_write [* SHADOW_HOLD_CYCLES]);

  banked_write_outside_hold :
  assert property (@(posedge clk) disable iff (!rst_n) banked_write |-> !shadow_hold);

  // init
  // cycles since reset, saturating at 2 so that an age of 1 is exact
  int reset_age;

  ptg_reset_age #(.LIMIT(2)) u_reset_age (.clk, .rst_n, .age(reset_age));

  init_start_after_reset :
  assert property (@(posedge clk) disable iff (!rst_n) init_start |-> reset_age == 1);

  init_start_once :
  assert property (@(posedge clk) disable iff (!rst_n) reset_age == 1 |-> init_start);

  ready_after_init_done :
  assert property (@(posedge clk) disable iff (!rst_n)
      reset_age >= 1 && $rose(ports_ready) |-> $past(init_done));

  ready_stays :
  assert property (@(posedge clk) disable iff (!rst_n) ports_ready |=> ports_ready);

  ready_low_in_reset :
  assert property (@(posedge clk) !rst_n |=> !ports_ready);

  // table access
  busy_after_command :
  assert property (@(posedge clk) disable iff (!rst_n) command_valid |=> table_busy);

  request_only_when_busy :
  assert property (@(posedge clk) disable iff (!rst_n) request |-> table_busy);

  request_held :
  assert property (@(posedge clk) disable iff (!rst_n) request && !ack |=> request && $stable(
      request_write
  ) && $stable(
      request_inject
  ) && $stable(
      request_bank
  ) && $stable(
      request_table
  ) && $stable(
      request_index
  ) && $stable(
      request_data
  ));

  ack_has_request :
  assert property (@(posedge clk) disable iff (!rst_n) ack |-> request);

  // the request goes to exactly one owner
  one_owner_requested :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      owner_requests
  ) && (owner_requests != '0) == request);

  // kill
  kill_change_raises_irq :
  assert property (@(posedge clk) disable iff (!rst_n) kill_changed |=> irq_kill);

  kill_write_decoded :
  assert property (@(posedge clk) disable iff (!rst_n)
      kill_write |-> write_valid && write_address == 12'h200);

  // flop tables are selected in the cycle after execute only
  flop_select_after_execute :
  assert property (@(posedge clk) disable iff (!rst_n)
      reset_age >= 1 && flop_select |-> $past(flop_execute));

  irq_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> !irq);

endmodule

bind ptg_control ptg_control_chk u_ptg_control_chk (
    .clk(clk),
    .rst_n(rst_n),
    .commit_write(commit_write),
    .shadow_hold(shadow_hold),
    .banked_write       (u_table_access.execute && u_table_access.access_write
        && u_table_access.access_banked),
    .init_start(init_start_q),
    .init_done(init_done_all),
    .ports_ready(ports_ready_q),
    .command_valid(command_valid),
    .table_busy(table_busy),
    .request(u_table_access.request_q),
    .request_write(lookup_table.write),
    .request_inject(lookup_table.inject),
    .request_bank(lookup_table.bank),
    .request_table(lookup_table.table_id),
    .request_index(lookup_table.index),
    .request_data(lookup_table.write_data),
    .ack(u_table_access.owner_ack),
    .owner_requests({
      lookup_table.request,
      exposure_table.request,
      position_table.request,
      book_table.request,
      lists_table.request,
      throttle_table.request
    }),
    .irq(irq),
    .kill_changed(kill.changed),
    .irq_kill(irq_kill),
    .kill_write(kill.write),
    .write_valid(write_valid),
    .write_address(write_address),
    .flop_select(u_table_access.flop_select),
    .flop_execute(u_table_access.execute && u_table_access.access_flop)
);
