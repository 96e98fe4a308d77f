module ptg_verdict
  import ptg_pkg::*;
(
    input logic clk,
    input logic rst_n,

    ptg_check_if.sink     check,
    ptg_verdict_if.source verdict
);

  localparam int FRAMING_BIT = int'(REASON_FRAMING);

  // message fields carried beside the fail vector
  typedef struct packed {
    logic [SESSION_WIDTH-1:0]        session;
    logic [TIME_WIDTH-1:0]           timestamp;
    logic                            matched;
    logic [TEMPLATE_INDEX_WIDTH-1:0] template_index;
    logic [2:0]                      kind;
    logic [BYTE_COUNT_WIDTH-1:0]     byte_count;
    logic [CLORDID_WIDTH-1:0]        clordid;
    logic [ACCOUNT_ID_WIDTH-1:0]     account;
    logic [INSTRUMENT_ID_WIDTH-1:0]  instrument;
    side_e                           side;
    logic [QUANTITY_WIDTH-1:0]       quantity;
    logic signed [PRICE_WIDTH-1:0]   price;
  } message_info_t;

  // Codes 0 and NUM_REASONS and above are not checks, so they never take part in the encode.
  function automatic reason_e lowest_reason(reason_vector_t fail);
    reason_e reason;
    reason = REASON_NONE;
    for (int code = NUM_REASONS - 1; code > 0; code--) begin
      if (fail[code]) begin
        reason = reason_e'(code);
      end
    end
    return reason;
  endfunction

  logic           merge_valid;
  reason_vector_t merge_fail;
  message_info_t  merge_info;
  message_info_t  check_info;
  message_info_t  verdict_info;
  message_info_t  reported_info;

  assign check_info = '{
          session: check.session,
          timestamp: check.timestamp,
          matched: check.matched,
          template_index: check.template_index,
          kind: check.kind,
          byte_count: check.byte_count,
          clordid: check.clordid,
          account: check.account,
          instrument: check.instrument,
          side: check.side,
          quantity: check.quantity,
          price: check.price
      };

  // c25 to c26
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      merge_valid <= 1'b0;
    end else begin
      merge_valid <= check.valid;
    end
  end

  always_ff @(posedge clk) begin
    if (check.valid) begin
      merge_fail <= check.fail;
      merge_info <= check_info;
    end
  end

  // A framing reject reports only its session and time, because whatever the extractor took
  // from a faulted message is not a field of that message.
  always_comb begin
    reported_info = merge_info;
    if (merge_fail[FRAMING_BIT]) begin
      reported_info = '{
          session: merge_info.session,
          timestamp: merge_info.timestamp,
          side: SIDE_BUY,
          default: '0
      };
    end
  end

  // c26 to c27, where the state units' c1 fail bits will join the encode
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      verdict.valid <= 1'b0;
    end else begin
      verdict.valid <= merge_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (merge_valid) begin
      verdict.reason <= lowest_reason(merge_fail);
      verdict.release_message <= lowest_reason(merge_fail) == REASON_NONE;
      verdict_info <= reported_info;
    end
  end

  assign verdict.session = verdict_info.session;
  assign verdict.timestamp = verdict_info.timestamp;
  assign verdict.matched = verdict_info.matched;
  assign verdict.template_index = verdict_info.template_index;
  assign verdict.kind = verdict_info.kind;
  assign verdict.byte_count = verdict_info.byte_count;
  assign verdict.clordid = verdict_info.clordid;
  assign verdict.account = verdict_info.account;
  assign verdict.instrument = verdict_info.instrument;
  assign verdict.side = verdict_info.side;
  assign verdict.quantity = verdict_info.quantity;
  assign verdict.price = verdict_info.price;

endmodule
