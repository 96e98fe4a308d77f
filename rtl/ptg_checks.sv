module ptg_checks
  import ptg_pkg::*;
(
    input logic                clk,
    input logic                rst_n,
          ptg_record_if.sink   record,
          ptg_config_if.sink   config_in,
          ptg_frame_if.sink    frame,
          ptg_kill_if.pipeline kill,
          ptg_parity_if.source parity,
          ptg_check_if.source  check
);

  // the notional and collar results must land in the cycle of the framing result
  if (C_PRICE + MUL_SAT_LATENCY != C_STATIC) begin : g_latency_mismatch
    $error("ptg_checks: C_PRICE + MUL_SAT_LATENCY must equal C_STATIC");
  end

  localparam int ConfigStage = C_CONFIG - C_KEYS;
  localparam int PriceStage = C_PRICE - C_KEYS;
  localparam logic signed [NOTIONAL_WIDTH-1:0] NotionalMax = {1'b0, {(NOTIONAL_WIDTH - 1) {1'b1}}};

  // stage_valid[n] is high in cycle c14 + n, the products carry it on to c24
  logic [PriceStage:1] stage_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_valid <= '0;
    end else begin
      stage_valid <= {stage_valid[PriceStage-1:1], record.key_valid};
    end
  end

  // kind and field classes
  logic record_order;
  logic record_cancel;
  logic record_required;

  assign record_order = record.matched
      && (record.kind == 3'(ORDER_NEW) || record.kind == 3'(ORDER_REPLACE));
  assign record_cancel = record.matched && record.kind == 3'(ORDER_CANCEL);
  assign record_required = record.present[FIELD_ACCOUNT] && record.present[FIELD_INSTRUMENT]
      && record.present[FIELD_CLORDID] && record.present[FIELD_SIDE]
      && record.present[FIELD_QUANTITY] && record.present[FIELD_PRICE];

  // kill state of the message, sampled with its keys
  logic record_killed;

  assign kill.account = record.account;
  assign record_killed = kill.global_kill || kill.session_kill[record.session]
      || (record.present[FIELD_ACCOUNT] && record.account_in_range && kill.account_kill);

  // key stage, c15 to c19
  logic                             key_matched;
  logic                             key_killed;
  logic                             key_order;
  logic                             key_account_used;
  logic                             key_instrument_used;
  logic                             key_price_present;
  logic                             key_field_error;
  logic                             key_truncated;
  logic                             key_session_disabled;
  logic                             key_short_locate;
  logic                             key_template_parity_error;
  logic                             key_session_parity_error;
  logic                             key_length_present;
  logic  [                     8:0] key_length_value;
  logic  [                     7:0] key_min_length;
  logic  [                     7:0] key_max_length;
  logic  [       SESSION_WIDTH-1:0] key_session;
  logic  [          TIME_WIDTH-1:0] key_timestamp;
  logic  [TEMPLATE_INDEX_WIDTH-1:0] key_template_index;
  logic  [                     2:0] key_kind;
  logic  [       CLORDID_WIDTH-1:0] key_clordid;
  logic  [    ACCOUNT_ID_WIDTH-1:0] key_account;
  logic  [ INSTRUMENT_ID_WIDTH-1:0] key_instrument;
  side_e                            key_side;
  logic  [      QUANTITY_WIDTH-1:0] key_quantity;

  always_ff @(posedge clk) begin
    if (record.key_valid) begin
      key_matched <= record.matched;
      key_killed <= record_order && record_killed;
      key_order <= record_order;
      key_account_used <= record_order && record.present[FIELD_ACCOUNT] && record.account_in_range;
      key_instrument_used <= record_order && record.present[FIELD_INSTRUMENT]
          && record.instrument_in_range;
      key_price_present <= record.matched && record.present[FIELD_PRICE];
      key_field_error <= (record_cancel && !record.present[FIELD_CLORDID])
          || (record_order && !(record_required && record.account_in_range
          && record.instrument_in_range && record.side_valid && record.quantity_valid));
      key_truncated <= record.matched && record.truncated;
      key_session_disabled <= !record.session_enable;
      key_short_locate <= record_order && record.side_valid && record.side == SIDE_SHORT
          && !record.locate;
      key_template_parity_error <= record.matched && record.template_parity_error;
      key_session_parity_error <= record.session_parity_error;
      key_length_present <= record.matched && record.length_present;
      key_length_value <= record.length_value;
      key_min_length <= record.min_length;
      key_max_length <= record.max_length;
      key_session <= record.session;
      key_timestamp <= record.timestamp;
      key_template_index <= record.matched ? record.template_index : '0;
      key_kind <= record.matched ? record.kind : '0;
      key_clordid <= record.matched && record.present[FIELD_CLORDID] ? record.clordid : '0;
      key_account <= record.matched && record.present[FIELD_ACCOUNT] ? record.account : '0;
      key_instrument <= record.matched && record.present[FIELD_INSTRUMENT] ? record.instrument : '0;
      key_side <= record.matched && record.present[FIELD_SIDE] ? record.side : SIDE_BUY;
      key_quantity <= record.matched && record.present[FIELD_QUANTITY] ? record.quantity : '0;
    end
  end

  // config stage, c19
  logic                             config_account_disabled;
  logic                             config_notional_limited;
  logic signed [NOTIONAL_WIDTH-1:0] config_max_notional;
  logic                             config_instrument_disabled;
  logic                             config_restricted;
  logic                             config_quantity_over;
  logic        [              15:0] config_collar_bps;
  logic                             config_reference_invalid;
  logic signed [   PRICE_WIDTH-1:0] config_reference_price;
  logic                             config_account_parity_error;
  logic                             config_instrument_parity_error;
  logic                             config_reference_parity_error;

  // A limit of 2^63 or more can never be exceeded by a capped notional, so it is flagged here
  // and the final compare works on signed values. The limit is negated one stage later, from a
  // register, so the 64-bit carry chain never follows the table read.
  always_ff @(posedge clk) begin
    if (stage_valid[ConfigStage]) begin
      config_account_disabled <= !config_in.account.enable;
      config_notional_limited <= !config_in.account.max_notional[NOTIONAL_WIDTH-1];
      config_max_notional <= $signed(config_in.account.max_notional);
      config_instrument_disabled <= !config_in.instrument.enable;
      config_restricted <= config_in.instrument.restricted;
      config_quantity_over <= key_quantity > config_in.instrument.max_quantity;
      config_collar_bps <= config_in.instrument.collar_bps;
      config_reference_invalid <= !config_in.reference_price.valid;
      config_reference_price <= config_in.reference_price.price;
      config_account_parity_error <= config_in.account_parity_error;
      config_instrument_parity_error <= config_in.instrument_parity_error;
      config_reference_parity_error <= config_in.reference_parity_error;
    end
  end

  // price used by both products
  logic signed [PRICE_WIDTH-1:0] record_price;

  always_comb begin
    record_price = '0;
    if (key_price_present) begin
      record_price = record.price;
    end
  end

  // parity event candidates in table order
  logic parity_account_bad;
  logic parity_instrument_bad;
  logic parity_reference_bad;
  logic parity_any_bad;
  table_e parity_first_table;
  logic [TABLE_INDEX_WIDTH-1:0] parity_first_index;

  assign parity_account_bad = key_account_used && config_account_parity_error;
  assign parity_instrument_bad = key_instrument_used && config_instrument_parity_error;
  assign parity_reference_bad = key_instrument_used && config_reference_parity_error;
  assign parity_any_bad = key_template_parity_error || key_session_parity_error
      || parity_account_bad || parity_instrument_bad || parity_reference_bad;

  always_comb begin
    parity_first_table = TABLE_REFERENCE_PRICE;
    parity_first_index = TABLE_INDEX_WIDTH'(key_instrument);
    if (key_template_parity_error) begin
      parity_first_table = TABLE_ORDER_TEMPLATE;
      parity_first_index = TABLE_INDEX_WIDTH'(key_template_index);
    end else if (key_session_parity_error) begin
      parity_first_table = TABLE_SESSION_CONFIG;
      parity_first_index = TABLE_INDEX_WIDTH'(key_session);
    end else if (parity_instrument_bad) begin
      parity_first_table = TABLE_INSTRUMENT_CONFIG;
      parity_first_index = TABLE_INDEX_WIDTH'(key_instrument);
    end else if (parity_account_bad) begin
      parity_first_table = TABLE_ACCOUNT_CONFIG;
      parity_first_index = TABLE_INDEX_WIDTH'(key_account);
    end
  end

  // price stage, c20 to c24
  reason_vector_t                            price_fail;
  logic                                      price_matched;
  logic                                      price_collar_used;
  logic                                      price_reference_invalid;
  logic                                      price_length_present;
  logic           [                     8:0] price_length_value;
  logic           [                     7:0] price_min_length;
  logic           [                     7:0] price_max_length;
  logic signed    [      NOTIONAL_WIDTH-1:0] price_max_notional;
  logic signed    [      NOTIONAL_WIDTH-1:0] price_max_notional_negated;
  logic                                      price_parity_event;
  logic                                      price_session_parity_error;
  table_e                                    price_parity_table;
  logic           [   TABLE_INDEX_WIDTH-1:0] price_parity_index;
  logic           [       SESSION_WIDTH-1:0] price_session;
  logic           [          TIME_WIDTH-1:0] price_timestamp;
  logic           [TEMPLATE_INDEX_WIDTH-1:0] price_template_index;
  logic           [                     2:0] price_kind;
  logic           [       CLORDID_WIDTH-1:0] price_clordid;
  logic           [    ACCOUNT_ID_WIDTH-1:0] price_account;
  logic           [ INSTRUMENT_ID_WIDTH-1:0] price_instrument;
  side_e                                     price_side;
  logic           [      QUANTITY_WIDTH-1:0] price_quantity;
  logic signed    [         PRICE_WIDTH-1:0] price_price;

  always_ff @(posedge clk) begin
    if (stage_valid[PriceStage]) begin
      price_fail <= '0;
      price_fail[int'(REASON_TRUNCATED)] <= key_truncated;
      price_fail[int'(REASON_TEMPLATE)] <= !key_matched;
      price_fail[int'(REASON_SESSION)] <= key_session_disabled;
      price_fail[int'(REASON_KILLED)] <= key_killed;
      price_fail[int'(REASON_PARITY)] <= parity_any_bad;
      price_fail[int'(REASON_FIELD)] <= key_field_error || (key_order && record.price_saturated);
      price_fail[int'(REASON_ACCOUNT)] <= key_account_used && config_account_disabled;
      price_fail[int'(REASON_INSTRUMENT)] <= key_instrument_used && config_instrument_disabled;
      price_fail[int'(REASON_RESTRICTED)] <= key_instrument_used && config_restricted;
      price_fail[int'(REASON_MAX_QUANTITY)] <= key_instrument_used && config_quantity_over;
      price_fail[int'(REASON_SHORT_LOCATE)] <= key_short_locate;
      price_matched <= key_matched;
      price_collar_used <= key_instrument_used;
      price_reference_invalid <= config_reference_invalid;
      price_length_present <= key_length_present;
      price_length_value <= key_length_value;
      price_min_length <= key_min_length;
      price_max_length <= key_max_length;
      price_max_notional <= config_max_notional;
      price_max_notional_negated <= -config_max_notional;
      price_parity_event <= parity_any_bad;
      price_session_parity_error <= key_session_parity_error;
      price_parity_table <= parity_first_table;
      price_parity_index <= parity_first_index;
      price_session <= key_session;
      price_timestamp <= key_timestamp;
      price_template_index <= key_template_index;
      price_kind <= key_kind;
      price_clordid <= key_clordid;
      price_account <= key_account;
      price_instrument <= key_instrument;
      price_side <= key_side;
      price_quantity <= key_quantity;
      price_price <= record_price;
    end
  end

  // notional, c19 to c24
  logic notional_valid;
  logic signed [NOTIONAL_WIDTH-1:0] notional_product;
  logic notional_saturated;
  logic notional_used;

  ptg_mul_sat #(
      .TAG_WIDTH(1)
  ) u_notional (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_valid     (stage_valid[PriceStage]),
      .in_a         (record_price),
      .in_b         (key_quantity),
      .in_tag       (key_account_used && config_notional_limited),
      .out_valid    (notional_valid),
      .out_product  (notional_product),
      .out_saturated(notional_saturated),
      .out_tag      (notional_used)
  );

  // collar, c19 to c24
  logic collar_valid;
  logic collar_exceeded;

  ptg_collar u_collar (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (stage_valid[PriceStage]),
      .in_price    (record_price),
      .in_reference(config_reference_price),
      .in_bps      (config_collar_bps),
      .out_valid   (collar_valid),
      .out_exceeded(collar_exceeded)
  );

  // final checks in c24
  // The product keeps the sign of the price, so a negative product is compared with the negated
  // limit instead of being negated first.
  logic last_valid;
  logic notional_over;
  logic signed [NOTIONAL_WIDTH-1:0] notional_magnitude;
  logic length_bad;

  assign last_valid = notional_valid && collar_valid;

  assign notional_over = notional_product[NOTIONAL_WIDTH-1]
      ? notional_product < price_max_notional_negated : notional_product > price_max_notional;
  always_comb begin
    notional_magnitude = notional_product;
    if (notional_saturated) begin
      notional_magnitude = NotionalMax;
    end else if (notional_product[NOTIONAL_WIDTH-1]) begin
      notional_magnitude = -notional_product;
    end
  end
  assign length_bad = price_matched && (frame.byte_count < price_min_length
      || frame.byte_count > price_max_length
      || (price_length_present && price_length_value != {1'b0, frame.byte_count}));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      check.valid <= 1'b0;
      parity.event_valid <= 1'b0;
    end else begin
      check.valid <= last_valid;
      parity.event_valid <= last_valid
          && (frame.fault ? price_session_parity_error : price_parity_event);
    end
  end

  always_ff @(posedge clk) begin
    if (last_valid) begin
      check.fail <= price_fail;
      check.fail[int'(REASON_FRAMING)] <= frame.fault;
      check.fail[int'(REASON_LENGTH)] <= length_bad;
      check.fail[int'(REASON_MAX_NOTIONAL)] <= notional_used && notional_over;
      check.fail[int'(REASON_COLLAR)] <= price_collar_used
          && (price_reference_invalid || collar_exceeded);
      check.session <= price_session;
      check.timestamp <= price_timestamp;
      check.matched <= price_matched && !frame.fault;
      check.template_index <= frame.fault ? '0 : price_template_index;
      check.kind <= frame.fault ? '0 : price_kind;
      check.byte_count <= frame.fault ? '0 : frame.byte_count;
      check.clordid <= frame.fault ? '0 : price_clordid;
      check.account <= price_account;
      check.instrument <= price_instrument;
      check.side <= price_side;
      check.quantity <= price_quantity;
      check.price <= price_price;
      check.notional <= $unsigned(notional_magnitude);
      parity.table_id <= price_parity_table;
      parity.index <= price_parity_index;

      // a framing fault uses only the session entry, whatever the partial window matched
      if (frame.fault) begin
        parity.table_id <= TABLE_SESSION_CONFIG;
        parity.index <= TABLE_INDEX_WIDTH'(price_session);
      end
    end
  end

endmodule
