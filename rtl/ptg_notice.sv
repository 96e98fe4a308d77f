module ptg_notice
  import ptg_pkg::*;
(
    input logic clk,
    input logic rst_n,

    ptg_frame_if.sink    frame,
    ptg_verdict_if.sink  verdict,
    ptg_credit_if.notice credit,

    output logic                     m_tvalid,
    input  logic                     m_tready,
    output logic [   DATA_WIDTH-1:0] m_tdata,
    output logic [   KEEP_WIDTH-1:0] m_tkeep,
    output logic                     m_tlast,
    output logic [SESSION_WIDTH-1:0] m_tuser
);

  localparam int RECORD_DEPTH = 8;
  localparam int COUNT_WIDTH = $clog2(RECORD_DEPTH) + 1;
  localparam logic [COUNT_WIDTH-1:0] RECORD_SLOTS = COUNT_WIDTH'(unsigned'(RECORD_DEPTH));
  localparam int BEAT_WIDTH = $clog2(NOTICE_BEATS);

  typedef enum logic [BEAT_WIDTH-1:0] {
    NOTICE_HEADER,
    NOTICE_CLORDID,
    NOTICE_TIME
  } notice_beat_e;

  typedef struct packed {
    logic [TIME_WIDTH-1:0]           timestamp;
    logic [CLORDID_WIDTH-1:0]        clordid;
    logic [BYTE_COUNT_WIDTH-1:0]     byte_count;
    logic [2:0]                      kind;
    logic                            matched;
    logic [TEMPLATE_INDEX_WIDTH-1:0] template_index;
    logic [SESSION_WIDTH-1:0]        session;
    reason_e                         reason;
  } notice_record_t;

  notice_record_t                   verdict_record;
  notice_record_t                   head;
  logic                             record_push;
  logic                             record_pop;
  logic                             record_empty;
  logic           [COUNT_WIDTH-1:0] record_count;
  logic           [COUNT_WIDTH-1:0] in_flight;
  notice_beat_e                     beat;
  notice_beat_e                     beat_next;
  logic                             handshake;

  // record fifo
  assign verdict_record = '{
          timestamp: verdict.timestamp,
          clordid: verdict.clordid,
          byte_count: verdict.byte_count,
          kind: verdict.kind,
          matched: verdict.matched,
          template_index: verdict.template_index,
          session: verdict.session,
          reason: verdict.reason
      };

  assign record_push = verdict.valid && !verdict.release_message;
  assign record_pop = handshake && m_tlast;

  ptg_fifo #(
      .WIDTH($bits(notice_record_t)),
      .DEPTH(RECORD_DEPTH)
  ) u_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (record_push),
      .push_data(verdict_record),
      // The ingress credit keeps the fifo from filling, and its checker flags a push when full.
      /* verilator lint_off PINCONNECTEMPTY */
      .full     (),
      /* verilator lint_on PINCONNECTEMPTY */
      .pop      (record_pop),
      .pop_data (head),
      .empty    (record_empty),
      .count    (record_count)
  );

  // notice beats
  assign handshake = m_tvalid && m_tready;

  always_comb begin
    case (beat)
      NOTICE_HEADER: beat_next = NOTICE_CLORDID;
      NOTICE_CLORDID: beat_next = NOTICE_TIME;
      NOTICE_TIME: beat_next = NOTICE_HEADER;
      default: beat_next = NOTICE_HEADER;
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat <= NOTICE_HEADER;
    end else if (handshake) begin
      beat <= beat_next;
    end
  end

  assign m_tvalid = rst_n && !record_empty;
  assign m_tkeep  = '1;
  assign m_tlast  = beat == NOTICE_TIME;
  assign m_tuser  = head.session;

  always_comb begin
    case (beat)
      NOTICE_HEADER: begin
        m_tdata = {
          32'd0,
          head.byte_count,
          head.kind,
          head.matched,
          head.template_index,
          2'd0,
          head.session,
          head.reason
        };
      end
      NOTICE_CLORDID: m_tdata = head.clordid;
      NOTICE_TIME: m_tdata = head.timestamp;
      default: m_tdata = '0;
    endcase
  end

  // Messages between frame.start and their verdict are counted, so the ingress starts a message
  // only while a record is free for it and for every message ahead of it.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_flight <= '0;
    end else if (frame.start && !verdict.valid) begin
      in_flight <= in_flight + 1'b1;
    end else if (verdict.valid && !frame.start) begin
      in_flight <= in_flight - 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      credit.notice_ok <= 1'b1;
    end else begin
      credit.notice_ok <= RECORD_SLOTS - record_count > in_flight;
    end
  end

endmodule
