module ptg_extractor
  import ptg_pkg::*;
#(
    parameter bit ORDER_SIDE      = 1'b1,
    parameter int NUM_ACCOUNTS    = DEFAULT_ACCOUNTS,
    parameter int NUM_INSTRUMENTS = DEFAULT_INSTRUMENTS
) (
    input logic                  clk,
    input logic                  rst_n,
          ptg_beat_if.sink       beat,
          ptg_frame_if.sink      frame,
          ptg_template_if.reader templates,
          ptg_session_if.reader  session,
          ptg_record_if.source   record
);

  localparam int CountWidth = 7;
  localparam int StartToWindow = C_WINDOW - 1;
  localparam logic [BEAT_INDEX_WIDTH-1:0] WindowBeatLimit = BEAT_INDEX_WIDTH'(WINDOW_BEATS);
  localparam logic [63:0] AccountLimit = 64'(NUM_ACCOUNTS);
  localparam logic [63:0] InstrumentLimit = 64'(NUM_INSTRUMENTS);

  typedef logic [CountWidth-1:0] count_t;
  typedef logic [8*MAX_TYPE_BYTES-1:0] type_bytes_t;
  typedef logic [8*MAX_FIELD_BYTES-1:0] field_bytes_t;

  function automatic logic [DATA_WIDTH-1:0] keep_mask(input logic [KEEP_WIDTH-1:0] keep);
    logic [DATA_WIDTH-1:0] mask;
    for (int lane = 0; lane < KEEP_WIDTH; lane++) begin
      mask[8*lane+:8] = {8{keep[lane]}};
    end
    return mask;
  endfunction

  function automatic logic [7:0] window_byte(input logic [WINDOW_WIDTH-1:0] bytes,
                                             input count_t address);
    return address[CountWidth-1] ? 8'd0 : bytes[{address[CountWidth-2:0], 3'b000}+:8];
  endfunction

  // window capture, two buffers
  logic [DATA_WIDTH-1:0] window_slot[2][WINDOW_BEATS];
  count_t window_count[2];
  logic [SESSION_WIDTH-1:0] start_session[2];
  logic [TIME_WIDTH-1:0] start_time[2];
  logic start_bank[2];
  logic capture_buffer;
  logic capture_target;
  logic beat_in_window;

  assign capture_target = frame.start ? ~capture_buffer : capture_buffer;
  assign beat_in_window = beat.valid && beat.index < WindowBeatLimit;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      capture_buffer <= 1'b0;
    end else begin
      capture_buffer <= capture_target;
    end
  end

  // a start clears the whole buffer, so a start whose first beat was dropped leaves zeros
  always_ff @(posedge clk) begin
    if (frame.start) begin
      start_session[capture_target] <= frame.start_session;
      start_time[capture_target] <= frame.start_time;
      start_bank[capture_target] <= frame.start_bank;
      window_count[capture_target] <= '0;
      for (int slot = 0; slot < WINDOW_BEATS; slot++) begin
        window_slot[capture_target][slot] <= '0;
      end
    end
    if (beat_in_window) begin
      window_slot[capture_target][beat.index[2:0]] <= beat.data & keep_mask(beat.keep);
      window_count[capture_target] <= count_t'({beat.index[2:0], 3'b000}) + count_t'($countones(
          beat.keep
      ));
    end
  end

  // extraction start
  logic go;
  logic read_buffer;
  logic read_target;
  logic start_bypass;

  logic job_valid;
  logic job_buffer;
  logic job_bank;
  logic [SESSION_WIDTH-1:0] job_session;
  logic [TIME_WIDTH-1:0] job_time;

  if (ORDER_SIDE) begin : g_order_start
    logic [StartToWindow-1:0] start_delay;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        start_delay <= '0;
      end else begin
        start_delay <= {start_delay[StartToWindow-2:0], frame.start};
      end
    end

    assign go = start_delay[StartToWindow-1];
  end else begin : g_report_start
    assign go = frame.done;
  end

  assign read_target = ~read_buffer;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_buffer <= 1'b0;
      job_valid   <= 1'b0;
    end else begin
      job_valid <= go;
      if (go) begin
        read_buffer <= read_target;
      end
    end
  end

  // a one-beat report can be done in the cycle it starts, so its context comes from the strobe
  assign start_bypass = frame.start && capture_target == read_target;

  always_ff @(posedge clk) begin
    if (go) begin
      job_buffer  <= read_target;
      job_bank    <= start_bypass ? frame.start_bank : start_bank[read_target];
      job_session <= start_bypass ? frame.start_session : start_session[read_target];
      job_time    <= start_bypass ? frame.start_time : start_time[read_target];
    end
  end

  logic [WINDOW_WIDTH-1:0] window;

  always_comb begin
    for (int slot = 0; slot < WINDOW_BEATS; slot++) begin
      window[DATA_WIDTH*slot+:DATA_WIDTH] = window_slot[job_buffer][slot];
    end
  end

  assign templates.bank  = job_bank;
  assign session.bank    = job_bank;
  assign session.session = job_session;

  // stage 1: session entry, type field bytes and static match terms
  logic probe_valid;
  count_t probe_count;
  logic [NUM_TEMPLATES-1:0] probe_static;
  type_bytes_t probe_type[NUM_TEMPLATES];
  logic [LAYOUT_WIDTH-1:0] probe_layout;
  logic probe_enable;
  logic probe_session_parity_error;

  logic [NUM_TEMPLATES-1:0] static_match;
  type_bytes_t type_bytes[NUM_TEMPLATES];

  always_comb begin
    for (int t = 0; t < NUM_TEMPLATES; t++) begin
      logic [5:0] offset;
      logic [1:0] width_m1;
      count_t type_end;
      logic kind_ok;
      offset = templates.entry[t].type_offset;
      width_m1 = templates.entry[t].type_width_m1;
      type_end = count_t'(offset) + count_t'(width_m1) + count_t'(1);
      kind_ok = ORDER_SIDE ? templates.entry[t].kind <= 3'(ORDER_REPLACE)
          : templates.entry[t].kind <= 3'(REPORT_CANCEL_REJ);
      static_match[t] = templates.entry[t].valid && kind_ok
          && templates.entry[t].layout == session.entry.layout
          && type_end <= window_count[job_buffer];
      for (int j = 0; j < MAX_TYPE_BYTES; j++) begin
        count_t address;
        address = templates.entry[t].type_big_endian ?
            count_t'(offset) + count_t'(width_m1) - count_t'(j) : count_t'(offset) + count_t'(j);
        type_bytes[t][8*j+:8] = j <= int'(width_m1) ? window_byte(window, address) : 8'd0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      probe_valid <= 1'b0;
    end else begin
      probe_valid <= job_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (job_valid) begin
      probe_count                <= window_count[job_buffer];
      probe_static               <= static_match;
      probe_type                 <= type_bytes;
      probe_layout               <= session.entry.layout;
      probe_enable               <= session.entry.enable;
      probe_session_parity_error <= (^session.entry) != session.parity;
    end
  end

  // stage 2: type value compare
  logic hit_valid;
  logic [NUM_TEMPLATES-1:0] hit;
  logic [NUM_TEMPLATES-1:0] type_equal;

  always_comb begin
    for (int t = 0; t < NUM_TEMPLATES; t++) begin
      type_equal[t] = probe_type[t] == templates.entry[t].type_value;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hit_valid <= 1'b0;
    end else begin
      hit_valid <= probe_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (probe_valid) begin
      hit <= probe_static & type_equal;
    end
  end

  // stage 3: lowest matching template
  logic pick_valid;
  logic pick_matched;
  logic [TEMPLATE_INDEX_WIDTH-1:0] pick_index;
  template_t pick_template;
  logic pick_parity;

  logic [NUM_TEMPLATES-1:0] match_select;
  logic [TEMPLATE_INDEX_WIDTH-1:0] select_index;
  template_t select_template;
  logic select_parity;

  always_comb begin
    match_select = '0;
    for (int t = NUM_TEMPLATES - 1; t >= 0; t--) begin
      if (hit[t]) begin
        match_select = '0;
        match_select[t] = 1'b1;
      end
    end
  end

  always_comb begin
    select_index = '0;
    select_template = '0;
    select_parity = 1'b0;
    for (int t = 0; t < NUM_TEMPLATES; t++) begin
      select_index = select_index | (match_select[t] ? t[TEMPLATE_INDEX_WIDTH-1:0] : '0);
      select_template = select_template | (match_select[t] ? templates.entry[t] : template_t'('0));
      select_parity = select_parity | (match_select[t] & templates.parity[t]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pick_valid <= 1'b0;
    end else begin
      pick_valid <= hit_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (hit_valid) begin
      pick_matched  <= |hit;
      pick_index    <= select_index;
      pick_template <= select_template;
      pick_parity   <= select_parity;
    end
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

  always_comb begin
    for (int f = 0; f < NUM_FIELDS; f++) begin
      field_desc_t desc;
      count_t field_end;
      desc = pick_template.fields[f];
      field_end = count_t'(desc.offset) + count_t'(desc.width_m1) + count_t'(1);
      field_truncated[f] = desc.present && field_end > probe_count;
      for (int j = 0; j < MAX_FIELD_BYTES; j++) begin
        count_t address;
        address = desc.big_endian ?
            count_t'(desc.offset) + count_t'(desc.width_m1) - count_t'(j) :
            count_t'(desc.offset) + count_t'(j);
        field_bytes[f][8*j+:8] = desc.present && j <= int'(desc.width_m1) ?
            window_byte(window, address) : 8'd0;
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
    if (pick_valid) begin
      raw_field <= field_bytes;
      for (int f = 0; f < NUM_FIELDS; f++) begin
        raw_present[f] <= pick_template.fields[f].present;
      end
      raw_truncated <= field_truncated;
      // a report with a framing fault uses no template, as an order does
      raw_template_parity_error <= pick_matched && (^pick_template) != pick_parity && !report_fault;
    end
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

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      record.key_valid <= 1'b0;
    end else begin
      record.key_valid <= raw_valid;
    end
  end

  // held until the next message reaches this stage, so the keys are still valid with the price
  always_ff @(posedge clk) begin
    if (raw_valid) begin
      record.session <= job_session;
      record.timestamp <= job_time;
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
      record.account <= account_value[ACCOUNT_ID_WIDTH-1:0];
      record.account_in_range <= account_value < AccountLimit;
      record.instrument <= instrument_value[INSTRUMENT_ID_WIDTH-1:0];
      record.instrument_in_range <= instrument_value < InstrumentLimit;
      record.clordid <= raw_field[FIELD_CLORDID];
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
      wire_price <= $signed(price_value);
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

    always_ff @(posedge clk) begin
      if (go) begin
        job_byte_count <= frame.byte_count;
        job_fault <= frame.fault;
      end
      if (raw_valid) begin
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
