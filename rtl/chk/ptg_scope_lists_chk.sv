module ptg_scope_lists_chk
  import ptg_pkg::*;
#(
    parameter int NUM_ACCOUNTS = DEFAULT_ACCOUNTS,
    parameter int NUM_ORDERS   = DEFAULT_ORDERS,
    parameter int UPDATE_STAGE = 5
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic                           insert,
    input logic                           remove,
    input slot_t                          slot,
    input logic   [ ACCOUNT_ID_WIDTH-1:0] account,
    input logic                           init_start,
    input logic                           init_done,
    input logic                           request,
    input logic                           request_write,
    input table_e                         request_table,
    input logic   [TABLE_INDEX_WIDTH-1:0] request_index,
    input logic                           ack,
    input logic                           host_issue,
    input logic                           operation_read,
    input logic                           event_valid,
    input table_e                         event_table,
    input logic                           untrusted,
    input logic                           walk_event_pending,
    input logic                           walker_event_held
);

  localparam int HOST_LIMIT = 50;
  localparam logic [31:0] ORDER_LIMIT = NUM_ORDERS;
  localparam logic [31:0] ACCOUNT_LIMIT = NUM_ACCOUNTS;
  localparam int INIT_LIMIT = 2 * 65_536;

  logic operation;
  int   host_wait;
  int   init_time;

  assign operation = insert || remove;

  // cycles since reset
  int reset_age;

  ptg_reset_age #(.LIMIT(UPDATE_STAGE + 1)) u_reset_age (.clk, .rst_n, .age(reset_age));

  always_ff @(posedge clk) begin
    if (!rst_n || !request || ack) begin
      host_wait <= 0;
    end else begin
      host_wait <= host_wait + 1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || init_done) begin
      init_time <= 0;
    end else if (init_start || init_time > 0) begin
      init_time <= init_time + 1;
    end
  end

  // list port
  list_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({insert, remove}));

  list_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) !(insert && remove));

  list_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) operation |=> !operation);

  list_after_init :
  assert property (@(posedge clk) disable iff (!rst_n) operation |-> init_done);

  list_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      operation |-> 32'(slot) < ORDER_LIMIT && 32'(account) < ACCOUNT_LIMIT);

  // host handshake
  request_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({request, ack}));

  request_held :
  assert property (@(posedge clk) disable iff (!rst_n) request && !ack |=> request && $stable(
      request_index
  ) && $stable(
      request_write
  ));

  request_after_init :
  assert property (@(posedge clk) disable iff (!rst_n) request |-> init_done);

  request_for_this_table :
  assert property (@(posedge clk) disable iff (!rst_n)
      request |-> request_table == TABLE_SCOPE_LIST);

  request_read_only :
  assert property (@(posedge clk) disable iff (!rst_n) request |-> !request_write);

  ack_on_request :
  assert property (@(posedge clk) disable iff (!rst_n) ack |-> request);

  ack_single :
  assert property (@(posedge clk) disable iff (!rst_n) ack |=> !ack);

  host_in_time :
  assert property (@(posedge clk) disable iff (!rst_n) host_wait < HOST_LIMIT);

  host_read_alone :
  assert property (@(posedge clk) disable iff (!rst_n) !(host_issue && operation_read));

  // parity events
  event_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(event_valid));

  logic list_event;

  assign list_event = event_valid && event_table == TABLE_SCOPE_LIST;

  event_of_operation :
  assert property (@(posedge clk) disable iff (!rst_n)
      reset_age >= UPDATE_STAGE + 1 && list_event |-> $past(
      operation, UPDATE_STAGE + 1
  ) || $past(
      walk_event_pending
  ));

  event_of_walker :
  assert property (@(posedge clk) disable iff (!rst_n)
      reset_age >= 1 && event_valid && !list_event |-> $past(
      walker_event_held
  ) && (event_table == TABLE_ORDER_STORE || event_table == TABLE_CANCEL_MARKS));

  // maintenance events are two cycles apart, so a walker event waits three cycles at most
  walker_event_in_time :
  assert property (@(posedge clk) disable iff (!rst_n) not (walker_event_held [* 4]));

  // lists untrusted from the first event until reset
  untrusted_held :
  assert property (@(posedge clk) disable iff (!rst_n) untrusted |=> untrusted);

  untrusted_by_event :
  assert property (@(posedge clk) disable iff (!rst_n) reset_age >= 1 && $rose(
      untrusted
  ) |-> event_valid || walk_event_pending);

  event_marks_untrusted :
  assert property (@(posedge clk) disable iff (!rst_n) list_event |-> untrusted);

  // init sweep
  init_done_held :
  assert property (@(posedge clk) disable iff (!rst_n) init_done && !init_start |=> init_done);

  init_in_time :
  assert property (@(posedge clk) disable iff (!rst_n) init_time < INIT_LIMIT);

endmodule

bind ptg_scope_lists ptg_scope_lists_chk #(
    .NUM_ACCOUNTS(NUM_ACCOUNTS),
    .NUM_ORDERS  (NUM_ORDERS),
    .UPDATE_STAGE(UPDATE_STAGE)
) u_ptg_scope_lists_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .insert            (list.insert),
    .remove            (list.remove),
    .slot              (list.slot),
    .account           (list.account),
    .init_start        (ctrl.init_start),
    .init_done         (init_done),
    .request           (table_access.request),
    .request_write     (table_access.write),
    .request_table     (table_access.table_id),
    .request_index     (table_access.index),
    .ack               (table_access.ack),
    .host_issue        (host_issue),
    .operation_read    (operation[1].insert || operation[1].remove),
    .event_valid       (event_valid),
    .event_table       (parity.table_id),
    .untrusted         (untrusted),
    .walk_event_pending(walk_event_pending),
    .walker_event_held (walker_event_held)
);
