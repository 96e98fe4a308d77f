module ptg_throttle_chk #(
    parameter bit RATIO_EN = 1'b1,
    parameter int REPORT_SLOTS = 4
) (
    input logic                                             clk,
    input logic                                             rst_n,
    input logic                                             key_valid,
    input logic                                             config_valid,
    input logic                                             report_key_valid,
    input logic                                             prefetch_valid,
    input logic                                             c0,
    input ptg_pkg::source_e                                 source,
    input ptg_pkg::table_e                                  host_table,
    input logic                                             apply_valid,
    input logic                                             apply,
    input logic                                             order_push,
    input logic                                             order_pop,
    input logic                                             report_pop,
    input logic                    [                   1:0] order_count,
    input logic                    [$clog2(REPORT_SLOTS):0] record_count,
    input logic                    [$clog2(REPORT_SLOTS):0] report_count,
    input logic                                             read_request,
    input logic                                             read_response,
    input logic                                             session_candidate_write,
    input logic                                             session_write_now,
    input logic                                             session_write_apply,
    input logic                                             c1_host_session,
    input logic                                             c1_valid,
    input logic                                             c1_session_used,
    input logic                                             c1_account_used,
    input logic                                             c1_report,
    input logic                                             result_valid,
    input ptg_pkg::source_e                                 result_source,
    input ptg_pkg::reason_vector_t                          result_fail,
    input logic                                             result_parity_error,
    input ptg_pkg::table_e                                  result_parity_table,
    input logic                                             request,
    input logic                                             write,
    input ptg_pkg::table_e                                  table_id,
    input logic                                             ack,
    input logic                                             session_ack,
    input logic                                             account_ack
);

  import ptg_pkg::*;

  localparam int ConfigDelay = C_CONFIG - C_KEYS;
  localparam int CommitDelay = C_COMMIT - C_KEYS;
  localparam int HostAccessLimit = 50;
  localparam int CountWidth = $clog2(REPORT_SLOTS) + 1;

  localparam reason_vector_t OwnFails = (reason_vector_t'(1) << int'(REASON_PARITY))
      | (reason_vector_t'(1) << int'(REASON_SESSION_THROTTLE))
      | (reason_vector_t'(1) << int'(REASON_ACCOUNT_THROTTLE))
      | (reason_vector_t'(1) << int'(REASON_RATIO));

  // cycles since reset
  int reset_age;

  ptg_reset_age #(.LIMIT(3)) u_reset_age (.clk, .rst_n, .age(reset_age));

  // control known
  controls_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        key_valid,
        config_valid,
        report_key_valid,
        prefetch_valid,
        c0,
        request,
        ack,
        read_request,
        read_response,
        session_candidate_write
      }
  ));

  // order timing: config 4 cycles and C0 11 cycles after the keys
  config_follows_keys :
  assert property (@(posedge clk) disable iff (!rst_n) key_valid |-> ##ConfigDelay config_valid);

  commit_follows_keys :
  assert property (@(posedge clk) disable iff (!rst_n)
      key_valid |-> ##CommitDelay c0 && source == SOURCE_ORDER);

  keys_six_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
      key_valid |=> !key_valid [* (MSG_SPACING - 1)]);

  // rings and queues never overflow or underflow
  order_ring_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      order_push && !order_pop |-> order_count < 2'd2);

  order_ring_filled :
  assert property (@(posedge clk) disable iff (!rst_n) order_pop |-> order_count != '0);

  record_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      report_key_valid && !prefetch_valid |-> int'(record_count) < REPORT_SLOTS);

  record_queue_filled :
  assert property (@(posedge clk) disable iff (!rst_n) prefetch_valid |-> record_count != '0);

  report_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      prefetch_valid && !report_pop |-> int'(report_count) < REPORT_SLOTS);

  report_queue_filled :
  assert property (@(posedge clk) disable iff (!rst_n) report_pop |-> report_count != '0);

  // the account config of a report is back before the report's C0
  logic [CountWidth-1:0] configured;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      configured <= '0;
    end else begin
      configured <= configured + CountWidth'(read_response) - CountWidth'(report_pop && RATIO_EN);
    end
  end

  if (RATIO_EN) begin : g_ratio
    request_per_prefetch :
    assert property (@(posedge clk) disable iff (!rst_n) read_request == prefetch_valid);

    config_before_commit :
    assert property (@(posedge clk) disable iff (!rst_n) report_pop |-> configured != '0);

    response_has_entry :
    assert property (@(posedge clk) disable iff (!rst_n)
        read_response |-> configured < report_count);
  end else begin : g_no_ratio
    no_config_reads :
    assert property (@(posedge clk) disable iff (!rst_n) !read_request);

    no_ratio_fail :
    assert property (@(posedge clk) disable iff (!rst_n)
        result_valid |-> !result_fail[int'(REASON_RATIO)]);

    no_report_parity :
    assert property (@(posedge clk) disable iff (!rst_n)
        result_valid && result_source == SOURCE_REPORT |-> !result_parity_error);
  end

  // commit window
  commits_two_apart :
  assert property (@(posedge clk) disable iff (!rst_n) c0 |=> !c0);

  session_write_on_apply :
  assert property (@(posedge clk) disable iff (!rst_n)
      session_write_now |-> apply_valid && apply && session_candidate_write);

  // orders are six cycles apart, so only a host write can meet an order's C0 and be forwarded
  session_write_at_order_commit_is_host :
  assert property (@(posedge clk) disable iff (!rst_n)
      session_write_now && order_pop |-> session_write_apply);

  session_candidate_after_c1 :
  assert property (@(posedge clk) disable iff (!rst_n)
      reset_age >= 1 && session_candidate_write |-> $past(
      c1_valid
  ) && ($past(
      c1_session_used
  ) || $past(
      c1_host_session
  )));

  host_session_not_used :
  assert property (@(posedge clk) disable iff (!rst_n)
      c1_valid && c1_host_session |-> !c1_session_used && !c1_account_used);

  reports_use_no_session :
  assert property (@(posedge clk) disable iff (!rst_n) c1_valid && c1_report |-> !c1_session_used);

  host_uses_nothing :
  assert property (@(posedge clk) disable iff (!rst_n)
      c0 && source == SOURCE_HOST |=> !c1_session_used && !c1_account_used);

  // result in C0 + 2 of every operation, with own codes only
  result_follows_commit :
  assert property (@(posedge clk) disable iff (!rst_n) c0 |-> ##2 result_valid);

  result_has_commit :
  assert property (@(posedge clk) disable iff (!rst_n)
      reset_age >= 2 && result_valid |-> $past(c0, 2));

  result_source_follows :
  assert property (@(posedge clk) disable iff (!rst_n) c0 |-> ##2 result_source == $past(
      source, 2
  ));

  own_codes_only :
  assert property (@(posedge clk) disable iff (!rst_n)
      result_valid |-> (result_fail & ~OwnFails) == '0);

  fails_for_orders_only :
  assert property (@(posedge clk) disable iff (!rst_n)
      result_valid && result_source != SOURCE_ORDER |-> result_fail == '0);

  parity_fail_with_event :
  assert property (@(posedge clk) disable iff (!rst_n)
      result_valid && result_source == SOURCE_ORDER |->
      result_fail[int'(REASON_PARITY)] == result_parity_error);

  parity_tables :
  assert property (@(posedge clk) disable iff (!rst_n)
      result_valid && result_parity_error |->
      result_parity_table == TABLE_ACCOUNT_THROTTLE
      || result_parity_table == TABLE_SESSION_THROTTLE
      || (result_source == SOURCE_REPORT && result_parity_table == TABLE_ACCOUNT_CONFIG));

  host_has_no_parity :
  assert property (@(posedge clk) disable iff (!rst_n)
      result_valid && result_source == SOURCE_HOST |-> !result_parity_error);

  // a host write is acknowledged three cycles after its own commit
  write_ack_after_commit :
  assert property (@(posedge clk) disable iff (!rst_n) reset_age >= 3 && ack && write |-> $past(
      c0 && source == SOURCE_HOST && host_table == table_id, 3
  ) && $past(
      apply, 1
  ));

  write_commit_while_requested :
  assert property (@(posedge clk) disable iff (!rst_n)
      c0 && source == SOURCE_HOST && (host_table == TABLE_ACCOUNT_THROTTLE
          || host_table == TABLE_SESSION_THROTTLE) |-> request && write && table_id == host_table);

  throttle_tables_only :
  assert property (@(posedge clk) disable iff (!rst_n)
      request |-> table_id == TABLE_ACCOUNT_THROTTLE || table_id == TABLE_SESSION_THROTTLE);

  ack_while_requested :
  assert property (@(posedge clk) disable iff (!rst_n) ack |-> request);

  ack_single :
  assert property (@(posedge clk) disable iff (!rst_n) ack |=> !ack);

  one_table_answers :
  assert property (@(posedge clk) disable iff (!rst_n) !(session_ack && account_ack));

  access_completes :
  assert property (@(posedge clk) disable iff (!rst_n) reset_age >= 1 && $rose(
      request
  ) |-> ##[1:HostAccessLimit] ack);

endmodule

bind ptg_throttle ptg_throttle_chk #(
    .RATIO_EN    (RATIO_EN),
    .REPORT_SLOTS(ReportSlots)
) u_ptg_throttle_chk (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .key_valid              (order_record.key_valid),
    .config_valid           (config_in.valid),
    .report_key_valid       (report_record.key_valid),
    .prefetch_valid         (prefetch.valid),
    .c0                     (commit.c0),
    .source                 (commit.source),
    .host_table             (commit.host_table),
    .apply_valid            (commit.apply_valid),
    .apply                  (commit.apply),
    .order_push             (order_push),
    .order_pop              (order_pop),
    .report_pop             (report_pop),
    .order_count            (order_count),
    .record_count           (record_count),
    .report_count           (report_count),
    .read_request           (account_read.request),
    .read_response          (account_read.response),
    .session_candidate_write(session_candidate_write),
    .session_write_now      (session_write_now),
    .session_write_apply    (session_write_apply),
    .c1_host_session        (c1_host_session),
    .c1_valid               (c1_valid),
    .c1_session_used        (c1_session_used),
    .c1_account_used        (c1_account_used),
    .c1_report              (c1_report),
    .result_valid           (result.valid),
    .result_source          (result.source),
    .result_fail            (result.fail),
    .result_parity_error    (result.parity_error),
    .result_parity_table    (result.parity_table),
    .request                (table_access.request),
    .write                  (table_access.write),
    .table_id               (table_access.table_id),
    .ack                    (table_access.ack),
    .session_ack            (session_ack || session_write_ack),
    .account_ack            (account_table.ack)
);
