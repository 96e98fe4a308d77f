module ptg_extractor_fields
  import ptg_pkg::*;
#(
    parameter  bit ORDER_SIDE      = 1'b1,
    parameter  int NUM_ACCOUNTS    = DEFAULT_ACCOUNTS,
    parameter  int NUM_INSTRUMENTS = DEFAULT_INSTRUMENTS,
    localparam int CountWidth      = $clog2(WINDOW_BYTES) + 1
) (
    input logic clk,
    input logic rst_n,

    // job context and window
    input logic                                 job_bank,
    input logic             [SESSION_WIDTH-1:0] job_session,
    input logic             [   TIME_WIDTH-1:0] job_time,
    input logic             [ WINDOW_WIDTH-1:0] window,
          ptg_frame_if.sink                     frame,

    // session entry and chosen template
    input logic                                      probe_session_parity_error,
    input logic                                      probe_enable,
    input logic      [        LAYOUT_WIDTH-1:0]      probe_layout,
    input logic      [          CountWidth-1:0]      probe_count,
    input logic                                      pick_valid,
    input logic                                      pick_matched,
    input logic      [TEMPLATE_INDEX_WIDTH-1:0]      pick_index,
    input template_t                                 pick_template,
    input logic                                      pick_parity,
    input logic      [          NUM_FIELDS-1:0][5:0] select_offset,

    ptg_record_if.source record
);

  localparam logic [63:0] AccountLimit = 64'(NUM_ACCOUNTS);
  localparam logic [63:0] InstrumentLimit = 64'(NUM_INSTRUMENTS);
  localparam int RecordGroups = 6;

  typedef logic [CountWidth-1:0] count_t;
  typedef logic [8*MAX_FIELD_BYTES-1:0] field_bytes_t;

  // field bytes in window order, shifted on offsets registered with the pick
  field_bytes_t field_little[NUM_FIELDS];

  for (genvar f = 0; f < NUM_FIELDS; f++) begin : g_field
    ptg_extractor_shift #(
        .RESULT_BYTES(MAX_FIELD_BYTES)
    ) u_shift (
        .clk    (clk),
        .offset (select_offset[f]),
        .window (window),
        .shifted(field_little[f])
    );
  end

  // stage 4: field bytes, truncation and template parity
  logic raw_valid;
  field_bytes_t raw_field[NUM_FIELDS];
  logic [NUM_FIELDS-1:0] raw_present;
  logic [NUM_FIELDS-1:0] raw_truncated;
  logic raw_template_parity_error;
  logic report_fault;

  field_bytes_t field_bytes[NUM_FIELDS];
  logic [NUM_FIELDS-1:0] field_truncated;

  // a big-endian field is read reversed and then moved down by the bytes it does not use
  always_comb begin
    for (int f = 0; f < NUM_FIELDS; f++) begin
      field_desc_t desc;
      count_t field_end;
      field_bytes_t little;
      field_bytes_t reversed;
      field_bytes_t big;
      desc = pick_template.fields[f];
      field_end = count_t'(desc.offset) + count_t'(desc.width_m1) + count_t'(1);
      field_truncated[f] = desc.present && field_end > probe_count;
      little = field_little[f];
      for (int j = 0; j < MAX_FIELD_BYTES; j++) begin
        reversed[8*j+:8] = little[8*(MAX_FIELD_BYTES-1-j)+:8];
      end
      big = reversed >> {~desc.width_m1, 3'b000};
      for (int j = 0; j < MAX_FIELD_BYTES; j++) begin
        field_bytes[f][8*j+:8] = desc.present && j <= int'(desc.width_m1) ?
            (desc.big_endian ? big[8*j+:8] : little[8*j+:8]) : 8'd0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      raw_valid <= 1'b0;
    end else begin
      raw_valid <= pick_valid;
    end
  end

  always_ff @(posedge clk) begin
    raw_field <= field_bytes;
    for (int f = 0; f < NUM_FIELDS; f++) begin
      raw_present[f] <= pick_template.fields[f].present;
    end
    raw_truncated <= field_truncated;
    // a report with a framing fault uses no template, as an order does
    raw_template_parity_error <= pick_matched && (^pick_template) != pick_parity && !report_fault;
  end

  // stage 5: field values and range checks
  logic [63:0] account_value;
  logic [63:0] instrument_value;
  logic [63:0] side_value;
  logic [63:0] quantity_value;
  logic [63:0] length_value;
  logic [63:0] locate_value;
  logic [63:0] price_value;
  logic price_sign;
  logic side_buy;
  logic side_sell;
  logic side_short;

  assign account_value = raw_field[FIELD_ACCOUNT];
  assign instrument_value = raw_field[FIELD_INSTRUMENT];
  assign side_value = raw_field[FIELD_SIDE];
  assign quantity_value = raw_field[FIELD_QUANTITY];
  assign length_value = raw_field[FIELD_LENGTH];
  assign locate_value = raw_field[FIELD_LOCATE];

  assign side_buy = side_value == 64'(pick_template.side_buy);
  assign side_sell = side_value == 64'(pick_template.side_sell);
  assign side_short = side_value == 64'(pick_template.side_short);

  // price sign extension from its width
  assign price_sign = raw_field[FIELD_PRICE][{pick_template.fields[FIELD_PRICE].width_m1, 3'd7}];

  always_comb begin
    for (int j = 0; j < MAX_FIELD_BYTES; j++) begin
      price_value[8*j+:8] = j > int'(pick_template.fields[FIELD_PRICE].width_m1) ?
          {8{price_sign}} : raw_field[FIELD_PRICE][8*j+:8];
    end
  end

  logic signed [PRICE_WIDTH-1:0] wire_price;
  logic [31:0] price_scale;
  logic [RecordGroups-1:0] record_load;

  // every group of record fields has its own copy of the load enable
  for (genvar group = 0; group < RecordGroups; group++) begin : g_record_copy
    logic load_q;

    (* keep *)
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        load_q <= 1'b0;
      end else begin
        load_q <= pick_valid;
      end
    end

    assign record_load[group] = load_q;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      record.key_valid <= 1'b0;
    end else begin
      record.key_valid <= raw_valid;
    end
  end

  // held until the next message reaches this stage, so the keys are still valid with the price
  always_ff @(posedge clk) begin
    if (record_load[0]) begin
      record.session   <= job_session;
      record.timestamp <= job_time;
    end
    if (record_load[1]) begin
      record.bank <= job_bank;
      record.matched <= pick_matched;
      record.template_index <= pick_index;
      record.kind <= pick_template.kind;
      record.template_parity_error <= raw_template_parity_error;
      record.session_parity_error <= probe_session_parity_error;
      record.session_enable <= probe_enable;
      record.layout <= probe_layout;
      record.truncated <= |raw_truncated;
      record.min_length <= pick_template.min_length;
      record.max_length <= pick_template.max_length;
      record.present <= raw_present;
      record.length_present <= raw_present[FIELD_LENGTH];
      record.length_value <= |length_value[63:8] ? 9'h1FF : {1'b0, length_value[7:0]};
    end
    if (record_load[2]) begin
      record.account <= account_value[ACCOUNT_ID_WIDTH-1:0];
      record.account_in_range <= account_value < AccountLimit;
      record.instrument <= instrument_value[INSTRUMENT_ID_WIDTH-1:0];
      record.instrument_in_range <= instrument_value < InstrumentLimit;
      if (!raw_present[FIELD_SIDE] || side_buy) begin
        record.side <= SIDE_BUY;
      end else if (side_sell) begin
        record.side <= SIDE_SELL;
      end else if (side_short) begin
        record.side <= SIDE_SHORT;
      end else begin
        record.side <= SIDE_BUY;
      end
      record.side_valid <= raw_present[FIELD_SIDE] && (side_buy || side_sell || side_short);
      record.quantity <= quantity_value[QUANTITY_WIDTH-1:0];
      record.quantity_valid <= raw_present[FIELD_QUANTITY] && quantity_value[63:32] == '0
          && quantity_value[31:0] != '0;
      record.locate <= raw_present[FIELD_LOCATE] && locate_value != '0;
    end
    if (record_load[3]) begin
      record.clordid <= raw_field[FIELD_CLORDID];
    end
    if (record_load[4]) begin
      wire_price <= $signed(price_value);
    end
    if (record_load[5]) begin
      price_scale <= pick_template.price_scale;
    end
  end

  // report validity, carried beside the price through the multiplier
  logic report_invalid;

  if (ORDER_SIDE) begin : g_order_validity
    assign report_invalid = 1'b0;
    assign report_fault   = 1'b0;
  end else begin : g_report_validity
    logic [BYTE_COUNT_WIDTH-1:0] job_byte_count;
    logic job_fault;
    logic [BYTE_COUNT_WIDTH-1:0] key_byte_count;
    logic key_fault;
    logic length_fault;
    logic field_fault;

    // a report starts its extraction on its framing result
    always_ff @(posedge clk) begin
      if (frame.done) begin
        job_byte_count <= frame.byte_count;
        job_fault <= frame.fault;
      end
      if (record_load[RecordGroups-1]) begin
        key_byte_count <= job_byte_count;
        key_fault <= job_fault;
      end
    end

    assign report_fault = job_fault;

    assign length_fault = key_byte_count < record.min_length
        || key_byte_count > record.max_length
        || (record.length_present && record.length_value != {1'b0, key_byte_count});
    assign field_fault = !record.present[FIELD_CLORDID]
        || (record.kind == 3'(REPORT_FILL) && !record.quantity_valid);
    assign report_invalid = key_fault || !record.matched || record.truncated || length_fault
        || record.template_parity_error || record.session_parity_error || field_fault;
  end

  // price scaling, issued with the keys
  logic price_valid;
  logic signed [PRICE_WIDTH-1:0] scaled_price;
  logic price_saturated;
  logic price_tag;

  ptg_mul_sat #(
      .TAG_WIDTH(1)
  ) u_price_scale (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_valid     (record.key_valid),
      .in_a         (wire_price),
      .in_b         (price_scale),
      .in_tag       (report_invalid),
      .out_valid    (price_valid),
      .out_product  (scaled_price),
      .out_saturated(price_saturated),
      .out_tag      (price_tag)
  );

  assign record.price_valid     = price_valid;
  assign record.price           = scaled_price;
  assign record.price_saturated = price_saturated;
  assign record.report_invalid  = price_tag;

endmodule
