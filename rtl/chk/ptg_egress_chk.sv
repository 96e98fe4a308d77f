module ptg_egress_chk
  import ptg_pkg::*;
#(
    parameter int PENDING_DEPTH = 16,
    parameter int TRAIL_WIDTH   = 4,
    parameter int OWED_WIDTH    = 6
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic                           held_valid,
    input logic                           held_sop,
    input logic                           verdict_valid,
    input logic                           verdict_release,
    input logic                           m_tvalid,
    input logic                           m_tready,
    input logic [         DATA_WIDTH-1:0] m_tdata,
    input logic [         KEEP_WIDTH-1:0] m_tkeep,
    input logic                           m_tlast,
    input logic [      SESSION_WIDTH-1:0] m_tuser,
    input logic                           fifo_empty,
    input int                             fifo_count,
    input logic                           egress_ok,
    input logic                           cancel_valid,
    input logic                           cancel_ready,
    input logic                           cancel_due,
    input logic                           cancel_last,
    input logic [WAITING_BEATS_WIDTH-1:0] waiting_beats,
    input logic                           cancel_selected,
    input logic                           cancel_active,
    input logic                           order_active,
    input logic                           message_end,
    input logic                           message_done,
    input int                             pending_count,
    input logic                           trail_add,
    input logic [        TRAIL_WIDTH-1:0] trail_newest,
    input logic [         OWED_WIDTH-1:0] owed,
    input logic [         OWED_WIDTH-1:0] done_now,
    input logic                           held_last,
    input logic [         DATA_WIDTH-1:0] held_data,
    input logic [         KEEP_WIDTH-1:0] held_keep,
    input logic [      SESSION_WIDTH-1:0] held_session
);

  localparam int VERDICT_TO_SOP = HOLD_CYCLES - C_VERDICT;

  // beats already held when the fifo stops being empty, and one more message
  localparam int FIFO_BOUND = HOLD_CYCLES + MAX_MSG_BEATS;

  // cycles since reset
  int reset_age;

  ptg_reset_age #(.LIMIT(VERDICT_TO_SOP)) u_reset_age (.clk, .rst_n, .age(reset_age));

  // stream handshake
  valid_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> !m_tvalid);

  valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({m_tvalid, m_tready}));

  payload_known :
  assert property (@(posedge clk) disable iff (!rst_n) m_tvalid |-> !$isunknown(
      {m_tdata, m_tkeep, m_tlast, m_tuser}
  ));

  valid_held_until_taken :
  assert property (@(posedge clk) disable iff (!rst_n) m_tvalid && !m_tready |=> m_tvalid);

  payload_stable_until_taken :
  assert property (@(posedge clk) disable iff (!rst_n) m_tvalid && !m_tready |=> $stable(
      {m_tdata, m_tkeep, m_tlast, m_tuser}
  ));

  keep_full_before_last :
  assert property (@(posedge clk) disable iff (!rst_n) m_tvalid && !m_tlast |-> m_tkeep == '1);

  // verdicts line up with held messages
  first_beat_has_verdict :
  assert property (@(posedge clk) disable iff (!rst_n)
      held_valid && held_sop |-> reset_age >= VERDICT_TO_SOP && $past(
      verdict_valid, VERDICT_TO_SOP
  ));

  released_message_is_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      verdict_valid && verdict_release |-> ##VERDICT_TO_SOP held_valid && held_sop);

  // credit and fifo bound
  credit_is_fifo_empty :
  assert property (@(posedge clk) disable iff (!rst_n) egress_ok == fifo_empty);

  fifo_within_bound :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_count <= FIFO_BOUND);

  // cancel insertion
  cancel_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({cancel_valid, cancel_due}));

  cancel_starts_when_due :
  assert property (@(posedge clk) disable iff (!rst_n)
      cancel_selected && !cancel_active |-> cancel_valid && cancel_due);

  cancel_starts_at_boundary :
  assert property (@(posedge clk) disable iff (!rst_n) cancel_selected |-> !order_active);

  cancel_sent_whole :
  assert property (@(posedge clk) disable iff (!rst_n)
      cancel_valid && cancel_ready && !cancel_last |=> cancel_selected && cancel_valid);

  cancel_taken_only_when_selected :
  assert property (@(posedge clk) disable iff (!rst_n) cancel_ready |-> cancel_selected);

  cancel_has_waiting_beats :
  assert property (@(posedge clk) disable iff (!rst_n) cancel_valid |-> waiting_beats != '0);

  // drain strobes
  int ended;
  int done;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ended <= 0;
      done  <= 0;
    end else begin
      ended <= ended + int'(message_end);
      done  <= done + int'(message_done);
    end
  end

  done_after_end :
  assert property (@(posedge clk) disable iff (!rst_n) done <= ended);

  pending_within_depth :
  assert property (@(posedge clk) disable iff (!rst_n) pending_count <= PENDING_DEPTH);

  trail_never_wraps :
  assert property (@(posedge clk) disable iff (!rst_n) trail_add |-> trail_newest != '1);

  owed_never_wraps :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(owed) + int'(done_now) < (1 << OWED_WIDTH));

  // verdict of the held message, from the verdict VERDICT_TO_SOP cycles before its first beat
  logic [VERDICT_TO_SOP-1:0] release_ahead;
  logic                      message_released;
  logic                      held_release;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      release_ahead    <= '0;
      message_released <= 1'b0;
    end else begin
      release_ahead <= {release_ahead[VERDICT_TO_SOP-2:0], verdict_valid && verdict_release};
      if (held_valid && held_sop) begin
        message_released <= release_ahead[VERDICT_TO_SOP-1];
      end
    end
  end

  assign held_release = held_valid
      && (held_sop ? release_ahead[VERDICT_TO_SOP-1] : message_released);

  // released beats in hold-line order, not yet sent
  localparam int ExpectedDepth = 64;

  typedef struct packed {
    logic [SESSION_WIDTH-1:0] session;
    logic                     last;
    logic [KEEP_WIDTH-1:0]    keep;
    logic [DATA_WIDTH-1:0]    data;
  } beat_t;

  beat_t expected[ExpectedDepth];
  int    expected_head;
  int    expected_count;
  beat_t next_expected;
  beat_t held_beat;
  beat_t sent_beat;
  logic  order_sent;

  assign held_beat = '{session: held_session, last: held_last, keep: held_keep, data: held_data};
  assign sent_beat = '{session: m_tuser, last: m_tlast, keep: m_tkeep, data: m_tdata};
  assign next_expected = expected_count != 0 ? expected[expected_head] : held_beat;
  assign order_sent = m_tvalid && m_tready && !cancel_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      expected_head  <= 0;
      expected_count <= 0;
    end else begin
      if (held_release) begin
        expected[(expected_head+expected_count)%ExpectedDepth] <= held_beat;
      end
      if (order_sent) begin
        expected_head <= (expected_head + 1) % ExpectedDepth;
      end
      expected_count <= expected_count + int'(held_release) - int'(order_sent);
    end
  end

  // message boundaries on the output
  logic order_open;
  logic cancel_open;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      order_open  <= 1'b0;
      cancel_open <= 1'b0;
    end else begin
      if (order_sent) begin
        order_open <= !m_tlast;
      end
      if (cancel_ready) begin
        cancel_open <= !m_tlast;
      end
    end
  end

  sent_in_hold_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      order_sent |-> (expected_count != 0 || held_release) && sent_beat == next_expected);

  credit_while_none_waits :
  assert property (@(posedge clk) disable iff (!rst_n) egress_ok == (expected_count == 0));

  cancel_between_messages :
  assert property (@(posedge clk) disable iff (!rst_n)
      cancel_ready |-> m_tvalid && m_tready && !order_open);

  cancel_not_split :
  assert property (@(posedge clk) disable iff (!rst_n) order_sent |-> !cancel_open);

endmodule

bind ptg_egress ptg_egress_chk #(
    .PENDING_DEPTH(PENDING_DEPTH),
    .TRAIL_WIDTH  (TRAIL_WIDTH),
    .OWED_WIDTH   (OWED_WIDTH)
) u_ptg_egress_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .held_valid     (held.valid),
    .held_sop       (held.sop),
    .verdict_valid  (verdict.valid),
    .verdict_release(verdict.release_message),
    .m_tvalid       (m_tvalid),
    .m_tready       (m_tready),
    .m_tdata        (m_tdata),
    .m_tkeep        (m_tkeep),
    .m_tlast        (m_tlast),
    .m_tuser        (m_tuser),
    .fifo_empty     (fifo_empty),
    .fifo_count     (int'(fifo_count)),
    .egress_ok      (credit.egress_ok),
    .cancel_valid   (cancel.valid),
    .cancel_ready   (cancel.ready),
    .cancel_due     (cancel.due),
    .cancel_last    (cancel.last),
    .waiting_beats  (cancel.waiting_beats),
    .cancel_selected(cancel_selected),
    .cancel_active  (cancel_active),
    .order_active   (order_active),
    .message_end    (message_end),
    .message_done   (drain.message_done),
    .pending_count  (int'(pending_count)),
    .trail_add      (trail_add),
    .trail_newest   (trail[pending_newest]),
    .owed           (owed),
    .done_now       (done_now),
    .held_last      (held.last),
    .held_data      (held.data),
    .held_keep      (held.keep),
    .held_session   (held.session)
);
