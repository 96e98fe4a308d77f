module ptg_audit
  import ptg_pkg::*;
#(
    parameter bit ENABLE = 1'b1
) (
    // Without the audit stream the clock, reset and ready have no load, so they are waived.
    /* verilator lint_off UNUSEDSIGNAL */
    input logic clk,
    input logic rst_n,
    /* verilator lint_on UNUSEDSIGNAL */

    ptg_frame_if.sink          frame,
    ptg_verdict_if.sink        verdict,
    ptg_credit_if.audit        credit,
    ptg_cancel_record_if.audit cancel_record,

    output logic                  m_tvalid,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                  m_tready,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [DATA_WIDTH-1:0] m_tdata,
    output logic [KEEP_WIDTH-1:0] m_tkeep,
    output logic                  m_tlast
);

  localparam int RECORD_DEPTH = AUDIT_RECORD_DEPTH;

  // While cancels flow, new messages leave room for this many cancel records, so that a pass keeps
  // one cancel every 8 cycles and the ingress takes what the audit stream has left. The room is
  // kept until CANCEL_HOLD cycles after the last cancel record.
  localparam int CANCEL_RESERVE = 4;
  localparam int CANCEL_HOLD = 64;
  localparam int HOLD_WIDTH = $clog2(CANCEL_HOLD + 1);
  localparam int COUNT_WIDTH = $clog2(RECORD_DEPTH) + 1;
  localparam logic [COUNT_WIDTH-1:0] RECORD_SLOTS = COUNT_WIDTH'(unsigned'(RECORD_DEPTH));
  localparam int BEAT_WIDTH = $clog2(AUDIT_BEATS);

  if (ENABLE) begin : g_audit
    typedef enum logic [BEAT_WIDTH-1:0] {
      AUDIT_HEADER,
      AUDIT_CLORDID,
      AUDIT_SIZE,
      AUDIT_PRICE,
      AUDIT_TIME
    } audit_beat_e;

    typedef struct packed {
      audit_type_e                     record_type;
      logic [TIME_WIDTH-1:0]           timestamp;
      logic signed [PRICE_WIDTH-1:0]   price;
      logic [ACCOUNT_ID_WIDTH-1:0]     account;
      logic [INSTRUMENT_ID_WIDTH-1:0]  instrument;
      logic [QUANTITY_WIDTH-1:0]       quantity;
      logic [CLORDID_WIDTH-1:0]        clordid;
      logic [BYTE_COUNT_WIDTH-1:0]     byte_count;
      logic [2:0]                      kind;
      logic                            matched;
      logic [TEMPLATE_INDEX_WIDTH-1:0] template_index;
      logic [SESSION_WIDTH-1:0]        session;
      reason_e                         reason;
    } audit_record_t;

    audit_record_t                   verdict_record;
    audit_record_t                   cancel_entry;
    audit_record_t                   push_record;
    logic                            cancel_push;
    audit_record_t                   head;
    logic                            record_push;
    logic                            record_pop;
    logic                            record_empty;
    logic          [COUNT_WIDTH-1:0] record_count;
    logic          [COUNT_WIDTH-1:0] in_flight;
    audit_beat_e                     beat;
    audit_beat_e                     beat_next;
    logic                            handshake;

    // record fifo
    assign verdict_record = '{
            record_type: AUDIT_ORDER,
            timestamp: verdict.timestamp,
            price: verdict.price,
            account: verdict.account,
            instrument: verdict.instrument,
            quantity: verdict.quantity,
            clordid: verdict.clordid,
            byte_count: verdict.byte_count,
            kind: verdict.kind,
            matched: verdict.matched,
            template_index: verdict.template_index,
            session: verdict.session,
            reason: verdict.reason
        };

    assign cancel_entry = '{
            record_type: AUDIT_CANCEL,
            timestamp: cancel_record.timestamp,
            price: cancel_record.price,
            account: cancel_record.account,
            instrument: cancel_record.instrument,
            quantity: cancel_record.quantity,
            clordid: cancel_record.clordid,
            byte_count: cancel_record.byte_count,
            kind: cancel_record.kind,
            matched: 1'b1,
            template_index: cancel_record.template_index,
            session: cancel_record.session,
            reason: REASON_NONE
        };

    // A generated cancel takes a record only beyond those promised to the messages in the
    // pipeline, with one more kept for a message whose first beat is in this cycle and whose
    // frame.start is not seen yet. An order verdict goes first.
    assign cancel_record.ready = rst_n && !verdict.valid
        && RECORD_SLOTS - record_count > in_flight + COUNT_WIDTH'(1'b1);
    assign cancel_push = cancel_record.valid && cancel_record.ready;

    // The cancel builder takes a cancel only while its pending records are fewer than this room:
    // the free records of the next cycle beyond one for every message in the pipeline, one for a
    // message whose frame.start is not seen yet and one for the next message, so that the record
    // of every taken cancel can be written once that message is in the pipeline. A record that
    // leaves in this cycle is not counted. The credit below holds back a message that would take
    // the room of a pending record.
    logic [COUNT_WIDTH-1:0] room_free;
    logic [COUNT_WIDTH-1:0] room_kept;

    assign room_free = RECORD_SLOTS - record_count;
    assign room_kept = in_flight + COUNT_WIDTH'(frame.start) + COUNT_WIDTH'(cancel_push)
        + COUNT_WIDTH'(2'd2);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        cancel_record.room <= '0;
      end else begin
        cancel_record.room <= room_free > room_kept ? room_free - room_kept : '0;
      end
    end

    assign record_push = verdict.valid || cancel_push;
    assign push_record = verdict.valid ? verdict_record : cancel_entry;
    assign record_pop = handshake && m_tlast;

    ptg_fifo #(
        .WIDTH($bits(audit_record_t)),
        .DEPTH(RECORD_DEPTH)
    ) u_fifo (
        .clk      (clk),
        .rst_n    (rst_n),
        .push     (record_push),
        .push_data(push_record),
        // The ingress credit keeps the fifo from filling, and its checker flags a push when full.
        /* verilator lint_off PINCONNECTEMPTY */
        .full     (),
        /* verilator lint_on PINCONNECTEMPTY */
        .pop      (record_pop),
        .pop_data (head),
        .empty    (record_empty),
        .count    (record_count)
    );

    // record beats
    assign handshake = m_tvalid && m_tready;

    always_comb begin
      case (beat)
        AUDIT_HEADER: beat_next = AUDIT_CLORDID;
        AUDIT_CLORDID: beat_next = AUDIT_SIZE;
        AUDIT_SIZE: beat_next = AUDIT_PRICE;
        AUDIT_PRICE: beat_next = AUDIT_TIME;
        AUDIT_TIME: beat_next = AUDIT_HEADER;
        default: beat_next = AUDIT_HEADER;
      endcase
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        beat <= AUDIT_HEADER;
      end else if (handshake) begin
        beat <= beat_next;
      end
    end

    assign m_tvalid = rst_n && !record_empty;
    assign m_tkeep  = '1;
    assign m_tlast  = beat == AUDIT_TIME;

    always_comb begin
      case (beat)
        AUDIT_HEADER: begin
          m_tdata = {
            30'd0,
            head.record_type,
            head.byte_count,
            head.kind,
            head.matched,
            head.template_index,
            2'd0,
            head.session,
            head.reason
          };
        end
        AUDIT_CLORDID: m_tdata = head.clordid;
        AUDIT_SIZE: m_tdata = {head.account, head.instrument, head.quantity};
        AUDIT_PRICE: m_tdata = $unsigned(head.price);
        AUDIT_TIME: m_tdata = head.timestamp;
        default: m_tdata = '0;
      endcase
    end

    // messages between frame.start and their verdict
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        in_flight <= '0;
      end else if (frame.start && !verdict.valid) begin
        in_flight <= in_flight + 1'b1;
      end else if (verdict.valid && !frame.start) begin
        in_flight <= in_flight - 1'b1;
      end
    end

    // room kept for cancel records
    logic [ HOLD_WIDTH-1:0] cancel_recent;
    logic [COUNT_WIDTH-1:0] cancel_room;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        cancel_recent <= '0;
      end else if (cancel_push) begin
        cancel_recent <= HOLD_WIDTH'(unsigned'(CANCEL_HOLD));
      end else if (cancel_recent != '0) begin
        cancel_recent <= cancel_recent - 1'b1;
      end
    end

    assign cancel_room = cancel_recent != '0 || cancel_record.valid
        ? COUNT_WIDTH'(unsigned'(CANCEL_RESERVE)) : '0;

    // A new message also leaves room for every pending cancel record and one more message, and a
    // waiting cancel record holds new messages back.
    logic pending_room;

    assign pending_room = cancel_record.pending == '0
        || RECORD_SLOTS - record_count > in_flight + COUNT_WIDTH'(cancel_record.pending)
        + COUNT_WIDTH'(1'b1);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        credit.audit_ok <= 1'b1;
      end else begin
        credit.audit_ok <= RECORD_SLOTS - record_count > in_flight + cancel_room && pending_room
            && !(cancel_record.valid && !cancel_record.ready);
      end
    end

  end else begin : g_no_audit
    assign m_tvalid = 1'b0;
    assign m_tdata = '0;
    assign m_tkeep = '0;
    assign m_tlast = 1'b0;
    assign credit.audit_ok = 1'b1;

    // Records of generated cancels are dropped, so cancels never wait for an absent stream.
    assign cancel_record.ready = 1'b1;
    assign cancel_record.room = AUDIT_ROOM_WIDTH'(unsigned'(RECORD_DEPTH));
  end

endmodule
