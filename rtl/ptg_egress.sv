module ptg_egress
  import ptg_pkg::*;
(
    input logic clk,
    input logic rst_n,

    ptg_beat_if.sink    held,
    ptg_verdict_if.sink verdict,
    ptg_credit_if.egress credit,

    output logic                     m_tvalid,
    input  logic                     m_tready,
    output logic [   DATA_WIDTH-1:0] m_tdata,
    output logic [   KEEP_WIDTH-1:0] m_tkeep,
    output logic                     m_tlast,
    output logic [SESSION_WIDTH-1:0] m_tuser
);

  // A stall gathers at most the 32 held beats and one more 24-beat message before the ingress
  // stops, so 64 entries never fill.
  localparam int FIFO_DEPTH = 64;
  localparam int COUNT_WIDTH = $clog2(FIFO_DEPTH) + 1;

  // The verdict of a message arrives exactly five cycles ahead of its first held beat. It is
  // delayed to the cycle before, so the release flag changes between the last held beat of one
  // message and the first of the next, whatever the message lengths.
  localparam int VERDICT_LEAD = HOLD_CYCLES - C_VERDICT - 1;

  typedef struct packed {
    logic [SESSION_WIDTH-1:0] session;
    logic                     last;
    logic [KEEP_WIDTH-1:0]    keep;
    logic [DATA_WIDTH-1:0]    data;
  } egress_beat_t;

  logic         [VERDICT_LEAD-1:0] pending_valid;
  logic         [VERDICT_LEAD-1:0] pending_release;
  logic                            message_release;

  egress_beat_t                    held_beat;
  egress_beat_t                    fifo_head;
  egress_beat_t                    presented;
  logic                            held_release;
  logic                            departure;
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
  assign presented = fifo_empty ? held_beat : fifo_head;
  assign m_tvalid = rst_n && (fifo_empty ? held_release : 1'b1);
  assign m_tdata = presented.data;
  assign m_tkeep = presented.keep;
  assign m_tlast = presented.last;
  assign m_tuser = presented.session;

  assign departure = m_tvalid && m_tready;
  assign fifo_push = held_release && !(fifo_empty && departure);
  assign fifo_pop = departure && !fifo_empty;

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

endmodule
