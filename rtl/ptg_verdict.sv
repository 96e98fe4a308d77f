module ptg_verdict
  import ptg_pkg::*;
(
    input logic clk,
    input logic rst_n,

    ptg_check_if.sink     check,
    ptg_parity_if.sink    check_parity,
    ptg_result_if.merge   book_result,
    ptg_result_if.merge   exposure_result,
    ptg_result_if.merge   position_result,
    ptg_result_if.merge   throttle_result,
    ptg_verdict_if.source verdict,
    ptg_parity_if.source  order_parity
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

  // c26 to c27
  reason_vector_t stateless_fail;
  message_info_t  verdict_info;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      verdict.valid <= 1'b0;
    end else begin
      verdict.valid <= merge_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (merge_valid) begin
      stateless_fail <= merge_fail;
      verdict_info   <= reported_info;
    end
  end

  // The state results are registered in the units at the end of C1, so the encode in c27 works
  // from flops and the verdict keeps its cycle.
  reason_vector_t verdict_fail;
  reason_e        verdict_reason;

  assign verdict_fail = stateless_fail | book_result.fail | exposure_result.fail
      | position_result.fail | throttle_result.fail;
  assign verdict_reason = lowest_reason(verdict_fail);

  assign verdict.reason = verdict_reason;
  assign verdict.release_message = verdict_reason == REASON_NONE;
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

  // config parity event of the message, carried to c27
  logic                           config_event_merge;
  table_e                         config_table_merge;
  logic   [TABLE_INDEX_WIDTH-1:0] config_index_merge;
  logic                           config_event;
  table_e                         config_table;
  logic   [TABLE_INDEX_WIDTH-1:0] config_index;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      config_event_merge <= 1'b0;
      config_event       <= 1'b0;
    end else begin
      config_event_merge <= check_parity.event_valid;
      config_event       <= config_event_merge;
    end
  end

  always_ff @(posedge clk) begin
    config_table_merge <= check_parity.table_id;
    config_index_merge <= check_parity.index;
    config_table       <= config_table_merge;
    config_index       <= config_index_merge;
  end

  // one event per message, logged with its lowest bad table
  logic                           state_event;
  logic                           parity_event;
  table_e                         parity_table;
  logic   [TABLE_INDEX_WIDTH-1:0] parity_index;

  assign state_event = book_result.parity_error || exposure_result.parity_error
      || position_result.parity_error || throttle_result.parity_error;
  assign parity_event = verdict.valid && (config_event || state_event);

  ptg_parity_select #(
      .COUNT(5)
  ) u_parity_select (
      .flag({
        config_event,
        exposure_result.parity_error,
        position_result.parity_error,
        throttle_result.parity_error,
        book_result.parity_error
      }),
      .flag_table({
        config_table,
        exposure_result.parity_table,
        position_result.parity_table,
        throttle_result.parity_table,
        book_result.parity_table
      }),
      .flag_index({
        config_index,
        exposure_result.parity_index,
        position_result.parity_index,
        throttle_result.parity_index,
        book_result.parity_index
      }),
      .table_id(parity_table),
      .index(parity_index)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      order_parity.event_valid <= 1'b0;
    end else begin
      order_parity.event_valid <= parity_event;
    end
  end

  always_ff @(posedge clk) begin
    order_parity.table_id <= parity_table;
    order_parity.index    <= parity_index;
  end

endmodule
