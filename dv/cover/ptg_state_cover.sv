module ptg_state_cover
  import ptg_pkg::*;
(
    input logic                     clk,
    input logic                     rst_n,
    input logic                     report_strobe,
    input logic                     report_invalid,
    input logic                     report_matched,
    input logic [              2:0] report_kind,
    input logic                     report_unknown,
    input logic                     report_rejected,
    input logic                     order_start,
    input logic                     active_bank,
    input logic                     kill_write,
    input logic [             31:0] kill_data,
    input logic                     kill_raise,
    input logic                     kill_raise_global,
    input logic                     throttle_valid,
    input source_e                  throttle_source,
    input reason_vector_t           throttle_fail,
    input logic                     order_parity,
    input table_e                   order_parity_table,
    input logic                     report_parity,
    input table_e                   report_parity_table,
    input logic                     list_parity,
    input logic                     free_parity
);

  localparam int SESSION_BIT = int'(REASON_SESSION_THROTTLE);
  localparam int ACCOUNT_BIT = int'(REASON_ACCOUNT_THROTTLE);
  localparam int RATIO_BIT = int'(REASON_RATIO);

  logic report_extracted;

  assign report_extracted = rst_n && report_strobe && !report_invalid && report_matched;

  covergroup report_cg @(posedge clk);
    kind: coverpoint report_kind iff (report_extracted) {
      bins new_ack = {REPORT_NEW_ACK};
      bins fill = {REPORT_FILL};
      bins cancel_confirm = {REPORT_CANCEL};
      bins order_reject = {REPORT_REJECT};
      bins replace_ack = {REPORT_REPLACE_ACK};
      bins replace_reject = {REPORT_REPLACE_REJ};
      bins cancel_reject = {REPORT_CANCEL_REJ};
    }
  endgroup

  covergroup kill_cg @(posedge clk);
    scope: coverpoint kill_data[2:1] iff (rst_n && kill_write) {
      bins global = {KILL_GLOBAL};
      bins session = {KILL_SESSION};
      bins account = {KILL_ACCOUNT};
    }
    action: coverpoint kill_data[0] iff (rst_n && kill_write) {
      bins clear = {1'b0};
      bins set = {1'b1};
    }
    scope_action: cross scope, action;
  endgroup

  covergroup parity_cg @(posedge clk);
    order_table: coverpoint order_parity_table iff (rst_n && order_parity) {
      bins order_template = {TABLE_ORDER_TEMPLATE};
      bins session_config = {TABLE_SESSION_CONFIG};
      bins instrument_config = {TABLE_INSTRUMENT_CONFIG};
      bins account_config = {TABLE_ACCOUNT_CONFIG};
      bins reference_price = {TABLE_REFERENCE_PRICE};
      bins account_exposure = {TABLE_ACCOUNT_EXPOSURE};
      bins position = {TABLE_POSITION};
      bins account_throttle = {TABLE_ACCOUNT_THROTTLE};
      bins session_throttle = {TABLE_SESSION_THROTTLE};
    }
    report_table: coverpoint report_parity_table iff (rst_n && report_parity) {
      bins account_config = {TABLE_ACCOUNT_CONFIG};
      bins account_exposure = {TABLE_ACCOUNT_EXPOSURE};
      bins position = {TABLE_POSITION};
      bins account_throttle = {TABLE_ACCOUNT_THROTTLE};
    }
  endgroup

  report_cg report_group = new;
  kill_cg   kill_group = new;
  parity_cg parity_group = new;

  // cycles since reset
  int reset_age;

  ptg_reset_age #(.LIMIT(2)) u_reset_age (.clk, .rst_n, .age(reset_age));

  // report outcomes
  report_invalid_seen :
  cover property (@(posedge clk) disable iff (!rst_n) report_strobe && report_invalid);

  report_unknown_seen :
  cover property (@(posedge clk) disable iff (!rst_n) report_unknown);

  report_parity_rejected :
  cover property (@(posedge clk) disable iff (!rst_n) report_rejected);

  // kills
  kill_with_mass_cancel :
  cover property (@(posedge clk) disable iff (!rst_n) kill_write && kill_data[0] && kill_data[3]);

  kill_scope_three :
  cover property (@(posedge clk) disable iff (!rst_n) kill_write && kill_data[2:1] == 2'd3);

  kill_raised_global :
  cover property (@(posedge clk) disable iff (!rst_n) kill_raise && kill_raise_global);

  kill_raised_account :
  cover property (@(posedge clk) disable iff (!rst_n) kill_raise && !kill_raise_global);

  // first beats at c0 = w + 3 and w + 4 of a kill write, seen one cycle later
  kill_last_before :
  cover property (@(posedge clk) disable iff (!rst_n) kill_write ##4 order_start);

  kill_first_after :
  cover property (@(posedge clk) disable iff (!rst_n) kill_write ##5 order_start);

  // first beats in the last cycle of the old bank and the first of the new one
  bank_last_before :
  cover property (@(posedge clk) disable iff (!rst_n)
      reset_age >= 1 && order_start && $changed(active_bank));

  bank_first_after :
  cover property (@(posedge clk) disable iff (!rst_n)
      reset_age >= 2 && order_start && $past(active_bank, 2) != $past(active_bank));

  // throttles
  session_throttle_fail :
  cover property (@(posedge clk) disable iff (!rst_n) throttle_valid
      && throttle_source == SOURCE_ORDER && throttle_fail[SESSION_BIT]);

  account_throttle_fail :
  cover property (@(posedge clk) disable iff (!rst_n) throttle_valid
      && throttle_source == SOURCE_ORDER && throttle_fail[ACCOUNT_BIT]);

  both_buckets_fail :
  cover property (@(posedge clk) disable iff (!rst_n) throttle_valid
      && throttle_fail[SESSION_BIT] && throttle_fail[ACCOUNT_BIT]);

  ratio_fail :
  cover property (@(posedge clk) disable iff (!rst_n) throttle_valid
      && throttle_source == SOURCE_ORDER && throttle_fail[RATIO_BIT]);

  ratio_and_bucket_fail :
  cover property (@(posedge clk) disable iff (!rst_n) throttle_valid
      && throttle_fail[RATIO_BIT] && throttle_fail[ACCOUNT_BIT]);

  // parity of the lists and the free list
  list_parity_seen :
  cover property (@(posedge clk) disable iff (!rst_n) list_parity);

  free_list_parity_seen :
  cover property (@(posedge clk) disable iff (!rst_n) free_parity);

endmodule

bind ptg_gate ptg_state_cover u_state_cover (
    .clk                (clk),
    .rst_n              (rst_n),
    .report_strobe      (report_record.price_valid),
    .report_invalid     (report_record.report_invalid),
    .report_matched     (report_record.matched),
    .report_kind        (report_record.kind),
    .report_unknown     (report_event.unknown),
    .report_rejected    (report_event.extracted && report_event.invalid),
    .order_start        (order_frame.start),
    .active_bank        (status.active_bank),
    .kill_write         (kill_host.write),
    .kill_data          (kill_host.write_data),
    .kill_raise         (kill_host.raise),
    .kill_raise_global  (kill_host.raise_global),
    .throttle_valid     (throttle_result.valid),
    .throttle_source    (throttle_result.source),
    .throttle_fail      (throttle_result.fail),
    .order_parity       (order_parity.event_valid),
    .order_parity_table (order_parity.table_id),
    .report_parity      (report_parity.event_valid),
    .report_parity_table(report_parity.table_id),
    .list_parity        (list_parity.event_valid),
    .free_parity        (free_parity.event_valid)
);
