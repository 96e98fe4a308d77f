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

  // window shift levels, largest first, and the template pick split into equal groups
  localparam int ShiftLevels = $clog2(WINDOW_BYTES);
  localparam int PickBits = TEMPLATE_WIDTH + 1;
  localparam int PickGroups = 4;
  localparam int PickGroupBits = PickBits / PickGroups;
  localparam int RecordGroups = 6;

  if (PickGroups * PickGroupBits != PickBits) begin : g_pick_split_mismatch
    $error("ptg_extractor: the template pick groups must split the entry and its parity evenly");
  end

  typedef logic [CountWidth-1:0] count_t;
  typedef logic [$clog2(MAX_TYPE_BYTES)-1:0] type_index_t;
  typedef logic [8*MAX_TYPE_BYTES-1:0] type_bytes_t;
  typedef logic [8*MAX_FIELD_BYTES-1:0] field_bytes_t;
  typedef logic [ShiftLevels-1:0][WINDOW_BEATS-1:0] shift_select_t;

  // Shift selects are replicated so that no flop drives more than one word of a shift level.
  // After level L the result is needed up to byte result_bytes + 2^L - 2.
  function automatic int select_copies(input int result_bytes, input int level);
    return (result_bytes + (1 << level) - 1 + BEAT_BYTES - 1) / BEAT_BYTES;
  endfunction

  function automatic logic [DATA_WIDTH-1:0] keep_mask(input logic [KEEP_WIDTH-1:0] keep);
    logic [DATA_WIDTH-1:0] mask;
    for (int lane = 0; lane < KEEP_WIDTH; lane++) begin
      mask[8*lane+:8] = {8{keep[lane]}};
    end
    return mask;
  endfunction

  // window moved down by a byte offset, zero filled, each word of a level on its own select
  function automatic field_bytes_t shift_window(input logic [WINDOW_WIDTH-1:0] bytes,
                                                input shift_select_t select);
    logic [WINDOW_WIDTH-1:0] result;
    logic [WINDOW_WIDTH-1:0] moved;
    result = bytes;
    for (int level = ShiftLevels - 1; level >= 0; level--) begin
      moved = result >> (8 << level);
      for (int word = 0; word < WINDOW_BEATS; word++) begin
        if (select[level][word]) begin
          result[DATA_WIDTH*word+:DATA_WIDTH] = moved[DATA_WIDTH*word+:DATA_WIDTH];
        end
      end
    end
    return result[8*MAX_FIELD_BYTES-1:0];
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
  logic start_bank_read;

  logic job_valid;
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
  assign start_bank_read = start_bypass ? frame.start_bank : start_bank[read_target];

  always_ff @(posedge clk) begin
    if (go) begin
      job_bank    <= start_bank_read;
      job_session <= start_bypass ? frame.start_session : start_session[read_target];
      job_time    <= start_bypass ? frame.start_time : start_time[read_target];
    end
  end

  // The template and session tables each get their own copy of the bank, and every window word
  // and the byte count their own copy of the buffer select. keep stops Yosys from merging them.
  logic template_bank;
  logic session_bank;
  logic [WINDOW_BEATS:0] read_copy;

  for (genvar copy = 0; copy < 2; copy++) begin : g_bank_copy
    logic bank_q;

    (* keep *)
    always_ff @(posedge clk) begin
      if (go) begin
        bank_q <= start_bank_read;
      end
    end

    if (copy == 0) begin : g_template
      assign template_bank = bank_q;
    end else begin : g_session
      assign session_bank = bank_q;
    end
  end

  for (genvar copy = 0; copy <= WINDOW_BEATS; copy++) begin : g_read_copy
    logic buffer_q;

    (* keep *)
    always_ff @(posedge clk) begin
      if (go) begin
        buffer_q <= read_target;
      end
    end

    assign read_copy[copy] = buffer_q;
  end

  logic [WINDOW_WIDTH-1:0] window;
  count_t window_bytes;

  always_comb begin
    for (int slot = 0; slot < WINDOW_BEATS; slot++) begin
      window[DATA_WIDTH*slot+:DATA_WIDTH] = window_slot[read_copy[slot]][slot];
    end
  end

  assign window_bytes    = window_count[read_copy[WINDOW_BEATS]];

  assign templates.bank  = template_bank;
  assign session.bank    = session_bank;
  assign session.session = job_session;

  // stage 1: session entry, static match terms and type values in window order
  logic probe_valid;
  count_t probe_count;
  logic [NUM_TEMPLATES-1:0] probe_static;
  type_bytes_t probe_type_value[NUM_TEMPLATES];
  logic [MAX_TYPE_BYTES-1:0] probe_type_mask[NUM_TEMPLATES];
  logic [LAYOUT_WIDTH-1:0] probe_layout;
  logic probe_enable;
  logic probe_session_parity_error;

  logic [NUM_TEMPLATES-1:0] static_match;
  type_bytes_t type_value[NUM_TEMPLATES];
  logic [MAX_TYPE_BYTES-1:0] type_mask[NUM_TEMPLATES];

  // A type value with bits above the field width can never match, which leaves the window side
  // of the compare to bytes within the width.
  always_comb begin
    for (int t = 0; t < NUM_TEMPLATES; t++) begin
      logic [5:0] offset;
      type_index_t width_m1;
      count_t type_end;
      logic kind_ok;
      logic value_fits;
      offset = templates.entry[t].type_offset;
      width_m1 = templates.entry[t].type_width_m1;
      type_end = count_t'(offset) + count_t'(width_m1) + count_t'(1);
      kind_ok = ORDER_SIDE ? templates.entry[t].kind <= 3'(ORDER_REPLACE)
          : templates.entry[t].kind <= 3'(REPORT_CANCEL_REJ);
      value_fits = 1'b1;
      for (int j = 0; j < MAX_TYPE_BYTES; j++) begin
        type_index_t source;
        source = templates.entry[t].type_big_endian ?
            width_m1 - type_index_t'(j) : type_index_t'(j);
        type_mask[t][j] = j <= int'(width_m1);
        type_value[t][8*j+:8] = type_mask[t][j] ?
            templates.entry[t].type_value[{source, 3'b000}+:8] : 8'd0;
        if (!type_mask[t][j] && templates.entry[t].type_value[8*j+:8] != '0) begin
          value_fits = 1'b0;
        end
      end
      static_match[t] = templates.entry[t].valid && kind_ok
          && templates.entry[t].layout == session.entry.layout
          && type_end <= window_bytes && value_fits;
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
    probe_static     <= static_match;
    probe_type_value <= type_value;
    probe_type_mask  <= type_mask;
  end

  always_ff @(posedge clk) begin
    if (job_valid) begin
      probe_count                <= window_bytes;
      probe_layout               <= session.entry.layout;
      probe_enable               <= session.entry.enable;
      probe_session_parity_error <= (^session.entry) != session.parity;
    end
  end

  shift_select_t type_select[NUM_TEMPLATES];

  for (genvar t = 0; t < NUM_TEMPLATES; t++) begin : g_type_select
    for (genvar level = 0; level < ShiftLevels; level++) begin : g_level
      localparam int Copies = select_copies(MAX_TYPE_BYTES, level);

      logic [Copies-1:0] level_select;

      for (genvar copy = 0; copy < Copies; copy++) begin : g_copy
        logic select_q;

        (* keep *)
        always_ff @(posedge clk) begin
          select_q <= templates.entry[t].type_offset[level];
        end

        assign level_select[copy] = select_q;
      end

      // words past the last copy are never read
      for (genvar word = 0; word < WINDOW_BEATS; word++) begin : g_word
        localparam int Source = word < Copies ? word : Copies - 1;

        assign type_select[t][level][word] = level_select[Source];
      end
    end
  end

  // stage 2: type field compare
  logic hit_valid;
  logic [NUM_TEMPLATES-1:0] hit_next;
  type_bytes_t type_field[NUM_TEMPLATES];

  always_comb begin
    for (int t = 0; t < NUM_TEMPLATES; t++) begin
      logic type_equal;
      type_field[t] = type_bytes_t'(shift_window(window, type_select[t]));
      type_equal = 1'b1;
      for (int j = 0; j < MAX_TYPE_BYTES; j++) begin
        if (probe_type_mask[t][j] && type_field[t][8*j+:8] != probe_type_value[t][8*j+:8]) begin
          type_equal = 1'b0;
        end
      end
      hit_next[t] = probe_static[t] && type_equal;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hit_valid <= 1'b0;
    end else begin
      hit_valid <= probe_valid;
    end
  end

  // every pick group gets its own copy of the hits and of the load enable
  logic [NUM_TEMPLATES-1:0] hit_copy[PickGroups];
  logic [PickGroups-1:0] pick_load;

  for (genvar group = 0; group < PickGroups; group++) begin : g_pick_copy
    logic [NUM_TEMPLATES-1:0] hit_q;
    logic load_q;

    (* keep *)
    always_ff @(posedge clk) begin
      hit_q <= hit_next;
    end

    (* keep *)
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        load_q <= 1'b0;
      end else begin
        load_q <= probe_valid;
      end
    end

    assign hit_copy[group]  = hit_q;
    assign pick_load[group] = load_q;
  end

  // stage 3: lowest matching template
  logic pick_valid;
  logic pick_matched;
  logic [TEMPLATE_INDEX_WIDTH-1:0] pick_index;
  template_t pick_template;
  logic pick_parity;

  logic [NUM_TEMPLATES-1:0] group_select[PickGroups];
  logic [NUM_TEMPLATES-1:0] match_select;
  logic [PickBits-1:0] select_bits;
  template_t select_template;
  logic [TEMPLATE_INDEX_WIDTH-1:0] select_index;

  always_comb begin
    for (int group = 0; group < PickGroups; group++) begin
      group_select[group] = '0;
      for (int t = NUM_TEMPLATES - 1; t >= 0; t--) begin
        if (hit_copy[group][t]) begin
          group_select[group] = '0;
          group_select[group][t] = 1'b1;
        end
      end
    end
  end

  assign match_select = group_select[0];

  always_comb begin
    select_bits  = '0;
    select_index = '0;
    for (int t = 0; t < NUM_TEMPLATES; t++) begin
      logic [PickBits-1:0] entry_bits;
      entry_bits = {templates.parity[t], templates.entry[t]};
      for (int group = 0; group < PickGroups; group++) begin
        select_bits[group*PickGroupBits+:PickGroupBits] |= {PickGroupBits{group_select[group][t]}}
            & entry_bits[group*PickGroupBits+:PickGroupBits];
      end
      select_index = select_index | (match_select[t] ? t[TEMPLATE_INDEX_WIDTH-1:0] : '0);
    end
  end

  assign select_template = template_t'(select_bits[TEMPLATE_WIDTH-1:0]);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pick_valid <= 1'b0;
    end else begin
      pick_valid <= hit_valid;
    end
  end

  always_ff @(posedge clk) begin
    for (int group = 0; group < PickGroups; group++) begin
      for (int i = 0; i < PickGroupBits; i++) begin
        if (pick_load[group] && group * PickGroupBits + i < TEMPLATE_WIDTH) begin
          pick_template[group*PickGroupBits+i] <= select_template[group*PickGroupBits+i];
        end
      end
    end
    if (pick_load[PickGroups-1]) begin
      pick_parity <= select_bits[TEMPLATE_WIDTH];
    end
    if (pick_load[0]) begin
      pick_matched <= |hit_copy[0];
      pick_index   <= select_index;
    end
  end

  shift_select_t field_select[NUM_FIELDS];

  for (genvar f = 0; f < NUM_FIELDS; f++) begin : g_field_select
    for (genvar level = 0; level < ShiftLevels; level++) begin : g_level
      localparam int Copies = select_copies(MAX_FIELD_BYTES, level);

      logic [Copies-1:0] level_select;

      for (genvar copy = 0; copy < Copies; copy++) begin : g_copy
        logic select_q;

        (* keep *)
        always_ff @(posedge clk) begin
          select_q <= select_template.fields[f].offset[level];
        end

        assign level_select[copy] = select_q;
      end

      // words past the last copy are never read
      for (genvar word = 0; word < WINDOW_BEATS; word++) begin : g_word
        localparam int Source = word < Copies ? word : Copies - 1;

        assign field_select[f][level][word] = level_select[Source];
      end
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
      little = shift_window(window, field_select[f]);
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

    always_ff @(posedge clk) begin
      if (go) begin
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
