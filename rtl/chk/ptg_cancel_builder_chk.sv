module ptg_cancel_builder_chk
  import ptg_pkg::*;
#(
    parameter int BUFFER_DEPTH  = 4,
    parameter int RECORD_DEPTH  = 4,
    parameter int DELAY_WIDTH   = 8,
    parameter int BUILD_LATENCY = 9
) (
    input logic                                   clk,
    input logic                                   rst_n,
    input logic                                   visit_valid,
    input logic                                   visit_ready,
    input order_entry_t                           visit_order,
    input logic                                   layout_request,
    input logic                                   layout_response,
    input logic         [       LAYOUT_WIDTH-1:0] layout_layout,
    input logic                                   cancel_valid,
    input logic                                   cancel_ready,
    input logic         [         DATA_WIDTH-1:0] cancel_data,
    input logic         [         KEEP_WIDTH-1:0] cancel_keep,
    input logic                                   cancel_last,
    input logic         [      SESSION_WIDTH-1:0] cancel_session,
    input logic                                   cancel_due,
    input logic         [WAITING_BEATS_WIDTH-1:0] waiting_beats,
    input logic                                   record_valid,
    input logic                                   record_ready,
    input logic         [      SESSION_WIDTH-1:0] record_session,
    input logic         [      CLORDID_WIDTH-1:0] record_clordid,
    input logic         [         TIME_WIDTH-1:0] record_timestamp,
    input int                                     record_room,
    input int                                     record_pending,
    input logic                                   take,
    input logic                                   take_first,
    input logic         [        DELAY_WIDTH-1:0] take_delay,
    input int                                     buffer_count,
    input int                                     record_count,
    input int                                     in_flight,
    input int                                     head_beats_left
);

  // walker handshake
  visit_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({visit_valid, visit_ready}));

  visit_order_known :
  assert property (@(posedge clk) disable iff (!rst_n) visit_valid |-> !$isunknown(visit_order));

  ready_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> !visit_ready);

  // cycles since reset
  int reset_age;

  ptg_reset_age #(.LIMIT(CANCEL_LAYOUT_LATENCY)) u_reset_age (.clk, .rst_n, .age(reset_age));

  // layout read answered exactly on time
  layout_answer_on_time :
  assert property (@(posedge clk) disable iff (!rst_n)
      reset_age >= CANCEL_LAYOUT_LATENCY |-> layout_response == $past(
      layout_request, CANCEL_LAYOUT_LATENCY
  ));

  layout_answer_known :
  assert property (@(posedge clk) disable iff (!rst_n) layout_response |-> !$isunknown(
      layout_layout
  ));

  // room for every cancel in flight
  buffer_covers_flight :
  assert property (@(posedge clk) disable iff (!rst_n) buffer_count + in_flight <= BUFFER_DEPTH);

  records_cover_flight :
  assert property (@(posedge clk) disable iff (!rst_n) record_count + in_flight <= RECORD_DEPTH);

  // records of taken cancels not yet written, counted from the ports
  int taken_unwritten;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      taken_unwritten <= 0;
    end else begin
      taken_unwritten <= taken_unwritten + int'(take) - int'(record_valid && record_ready);
    end
  end

  pending_counts_unwritten_records :
  assert property (@(posedge clk) disable iff (!rst_n) record_pending == taken_unwritten);

  taken_within_audit_room :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> record_pending < record_room);

  first_of_pass_due_when_built :
  assert property (@(posedge clk) disable iff (!rst_n) take && take_first |-> int'(take_delay)
      == BUILD_LATENCY);

  taken_shortly_before_due :
  assert property (@(posedge clk) disable iff (!rst_n)
      take |-> int'(take_delay) <= CANCEL_INTERVAL * BUFFER_DEPTH);

  // cancel stream
  cancel_valid_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> !cancel_valid && !record_valid);

  cancel_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({cancel_valid, cancel_ready}));

  cancel_payload_known :
  assert property (@(posedge clk) disable iff (!rst_n) cancel_valid |-> !$isunknown(
      {cancel_data, cancel_keep, cancel_last, cancel_session, cancel_due}
  ));

  cancel_held_until_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
      cancel_valid && !cancel_ready |=> cancel_valid && $stable(
      {cancel_data, cancel_keep, cancel_last, cancel_session}
  ));

  cancel_whole :
  assert property (@(posedge clk) disable iff (!rst_n)
      cancel_valid && cancel_ready && !cancel_last |=> cancel_valid && $stable(
      cancel_session
  ));

  due_stays :
  assert property (@(posedge clk) disable iff (!rst_n)
      cancel_valid && cancel_due && !(cancel_ready && cancel_last) |=> cancel_due);

  keep_full_before_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      cancel_valid && !cancel_last |-> cancel_keep == '1);

  keep_contiguous_on_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      cancel_valid && cancel_last |-> cancel_keep[0] && (cancel_keep & (cancel_keep + 1'b1)) == '0);

  waiting_covers_head :
  assert property (@(posedge clk) disable iff (!rst_n)
      cancel_valid |-> int'(waiting_beats) >= head_beats_left);

  waiting_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
      buffer_count == 0 |-> waiting_beats == '0 && !cancel_valid);

  waiting_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(waiting_beats) <= buffer_count * CANCEL_MAX_BEATS);

  // record stream
  record_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({record_valid, record_ready}));

  record_held_until_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
      record_valid && !record_ready |=> record_valid && $stable(
      {record_session, record_clordid, record_timestamp}
  ));

endmodule

bind ptg_cancel_builder ptg_cancel_builder_chk #(
    .BUFFER_DEPTH (BUFFER_DEPTH),
    .RECORD_DEPTH (RECORD_DEPTH),
    .DELAY_WIDTH  (DELAY_WIDTH),
    .BUILD_LATENCY(BUILD_LATENCY)
) u_ptg_cancel_builder_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .visit_valid     (visit.valid),
    .visit_ready     (visit.ready),
    .visit_order     (visit.order),
    .layout_request  (layout.request),
    .layout_response (layout.response),
    .layout_layout   (layout.layout),
    .cancel_valid    (cancel.valid),
    .cancel_ready    (cancel.ready),
    .cancel_data     (cancel.data),
    .cancel_keep     (cancel.keep),
    .cancel_last     (cancel.last),
    .cancel_session  (cancel.session),
    .cancel_due      (cancel.due),
    .waiting_beats   (cancel.waiting_beats),
    .record_valid    (record.valid),
    .record_ready    (record.ready),
    .record_session  (record.session),
    .record_clordid  (record.clordid),
    .record_timestamp(record.timestamp),
    .record_room     (int'(record.room)),
    .record_pending  (int'(record.pending)),
    .take            (take),
    .take_first      (visit.pass_start || first_pending),
    .take_delay      (take_delay),
    .buffer_count    (int'(buffer_count)),
    .record_count    (int'(record_count)),
    .in_flight       (int'(in_flight)),
    .head_beats_left (int'(head.last_beat) - int'(beat) + 1)
);
