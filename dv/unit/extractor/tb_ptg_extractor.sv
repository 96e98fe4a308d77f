module tb_ptg_extractor;
  import ptg_pkg::*;

  localparam int OrderSide = 0;
  localparam int ReportSide = 1;
  localparam int Sides = 2;

  localparam int MessageTarget = 24_000;
  localparam int CompareMinimum = 20_000;
  localparam int EpochMessages = 400;
  localparam int FailPrintLimit = 30;
  localparam longint CycleLimit = 4_000_000;
  localparam int unsigned DefaultSeed = 32'd5_318_008;

  localparam int OrderAccounts = DEFAULT_ACCOUNTS;
  localparam int OrderInstruments = DEFAULT_INSTRUMENTS;
  localparam int ReportAccounts = 256;
  localparam int ReportInstruments = 1024;

  localparam longint StartToKeys = 13;
  localparam longint DoneToKeys = 6;
  localparam longint KeysToPrice = 5;
  localparam longint OrderDoneDelay = 23;
  localparam longint Spacing = longint'(MSG_SPACING);

  localparam logic signed [127:0] PriceMax = 128'sh7fff_ffff_ffff_ffff;

  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #1.28 clk = ~clk;

  // dut and its interfaces
  ptg_beat_if order_beat ();
  ptg_frame_if order_frame ();
  ptg_template_if order_templates ();
  ptg_session_if order_session ();
  ptg_record_if order_record ();

  ptg_beat_if report_beat ();
  ptg_frame_if report_frame ();
  ptg_template_if report_templates ();
  ptg_session_if report_session ();
  ptg_record_if report_record ();

  ptg_extractor #(
      .ORDER_SIDE     (1'b1),
      .NUM_ACCOUNTS   (OrderAccounts),
      .NUM_INSTRUMENTS(OrderInstruments)
  ) u_order (
      .clk      (clk),
      .rst_n    (rst_n),
      .beat     (order_beat),
      .frame    (order_frame),
      .templates(order_templates),
      .session  (order_session),
      .record   (order_record)
  );

  ptg_extractor #(
      .ORDER_SIDE     (1'b0),
      .NUM_ACCOUNTS   (ReportAccounts),
      .NUM_INSTRUMENTS(ReportInstruments)
  ) u_report (
      .clk      (clk),
      .rst_n    (rst_n),
      .beat     (report_beat),
      .frame    (report_frame),
      .templates(report_templates),
      .session  (report_session),
      .record   (report_record)
  );

  // behavioral tables, both banks, corrupt marks an entry stored with inverted parity
  template_t template_table[Sides][2][NUM_TEMPLATES];
  logic template_corrupt[Sides][2][NUM_TEMPLATES];
  session_config_t session_table[2][NUM_SESSIONS];
  logic session_corrupt[2][NUM_SESSIONS];

  always_comb begin
    for (int t = 0; t < NUM_TEMPLATES; t++) begin
      order_templates.entry[t] = template_table[OrderSide][order_templates.bank][t];
      order_templates.parity[t] = (^template_table[OrderSide][order_templates.bank][t])
          ^ template_corrupt[OrderSide][order_templates.bank][t];
      report_templates.entry[t] = template_table[ReportSide][report_templates.bank][t];
      report_templates.parity[t] = (^template_table[ReportSide][report_templates.bank][t])
          ^ template_corrupt[ReportSide][report_templates.bank][t];
    end
    order_session.entry = session_table[order_session.bank][order_session.session];
    order_session.parity = (^session_table[order_session.bank][order_session.session])
        ^ session_corrupt[order_session.bank][order_session.session];
    report_session.entry = session_table[report_session.bank][report_session.session];
    report_session.parity = (^session_table[report_session.bank][report_session.session])
        ^ session_corrupt[report_session.bank][report_session.session];
  end

  // stream drive, one set per side
  logic                        drive_valid        [Sides];
  logic                        drive_sop          [Sides];
  logic                        drive_last         [Sides];
  logic [      DATA_WIDTH-1:0] drive_data         [Sides];
  logic [      KEEP_WIDTH-1:0] drive_keep         [Sides];
  logic [BEAT_INDEX_WIDTH-1:0] drive_index        [Sides];
  logic [   SESSION_WIDTH-1:0] drive_session      [Sides];
  logic                        drive_start        [Sides];
  logic [   SESSION_WIDTH-1:0] drive_start_session[Sides];
  logic [      TIME_WIDTH-1:0] drive_start_time   [Sides];
  logic                        drive_start_bank   [Sides];
  logic                        drive_done         [Sides];
  logic [BYTE_COUNT_WIDTH-1:0] drive_byte_count   [Sides];
  logic                        drive_fault        [Sides];

  assign order_beat.valid = drive_valid[OrderSide];
  assign order_beat.sop = drive_sop[OrderSide];
  assign order_beat.last = drive_last[OrderSide];
  assign order_beat.data = drive_data[OrderSide];
  assign order_beat.keep = drive_keep[OrderSide];
  assign order_beat.index = drive_index[OrderSide];
  assign order_beat.session = drive_session[OrderSide];
  assign order_frame.start = drive_start[OrderSide];
  assign order_frame.start_session = drive_start_session[OrderSide];
  assign order_frame.start_time = drive_start_time[OrderSide];
  assign order_frame.start_bank = drive_start_bank[OrderSide];
  assign order_frame.done = drive_done[OrderSide];
  assign order_frame.byte_count = drive_byte_count[OrderSide];
  assign order_frame.fault = drive_fault[OrderSide];

  assign report_beat.valid = drive_valid[ReportSide];
  assign report_beat.sop = drive_sop[ReportSide];
  assign report_beat.last = drive_last[ReportSide];
  assign report_beat.data = drive_data[ReportSide];
  assign report_beat.keep = drive_keep[ReportSide];
  assign report_beat.index = drive_index[ReportSide];
  assign report_beat.session = drive_session[ReportSide];
  assign report_frame.start = drive_start[ReportSide];
  assign report_frame.start_session = drive_start_session[ReportSide];
  assign report_frame.start_time = drive_start_time[ReportSide];
  assign report_frame.start_bank = drive_start_bank[ReportSide];
  assign report_frame.done = drive_done[ReportSide];
  assign report_frame.byte_count = drive_byte_count[ReportSide];
  assign report_frame.fault = drive_fault[ReportSide];

  // one message as it is sent
  class message;
    int id;
    logic [7:0] bytes[MAX_MSG_BYTES];
    int length;
    int sent_beats;
    bit fault;
    logic [SESSION_WIDTH-1:0] session;
    logic bank;
    logic [TIME_WIDTH-1:0] timestamp;
  endclass

  typedef struct {
    int id;
    longint key_cycle;
    logic [SESSION_WIDTH-1:0] session;
    logic [TIME_WIDTH-1:0] timestamp;
    logic bank;
    logic matched;
    logic [TEMPLATE_INDEX_WIDTH-1:0] template_index;
    logic [2:0] kind;
    logic template_parity_error;
    logic session_parity_error;
    logic session_enable;
    logic [LAYOUT_WIDTH-1:0] layout;
    logic truncated;
    logic [7:0] min_length;
    logic [7:0] max_length;
    logic length_present;
    logic [8:0] length_value;
    logic [NUM_FIELDS-1:0] present;
    logic [ACCOUNT_ID_WIDTH-1:0] account;
    logic account_in_range;
    logic [INSTRUMENT_ID_WIDTH-1:0] instrument;
    logic instrument_in_range;
    logic [CLORDID_WIDTH-1:0] clordid;
    side_e side;
    logic side_valid;
    logic [QUANTITY_WIDTH-1:0] quantity;
    logic quantity_valid;
    logic locate;
    logic signed [PRICE_WIDTH-1:0] price;
    logic price_saturated;
    logic report_invalid;
  } expected_t;

  typedef struct {
    logic key_valid;
    logic [SESSION_WIDTH-1:0] session;
    logic [TIME_WIDTH-1:0] timestamp;
    logic bank;
    logic matched;
    logic [TEMPLATE_INDEX_WIDTH-1:0] template_index;
    logic [2:0] kind;
    logic template_parity_error;
    logic session_parity_error;
    logic session_enable;
    logic [LAYOUT_WIDTH-1:0] layout;
    logic truncated;
    logic [7:0] min_length;
    logic [7:0] max_length;
    logic length_present;
    logic [8:0] length_value;
    logic [NUM_FIELDS-1:0] present;
    logic [ACCOUNT_ID_WIDTH-1:0] account;
    logic account_in_range;
    logic [INSTRUMENT_ID_WIDTH-1:0] instrument;
    logic instrument_in_range;
    logic [CLORDID_WIDTH-1:0] clordid;
    side_e side;
    logic side_valid;
    logic [QUANTITY_WIDTH-1:0] quantity;
    logic quantity_valid;
    logic locate;
    logic price_valid;
    logic signed [PRICE_WIDTH-1:0] price;
    logic price_saturated;
    logic report_invalid;
  } observed_t;

  typedef struct {
    longint cycle;
    logic [BYTE_COUNT_WIDTH-1:0] byte_count;
    logic fault;
  } done_t;

  // stimulus classes that must each be seen
  typedef enum int {
    BinMatched,
    BinUnmatched,
    BinPriority,
    BinHighIndex,
    BinLayoutMiss,
    BinKindMiss,
    BinInvalidMiss,
    BinTypePastEnd,
    BinTypeBigEndian,
    BinTypeLittleEndian,
    BinShort,
    BinLong,
    BinPartialKeep,
    BinSingleByte,
    BinFault,
    BinFaultNoBeat,
    BinTruncated,
    BinFieldPastWindow,
    BinTemplateParity,
    BinSessionParity,
    BinSessionDisabled,
    BinAccountOut,
    BinAccountLast,
    BinInstrumentOut,
    BinSideBuy,
    BinSideSell,
    BinSideShort,
    BinSideInvalid,
    BinSideTie,
    BinQuantityValid,
    BinQuantityZero,
    BinQuantityWide,
    BinLengthEqual,
    BinLengthDiffers,
    BinLengthSaturated,
    BinLocate,
    BinPriceNegative,
    BinPriceNarrowNegative,
    BinSaturatedHigh,
    BinSaturatedLow,
    BinFieldBigEndian,
    BinFieldWidth8,
    BinAbsentField,
    BinBank0,
    BinBank1,
    BinScramble,
    BinResetDrop,
    BinBackToBack,
    BinReportValid,
    BinReportInvalid,
    BinReportLengthLimit,
    BinReportNoClordid,
    BinReportFillNoQuantity,
    BinReportFaultOnly,
    BinReportGap,
    BinReportClose,
    BinReportBacklog,
    BinCount
  } bin_e;

  int unsigned bin_hits[Sides][BinCount];
  int unsigned index_hits[Sides][NUM_TEMPLATES];
  int unsigned kind_hits[Sides][8];

  // run state
  longint cycle;
  int unsigned failed;
  int unsigned issued[Sides];
  int unsigned compared[Sides];
  int unsigned key_compared[Sides];
  int unsigned dropped[Sides];
  int unsigned epoch_issued[Sides];
  int unsigned epoch;
  bit scramble;
  logic scramble_bank;
  bit in_reset;
  int verbose;
  int fail_print_limit;

  message current[Sides];
  bit busy[Sides];
  int beat_number[Sides];
  int beat_total[Sides];
  int gap_left[Sides];
  longint start_cycle[Sides];
  longint next_start[Sides];
  longint last_done[Sides];
  expected_t pending_report;
  expected_t key_queue[Sides][$];
  expected_t price_queue[Sides][$];
  done_t done_queue[Sides][$];

  function automatic bit chance(input int unsigned percent);
    return $urandom_range(99, 0) < percent;
  endfunction

  function automatic logic [63:0] random64();
    return {$urandom, $urandom};
  endfunction

  function automatic logic [63:0] width_mask(input int bytes);
    return bytes >= 8 ? '1 : (64'd1 << (8 * bytes)) - 64'd1;
  endfunction

  task automatic fail_message(input string text);
    failed++;
    if (failed <= fail_print_limit) $display("FAIL cycle %0d: %s", cycle, text);
  endtask

  // tables
  function automatic template_t random_template(input int side, input int bank, input int index);
    template_t entry;
    int source;
    entry = TEMPLATE_WIDTH'({random64(), random64(), random64(), random64()});
    entry.valid = chance(85);
    if (side == OrderSide) begin
      entry.kind = chance(90) ? 3'($urandom_range(2, 0)) : 3'($urandom_range(7, 3));
    end else begin
      entry.kind = chance(92) ? 3'($urandom_range(6, 0)) : 3'd7;
    end
    entry.layout = 2'($urandom_range(3, 0));
    entry.type_offset = chance(70) ? 6'($urandom_range(15, 0)) : 6'($urandom_range(63, 0));
    entry.type_width_m1 = 2'($urandom_range(3, 0));
    entry.type_big_endian = chance(50);
    if (chance(30)) begin
      entry.type_value = 32'($urandom_range(255, 0));
    end else if (chance(90)) begin
      entry.type_value = $urandom & 32'(width_mask(int'(entry.type_width_m1) + 1));
    end else begin
      entry.type_value = $urandom;
    end
    if (chance(70)) begin
      entry.min_length = chance(30) ? 8'd0 : 8'($urandom_range(40, 0));
      entry.max_length = 8'($urandom_range(255, 64));
    end else begin
      entry.min_length = 8'($urandom);
      entry.max_length = 8'($urandom);
    end
    case ($urandom_range(
        7, 0
    ))
      0: entry.price_scale = 32'd0;
      1: entry.price_scale = 32'd1;
      2: entry.price_scale = 32'd100;
      3: entry.price_scale = 32'd10_000;
      4: entry.price_scale = 32'hffff_ffff;
      5: entry.price_scale = 32'd1 << $urandom_range(31, 0);
      default: entry.price_scale = $urandom;
    endcase
    entry.side_buy   = 8'($urandom);
    entry.side_sell  = chance(10) ? entry.side_buy : 8'($urandom);
    entry.side_short = chance(10) ? entry.side_sell : 8'($urandom);
    if (chance(15)) entry.side_buy = 8'd0;
    for (int f = 0; f < NUM_FIELDS; f++) begin
      entry.fields[f].present = chance(85);
      entry.fields[f].width_m1 = 3'($urandom_range(7, 0));
      entry.fields[f].big_endian = chance(50);
      if (chance(85)) begin
        entry.fields[f].offset = 6'($urandom_range(63 - int'(entry.fields[f].width_m1), 0));
      end else begin
        entry.fields[f].offset = 6'($urandom_range(63, 0));
      end
    end

    // share the type field of a neighbour so that priority decides
    if (index > 0 && chance(35)) begin
      source = $urandom_range(index - 1, 0);
      entry.layout = template_table[side][bank][source].layout;
      entry.type_offset = template_table[side][bank][source].type_offset;
      entry.type_width_m1 = template_table[side][bank][source].type_width_m1;
      entry.type_big_endian = template_table[side][bank][source].type_big_endian;
      entry.type_value = template_table[side][bank][source].type_value;
    end
    return entry;
  endfunction

  function automatic session_config_t random_session();
    session_config_t entry;
    entry.enable = chance(85);
    entry.layout = 2'($urandom_range(3, 0));
    entry.gcra_interval = $urandom;
    entry.gcra_tolerance = $urandom;
    return entry;
  endfunction

  task automatic fill_bank(input int bank);
    for (int side = 0; side < Sides; side++) begin
      for (int t = 0; t < NUM_TEMPLATES; t++) begin
        template_table[side][bank][t]   = random_template(side, bank, t);
        template_corrupt[side][bank][t] = chance(4);
      end
    end
    for (int s = 0; s < NUM_SESSIONS; s++) begin
      session_table[bank][s]   = random_session();
      session_corrupt[bank][s] = chance(4);
    end
  endtask

  // rewrite a few entries of the bank no message uses
  task automatic scramble_other_bank();
    int bank;
    int side;
    int index;
    bank = int'(!scramble_bank);
    repeat (3) begin
      side = $urandom_range(Sides - 1, 0);
      index = $urandom_range(NUM_TEMPLATES - 1, 0);
      template_table[side][bank][index] = TEMPLATE_WIDTH'({
        random64(), random64(), random64(), random64()
      });
      template_corrupt[side][bank][index] = chance(50);
      index = $urandom_range(NUM_SESSIONS - 1, 0);
      session_table[bank][index] = random_session();
      session_corrupt[bank][index] = chance(50);
    end
  endtask

  // reference extraction, read byte by byte as the message is written
  function automatic logic [7:0] window_at(input message m, input int limit, input int position);
    return position < limit ? m.bytes[position] : 8'd0;
  endfunction

  function automatic logic [63:0] read_number(input message m, input int limit, input int offset,
                                              input int size, input bit big_endian);
    logic [63:0] number;
    number = '0;
    for (int k = 0; k < size; k++) begin
      if (big_endian) begin
        number = (number << 8) | 64'(window_at(m, limit, offset + k));
      end else begin
        number = number | (64'(window_at(m, limit, offset + k)) << (8 * k));
      end
    end
    return number;
  endfunction

  function automatic void write_number(input message m, input int offset, input int size,
                                       input bit big_endian, input logic [63:0] number);
    for (int k = 0; k < size; k++) begin
      if (offset + k < MAX_MSG_BYTES) begin
        m.bytes[offset+k] = big_endian ? number[8*(size-1-k)+:8] : number[8*k+:8];
      end
    end
  endfunction

  function automatic expected_t model(input int side, input message m);
    expected_t e;
    template_t entry;
    session_config_t config_entry;
    int received;
    int limit;
    int hits;
    int type_size;
    int size;
    bit value_equal;
    bit in_message;
    bit kind_ok;
    bit layout_ok;
    logic [63:0] value[NUM_FIELDS];
    logic signed [127:0] product;
    logic [7:0] byte_count;
    bit report_other;
    int unsigned account_limit;
    int unsigned instrument_limit;

    received = m.sent_beats * BEAT_BYTES < m.length ? m.sent_beats * BEAT_BYTES : m.length;
    limit = received < WINDOW_BYTES ? received : WINDOW_BYTES;
    config_entry = session_table[m.bank][m.session];
    account_limit = side == OrderSide ? OrderAccounts : ReportAccounts;
    instrument_limit = side == OrderSide ? OrderInstruments : ReportInstruments;

    e.id = m.id;
    e.key_cycle = 0;
    e.session = m.session;
    e.timestamp = m.timestamp;
    e.bank = m.bank;
    e.session_enable = config_entry.enable;
    e.layout = config_entry.layout;
    e.session_parity_error = session_corrupt[m.bank][m.session];
    e.matched = 1'b0;
    e.template_index = '0;
    hits = 0;

    for (int t = 0; t < NUM_TEMPLATES; t++) begin
      entry = template_table[side][m.bank][t];
      type_size = int'(entry.type_width_m1) + 1;
      value_equal = read_number(m, limit, int'(entry.type_offset), type_size,
                                entry.type_big_endian) == 64'(entry.type_value);
      in_message = int'(entry.type_offset) + type_size <= limit;
      kind_ok = side == OrderSide ? entry.kind <= 3'd2 : entry.kind <= 3'd6;
      layout_ok = entry.layout == config_entry.layout;
      if (value_equal && in_message && kind_ok && layout_ok && !entry.valid) begin
        bin_hits[side][BinInvalidMiss]++;
      end
      if (value_equal && in_message && entry.valid && layout_ok && !kind_ok) begin
        bin_hits[side][BinKindMiss]++;
      end
      if (value_equal && in_message && entry.valid && kind_ok && !layout_ok) begin
        bin_hits[side][BinLayoutMiss]++;
      end
      if (value_equal && !in_message && entry.valid && kind_ok && layout_ok) begin
        bin_hits[side][BinTypePastEnd]++;
      end
      if (entry.valid && kind_ok && layout_ok && in_message && value_equal) begin
        hits++;
        if (!e.matched) begin
          e.matched = 1'b1;
          e.template_index = TEMPLATE_INDEX_WIDTH'(t);
        end
      end
    end

    if (e.matched) begin
      entry = template_table[side][m.bank][e.template_index];
    end else begin
      entry = '0;
    end
    e.kind = entry.kind;
    e.min_length = entry.min_length;
    e.max_length = entry.max_length;
    // a report with a framing fault uses no template
    e.template_parity_error = e.matched && template_corrupt[side][m.bank][e.template_index]
        && !(side != OrderSide && m.fault);
    e.truncated = 1'b0;

    for (int f = 0; f < NUM_FIELDS; f++) begin
      size = int'(entry.fields[f].width_m1) + 1;
      e.present[f] = entry.fields[f].present;
      value[f] = '0;
      if (entry.fields[f].present) begin
        if (int'(entry.fields[f].offset) + size > limit) e.truncated = 1'b1;
        if (int'(entry.fields[f].offset) + size > WINDOW_BYTES) begin
          bin_hits[side][BinFieldPastWindow]++;
        end
        value[f] =
            read_number(m, limit, int'(entry.fields[f].offset), size, entry.fields[f].big_endian);
        if (f == int'(FIELD_PRICE) && size < 8 && value[f][8*size-1]) begin
          value[f] = value[f] | ~width_mask(size);
          bin_hits[side][BinPriceNarrowNegative]++;
        end
        if (entry.fields[f].big_endian && size > 1) bin_hits[side][BinFieldBigEndian]++;
        if (size == 8) bin_hits[side][BinFieldWidth8]++;
      end else if (e.matched) begin
        bin_hits[side][BinAbsentField]++;
      end
    end

    e.account = value[FIELD_ACCOUNT][ACCOUNT_ID_WIDTH-1:0];
    e.account_in_range = value[FIELD_ACCOUNT] < 64'(account_limit);
    e.instrument = value[FIELD_INSTRUMENT][INSTRUMENT_ID_WIDTH-1:0];
    e.instrument_in_range = value[FIELD_INSTRUMENT] < 64'(instrument_limit);
    e.clordid = value[FIELD_CLORDID];

    e.side = SIDE_BUY;
    e.side_valid = 1'b0;
    if (e.present[FIELD_SIDE]) begin
      e.side_valid = 1'b1;
      if (value[FIELD_SIDE] == 64'(entry.side_buy)) e.side = SIDE_BUY;
      else if (value[FIELD_SIDE] == 64'(entry.side_sell)) e.side = SIDE_SELL;
      else if (value[FIELD_SIDE] == 64'(entry.side_short)) e.side = SIDE_SHORT;
      else e.side_valid = 1'b0;
    end

    e.quantity = value[FIELD_QUANTITY][QUANTITY_WIDTH-1:0];
    e.quantity_valid = e.present[FIELD_QUANTITY] && value[FIELD_QUANTITY] >= 64'd1
        && value[FIELD_QUANTITY] <= 64'h0000_0000_ffff_ffff;
    e.length_present = e.present[FIELD_LENGTH];
    e.length_value = value[FIELD_LENGTH] > 64'd255 ? 9'h1ff : 9'(value[FIELD_LENGTH]);
    e.locate = e.present[FIELD_LOCATE] && value[FIELD_LOCATE] != 64'd0;

    product = $signed(value[FIELD_PRICE]) * $signed({96'd0, entry.price_scale});
    if (product > PriceMax) begin
      e.price = PriceMax[63:0];
      e.price_saturated = 1'b1;
    end else if (product < -PriceMax) begin
      e.price = -PriceMax[63:0];
      e.price_saturated = 1'b1;
    end else begin
      e.price = product[63:0];
      e.price_saturated = 1'b0;
    end

    byte_count = m.fault ? 8'd0 : 8'(m.length);
    e.report_invalid = 1'b0;
    if (side == ReportSide) begin
      report_other = !e.matched || e.truncated || e.template_parity_error
          || e.session_parity_error || byte_count < e.min_length || byte_count > e.max_length
          || (e.length_present && e.length_value != {1'b0, byte_count})
          || !e.present[FIELD_CLORDID] || (e.kind == 3'(REPORT_FILL) && !e.quantity_valid);
      e.report_invalid = m.fault || report_other;
      if (m.fault && !report_other) bin_hits[side][BinReportFaultOnly]++;
    end

    // coverage
    if (e.matched) bin_hits[side][BinMatched]++;
    else bin_hits[side][BinUnmatched]++;
    if (hits > 1) bin_hits[side][BinPriority]++;
    if (e.bank) bin_hits[side][BinBank1]++;
    else bin_hits[side][BinBank0]++;
    if (m.length < WINDOW_BYTES) bin_hits[side][BinShort]++;
    if (m.length > WINDOW_BYTES) bin_hits[side][BinLong]++;
    if (m.length % BEAT_BYTES != 0) bin_hits[side][BinPartialKeep]++;
    if (m.length == 1) bin_hits[side][BinSingleByte]++;
    if (m.fault) bin_hits[side][BinFault]++;
    if (m.fault && m.sent_beats == 0) bin_hits[side][BinFaultNoBeat]++;
    if (e.session_parity_error) bin_hits[side][BinSessionParity]++;
    if (!e.session_enable) bin_hits[side][BinSessionDisabled]++;
    if (e.matched) begin
      index_hits[side][e.template_index]++;
      kind_hits[side][e.kind]++;
      if (e.template_index >= 8) bin_hits[side][BinHighIndex]++;
      if (entry.type_width_m1 != 0) begin
        if (entry.type_big_endian) bin_hits[side][BinTypeBigEndian]++;
        else bin_hits[side][BinTypeLittleEndian]++;
      end
      if (e.truncated) bin_hits[side][BinTruncated]++;
      if (e.template_parity_error) bin_hits[side][BinTemplateParity]++;
      if (e.present[FIELD_ACCOUNT] && !e.account_in_range) bin_hits[side][BinAccountOut]++;
      if (e.present[FIELD_ACCOUNT] && value[FIELD_ACCOUNT] == 64'(account_limit - 1)) begin
        bin_hits[side][BinAccountLast]++;
      end
      if (e.present[FIELD_INSTRUMENT] && !e.instrument_in_range) begin
        bin_hits[side][BinInstrumentOut]++;
      end
      if (e.present[FIELD_SIDE]) begin
        if (!e.side_valid) bin_hits[side][BinSideInvalid]++;
        else if (e.side == SIDE_BUY) bin_hits[side][BinSideBuy]++;
        else if (e.side == SIDE_SELL) bin_hits[side][BinSideSell]++;
        else bin_hits[side][BinSideShort]++;
        if (e.side_valid && e.side != SIDE_SHORT && (entry.side_sell == entry.side_short
            || (e.side == SIDE_BUY && entry.side_buy == entry.side_sell))) begin
          bin_hits[side][BinSideTie]++;
        end
      end
      if (e.present[FIELD_QUANTITY]) begin
        if (e.quantity_valid) bin_hits[side][BinQuantityValid]++;
        else if (value[FIELD_QUANTITY] == 0) bin_hits[side][BinQuantityZero]++;
        else bin_hits[side][BinQuantityWide]++;
      end
      if (e.length_present) begin
        if (value[FIELD_LENGTH] == 64'(m.length)) bin_hits[side][BinLengthEqual]++;
        else bin_hits[side][BinLengthDiffers]++;
        if (e.length_value == 9'h1ff) bin_hits[side][BinLengthSaturated]++;
      end
      if (e.locate) bin_hits[side][BinLocate]++;
      if (e.present[FIELD_PRICE] && value[FIELD_PRICE][63]) bin_hits[side][BinPriceNegative]++;
      if (e.price_saturated && !e.price[63]) bin_hits[side][BinSaturatedHigh]++;
      if (e.price_saturated && e.price[63]) bin_hits[side][BinSaturatedLow]++;
    end
    if (side == ReportSide) begin
      if (e.report_invalid) bin_hits[side][BinReportInvalid]++;
      else bin_hits[side][BinReportValid]++;
      if (!m.fault && e.matched && !e.truncated && !e.template_parity_error
          && !e.session_parity_error && e.present[FIELD_CLORDID]
          && (byte_count < e.min_length || byte_count > e.max_length)) begin
        bin_hits[side][BinReportLengthLimit]++;
      end
      if (e.matched && !e.present[FIELD_CLORDID]) bin_hits[side][BinReportNoClordid]++;
      if (e.matched && e.kind == 3'(REPORT_FILL) && !e.quantity_valid) begin
        bin_hits[side][BinReportFillNoQuantity]++;
      end
    end
    return e;
  endfunction

  // message construction
  function automatic logic [63:0] field_value(input int side, input field_e field,
                                              input template_t entry, input int length);
    int unsigned account_limit;
    int unsigned instrument_limit;
    account_limit = side == OrderSide ? OrderAccounts : ReportAccounts;
    instrument_limit = side == OrderSide ? OrderInstruments : ReportInstruments;
    case (field)
      FIELD_ACCOUNT: begin
        if (chance(60)) return 64'($urandom_range(account_limit - 1, 0));
        if (chance(50)) return 64'(account_limit) - 64'($urandom_range(1, 0));
        return random64();
      end
      FIELD_INSTRUMENT: begin
        if (chance(60)) return 64'($urandom_range(instrument_limit - 1, 0));
        if (chance(50)) return 64'(instrument_limit) - 64'($urandom_range(1, 0));
        return random64();
      end
      FIELD_SIDE: begin
        case ($urandom_range(
            4, 0
        ))
          0: return 64'(entry.side_buy);
          1: return 64'(entry.side_sell);
          2: return 64'(entry.side_short);
          3: return 64'($urandom_range(255, 0));
          default: return random64();
        endcase
      end
      FIELD_QUANTITY: begin
        case ($urandom_range(
            6, 0
        ))
          0: return 64'd0;
          1: return 64'd1;
          2: return 64'h0000_0000_ffff_ffff;
          3: return 64'h0000_0001_0000_0000;
          4: return random64();
          default: return 64'($urandom);
        endcase
      end
      FIELD_PRICE: begin
        case ($urandom_range(
            5, 0
        ))
          0: return 64'sh7fff_ffff_ffff_ffff;
          1: return 64'sh8000_0000_0000_0000;
          2: return -64'($urandom);
          3: return 64'($urandom);
          default: return random64();
        endcase
      end
      FIELD_LENGTH: begin
        if (chance(70)) return 64'(length);
        if (chance(40)) return 64'(length) + 64'($urandom_range(2, 0)) - 64'd1;
        if (chance(50)) return 64'($urandom_range(511, 256));
        return random64();
      end
      FIELD_LOCATE: begin
        return chance(50) ? 64'd0 : random64();
      end
      default: return random64();
    endcase
  endfunction

  function automatic message make_message(input int side);
    message m;
    template_t entry;
    int candidates[$];
    int target;
    int mode;
    int type_end;
    int needed;
    int size;
    int beats;
    int low;
    int high;
    m = new;
    m.id = int'(issued[side]);
    m.bank = scramble ? scramble_bank : 1'($urandom_range(1, 0));
    m.session = SESSION_WIDTH'($urandom_range(NUM_SESSIONS - 1, 0));
    m.timestamp = random64();
    for (int k = 0; k < MAX_MSG_BYTES; k++) m.bytes[k] = 8'($urandom);

    for (int t = 0; t < NUM_TEMPLATES; t++) begin
      entry = template_table[side][m.bank][t];
      if (entry.valid && (side == OrderSide ? entry.kind <= 3'd2 : entry.kind <= 3'd6)
          && entry.layout == session_table[m.bank][m.session].layout) begin
        candidates.push_back(t);
      end
    end

    mode   = $urandom_range(99, 0);
    target = -1;
    if (mode < 70 && candidates.size() != 0) begin
      target = candidates[$urandom_range(candidates.size()-1, 0)];
    end else if (mode < 88) begin
      target = $urandom_range(NUM_TEMPLATES - 1, 0);
    end

    if (target < 0) begin
      m.length = chance(50) ? $urandom_range(64, 1) : $urandom_range(MAX_MSG_BYTES, 1);
    end else begin
      entry = template_table[side][m.bank][target];
      type_end = int'(entry.type_offset) + int'(entry.type_width_m1) + 1;
      needed = type_end;
      for (int f = 0; f < NUM_FIELDS; f++) begin
        size = int'(entry.fields[f].width_m1) + 1;
        if (entry.fields[f].present && int'(entry.fields[f].offset) + size > needed) begin
          needed = int'(entry.fields[f].offset) + size;
        end
      end
      case ($urandom_range(
          19, 0
      ))
        0, 1, 2, 3, 4, 5, 6, 7, 8, 9: m.length = $urandom_range(needed + 24, needed);
        10, 11: begin
          low  = int'(entry.min_length) - 2;
          high = int'(entry.max_length) + 2;
          if (low < 1) low = 1;
          if (high < low) high = low;
          m.length = $urandom_range(high, low);
        end
        12, 13: m.length = $urandom_range(MAX_MSG_BYTES, 1);
        14, 15, 16: m.length = $urandom_range(needed, 1);
        17: m.length = int'(entry.type_offset) + 1 + $urandom_range(int'(entry.type_width_m1), 0);
        default: m.length = $urandom_range(MAX_MSG_BYTES, 65);
      endcase
      if (m.length < 1) m.length = 1;
      if (m.length > MAX_MSG_BYTES) m.length = MAX_MSG_BYTES;

      for (int f = 0; f < NUM_FIELDS; f++) begin
        if (entry.fields[f].present) begin
          size = int'(entry.fields[f].width_m1) + 1;
          write_number(m, int'(entry.fields[f].offset), size, entry.fields[f].big_endian,
                       field_value(side, field_e'(f), entry, m.length) & width_mask(size));
        end
      end
      write_number(m, int'(entry.type_offset), int'(entry.type_width_m1) + 1, entry.type_big_endian,
                   64'(entry.type_value));

      // near miss
      if (mode >= 70 && mode < 78) begin
        size = int'(entry.type_offset) + $urandom_range(int'(entry.type_width_m1), 0);
        m.bytes[size] = m.bytes[size] ^ (8'd1 << $urandom_range(7, 0));
      end
    end

    beats   = (m.length + BEAT_BYTES - 1) / BEAT_BYTES;
    m.fault = chance(side == OrderSide ? 4 : 8);
    if (!m.fault) begin
      m.sent_beats = beats;
    end else if (beats > WINDOW_BEATS && chance(50)) begin
      m.sent_beats = $urandom_range(beats - 1, WINDOW_BEATS);
    end else begin
      m.sent_beats = $urandom_range(beats - 1, 0);
    end
    return m;
  endfunction

  // drive one side for the current cycle
  task automatic idle_side(input int side);
    drive_valid[side] = 1'b0;
    drive_sop[side] = 1'($urandom);
    drive_last[side] = 1'($urandom);
    drive_data[side] = random64();
    drive_keep[side] = 8'($urandom);
    drive_index[side] = BEAT_INDEX_WIDTH'($urandom);
    drive_session[side] = SESSION_WIDTH'($urandom);
    drive_start[side] = 1'b0;
    drive_start_session[side] = SESSION_WIDTH'($urandom);
    drive_start_time[side] = random64();
    drive_start_bank[side] = 1'($urandom);
    drive_done[side] = 1'b0;
    drive_byte_count[side] = 8'($urandom);
    drive_fault[side] = 1'($urandom);
  endtask

  task automatic send_beat(input int side, input message m, input int number);
    int bytes;
    logic [DATA_WIDTH-1:0] data;
    logic [KEEP_WIDTH-1:0] keep;
    bytes = m.length - number * BEAT_BYTES;
    if (bytes > BEAT_BYTES) bytes = BEAT_BYTES;
    data = random64();
    keep = '0;
    for (int lane = 0; lane < bytes; lane++) begin
      data[8*lane+:8] = m.bytes[number*BEAT_BYTES+lane];
      keep[lane] = 1'b1;
    end
    drive_valid[side] = 1'b1;
    drive_sop[side] = number == 0;
    drive_last[side] = (number + 1) * BEAT_BYTES >= m.length;
    drive_data[side] = data;
    drive_keep[side] = keep;
    drive_index[side] = BEAT_INDEX_WIDTH'(number);
    drive_session[side] = m.session;
  endtask

  function automatic int idle_cycles();
    if (chance(60)) return 0;
    if (chance(75)) return $urandom_range(5, 1);
    return $urandom_range(40, 6);
  endfunction

  task automatic start_message(input int side);
    expected_t e;
    current[side] = make_message(side);
    busy[side] = 1'b1;
    beat_number[side] = 0;
    beat_total[side] = (current[side].length + BEAT_BYTES - 1) / BEAT_BYTES;
    gap_left[side] = 0;
    if (start_cycle[side] >= 0 && cycle == start_cycle[side] + Spacing) begin
      bin_hits[side][BinBackToBack]++;
    end
    start_cycle[side] = cycle;
    issued[side]++;
    epoch_issued[side]++;
    if (scramble) bin_hits[side][BinScramble]++;
    if (side == ReportSide && last_done[side] >= 0 && cycle - last_done[side] < DoneToKeys) begin
      bin_hits[side][BinReportClose]++;
    end

    if (verbose != 0) begin
      $display("cycle %0d: %s message %0d starts, session %h bank %b length %0d", cycle, side_name(
               side), current[side].id, current[side].session, current[side].bank,
               current[side].length);
    end
    drive_start[side] = 1'b1;
    drive_start_session[side] = current[side].session;
    drive_start_time[side] = current[side].timestamp;
    drive_start_bank[side] = current[side].bank;

    e = model(side, current[side]);
    if (side == OrderSide) begin
      e.key_cycle = cycle + StartToKeys;
      key_queue[side].push_back(e);
      done_queue[side].push_back('{cycle: cycle + OrderDoneDelay,
                                 byte_count: current[side].fault ? 8'd0 : 8'(current[side].length),
                                 fault: current[side].fault});
    end else begin
      pending_report = e;
    end
  endtask

  task automatic finish_message(input int side);
    longint done_cycle;
    busy[side] = 1'b0;
    next_start[side] = (start_cycle[side] + Spacing > cycle + 1 ?
                        start_cycle[side] + Spacing : cycle + 1) + longint'(idle_cycles());
    if (side == ReportSide) begin
      done_cycle = cycle;
      if (last_done[side] >= 0 && last_done[side] + Spacing > done_cycle) begin
        done_cycle = last_done[side] + Spacing;
        bin_hits[side][BinReportBacklog]++;
      end
      last_done[side] = done_cycle;
      done_queue[side].push_back('{cycle: done_cycle,
                                 byte_count: current[side].fault ? 8'd0 : 8'(current[side].length),
                                 fault: current[side].fault});
      pending_report.key_cycle = done_cycle + DoneToKeys;
      key_queue[side].push_back(pending_report);
    end
  endtask

  task automatic drive_side(input int side, input bit may_start);
    done_t done;
    idle_side(side);
    if (in_reset) return;

    if (!busy[side] && may_start && cycle >= next_start[side]) begin
      start_message(side);
    end

    if (busy[side]) begin
      if (gap_left[side] > 0) begin
        gap_left[side]--;
      end else begin
        if (beat_number[side] < current[side].sent_beats) begin
          send_beat(side, current[side], beat_number[side]);
        end
        beat_number[side]++;
        if (beat_number[side] == beat_total[side]) begin
          finish_message(side);
        end else if (side == ReportSide && chance(15)) begin
          gap_left[side] = $urandom_range(4, 1);
          bin_hits[side][BinReportGap]++;
        end
      end
    end

    // a report done may fall in the cycle of its last beat
    if (done_queue[side].size() != 0 && done_queue[side][0].cycle < cycle) begin
      fail_message(
          $sformatf(
          "%s done for cycle %0d was never driven", side_name(side), done_queue[side][0].cycle));
      void'(done_queue[side].pop_front());
    end
    if (done_queue[side].size() != 0 && done_queue[side][0].cycle == cycle) begin
      done = done_queue[side].pop_front();
      drive_done[side] = 1'b1;
      drive_byte_count[side] = done.byte_count;
      drive_fault[side] = done.fault;
    end
  endtask

  // output checks
  function automatic observed_t observe(input int side);
    observed_t o;
    if (side == OrderSide) begin
      o.key_valid = order_record.key_valid;
      o.session = order_record.session;
      o.timestamp = order_record.timestamp;
      o.bank = order_record.bank;
      o.matched = order_record.matched;
      o.template_index = order_record.template_index;
      o.kind = order_record.kind;
      o.template_parity_error = order_record.template_parity_error;
      o.session_parity_error = order_record.session_parity_error;
      o.session_enable = order_record.session_enable;
      o.layout = order_record.layout;
      o.truncated = order_record.truncated;
      o.min_length = order_record.min_length;
      o.max_length = order_record.max_length;
      o.length_present = order_record.length_present;
      o.length_value = order_record.length_value;
      o.present = order_record.present;
      o.account = order_record.account;
      o.account_in_range = order_record.account_in_range;
      o.instrument = order_record.instrument;
      o.instrument_in_range = order_record.instrument_in_range;
      o.clordid = order_record.clordid;
      o.side = order_record.side;
      o.side_valid = order_record.side_valid;
      o.quantity = order_record.quantity;
      o.quantity_valid = order_record.quantity_valid;
      o.locate = order_record.locate;
      o.price_valid = order_record.price_valid;
      o.price = order_record.price;
      o.price_saturated = order_record.price_saturated;
      o.report_invalid = order_record.report_invalid;
    end else begin
      o.key_valid = report_record.key_valid;
      o.session = report_record.session;
      o.timestamp = report_record.timestamp;
      o.bank = report_record.bank;
      o.matched = report_record.matched;
      o.template_index = report_record.template_index;
      o.kind = report_record.kind;
      o.template_parity_error = report_record.template_parity_error;
      o.session_parity_error = report_record.session_parity_error;
      o.session_enable = report_record.session_enable;
      o.layout = report_record.layout;
      o.truncated = report_record.truncated;
      o.min_length = report_record.min_length;
      o.max_length = report_record.max_length;
      o.length_present = report_record.length_present;
      o.length_value = report_record.length_value;
      o.present = report_record.present;
      o.account = report_record.account;
      o.account_in_range = report_record.account_in_range;
      o.instrument = report_record.instrument;
      o.instrument_in_range = report_record.instrument_in_range;
      o.clordid = report_record.clordid;
      o.side = report_record.side;
      o.side_valid = report_record.side_valid;
      o.quantity = report_record.quantity;
      o.quantity_valid = report_record.quantity_valid;
      o.locate = report_record.locate;
      o.price_valid = report_record.price_valid;
      o.price = report_record.price;
      o.price_saturated = report_record.price_saturated;
      o.report_invalid = report_record.report_invalid;
    end
    return o;
  endfunction

  function automatic string side_name(input int side);
    return side == OrderSide ? "order" : "report";
  endfunction

  task automatic compare(input int side, input int id, input string name, input logic [63:0] got,
                         input logic [63:0] want);
    if (got !== want) begin
      fail_message($sformatf(
                   "%s message %0d: %s is %h, expected %h", side_name(side), id, name, got, want));
    end
  endtask

  // every key field is held until the next key strobe, so it is compared at both strobes
  task automatic compare_keys(input int side, input observed_t o, input expected_t e);
    compare(side, e.id, "session", 64'(o.session), 64'(e.session));
    compare(side, e.id, "timestamp", o.timestamp, e.timestamp);
    compare(side, e.id, "bank", 64'(o.bank), 64'(e.bank));
    compare(side, e.id, "matched", 64'(o.matched), 64'(e.matched));
    compare(side, e.id, "template_index", 64'(o.template_index), 64'(e.template_index));
    compare(side, e.id, "kind", 64'(o.kind), 64'(e.kind));
    compare(side, e.id, "template_parity_error", 64'(o.template_parity_error),
            64'(e.template_parity_error));
    compare(side, e.id, "session_parity_error", 64'(o.session_parity_error),
            64'(e.session_parity_error));
    compare(side, e.id, "session_enable", 64'(o.session_enable), 64'(e.session_enable));
    compare(side, e.id, "layout", 64'(o.layout), 64'(e.layout));
    compare(side, e.id, "truncated", 64'(o.truncated), 64'(e.truncated));
    compare(side, e.id, "min_length", 64'(o.min_length), 64'(e.min_length));
    compare(side, e.id, "max_length", 64'(o.max_length), 64'(e.max_length));
    compare(side, e.id, "length_present", 64'(o.length_present), 64'(e.length_present));
    compare(side, e.id, "length_value", 64'(o.length_value), 64'(e.length_value));
    compare(side, e.id, "present", 64'(o.present), 64'(e.present));
    compare(side, e.id, "account", 64'(o.account), 64'(e.account));
    compare(side, e.id, "account_in_range", 64'(o.account_in_range), 64'(e.account_in_range));
    compare(side, e.id, "instrument", 64'(o.instrument), 64'(e.instrument));
    compare(side, e.id, "instrument_in_range", 64'(o.instrument_in_range),
            64'(e.instrument_in_range));
    compare(side, e.id, "clordid", o.clordid, e.clordid);
    compare(side, e.id, "side", 64'(o.side), 64'(e.side));
    compare(side, e.id, "side_valid", 64'(o.side_valid), 64'(e.side_valid));
    compare(side, e.id, "quantity", 64'(o.quantity), 64'(e.quantity));
    compare(side, e.id, "quantity_valid", 64'(o.quantity_valid), 64'(e.quantity_valid));
    compare(side, e.id, "locate", 64'(o.locate), 64'(e.locate));
  endtask

  task automatic check_side(input int side);
    observed_t o;
    expected_t e;
    bit key_due;
    bit price_due;
    o = observe(side);

    key_due = key_queue[side].size() != 0 && key_queue[side][0].key_cycle == cycle;
    if (key_queue[side].size() != 0 && key_queue[side][0].key_cycle < cycle) begin
      e = key_queue[side].pop_front();
      fail_message(
          $sformatf(
          "%s message %0d: keys due in cycle %0d never checked", side_name(side), e.id, e.key_cycle
          ));
    end
    if (o.key_valid !== key_due) begin
      fail_message($sformatf("%s key_valid %b, expected %b", side_name(side), o.key_valid, key_due
                   ));
    end
    if (key_due) begin
      e = key_queue[side].pop_front();
      compare_keys(side, o, e);
      key_compared[side]++;
      e.key_cycle = cycle + KeysToPrice;
      price_queue[side].push_back(e);
    end

    price_due = price_queue[side].size() != 0 && price_queue[side][0].key_cycle == cycle;
    if (o.price_valid !== price_due) begin
      fail_message($sformatf(
                   "%s price_valid %b, expected %b", side_name(side), o.price_valid, price_due));
    end
    if (price_due) begin
      e = price_queue[side].pop_front();
      compare(side, e.id, "price", o.price, e.price);
      compare(side, e.id, "price_saturated", 64'(o.price_saturated), 64'(e.price_saturated));
      compare(side, e.id, "report_invalid", 64'(o.report_invalid), 64'(e.report_invalid));
      compare_keys(side, o, e);
      compared[side]++;
    end
  endtask

  function automatic bit drained();
    for (int side = 0; side < Sides; side++) begin
      if (busy[side] || key_queue[side].size() != 0 || price_queue[side].size() != 0
          || done_queue[side].size() != 0) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  task automatic clear_traffic();
    for (int side = 0; side < Sides; side++) begin
      if (busy[side] || key_queue[side].size() != 0 || price_queue[side].size() != 0) begin
        bin_hits[side][BinResetDrop]++;
      end
      dropped[side] += key_queue[side].size() + price_queue[side].size()
          + (busy[side] && side == ReportSide ? 1 : 0);
      busy[side] = 1'b0;
      key_queue[side].delete();
      price_queue[side].delete();
      done_queue[side].delete();
      start_cycle[side] = -1;
      last_done[side]   = -1;
      next_start[side]  = cycle + 1;
    end
  endtask

  task automatic new_epoch();
    epoch++;
    fill_bank(0);
    fill_bank(1);
    scramble = epoch % 3 == 2;
    scramble_bank = 1'($urandom);
    for (int side = 0; side < Sides; side++) epoch_issued[side] = 0;
  endtask

  initial begin
    int unsigned seed;
    int reset_left;
    int unsigned reset_epoch;
    bit may_start;
    bit running;

    seed = DefaultSeed;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    verbose = 0;
    void'($value$plusargs("verbose=%d", verbose));
    fail_print_limit = FailPrintLimit;
    void'($value$plusargs("fail_print_limit=%d", fail_print_limit));
    $display("extractor: seed %0d", seed);

    failed = 0;
    cycle = 0;
    epoch = 0;
    in_reset = 1'b1;
    rst_n = 1'b0;
    for (int side = 0; side < Sides; side++) begin
      issued[side] = 0;
      compared[side] = 0;
      key_compared[side] = 0;
      dropped[side] = 0;
      busy[side] = 1'b0;
      start_cycle[side] = -1;
      last_done[side] = -1;
      next_start[side] = 0;
      idle_side(side);
      for (int bin = 0; bin < BinCount; bin++) bin_hits[side][bin] = 0;
      for (int t = 0; t < NUM_TEMPLATES; t++) index_hits[side][t] = 0;
      for (int k = 0; k < 8; k++) kind_hits[side][k] = 0;
    end
    new_epoch();
    reset_left = 4;
    reset_epoch = 0;
    running = 1'b1;

    while (running) begin
      @(negedge clk);
      cycle++;
      if (cycle > CycleLimit) begin
        fail_message("run did not finish within the cycle limit");
        break;
      end

      for (int side = 0; side < Sides; side++) check_side(side);

      // reset under traffic in some epochs
      if (epoch % 11 == 4 && reset_epoch != epoch && epoch_issued[OrderSide] >= EpochMessages / 2)
          begin
        reset_epoch = epoch;
        reset_left  = $urandom_range(5, 1);
      end
      in_reset = reset_left != 0;
      rst_n = !in_reset;
      if (in_reset) begin
        reset_left--;
        clear_traffic();
      end

      // epochs change tables only while nothing is in flight
      if (!in_reset && drained() && (epoch_issued[OrderSide] >= EpochMessages
          || issued[OrderSide] >= MessageTarget) && (epoch_issued[ReportSide] >= EpochMessages
          || issued[ReportSide] >= MessageTarget)) begin
        if (issued[OrderSide] >= MessageTarget && issued[ReportSide] >= MessageTarget) begin
          running = 1'b0;
        end else begin
          new_epoch();
        end
      end

      if (scramble && !in_reset) scramble_other_bank();

      for (int side = 0; side < Sides; side++) begin
        may_start = running && epoch_issued[side] < EpochMessages && issued[side] < MessageTarget;
        drive_side(side, may_start);
      end
    end

    // nothing further may appear
    repeat (40) begin
      @(negedge clk);
      cycle++;
      for (int side = 0; side < Sides; side++) check_side(side);
    end

    for (int side = 0; side < Sides; side++) begin
      for (int bin = 0; bin < BinCount; bin++) begin
        bit   applies;
        bin_e name;
        name = bin_e'(bin);
        applies = side == ReportSide || !(bin inside {BinReportValid, BinReportInvalid,
            BinReportLengthLimit, BinReportNoClordid, BinReportFillNoQuantity, BinReportFaultOnly,
            BinReportGap,
            BinReportClose, BinReportBacklog});
        if (side == ReportSide && bin == BinBackToBack) applies = 1'b1;
        if (!applies) continue;
        if (bin_hits[side][bin] == 0) begin
          failed++;
          $display("FAIL %s stimulus %s never seen", side_name(side), name.name());
        end else begin
          $display("PASS %s stimulus %s seen %0d times", side_name(side), name.name(),
                   bin_hits[side][bin]);
        end
      end
      for (int t = 0; t < NUM_TEMPLATES; t++) begin
        if (index_hits[side][t] == 0) begin
          failed++;
          $display("FAIL %s template %0d never matched", side_name(side), t);
        end
      end
      for (int k = 0; k < (side == OrderSide ? 3 : 7); k++) begin
        if (kind_hits[side][k] == 0) begin
          failed++;
          $display("FAIL %s kind %0d never matched", side_name(side), k);
        end
      end
      if (compared[side] < CompareMinimum || compared[side] + dropped[side] != issued[side]) begin
        failed++;
        $display("FAIL %s: %0d issued, %0d keys and %0d records compared, %0d dropped by reset",
                 side_name(side), issued[side], key_compared[side], compared[side], dropped[side]);
      end
      $display("extractor %s: %0d messages issued, %0d compared, %0d dropped by reset", side_name(
               side), issued[side], compared[side], dropped[side]);
    end
    $display("extractor: %0d epochs, %0d cycles, %0d failures", epoch, cycle, failed);

    if (failed != 0) begin
      $display("TEST FAILED");
      $fatal(1);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
