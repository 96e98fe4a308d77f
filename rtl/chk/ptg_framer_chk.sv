module ptg_framer_chk
  import ptg_pkg::*;
#(
    parameter bit ORDER_SIDE = 1'b1
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        s_tvalid,
    input logic                        s_tready,
    input logic                        s_tlast,
    input logic                        ports_ready,
    input logic                        egress_ok,
    input logic                        notice_ok,
    input logic                        audit_ok,
    input logic                        beat_valid,
    input logic                        beat_sop,
    input logic                        beat_last,
    input logic [      DATA_WIDTH-1:0] beat_data,
    input logic [      KEEP_WIDTH-1:0] beat_keep,
    input logic [BEAT_INDEX_WIDTH-1:0] beat_index,
    input logic [   SESSION_WIDTH-1:0] beat_session,
    input logic                        start,
    input logic [   SESSION_WIDTH-1:0] start_session,
    input logic [      TIME_WIDTH-1:0] start_time,
    input logic                        start_bank,
    input logic                        done,
    input logic [BYTE_COUNT_WIDTH-1:0] byte_count,
    input logic                        fault
);

  localparam int DoneDelay = C_STATIC - 1;
  localparam logic [BEAT_INDEX_WIDTH-1:0] BeatLimit = BEAT_INDEX_WIDTH'(MAX_MSG_BEATS);
  localparam logic [BYTE_COUNT_WIDTH-1:0] ByteLimit = BYTE_COUNT_WIDTH'(MAX_MSG_BYTES);

  logic transfer;
  logic first_beat;
  logic in_message;
  logic consumers_ok;

  assign transfer = s_tvalid && s_tready;
  assign first_beat = transfer && !in_message;
  assign consumers_ok = !ORDER_SIDE || (egress_ok && notice_ok && audit_ok);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_message <= 1'b0;
    end else if (transfer) begin
      in_message <= !s_tlast;
    end
  end

  // cycles since reset
  int reset_age;

  ptg_reset_age #(.LIMIT(DoneDelay)) u_reset_age (.clk, .rst_n, .age(reset_age));

  // flow control
  ready_held_in_message :
  assert property (@(posedge clk) disable iff (!rst_n) in_message |-> s_tready);

  ready_needs_permission :
  assert property (@(posedge clk) disable iff (!rst_n)
      !in_message && s_tready |-> ports_ready && consumers_ok);

  first_beat_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
      first_beat |=> !first_beat [* MSG_SPACING - 1]);

  // beat stream
  beat_follows_transfer :
  assert property (@(posedge clk) disable iff (!rst_n) beat_valid |-> reset_age >= 1 && $past(
      transfer
  ));

  beat_index_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_valid |-> beat_index < BeatLimit && beat_sop == (beat_index == '0));

  // message start
  start_follows_first_beat :
  assert property (@(posedge clk) disable iff (!rst_n) first_beat |=> start);

  start_has_first_beat :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> reset_age >= 1 && $past(
      first_beat
  ));

  // message result
  result_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      done |-> (fault ? byte_count == '0 : byte_count != '0 && byte_count <= ByteLimit));

  if (ORDER_SIDE) begin : g_order
    done_after_start :
    assert property (@(posedge clk) disable iff (!rst_n) start |-> ##(DoneDelay) done);

    // the 23-cycle $past is the delay under check, so its cost in simulation is accepted
    /* verilator lint_off TICKCOUNT */
    done_has_start :
    assert property (@(posedge clk) disable iff (!rst_n) done |-> reset_age >= DoneDelay && $past(
        start, DoneDelay
    ));
    /* verilator lint_on TICKCOUNT */
  end else begin : g_report
    // reports answered by a done
    logic [1:0] waiting;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        waiting <= '0;
      end else begin
        waiting <= waiting + 2'(transfer && s_tlast) - 2'(done);
      end
    end

    one_report_waiting :
    assert property (@(posedge clk) disable iff (!rst_n) waiting <= 2'd1);

    done_has_report :
    assert property (@(posedge clk) disable iff (!rst_n) done |-> waiting != '0);

    done_after_last :
    assert property (@(posedge clk) disable iff (!rst_n)
        transfer && s_tlast |-> ##[1:MSG_SPACING] done);

    done_spacing :
    assert property (@(posedge clk) disable iff (!rst_n) done |=> !done [* MSG_SPACING - 1]);
  end

  // reset and unknowns
  outputs_low_after_reset :
  assert property (@(posedge clk) !rst_n |=> !s_tready && !beat_valid && !start && !done);

  controls_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {s_tready, beat_valid, start, done}
  ));

  beat_known :
  assert property (@(posedge clk) disable iff (!rst_n) beat_valid |-> !$isunknown(
      {beat_sop, beat_last, beat_data, beat_keep, beat_index, beat_session}
  ));

  start_known :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> !$isunknown(
      {start_session, start_time, start_bank}
  ));

  done_known :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> !$isunknown({byte_count, fault}));

endmodule

bind ptg_framer ptg_framer_chk #(
    .ORDER_SIDE(ORDER_SIDE)
) u_ptg_framer_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .s_tvalid     (s_tvalid),
    .s_tready     (s_tready),
    .s_tlast      (s_tlast),
    .ports_ready  (status.ports_ready),
    .egress_ok    (credit.egress_ok),
    .notice_ok    (credit.notice_ok),
    .audit_ok     (credit.audit_ok),
    .beat_valid   (beat.valid),
    .beat_sop     (beat.sop),
    .beat_last    (beat.last),
    .beat_data    (beat.data),
    .beat_keep    (beat.keep),
    .beat_index   (beat.index),
    .beat_session (beat.session),
    .start        (frame.start),
    .start_session(frame.start_session),
    .start_time   (frame.start_time),
    .start_bank   (frame.start_bank),
    .done         (frame.done),
    .byte_count   (frame.byte_count),
    .fault        (frame.fault)
);
