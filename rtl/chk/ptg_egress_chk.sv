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
    input logic [         OWED_WIDTH-1:0] done_now
);

  localparam int VERDICT_TO_SOP = HOLD_CYCLES - C_VERDICT;

  // beats already held when the fifo stops being empty, and one more message
  localparam int FIFO_BOUND = HOLD_CYCLES + MAX_MSG_BEATS;

  // rst_n at the last edges
  logic [VERDICT_TO_SOP-1:0] reset_history;

  always_ff @(posedge clk) reset_history <= {reset_history[VERDICT_TO_SOP-2:0], rst_n};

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
      held_valid && held_sop |-> &reset_history && $past(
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
    .done_now       (done_now)
);
