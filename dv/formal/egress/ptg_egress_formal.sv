module ptg_egress_formal
  import ptg_pkg::*;
#(
    parameter bit ORDER_CHECKS = 1'b0
) (
    input logic clk,
    input logic rst_n,
    input logic start_wanted,
    input logic end_wanted,
    input logic cut_wanted,
    input logic release_wanted,
    input logic pick,
    input logic m_tready,
    input logic cancel_wanted,
    input logic cancel_end_wanted,
    input logic cancel_due_wanted
);

  localparam int VerdictAhead = HOLD_CYCLES - C_VERDICT;
  localparam int BeatCountWidth = $clog2(MAX_MSG_BEATS + 1);
  localparam int CancelCountWidth = $clog2(CANCEL_MAX_BEATS + 1);
  localparam int OccupancyWidth = 8;

  ptg_beat_if held ();
  ptg_verdict_if verdict ();
  ptg_credit_if credit ();
  ptg_cancel_if cancel ();
  ptg_drain_if drain ();

  logic                     m_tvalid;
  logic [   DATA_WIDTH-1:0] m_tdata;
  logic [   KEEP_WIDTH-1:0] m_tkeep;
  logic                     m_tlast;
  logic [SESSION_WIDTH-1:0] m_tuser;

  ptg_egress u_dut (
      .clk     (clk),
      .rst_n   (rst_n),
      .held    (held),
      .verdict (verdict),
      .credit  (credit),
      .cancel  (cancel),
      .drain   (drain),
      .m_tvalid(m_tvalid),
      .m_tready(m_tready),
      .m_tdata (m_tdata),
      .m_tkeep (m_tkeep),
      .m_tlast (m_tlast),
      .m_tuser (m_tuser)
  );

  ptg_formal_reset u_reset (
      .clk    (clk),
      .rst_n  (rst_n),
      .started()
  );

  // Messages as the hold line delivers them. A first beat reaches the egress HOLD_CYCLES after
  // it was taken at the ingress, which takes a message only with the egress credit and
  // MSG_SPACING after the previous first beat. Before reset the egress was idle and empty, with
  // its credit high. The verdict comes VerdictAhead cycles before the first beat, and the beats
  // follow back to back, so a message ends before the next first beat. A rejected message may
  // stop without its last beat, as a framing fault leaves it.
  logic [   HOLD_CYCLES-1:0] credit_history;
  logic [   MSG_SPACING-2:0] recent_start;
  logic [  VerdictAhead-1:0] start_ahead;
  logic [  VerdictAhead-1:0] release_ahead;
  logic                      start;
  logic                      in_message;
  logic                      message_release;
  logic [BeatCountWidth-1:0] beat_count;
  logic                      first_beat;
  logic                      next_beat;
  logic                      cut;

  typedef struct packed {
    logic valid;
    logic sop;
    logic last;
    logic release_message;
  } held_beat_t;

  held_beat_t held_beat;

  assign start = start_wanted && credit_history[HOLD_CYCLES-VerdictAhead-1]
      && recent_start == '0;
  assign first_beat = start_ahead[VerdictAhead-1];
  assign cut = in_message && !message_release && cut_wanted && !first_beat;
  assign next_beat = in_message && !cut && !first_beat;

  always_comb begin
    held_beat = '0;
    if (first_beat || next_beat) begin
      held_beat.valid = 1'b1;
      held_beat.sop = first_beat;
      held_beat.release_message = first_beat ? release_ahead[VerdictAhead-1] : message_release;
      held_beat.last = end_wanted || start_ahead[VerdictAhead-2]
          || (next_beat && beat_count == BeatCountWidth'(MAX_MSG_BEATS - 1));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      credit_history <= '1;
      recent_start   <= '0;
      start_ahead    <= '0;
      in_message     <= 1'b0;
      beat_count     <= '0;
    end else begin
      credit_history <= {credit_history[HOLD_CYCLES-2:0], credit.egress_ok};
      recent_start   <= {recent_start[MSG_SPACING-3:0], start};
      start_ahead    <= {start_ahead[VerdictAhead-2:0], start};
      if (held_beat.valid) begin
        in_message <= !held_beat.last;
        beat_count <= first_beat ? BeatCountWidth'(1) : beat_count + 1'b1;
      end else if (cut) begin
        in_message <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    release_ahead <= {release_ahead[VerdictAhead-2:0], release_wanted};
    if (first_beat) begin
      message_release <= release_ahead[VerdictAhead-1];
    end
  end

  assign verdict.valid = start;
  assign verdict.release_message = release_wanted;

  // Released beats carry no data but their mark.
  logic tracking;
  logic tracked_done;
  logic track_start;
  logic held_release;

  assign held_release = held_beat.valid && held_beat.release_message;
  assign track_start = !tracking && !tracked_done && pick && held_release;

  assign held.valid   = held_beat.valid;
  assign held.sop     = held_beat.sop;
  assign held.last    = held_beat.last;
  assign held.data    = DATA_WIDTH'({tracking || tracked_done, track_start});
  assign held.keep    = '1;
  assign held.index   = '0;
  assign held.session = '0;

  // Cancel generator: a whole cancel of up to CANCEL_MAX_BEATS beats, each held until taken,
  // with due held from its rise until the cancel has left.
  logic                        cancel_valid;
  logic                        cancel_due;
  logic                        cancel_last;
  logic [CancelCountWidth-1:0] cancel_beats;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cancel_valid <= 1'b0;
      cancel_due   <= 1'b0;
      cancel_beats <= '0;
    end else if (cancel_valid && cancel.ready) begin
      cancel_beats <= cancel_beats + 1'b1;
      if (cancel_last) begin
        cancel_valid <= 1'b0;
        cancel_due   <= 1'b0;
        cancel_beats <= '0;
      end else begin
        cancel_last <= cancel_end_wanted
            || cancel_beats == CancelCountWidth'(CANCEL_MAX_BEATS - 2);
      end
    end else if (!cancel_valid) begin
      if (cancel_wanted) begin
        cancel_valid <= 1'b1;
        cancel_last  <= cancel_end_wanted;
        cancel_due   <= cancel_due_wanted;
      end
    end else if (!cancel_due) begin
      cancel_due <= cancel_due_wanted;
    end
  end

  assign cancel.valid         = cancel_valid;
  assign cancel.due           = cancel_due;
  assign cancel.last          = cancel_last;
  assign cancel.data          = '0;
  assign cancel.keep          = '1;
  assign cancel.session       = '0;
  assign cancel.waiting_beats = WAITING_BEATS_WIDTH'(cancel_valid);

  // output stream
  logic transfer;
  logic cancel_transfer;
  logic order_transfer;
  logic marked;
  logic newer;
  logic order_open;
  logic cancel_sent;

  assign transfer = m_tvalid && m_tready;
  assign cancel_transfer = cancel.ready;
  assign order_transfer = transfer && !cancel.ready;
  assign marked = m_tdata[0];
  assign newer = m_tdata[1];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      order_open  <= 1'b0;
      cancel_sent <= 1'b0;
    end else begin
      if (order_transfer) begin
        order_open <= !m_tlast;
      end
      if (cancel_transfer) begin
        cancel_sent <= !m_tlast;
      end
    end
  end

  // The order checks read the fifo data path, which makes them far slower to solve than the
  // others, so each group runs as its own task.

  // A cancel goes out only between order messages, whole, and is taken only when presented.
  always_comb begin
    if (rst_n && !ORDER_CHECKS) begin
      assert (!cancel_transfer || (transfer && cancel_valid && !order_open));
      assert (!cancel_transfer || m_tlast == cancel_last);
      assert (!order_transfer || !cancel_sent);
    end
  end

  // A presented beat stays until taken.
  logic       presented;
  logic       presented_last;
  logic [1:0] presented_mark;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      presented <= 1'b0;
    end else begin
      presented <= m_tvalid && !m_tready;
    end
    presented_last <= m_tlast;
    presented_mark <= m_tdata[1:0];
  end

  always_comb begin
    if (rst_n && ORDER_CHECKS && presented) begin
      assert (m_tvalid && m_tlast == presented_last && m_tdata[1:0] == presented_mark);
    end
  end

  // released beats held and not yet sent, which is what the fifo holds
  logic [OccupancyWidth-1:0] waiting;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      waiting <= '0;
    end else begin
      waiting <= waiting + OccupancyWidth'(held_release) - OccupancyWidth'(order_transfer);
    end
  end

  always_comb begin
    if (rst_n && !ORDER_CHECKS) begin
      assert (!order_transfer || waiting != '0 || held_release);
      assert (credit.egress_ok == (waiting == '0));
    end
  end

  // The followed beat leaves once, after every released beat held before it and ahead of every
  // one held after it. Each released beat is marked older, followed or newer.
  logic tracked_last;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tracking     <= 1'b0;
      tracked_done <= 1'b0;
    end else begin
      if (track_start) begin
        tracking     <= 1'b1;
        tracked_last <= held_beat.last;
      end
      if (order_transfer && marked) begin
        tracking     <= 1'b0;
        tracked_done <= 1'b1;
      end
    end
  end

  always_comb begin
    if (rst_n && ORDER_CHECKS && order_transfer) begin
      if (marked) begin
        assert ((tracking && m_tlast == tracked_last)
            || (track_start && m_tlast == held_beat.last));
      end else if (newer) begin
        assert (!tracking && !track_start);
      end else begin
        assert (!tracked_done);
      end
    end
  end

endmodule
