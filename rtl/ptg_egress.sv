module ptg_egress
  import ptg_pkg::*;
(
    input logic clk,
    input logic rst_n,

    ptg_beat_if.sink     held,
    ptg_verdict_if.sink  verdict,
    ptg_credit_if.egress credit,
    ptg_cancel_if.egress cancel,
    ptg_drain_if.egress  drain,

    output logic                     m_tvalid,
    input  logic                     m_tready,
    output logic [   DATA_WIDTH-1:0] m_tdata,
    output logic [   KEEP_WIDTH-1:0] m_tkeep,
    output logic                     m_tlast,
    output logic [SESSION_WIDTH-1:0] m_tuser
);

  // A new message starts only while the fifo is empty, so whatever holds the egress (a stall or
  // cancels), the fifo gathers at most the 32 beats already held and one more 24-beat message
  // started in the cycle it stopped being empty. 64 entries never fill.
  localparam int FIFO_DEPTH = 64;
  localparam int COUNT_WIDTH = $clog2(FIFO_DEPTH) + 1;

  // The verdict of a message arrives exactly five cycles ahead of its first held beat. It is
  // delayed to the cycle before, so the release flag changes between the last held beat of one
  // message and the first of the next, whatever the message lengths.
  localparam int VERDICT_LEAD = HOLD_CYCLES - C_VERDICT - 1;

  // Released messages whose last beat has been held but has not left. First beats are at least
  // six cycles apart, so no more than ten of them wait at once.
  localparam int PENDING_DEPTH = 16;
  localparam int PENDING_POINTER_WIDTH = $clog2(PENDING_DEPTH);
  localparam int TRAIL_WIDTH = 4;
  localparam int OWED_WIDTH = 6;

  typedef struct packed {
    logic [SESSION_WIDTH-1:0] session;
    logic                     last;
    logic [KEEP_WIDTH-1:0]    keep;
    logic [DATA_WIDTH-1:0]    data;
  } egress_beat_t;

  logic         [VERDICT_LEAD-1:0] pending_valid;
  logic         [VERDICT_LEAD-1:0] pending_release;
  logic                            message_release;
  logic                            message_open;

  egress_beat_t                    held_beat;
  egress_beat_t                    fifo_head;
  egress_beat_t                    order_beat;
  logic                            order_valid;
  logic                            held_release;
  logic                            order_departure;
  logic                            cancel_departure;
  logic                            fifo_push;
  logic                            fifo_pop;
  logic                            fifo_empty;
  logic         [ COUNT_WIDTH-1:0] fifo_count;
  logic                            fifo_last_out;
  logic                            fifo_empty_next;

  // verdict delay
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending_valid   <= '0;
      pending_release <= '0;
      message_release <= 1'b0;
    end else begin
      pending_valid   <= {pending_valid[VERDICT_LEAD-2:0], verdict.valid};
      pending_release <= {pending_release[VERDICT_LEAD-2:0], verdict.release_message};
      if (pending_valid[VERDICT_LEAD-1]) begin
        message_release <= pending_release[VERDICT_LEAD-1];
      end
    end
  end

  // release or drop
  assign held_beat = '{
          session: held.session,
          last: held.last,
          keep: held.keep,
          data: held.data
      };
  assign held_release = held.valid && message_release;

  // The fifo is bypassed while empty, so an unstalled beat leaves in the cycle it is held.
  // A presented beat that is not taken moves into the fifo and stays presented from its head.
  assign order_beat = fifo_empty ? held_beat : fifo_head;
  assign order_valid = fifo_empty ? held_release : 1'b1;

  // cancel insertion
  logic cancel_active;
  logic order_active;
  logic order_waiting;
  logic cancel_selected;

  // A first beat once presented cannot be withdrawn, so a cancel that becomes due while it waits
  // goes after that message.
  assign cancel_selected = cancel_active
      || (!order_active && !order_waiting && cancel.valid && cancel.due);

  assign m_tvalid = rst_n && (cancel_selected || order_valid);
  assign m_tdata = cancel_selected ? cancel.data : order_beat.data;
  assign m_tkeep = cancel_selected ? cancel.keep : order_beat.keep;
  assign m_tlast = cancel_selected ? cancel.last : order_beat.last;
  assign m_tuser = cancel_selected ? cancel.session : order_beat.session;

  assign cancel.ready = cancel_selected && m_tready;
  assign cancel_departure = cancel_selected && m_tready;
  assign order_departure = !cancel_selected && order_valid && m_tready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cancel_active <= 1'b0;
      order_active  <= 1'b0;
      order_waiting <= 1'b0;
    end else begin
      if (cancel_departure) begin
        cancel_active <= !cancel.last;
      end
      if (order_departure) begin
        order_active <= !order_beat.last;
      end
      order_waiting <= !cancel_selected && order_valid && !m_tready;
    end
  end

  assign fifo_push = held_release && !(fifo_empty && order_departure);
  assign fifo_pop  = order_departure && !fifo_empty;

  ptg_fifo #(
      .WIDTH($bits(egress_beat_t)),
      .DEPTH(FIFO_DEPTH)
  ) u_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (fifo_push),
      .push_data(held_beat),
      // The ingress credit keeps the fifo from filling, and its checker flags a push when full.
      /* verilator lint_off PINCONNECTEMPTY */
      .full     (),
      /* verilator lint_on PINCONNECTEMPTY */
      .pop      (fifo_pop),
      .pop_data (fifo_head),
      .empty    (fifo_empty),
      .count    (fifo_count)
  );

  // ingress credit
  assign fifo_last_out   = fifo_count == COUNT_WIDTH'(1'b1) && fifo_pop;
  assign fifo_empty_next = !fifo_push && (fifo_empty || fifo_last_out);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      credit.egress_ok <= 1'b1;
    end else begin
      credit.egress_ok <= fifo_empty_next;
    end
  end

  // A message ends at the hold-line output with its last beat, or, for a faulted message whose
  // last beat never arrives, in the first cycle without a held beat.
  logic message_end;

  assign message_end = message_open && (!held.valid || held.last);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      message_open <= 1'b0;
    end else if (pending_valid[VERDICT_LEAD-1]) begin
      message_open <= 1'b1;
    end else if (message_end) begin
      message_open <= 1'b0;
    end
  end

  // Rejected messages that end behind a released one still in the egress are counted on that
  // message, and are done when its last beat leaves.
  logic [TRAIL_WIDTH-1:0] trail[PENDING_DEPTH];
  logic [PENDING_POINTER_WIDTH:0] pending_count;
  logic [PENDING_POINTER_WIDTH-1:0] pending_head;
  logic [PENDING_POINTER_WIDTH-1:0] pending_tail;
  logic [PENDING_POINTER_WIDTH-1:0] pending_newest;
  logic released_end;
  logic rejected_end;
  logic bypass_out;
  logic queued_out;
  logic pending_push;
  logic trail_add;
  logic [OWED_WIDTH-1:0] done_now;
  logic [OWED_WIDTH-1:0] owed;
  logic [OWED_WIDTH-1:0] owed_total;

  assign released_end = message_end && message_release;
  assign rejected_end = message_end && !message_release;
  assign bypass_out = order_departure && order_beat.last && fifo_empty;
  assign queued_out = order_departure && order_beat.last && !fifo_empty;
  assign pending_push = released_end && !bypass_out;
  assign pending_newest = pending_tail - 1'b1;

  // a reject joins the newest pending message unless that one leaves in this cycle
  assign trail_add = rejected_end && pending_count != '0
      && !(queued_out && pending_count == (PENDING_POINTER_WIDTH + 1)'(1'b1));

  always_comb begin
    done_now = '0;
    if (queued_out) begin
      done_now = OWED_WIDTH'(trail[pending_head]) + 1'b1;
    end
    if (bypass_out || (rejected_end && !trail_add)) begin
      done_now = done_now + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending_head  <= '0;
      pending_tail  <= '0;
      pending_count <= '0;
    end else begin
      if (pending_push) begin
        pending_tail <= pending_tail + 1'b1;
      end
      if (queued_out) begin
        pending_head <= pending_head + 1'b1;
      end
      if (pending_push && !queued_out) begin
        pending_count <= pending_count + 1'b1;
      end else if (queued_out && !pending_push) begin
        pending_count <= pending_count - 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (pending_push) begin
      trail[pending_tail] <= '0;
    end
    if (trail_add) begin
      trail[pending_newest] <= trail[pending_newest] + 1'b1;
    end
  end

  // one strobe per cycle, in message order
  assign owed_total = owed + done_now;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owed <= '0;
      drain.message_done <= 1'b0;
    end else begin
      owed <= owed_total - OWED_WIDTH'(owed_total != '0);
      drain.message_done <= owed_total != '0;
    end
  end

endmodule
