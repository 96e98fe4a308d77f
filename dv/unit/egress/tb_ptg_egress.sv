module tb_ptg_egress;
  import ptg_pkg::*;

  parameter bit AUDIT_ENABLE = 1'b1;

  localparam int unsigned DefaultSeed = 32'd61_027;
  localparam int RecordDepth = 8;
  localparam int AuditDepth = 16;
  localparam int CancelReserve = 4;
  localparam int CancelHold = 64;
  localparam int FailPrintLimit = 20;
  localparam int ResetCycles = 6;
  localparam int ResetWaitLimit = 4000;
  localparam int DrainLimit = 20_000;
  localparam int QuietCycles = 200;
  localparam int CycleLimit = 3_000_000;
  localparam int MinimumFifoPeak = 48;
  localparam int LongStallCycles = 300;
  localparam int CancelSlots = 4;
  // The audit room leaves out two records, for a message whose frame.start is not seen yet and
  // for the next message.
  localparam int KeptRecords = 2;
  localparam int RecordLatencyMax = 12;
  // A held claim keeps the audit reserve, so no message is let in while it has no room. Once the
  // records claimed before it are written, the room lacks at most three records. They leave within
  // fifteen cycles of a moving audit stream, and the claim follows a cycle after the last.
  localparam int ClaimSettle = RecordLatencyMax + CANCEL_RECORD_DEPTH + 1;
  localparam int ClaimMovingLimit = 3 * AUDIT_BEATS + 1;

  typedef enum int {
    StreamEgress,
    StreamNotice,
    StreamAudit,
    StreamCount
  } stream_e;

  typedef enum int {
    ReadyAlways,
    ReadyRandom,
    ReadyLongStall,
    ReadyPosition
  } ready_mode_e;

  typedef enum int {
    LengthMixed,
    LengthFull,
    LengthShort,
    LengthSpacing
  } length_mode_e;

  typedef struct {
    string        name;
    int           messages;
    int           release_percent;
    int           idle_percent;
    length_mode_e lengths;
    ready_mode_e  ready_mode[StreamCount];
    int           ready_percent;
    int           stall_cycles;
    int           stall_delay;
    int           reset_after;
    bit           drain_after;
    bit           exact_latency;
    int           cancel_percent;
    int           overdue_percent;
    int           record_percent;
  } phase_t;

  typedef struct {
    int                              c0;
    int                              beats;
    int                              sent_beats;
    int                              phase;
    logic [SESSION_WIDTH-1:0]        session;
    logic [DATA_WIDTH-1:0]           data[MAX_MSG_BEATS];
    logic [KEEP_WIDTH-1:0]           last_keep;
    reason_vector_t                  fail;
    reason_e                         reason;
    logic                            matched;
    logic [TEMPLATE_INDEX_WIDTH-1:0] template_index;
    logic [2:0]                      kind;
    logic [BYTE_COUNT_WIDTH-1:0]     byte_count;
    logic [CLORDID_WIDTH-1:0]        clordid;
    logic [ACCOUNT_ID_WIDTH-1:0]     account;
    logic [INSTRUMENT_ID_WIDTH-1:0]  instrument;
    side_e                           side;
    logic [QUANTITY_WIDTH-1:0]       quantity;
    logic [PRICE_WIDTH-1:0]          price;
    logic [NOTIONAL_WIDTH-1:0]       notional;
    logic [TIME_WIDTH-1:0]           timestamp;
    reason_vector_t                  book_fail;
    reason_vector_t                  exposure_fail;
    reason_vector_t                  position_fail;
    logic                            config_parity;
    table_e                          config_table;
    logic [TABLE_INDEX_WIDTH-1:0]    config_index;
    logic                            book_parity;
    table_e                          book_table;
    logic [TABLE_INDEX_WIDTH-1:0]    book_index;
    logic                            exposure_parity;
    logic [TABLE_INDEX_WIDTH-1:0]    exposure_index;
    logic                            position_parity;
    logic [TABLE_INDEX_WIDTH-1:0]    position_index;
    bit                              released;
    int                              done_cycle;
  } message_t;

  typedef struct {
    table_e                       table_id;
    logic [TABLE_INDEX_WIDTH-1:0] index;
  } parity_event_t;

  typedef struct {
    int                          id;
    int                          arrival;
    int                          phase;
    logic                        sop;
    logic                        last;
    logic [DATA_WIDTH-1:0]       data;
    logic [KEEP_WIDTH-1:0]       keep;
    logic [BEAT_INDEX_WIDTH-1:0] index;
    logic [SESSION_WIDTH-1:0]    session;
  } beat_t;

  typedef struct {
    logic [DATA_WIDTH-1:0]    data;
    logic                     last;
    logic [SESSION_WIDTH-1:0] session;
    reason_e                  reason;
  } record_beat_t;

  // a generated cancel as the builder presents it
  typedef struct {
    int                       due_at;
    int                       beats;
    logic [SESSION_WIDTH-1:0] session;
    logic [DATA_WIDTH-1:0]    data[CANCEL_MAX_BEATS];
    logic [KEEP_WIDTH-1:0]    last_keep;
  } cancel_t;

  typedef struct {
    logic [SESSION_WIDTH-1:0]        session;
    logic [TEMPLATE_INDEX_WIDTH-1:0] template_index;
    logic [2:0]                      kind;
    logic [BYTE_COUNT_WIDTH-1:0]     byte_count;
    logic [CLORDID_WIDTH-1:0]        clordid;
    logic [ACCOUNT_ID_WIDTH-1:0]     account;
    logic [INSTRUMENT_ID_WIDTH-1:0]  instrument;
    logic [QUANTITY_WIDTH-1:0]       quantity;
    logic [PRICE_WIDTH-1:0]          price;
    logic [TIME_WIDTH-1:0]           timestamp;
    int                              presented_from;
  } cancel_record_t;

  // dut connections
  logic clk;
  logic rst_n;

  ptg_beat_if order_beat ();
  ptg_beat_if held_beat ();
  ptg_frame_if frame ();
  ptg_check_if check ();
  ptg_parity_if check_parity ();
  ptg_result_if book_result ();
  ptg_result_if exposure_result ();
  ptg_result_if position_result ();
  ptg_result_if throttle_result ();
  ptg_verdict_if verdict ();
  ptg_parity_if order_parity ();
  ptg_credit_if credit ();
  ptg_cancel_if cancel_port ();
  ptg_cancel_record_if cancel_record ();
  ptg_drain_if drain ();

  logic                     m_egress_tvalid;
  logic                     m_egress_tready;
  logic [   DATA_WIDTH-1:0] m_egress_tdata;
  logic [   KEEP_WIDTH-1:0] m_egress_tkeep;
  logic                     m_egress_tlast;
  logic [SESSION_WIDTH-1:0] m_egress_tuser;

  logic                     m_notice_tvalid;
  logic                     m_notice_tready;
  logic [   DATA_WIDTH-1:0] m_notice_tdata;
  logic [   KEEP_WIDTH-1:0] m_notice_tkeep;
  logic                     m_notice_tlast;
  logic [SESSION_WIDTH-1:0] m_notice_tuser;

  logic                     m_audit_tvalid;
  logic                     m_audit_tready;
  logic [   DATA_WIDTH-1:0] m_audit_tdata;
  logic [   KEEP_WIDTH-1:0] m_audit_tkeep;
  logic                     m_audit_tlast;

  ptg_hold_line u_hold_line (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_beat (order_beat),
      .out_beat(held_beat)
  );

  ptg_verdict u_verdict (
      .clk            (clk),
      .rst_n          (rst_n),
      .check          (check),
      .check_parity   (check_parity),
      .book_result    (book_result),
      .exposure_result(exposure_result),
      .position_result(position_result),
      .throttle_result(throttle_result),
      .verdict        (verdict),
      .order_parity   (order_parity)
  );

  ptg_egress u_egress (
      .clk     (clk),
      .rst_n   (rst_n),
      .held    (held_beat),
      .verdict (verdict),
      .credit  (credit),
      .cancel  (cancel_port),
      .drain   (drain),
      .m_tvalid(m_egress_tvalid),
      .m_tready(m_egress_tready),
      .m_tdata (m_egress_tdata),
      .m_tkeep (m_egress_tkeep),
      .m_tlast (m_egress_tlast),
      .m_tuser (m_egress_tuser)
  );

  ptg_notice u_notice (
      .clk     (clk),
      .rst_n   (rst_n),
      .frame   (frame),
      .verdict (verdict),
      .credit  (credit),
      .m_tvalid(m_notice_tvalid),
      .m_tready(m_notice_tready),
      .m_tdata (m_notice_tdata),
      .m_tkeep (m_notice_tkeep),
      .m_tlast (m_notice_tlast),
      .m_tuser (m_notice_tuser)
  );

  ptg_audit #(
      .ENABLE(AUDIT_ENABLE)
  ) u_audit (
      .clk          (clk),
      .rst_n        (rst_n),
      .frame        (frame),
      .verdict      (verdict),
      .credit       (credit),
      .cancel_record(cancel_record),
      .m_tvalid     (m_audit_tvalid),
      .m_tready     (m_audit_tready),
      .m_tdata      (m_audit_tdata),
      .m_tkeep      (m_audit_tkeep),
      .m_tlast      (m_audit_tlast)
  );

  initial clk = 1'b0;
  always #1.28 clk = ~clk;

  // test state
  phase_t phases[$];
  message_t messages[$];
  int pipeline[$];
  beat_t held_expected[$];
  beat_t egress_expected[$];
  record_beat_t notice_expected[$];
  record_beat_t audit_expected[$];
  cancel_t cancels[$];
  cancel_record_t cancel_records[$];

  int cycle;
  int unsigned failures;
  bit finished;

  int phase_index;
  int phase_started;
  int phase_wait_start;
  bit reset_done_in_phase;
  int reset_left;

  bit in_message;
  int current_id;
  int last_c0;
  int last_end;
  int transfer_id;
  int transfer_index;

  int last_departure;
  bit expected_egress_ok;
  bit expected_notice_ok;
  bit expected_audit_ok;
  int cancel_recent;
  int notice_records;
  int audit_records;
  int in_flight;

  int position[StreamCount];
  int stall_target[StreamCount];
  int stall_left[StreamCount];
  int long_stall_left[StreamCount];
  int long_stall_at[StreamCount];

  // results
  int unsigned exact_beats[$];
  int unsigned delayed_beats[$];
  int unsigned blocked_in_phase[$];
  int unsigned blocked_by[StreamCount];
  int unsigned stall_hits[StreamCount][MAX_MSG_BEATS];
  int unsigned reasons_seen[NUM_REASONS];
  int unsigned audit_reasons_seen[NUM_REASONS];
  int unsigned released_messages;
  int unsigned rejected_messages;
  int unsigned egress_beats;
  int unsigned notices_received;
  int unsigned audits_received;
  int unsigned framing_silent;
  int unsigned framing_partial;
  int unsigned resets;
  int unsigned lost_in_reset;
  int unsigned state_decided;
  int unsigned parity_events;
  int unsigned parity_by_table[NUM_TABLES];
  parity_event_t parity_expected[int];
  int unsigned first_after_reset;

  // cancel insertion and drain strobes
  int cancel_beat;
  bit model_cancel_active;
  bit model_order_active;
  bit model_order_waiting;
  bit head_was_due;
  int last_cancel_end;
  int done_pointer;
  int owed_done;
  bit expected_done_strobe;
  int unsigned cancels_sent;
  int unsigned cancel_beats_sent;
  int unsigned back_to_back_cancels;
  int unsigned due_at_boundary;
  int unsigned not_due_at_boundary;
  int unsigned due_in_message[MAX_MSG_BEATS];
  int unsigned done_strobes;
  int unsigned deferred_done;
  int unsigned cancel_records_taken;
  int unsigned cancel_records_behind_verdict;
  int unsigned records_held_by_room;
  int unsigned claims_at_room_edge;
  int unsigned credit_held_by_pending;
  int expected_room;
  bit record_wanted;
  // a wanted record not claimed in the previous cycle
  bit record_waited;
  int claim_held_from;
  int claim_moving;
  int unsigned claims_held;
  int longest_claim_wait[$];
  int unsigned open_claims_held[$];
  int last_presented;
  int fifo_peak;
  int egress_waiting;
  bit rst_n_previous;
  bit force_start;

  function automatic int stream_positions(stream_e stream);
    case (stream)
      StreamEgress: return MAX_MSG_BEATS;
      StreamNotice: return NOTICE_BEATS;
      default: return AUDIT_BEATS;
    endcase
  endfunction

  task automatic fail(input string text);
    failures++;
    if (failures <= FailPrintLimit) $display("FAIL cycle %0d: %s", cycle, text);
  endtask

  // test plan
  function automatic phase_t make_phase(
      string name, int message_count, int release_percent, int idle_percent, length_mode_e lengths,
      ready_mode_e egress_mode, ready_mode_e notice_mode, ready_mode_e audit_mode);
    phase_t phase;
    phase.name = name;
    phase.messages = message_count;
    phase.release_percent = release_percent;
    phase.idle_percent = idle_percent;
    phase.lengths = lengths;
    phase.ready_mode[StreamEgress] = egress_mode;
    phase.ready_mode[StreamNotice] = notice_mode;
    phase.ready_mode[StreamAudit] = audit_mode;
    phase.ready_percent = 70;
    phase.stall_cycles = 1;
    phase.stall_delay = 0;
    phase.reset_after = -1;
    phase.drain_after = 1'b0;
    phase.exact_latency = 1'b0;
    phase.cancel_percent = 0;
    phase.overdue_percent = 0;
    phase.record_percent = 0;
    return phase;
  endfunction

  task automatic build_plan();
    phase_t phase;

    phase = make_phase("full rate", 600, 70, 0, LengthMixed, ReadyAlways, ReadyAlways, ReadyAlways);
    phase.drain_after = 1'b1;
    phase.exact_latency = 1'b1;
    phases.push_back(phase);

    phase = make_phase(
        "48-byte messages back to back",
        600,
        100,
        0,
        LengthSpacing,
        ReadyAlways,
        ReadyAlways,
        ReadyAlways
    );
    phase.drain_after = 1'b1;
    phase.exact_latency = 1'b1;
    phases.push_back(phase);

    phase = make_phase("random ready", 4000, 60, 20, LengthMixed, ReadyRandom, ReadyRandom,
                       ReadyRandom);
    phases.push_back(phase);

    phase = make_phase("egress long stalls", 500, 80, 10, LengthMixed, ReadyLongStall, ReadyAlways,
                       ReadyAlways);
    phase.reset_after = 250;
    phases.push_back(phase);

    phase = make_phase(
        "egress stall behind full messages",
        60,
        100,
        0,
        LengthFull,
        ReadyLongStall,
        ReadyAlways,
        ReadyAlways
    );
    phase.stall_delay = 100;
    phase.drain_after = 1'b1;
    phases.push_back(phase);

    phase = make_phase("notice long stalls", 400, 20, 10, LengthShort, ReadyAlways, ReadyLongStall,
                       ReadyAlways);
    phases.push_back(phase);

    phase = make_phase("audit long stalls", 400, 50, 10, LengthShort, ReadyAlways, ReadyAlways,
                       ReadyLongStall);
    phases.push_back(phase);

    phase = make_phase(
        "egress stall at each beat",
        2 * MAX_MSG_BEATS + 2,
        100,
        0,
        LengthFull,
        ReadyPosition,
        ReadyAlways,
        ReadyAlways
    );
    phase.stall_cycles = 1;
    phase.drain_after = 1'b1;
    phases.push_back(phase);

    phase = make_phase(
        "egress long stall at each beat",
        MAX_MSG_BEATS + 2,
        100,
        0,
        LengthFull,
        ReadyPosition,
        ReadyAlways,
        ReadyAlways
    );
    phase.stall_cycles = 5;
    phase.drain_after = 1'b1;
    phases.push_back(phase);

    phase = make_phase(
        "record stall at each beat",
        40,
        0,
        0,
        LengthShort,
        ReadyAlways,
        ReadyPosition,
        ReadyPosition
    );
    phase.stall_cycles = 3;
    phase.drain_after = 1'b1;
    phases.push_back(phase);

    phase = make_phase("mixed stalls", 4000, 55, 15, LengthMixed, ReadyRandom, ReadyLongStall,
                       ReadyRandom);
    phase.ready_percent = 85;
    phase.reset_after = 700;
    phase.drain_after = 1'b1;
    phases.push_back(phase);

    phase = make_phase("cancels at full rate", 1500, 70, 0, LengthMixed, ReadyAlways, ReadyAlways,
                       ReadyAlways);
    phase.cancel_percent = 6;
    phase.overdue_percent = 30;
    phase.record_percent = 12;
    phases.push_back(phase);

    phase = make_phase(
        "cancels behind full messages",
        300,
        100,
        0,
        LengthFull,
        ReadyAlways,
        ReadyAlways,
        ReadyAlways
    );
    phase.cancel_percent = 4;
    phase.overdue_percent = 10;
    phase.record_percent = 12;
    phases.push_back(phase);

    phase = make_phase(
        "overdue cancels back to back",
        600,
        80,
        30,
        LengthMixed,
        ReadyAlways,
        ReadyAlways,
        ReadyAlways
    );
    // one record per cancel, at most the builder's rate
    phase.cancel_percent = 12;
    phase.overdue_percent = 100;
    phase.record_percent = 12;
    phases.push_back(phase);

    phase = make_phase(
        "cancels with random ready",
        3000,
        60,
        15,
        LengthMixed,
        ReadyRandom,
        ReadyRandom,
        ReadyRandom
    );
    phase.cancel_percent = 8;
    phase.overdue_percent = 40;
    phase.record_percent = 8;
    phase.reset_after = 1500;
    phases.push_back(phase);

    phase = make_phase(
        "cancels with long stalls",
        800,
        60,
        10,
        LengthMixed,
        ReadyLongStall,
        ReadyRandom,
        ReadyLongStall
    );
    phase.cancel_percent = 8;
    phase.overdue_percent = 40;
    phase.record_percent = 8;
    phase.drain_after = 1'b1;
    phases.push_back(phase);

    phase = make_phase(
        "cancel records in a slow audit stream",
        2000,
        60,
        0,
        LengthShort,
        ReadyAlways,
        ReadyAlways,
        ReadyRandom
    );
    phase.ready_percent = 50;
    phase.cancel_percent = 4;
    phase.overdue_percent = 30;
    phase.record_percent = 1;
    phase.drain_after = 1'b1;
    phases.push_back(phase);

    phase.name = "cancel records in a slower audit stream";
    phase.messages = 1500;
    phase.ready_percent = 30;
    phases.push_back(phase);

    phase = make_phase(
        "exact latency after cancels",
        400,
        70,
        0,
        LengthMixed,
        ReadyAlways,
        ReadyAlways,
        ReadyAlways
    );
    phase.drain_after = 1'b1;
    phase.exact_latency = 1'b1;
    phases.push_back(phase);

    foreach (phases[index]) begin
      exact_beats.push_back(0);
      delayed_beats.push_back(0);
      blocked_in_phase.push_back(0);
      longest_claim_wait.push_back(0);
      open_claims_held.push_back(0);
    end
  endtask

  // stimulus
  function automatic int random_beats(length_mode_e lengths);
    int pick;
    case (lengths)
      LengthFull: return MAX_MSG_BEATS;
      LengthShort: return $urandom_range(3, 1);
      LengthSpacing: return MSG_SPACING;
      default: begin
        pick = $urandom_range(99);
        if (pick < 30) return $urandom_range(5, 1);
        if (pick < 55) return 6;
        if (pick < 80) return $urandom_range(MAX_MSG_BEATS - 1, 7);
        return MAX_MSG_BEATS;
      end
    endcase
  endfunction

  function automatic logic [63:0] random_word();
    return {$urandom, $urandom};
  endfunction

  function automatic reason_vector_t random_fail(output reason_e reason);
    int code;
    reason_vector_t vector;
    reason_vector_t above;
    code   = ($urandom_range(9) == 0) ? int'(REASON_FRAMING) : $urandom_range(NUM_REASONS - 1, 1);
    reason = reason_e'(code);
    vector = reason_vector_t'(1) << code;
    if ($urandom_range(1) == 1) begin
      above = ((reason_vector_t'(1) << NUM_REASONS) - 1) & ~((reason_vector_t'(2) << code) - 1);
      vector |= reason_vector_t'($urandom) & above;
    end
    return vector;
  endfunction

  // state fail vectors of a rejected message, each unit with its own codes
  function automatic reason_vector_t random_state_fail(input int unit_id);
    reason_vector_t vector;
    int codes[$];
    case (unit_id)
      0: codes = '{7, 16, 17, 18, 19, 20};
      1: codes = '{7, 23};
      default: codes = '{7, 21, 22};
    endcase
    vector = '0;
    foreach (codes[i]) begin
      if ($urandom_range(3) == 0) vector[codes[i]] = 1'b1;
    end
    return vector;
  endfunction

  function automatic reason_e lowest(input reason_vector_t vector);
    for (int code = 1; code < NUM_REASONS; code++) begin
      if (vector[code]) return reason_e'(code);
    end
    return REASON_NONE;
  endfunction

  task automatic start_message();
    message_t message;
    beat_t beat;
    int id;
    int keep_bytes;
    bit release_message;

    message.c0 = cycle;
    message.beats = random_beats(phases[phase_index].lengths);
    message.phase = phase_index;
    message.session = SESSION_WIDTH'($urandom);
    foreach (message.data[index]) message.data[index] = random_word();
    keep_bytes = $urandom_range(BEAT_BYTES, 1);
    message.last_keep = KEEP_WIDTH'((16'd1 << keep_bytes) - 16'd1);
    message.timestamp = random_word();
    message.notional = random_word();

    release_message = $urandom_range(99) < phases[phase_index].release_percent;
    message.book_fail = '0;
    message.exposure_fail = '0;
    message.position_fail = '0;
    if (release_message) begin
      message.fail   = '0;
      message.reason = REASON_NONE;
    end else begin
      int mode;
      message.fail = random_fail(message.reason);

      // a reject decided by the stateless checks, by the state units, or by both
      mode = $urandom_range(2);
      if (mode != 0) begin
        message.book_fail = random_state_fail(0);
        message.exposure_fail = random_state_fail(1);
        message.position_fail = random_state_fail(2);
        if (mode == 1) begin
          message.fail = '0;
          if ((message.book_fail | message.exposure_fail | message.position_fail) == '0) begin
            message.exposure_fail[int'(REASON_EXPOSURE)] = 1'b1;
          end
        end
        message.reason = lowest(
            message.fail | message.book_fail | message.exposure_fail | message.position_fail);
        if (lowest(message.fail) != message.reason) state_decided++;
      end
    end

    // parity events of the config tables and of each state unit
    message.config_parity = $urandom_range(9) == 0;
    message.config_table = table_e'($urandom_range(int'(TABLE_REFERENCE_PRICE)));
    message.config_index = TABLE_INDEX_WIDTH'($urandom);
    message.book_parity = $urandom_range(15) == 0;
    message.book_table = $urandom_range(1) == 0 ? TABLE_ORDER_STORE : TABLE_BOOK_INDEX;
    message.book_index = TABLE_INDEX_WIDTH'($urandom);
    message.exposure_parity = $urandom_range(15) == 0;
    message.exposure_index = TABLE_INDEX_WIDTH'($urandom);
    message.position_parity = $urandom_range(15) == 0;
    message.position_index = TABLE_INDEX_WIDTH'($urandom);
    if (message.config_parity) begin
      parity_expected[message.c0+C_VERDICT+1] = '{message.config_table, message.config_index};
    end else if (message.exposure_parity) begin
      parity_expected[message.c0+C_VERDICT+1] = '{TABLE_ACCOUNT_EXPOSURE, message.exposure_index};
    end else if (message.position_parity) begin
      parity_expected[message.c0+C_VERDICT+1] = '{TABLE_POSITION, message.position_index};
    end else if (message.book_parity) begin
      parity_expected[message.c0+C_VERDICT+1] = '{message.book_table, message.book_index};
    end

    // extracted fields, with the garbage a faulted message may carry
    message.matched = $urandom_range(7) != 0 || message.reason == REASON_FRAMING;
    if (message.matched) begin
      message.template_index = TEMPLATE_INDEX_WIDTH'($urandom);
      message.kind = 3'($urandom_range(2));
      message.clordid = ($urandom_range(9) == 0) ? '0 : random_word();
      message.account = ACCOUNT_ID_WIDTH'($urandom);
      message.instrument = INSTRUMENT_ID_WIDTH'($urandom);
      message.side = side_e'($urandom_range(2));
      message.quantity = $urandom;
      message.price = random_word();
    end else begin
      message.template_index = '0;
      message.kind = '0;
      message.clordid = '0;
      message.account = '0;
      message.instrument = '0;
      message.side = SIDE_BUY;
      message.quantity = '0;
      message.price = '0;
    end
    if (message.reason == REASON_FRAMING) begin
      message.byte_count = BYTE_COUNT_WIDTH'($urandom_range(255, 1));
      message.sent_beats = $urandom_range(message.beats);
      if (message.sent_beats == 0) framing_silent++;
      else framing_partial++;
    end else begin
      message.byte_count = BYTE_COUNT_WIDTH'((message.beats - 1) * BEAT_BYTES + keep_bytes);
      message.sent_beats = message.beats;
    end

    message.released = release_message;
    if (release_message) begin
      message.done_cycle = -1;
    end else if (message.sent_beats == message.beats) begin
      message.done_cycle = message.c0 + HOLD_CYCLES + message.beats - 1;
    end else begin
      // a faulted message ends in the first cycle without a held beat
      message.done_cycle = message.c0 + HOLD_CYCLES + message.sent_beats;
    end

    messages.push_back(message);
    id = messages.size() - 1;
    pipeline.push_back(id);
    if (release_message) released_messages++;
    else rejected_messages++;

    for (int index = 0; index < message.beats; index++) begin
      beat.id = id;
      beat.arrival = message.c0 + index;
      beat.phase = phase_index;
      beat.sop = index == 0;
      beat.last = index == message.beats - 1;
      beat.data = message.data[index];
      beat.keep = beat.last ? message.last_keep : '1;
      beat.index = BEAT_INDEX_WIDTH'(index);
      beat.session = message.session;
      if (index < message.sent_beats) held_expected.push_back(beat);
      if (release_message) egress_expected.push_back(beat);
    end

    in_message = 1'b1;
    current_id = id;
    last_c0 = message.c0;
    last_end = message.c0 + message.beats - 1;
    phase_started++;
  endtask

  function automatic bit want_message();
    if (finished || phase_index >= phases.size()) return 1'b0;
    if (phase_started >= phases[phase_index].messages) return 1'b0;
    return $urandom_range(99) >= phases[phase_index].idle_percent;
  endfunction

  function automatic logic stream_valid(stream_e stream);
    case (stream)
      StreamEgress: return m_egress_tvalid;
      StreamNotice: return m_notice_tvalid;
      default: return m_audit_tvalid;
    endcase
  endfunction

  function automatic logic stream_ready(stream_e stream);
    ready_mode_e mode;
    mode = phase_index < phases.size() ? phases[phase_index].ready_mode[stream] : ReadyAlways;
    case (mode)
      ReadyRandom: return $urandom_range(99) < phases[phase_index].ready_percent;
      ReadyLongStall: begin
        if (cycle == long_stall_at[stream]) long_stall_left[stream] = LongStallCycles;
        if (long_stall_left[stream] > 0) begin
          long_stall_left[stream]--;
          return 1'b0;
        end
        if ($urandom_range(999) < 3) long_stall_left[stream] = $urandom_range(450, 150);
        return 1'b1;
      end
      ReadyPosition: begin
        if (stream_valid(
                stream
            ) && position[stream] == stall_target[stream] && stall_left[stream] > 0) begin
          stall_left[stream]--;
          stall_hits[stream][stall_target[stream]]++;
          return 1'b0;
        end
        return 1'b1;
      end
      default: return 1'b1;
    endcase
  endfunction

  task automatic start_phase();
    phase_started = 0;
    phase_wait_start = cycle;
    reset_done_in_phase = 1'b0;
    for (int stream = 0; stream < StreamCount; stream++) begin
      stall_target[stream] = 0;
      stall_left[stream] = phases[phase_index].stall_cycles;
      long_stall_left[stream] = 0;
      long_stall_at[stream] = -1;
      if (phases[phase_index].ready_mode[stream] == ReadyLongStall) begin
        long_stall_at[stream] = cycle + 1 + phases[phase_index].stall_delay;
      end
    end
    $display("phase %0d: %s", phase_index, phases[phase_index].name);
  endtask

  task automatic idle_inputs();
    order_beat.valid = 1'b0;
    order_beat.sop = 1'b0;
    order_beat.last = 1'b0;
    order_beat.data = '0;
    order_beat.keep = '0;
    order_beat.index = '0;
    order_beat.session = '0;
    frame.start = 1'b0;
    frame.start_session = '0;
    frame.start_time = '0;
    frame.start_bank = 1'b0;
    frame.done = 1'b0;
    frame.byte_count = '0;
    frame.fault = 1'b0;
    check.valid = 1'b0;
    check.fail = '0;
    check.session = '0;
    check.timestamp = '0;
    check.matched = 1'b0;
    check.template_index = '0;
    check.kind = '0;
    check.byte_count = '0;
    check.clordid = '0;
    check.account = '0;
    check.instrument = '0;
    check.side = SIDE_BUY;
    check.quantity = '0;
    check.price = '0;
    check.notional = '0;
    check_parity.event_valid = 1'b0;
    check_parity.table_id = table_e'($urandom_range(int'(TABLE_REFERENCE_PRICE)));
    check_parity.index = TABLE_INDEX_WIDTH'($urandom);
    drive_result(book_result, 1'b0, reason_vector_t'($urandom), 1'($urandom), TABLE_BOOK_INDEX,
                 TABLE_INDEX_WIDTH'($urandom));
    drive_result(exposure_result, 1'b0, reason_vector_t'($urandom), 1'($urandom),
                 TABLE_ACCOUNT_EXPOSURE, TABLE_INDEX_WIDTH'($urandom));
    drive_result(position_result, 1'b0, reason_vector_t'($urandom), 1'($urandom), TABLE_POSITION,
                 TABLE_INDEX_WIDTH'($urandom));
    drive_result(throttle_result, 1'b0, reason_vector_t'($urandom), 1'($urandom),
                 TABLE_SESSION_THROTTLE, TABLE_INDEX_WIDTH'($urandom));
  endtask

  // outside c27 the results belong to other operations, so they carry noise
  task automatic drive_result(virtual ptg_result_if result, input logic valid,
                              input reason_vector_t fail, input logic parity_error,
                              input table_e parity_table,
                              input logic [TABLE_INDEX_WIDTH-1:0] parity_index);
    result.valid = valid;
    result.source = valid ? SOURCE_ORDER : source_e'($urandom_range(2));
    result.fail = fail;
    result.parity_error = parity_error;
    result.parity_table = parity_table;
    result.parity_index = parity_index;
    result.kind = 3'($urandom);
    result.invalid = 1'($urandom);
    result.unknown = 1'($urandom);
    result.account = ACCOUNT_ID_WIDTH'($urandom);
  endtask

  // inputs for the current cycle, driven away from the rising edge
  task automatic drive_cycle();
    message_t message;
    bit spacing_ok;
    bit ingress_ready;
    bit want;

    idle_inputs();
    rst_n = reset_left == 0;
    if (reset_left > 0) reset_left--;
    if (!rst_n) begin
      m_egress_tready = 1'(($urandom));
      m_notice_tready = 1'(($urandom));
      m_audit_tready  = 1'(($urandom));
      drive_cancels(1'b0);
      return;
    end

    // beat stream, one cycle after the ingress transfer
    if (transfer_id >= 0 && transfer_index < messages[transfer_id].sent_beats) begin
      message = messages[transfer_id];
      order_beat.valid = 1'b1;
      order_beat.sop = transfer_index == 0;
      order_beat.last = transfer_index == message.beats - 1;
      order_beat.data = message.data[transfer_index];
      order_beat.keep = transfer_index == message.beats - 1 ? message.last_keep : '1;
      order_beat.index = BEAT_INDEX_WIDTH'(transfer_index);
      order_beat.session = message.session;
    end
    transfer_id = -1;

    // frame start and check results of messages in flight
    foreach (pipeline[slot]) begin
      message = messages[pipeline[slot]];
      if (message.c0 + 1 == cycle) begin
        frame.start = 1'b1;
        frame.start_session = message.session;
        frame.start_time = message.timestamp;
      end
      if (message.c0 + C_COMMIT == cycle) begin
        check.valid = 1'b1;
        check.fail = message.fail;
        check.session = message.session;
        check.timestamp = message.timestamp;
        check.matched = message.matched;
        check.template_index = message.template_index;
        check.kind = message.kind;
        check.byte_count = message.byte_count;
        check.clordid = message.clordid;
        check.account = message.account;
        check.instrument = message.instrument;
        check.side = message.side;
        check.quantity = message.quantity;
        check.price = message.price;
        check.notional = message.notional;
        check_parity.event_valid = message.config_parity;
        check_parity.table_id = message.config_table;
        check_parity.index = message.config_index;
      end
      if (message.c0 + C_VERDICT == cycle) begin
        drive_result(book_result, 1'b1, message.book_fail, message.book_parity, message.book_table,
                     message.book_index);
        drive_result(exposure_result, 1'b1, message.exposure_fail, message.exposure_parity,
                     TABLE_ACCOUNT_EXPOSURE, message.exposure_index);
        drive_result(position_result, 1'b1, message.position_fail, message.position_parity,
                     TABLE_POSITION, message.position_index);
        // the throttle codes come through the stateless vector here
        drive_result(throttle_result, 1'b1, '0, 1'b0, TABLE_SESSION_THROTTLE, '0);
      end
    end

    // The ingress takes the credit flags in the cycle they are valid, as the framer does.
    want = phase_index < phases.size() && phase_started < phases[phase_index].messages;
    spacing_ok = cycle >= last_c0 + MSG_SPACING && cycle > last_end;
    ingress_ready = spacing_ok && credit.egress_ok && credit.notice_ok && credit.audit_ok;
    if (spacing_ok && want) begin
      if (!credit.egress_ok) blocked_by[StreamEgress]++;
      if (!credit.notice_ok) blocked_by[StreamNotice]++;
      if (!credit.audit_ok) blocked_by[StreamAudit]++;
      if (!ingress_ready) blocked_in_phase[phase_index]++;
    end
    if (!in_message && ingress_ready && want && (force_start || want_message())) begin
      start_message();
      if (force_start) first_after_reset++;
      force_start = 1'b0;
    end
    if (in_message) begin
      transfer_id = current_id;
      transfer_index = int'(cycle - messages[current_id].c0);
      if (transfer_index == messages[current_id].beats - 1) in_message = 1'b0;
    end

    m_egress_tready = stream_ready(StreamEgress);
    m_notice_tready = stream_ready(StreamNotice);
    m_audit_tready  = stream_ready(StreamAudit);
    drive_cancels(want);
  endtask

  // cancels and their records, made up while the phase still starts messages
  task automatic drive_cancels(input bit generate_new);
    cancel_t item;
    cancel_record_t record;
    int keep_bytes;
    int waiting;
    int pending;
    int room;

    if (generate_new && cancels.size() < CancelSlots && $urandom_range(
            99
        ) < phases[phase_index].cancel_percent) begin
      item.beats   = $urandom_range(CANCEL_MAX_BEATS, 1);
      item.session = SESSION_WIDTH'($urandom);
      foreach (item.data[index]) item.data[index] = random_word();
      keep_bytes = $urandom_range(BEAT_BYTES, 1);
      item.last_keep = KEEP_WIDTH'((16'd1 << keep_bytes) - 16'd1);
      if ($urandom_range(99) < phases[phase_index].overdue_percent) begin
        item.due_at = cycle - $urandom_range(40);
      end else begin
        item.due_at = cycle + $urandom_range(60, 1);
      end
      cancels.push_back(item);
    end
    // A record is claimed as the builder takes its cancel, only while the records claimed and not
    // yet written are fewer than the audit room. A wanted record waits for room.
    if (generate_new && !record_wanted && $urandom_range(
            99
        ) < phases[phase_index].record_percent) begin
      record_wanted = 1'b1;
    end
    pending = cancel_records.size();
    room = int'(cancel_record.room);
    cancel_record.pending = CANCEL_PENDING_WIDTH'(pending);
    cancel_record.waiting = record_waited;
    if (rst_n && record_wanted && pending < CANCEL_RECORD_DEPTH && pending >= room) begin
      records_held_by_room++;
    end
    if (rst_n && record_wanted && pending < CANCEL_RECORD_DEPTH && pending < room) begin
      if (pending == room - 1) claims_at_room_edge++;
      if (claim_held_from >= 0 && phase_index < phases.size()
          && cycle - claim_held_from > longest_claim_wait[phase_index]) begin
        longest_claim_wait[phase_index] = cycle - claim_held_from;
      end
      claim_held_from = -1;
      claim_moving = 0;
      record_wanted = 1'b0;
      record.session = SESSION_WIDTH'($urandom);
      record.template_index = TEMPLATE_INDEX_WIDTH'($urandom);
      record.kind = 3'($urandom);
      record.byte_count = BYTE_COUNT_WIDTH'($urandom_range(WINDOW_BYTES, 1));
      record.clordid = random_word();
      record.account = ACCOUNT_ID_WIDTH'($urandom);
      record.instrument = INSTRUMENT_ID_WIDTH'($urandom);
      record.quantity = $urandom;
      record.price = random_word();
      record.timestamp = random_word();
      record.presented_from = cycle + $urandom_range(RecordLatencyMax, 1);
      if (record.presented_from < last_presented) record.presented_from = last_presented;
      last_presented = record.presented_from;
      cancel_records.push_back(record);
    end
    record_waited = rst_n && record_wanted;

    cancel_port.valid = cancels.size() != 0;
    waiting = -cancel_beat;
    foreach (cancels[slot]) waiting += cancels[slot].beats;
    cancel_port.waiting_beats = WAITING_BEATS_WIDTH'(cancels.size() != 0 ? waiting : 0);
    if (cancels.size() != 0) begin
      item = cancels[0];
      cancel_port.data = item.data[cancel_beat];
      cancel_port.last = cancel_beat == item.beats - 1;
      cancel_port.keep = cancel_port.last ? item.last_keep : '1;
      cancel_port.session = item.session;
      cancel_port.due = cycle >= item.due_at;
    end else begin
      cancel_port.data = random_word();
      cancel_port.last = 1'($urandom);
      cancel_port.keep = KEEP_WIDTH'($urandom);
      cancel_port.session = SESSION_WIDTH'($urandom);
      cancel_port.due = 1'($urandom);
    end

    cancel_record.valid = cancel_records.size() != 0 && cancel_records[0].presented_from <= cycle;
    record = cancel_record.valid ? cancel_records[0] : '{default: '0};
    cancel_record.session = record.session;
    cancel_record.template_index = record.template_index;
    cancel_record.kind = record.kind;
    cancel_record.byte_count = record.byte_count;
    cancel_record.clordid = record.clordid;
    cancel_record.account = record.account;
    cancel_record.instrument = record.instrument;
    cancel_record.quantity = record.quantity;
    cancel_record.price = record.price;
    cancel_record.timestamp = record.timestamp;
  endtask

  // expected content
  function automatic message_t reported(message_t message);
    message_t fields;
    fields = message;
    if (message.fail[int'(REASON_FRAMING)]) begin
      fields.matched = 1'b0;
      fields.template_index = '0;
      fields.kind = '0;
      fields.byte_count = '0;
      fields.clordid = '0;
      fields.account = '0;
      fields.instrument = '0;
      fields.side = SIDE_BUY;
      fields.quantity = '0;
      fields.price = '0;
    end
    return fields;
  endfunction

  task automatic expect_records(message_t message);
    message_t fields;
    record_beat_t beat;
    logic [DATA_WIDTH-1:0] first;

    fields = reported(message);
    beat.session = fields.session;
    beat.reason = fields.reason;

    if (fields.reason != REASON_NONE) begin
      first = '0;
      first[7:0] = fields.reason;
      first[13:8] = fields.session;
      first[19:16] = fields.template_index;
      first[20] = fields.matched;
      first[23:21] = fields.kind;
      first[31:24] = fields.byte_count;
      beat.last = 1'b0;
      beat.data = first;
      notice_expected.push_back(beat);
      beat.data = fields.clordid;
      notice_expected.push_back(beat);
      beat.last = 1'b1;
      beat.data = fields.timestamp;
      notice_expected.push_back(beat);
    end

    if (AUDIT_ENABLE) begin
      first = '0;
      first[7:0] = fields.reason;
      first[13:8] = fields.session;
      first[19:16] = fields.template_index;
      first[20] = fields.matched;
      first[23:21] = fields.kind;
      first[31:24] = fields.byte_count;
      first[33:32] = AUDIT_ORDER;
      beat.last = 1'b0;
      beat.data = first;
      audit_expected.push_back(beat);
      beat.data = fields.clordid;
      audit_expected.push_back(beat);
      beat.data = '0;
      beat.data[31:0] = fields.quantity;
      beat.data[47:32] = fields.instrument;
      beat.data[63:48] = fields.account;
      audit_expected.push_back(beat);
      beat.data = fields.price;
      audit_expected.push_back(beat);
      beat.last = 1'b1;
      beat.data = fields.timestamp;
      audit_expected.push_back(beat);
    end
  endtask

  // checks on the values before the rising edge
  task automatic check_held();
    beat_t beat;
    logic  expect_valid;
    while (held_expected.size() != 0 && held_expected[0].arrival + HOLD_CYCLES < cycle) begin
      fail($sformatf("held beat from cycle %0d missing", held_expected[0].arrival));
      void'(held_expected.pop_front());
    end
    expect_valid = held_expected.size() != 0 && held_expected[0].arrival + HOLD_CYCLES == cycle;
    if (held_beat.valid !== expect_valid) begin
      fail($sformatf("held valid %b, expected %b", held_beat.valid, expect_valid));
    end
    if (!expect_valid) return;
    beat = held_expected.pop_front();
    if (held_beat.sop !== beat.sop || held_beat.last !== beat.last || held_beat.data !== beat.data
        || held_beat.keep !== beat.keep || held_beat.index !== beat.index
        || held_beat.session !== beat.session) begin
      fail($sformatf("held beat from cycle %0d has wrong fields", beat.arrival));
    end
  endtask

  // A due cancel takes the egress at a message boundary, ahead of released beats, and a beat
  // that is presented stays presented until it is taken.
  task automatic check_egress();
    beat_t beat;
    cancel_t item;
    int    presented_from;
    logic  order_presentable;
    logic  cancel_due;
    logic  select_cancel;
    logic  expect_valid;
    int    waiting;

    order_presentable = 1'b0;
    if (egress_expected.size() != 0) begin
      beat = egress_expected[0];
      presented_from = beat.arrival + HOLD_CYCLES;
      if (last_departure + 1 > presented_from) presented_from = last_departure + 1;
      order_presentable = cycle >= presented_from;
    end
    cancel_due = cancels.size() != 0 && cycle >= cancels[0].due_at;
    select_cancel = model_cancel_active
        || (!model_order_active && !model_order_waiting && cancel_due);
    expect_valid = select_cancel || order_presentable;

    // coverage of the cancel rule
    if (cancels.size() != 0 && !model_cancel_active) begin
      if (!model_order_active) begin
        if (cancel_due) due_at_boundary++;
        else if (order_presentable) not_due_at_boundary++;
      end else if (cancel_due && !head_was_due) begin
        due_in_message[position[StreamEgress]]++;
      end
    end
    head_was_due = cancel_due;

    if (cancel_port.ready !== (select_cancel && m_egress_tready)) begin
      fail($sformatf(
           "cancel ready %b, expected %b", cancel_port.ready, select_cancel && m_egress_tready));
    end
    if (m_egress_tvalid !== expect_valid) begin
      fail($sformatf(
           "egress tvalid %b, expected %b (cancel %b)", m_egress_tvalid, expect_valid, select_cancel
           ));
    end else if (select_cancel) begin
      item = cancels[0];
      if (m_egress_tdata !== item.data[cancel_beat]
          || m_egress_tkeep !== (cancel_beat == item.beats - 1 ? item.last_keep : '1)
          || m_egress_tlast !== (cancel_beat == item.beats - 1)
          || m_egress_tuser !== item.session) begin
        fail($sformatf(
             "cancel beat %0d of %0d: data %h keep %h last %b user %0d",
             cancel_beat,
             item.beats,
             m_egress_tdata,
             m_egress_tkeep,
             m_egress_tlast,
             m_egress_tuser
             ));
      end
      if (m_egress_tready === 1'b1) begin
        if (cancel_beat == 0 && last_cancel_end == cycle - 1 && item.due_at < cycle) begin
          back_to_back_cancels++;
        end
        last_departure = cycle;
        cancel_beats_sent++;
        if (cancel_beat == item.beats - 1) begin
          void'(cancels.pop_front());
          cancel_beat = 0;
          cancels_sent++;
          last_cancel_end = cycle;
          model_cancel_active = 1'b0;
        end else begin
          cancel_beat++;
          model_cancel_active = 1'b1;
        end
      end
    end else if (expect_valid) begin
      if (m_egress_tdata !== beat.data || m_egress_tkeep !== beat.keep
          || m_egress_tlast !== beat.last || m_egress_tuser !== beat.session) begin
        fail($sformatf(
             "egress beat from cycle %0d: data %h keep %h last %b user %0d, expected %h %h %b %0d",
             beat.arrival,
             m_egress_tdata,
             m_egress_tkeep,
             m_egress_tlast,
             m_egress_tuser,
             beat.data,
             beat.keep,
             beat.last,
             beat.session
             ));
      end
      if (m_egress_tready === 1'b1) begin
        void'(egress_expected.pop_front());
        last_departure = cycle;
        egress_beats++;
        if (cycle == beat.arrival + HOLD_CYCLES) exact_beats[beat.phase]++;
        else delayed_beats[beat.phase]++;
        model_order_active = !beat.last;
        if (beat.last) messages[beat.id].done_cycle = cycle;
      end
    end
    model_order_waiting = !select_cancel && expect_valid && m_egress_tready !== 1'b1;

    // egress fifo content at the end of this cycle
    waiting = 0;
    foreach (egress_expected[slot]) begin
      if (egress_expected[slot].arrival + HOLD_CYCLES > cycle) break;
      waiting++;
    end
    if (waiting > fifo_peak) fifo_peak = waiting;
    egress_waiting = waiting;
    expected_egress_ok = waiting == 0;
  endtask

  // one strobe per message in message order, from the cycle after it is done, one per cycle
  task automatic check_drain();
    int done_now;
    if (drain.message_done !== expected_done_strobe) begin
      fail($sformatf(
           "message_done %b, expected %b (message %0d next)",
           drain.message_done,
           expected_done_strobe,
           done_pointer
           ));
    end
    if (expected_done_strobe) done_strobes++;
    done_now = 0;
    while (done_pointer < messages.size() && messages[done_pointer].done_cycle >= 0
           && messages[done_pointer].done_cycle <= cycle) begin
      if (!messages[done_pointer].released && messages[done_pointer].done_cycle < cycle) begin
        deferred_done++;
      end
      done_pointer++;
      done_now++;
    end
    owed_done += done_now;
    expected_done_strobe = owed_done > 0;
    if (expected_done_strobe) owed_done--;
  endtask

  // records of generated cancels, taken beyond the records promised to messages in flight
  task automatic check_cancel_record(input bit verdict_due);
    bit expect_ready;
    record_beat_t beat;
    cancel_record_t record;
    logic [DATA_WIDTH-1:0] first;

    expect_ready = !AUDIT_ENABLE || (!verdict_due && AuditDepth - audit_records - in_flight >= 2);
    if (cancel_record.ready !== expect_ready) begin
      fail($sformatf(
           "cancel record ready %b, expected %b (%0d records, %0d in flight)",
           cancel_record.ready,
           expect_ready,
           audit_records,
           in_flight
           ));
    end
    if (cancel_record.valid !== 1'b1) return;

    // every claimed record has room, so only an order verdict holds it back
    if (!verdict_due && cancel_record.ready !== 1'b1) begin
      fail($sformatf(
           "cancel record waits with no verdict due (%0d records, %0d in flight, %0d pending)",
           audit_records,
           in_flight,
           cancel_records.size()
           ));
    end
    if (!expect_ready) begin
      if (verdict_due) cancel_records_behind_verdict++;
      return;
    end
    record = cancel_records.pop_front();
    cancel_records_taken++;
    if (!AUDIT_ENABLE) return;

    beat.session = record.session;
    beat.reason = REASON_NONE;
    first = '0;
    first[13:8] = record.session;
    first[19:16] = record.template_index;
    first[20] = 1'b1;
    first[23:21] = record.kind;
    first[31:24] = record.byte_count;
    first[33:32] = AUDIT_CANCEL;
    beat.last = 1'b0;
    beat.data = first;
    audit_expected.push_back(beat);
    beat.data = record.clordid;
    audit_expected.push_back(beat);
    beat.data = '0;
    beat.data[31:0] = record.quantity;
    beat.data[47:32] = record.instrument;
    beat.data[63:48] = record.account;
    audit_expected.push_back(beat);
    beat.data = record.price;
    audit_expected.push_back(beat);
    beat.last = 1'b1;
    beat.data = record.timestamp;
    audit_expected.push_back(beat);
    audit_records++;
  endtask

  task automatic check_records(input string name, input logic valid, input logic ready,
                               input logic [DATA_WIDTH-1:0] data, input logic [KEEP_WIDTH-1:0] keep,
                               input logic last, input logic [SESSION_WIDTH-1:0] user,
                               input bit has_user, ref record_beat_t expected[$],
                               output bit record_done, output reason_e record_reason);
    record_beat_t beat;
    record_done   = 1'b0;
    record_reason = REASON_NONE;
    if (valid !== (expected.size() != 0)) begin
      fail($sformatf("%s tvalid %b with %0d beats waiting", name, valid, expected.size()));
      return;
    end
    if (!valid) return;
    beat = expected[0];
    if (data !== beat.data || keep !== '1 || last !== beat.last
        || (has_user && user !== beat.session)) begin
      fail($sformatf(
           "%s beat: data %h keep %h last %b user %0d, expected %h %b %0d (reason %0d)",
           name,
           data,
           keep,
           last,
           user,
           beat.data,
           beat.last,
           beat.session,
           beat.reason
           ));
    end
    if (ready === 1'b1) begin
      void'(expected.pop_front());
      record_done   = beat.last;
      record_reason = beat.reason;
    end
  endtask

  task automatic check_verdict(output bit verdict_due, output bit reject_due);
    message_t message;
    message_t fields;
    int id;

    id = -1;
    foreach (pipeline[slot]) begin
      if (messages[pipeline[slot]].c0 + C_VERDICT == cycle) id = pipeline[slot];
    end
    verdict_due = id >= 0;
    reject_due  = 1'b0;
    if (verdict.valid !== verdict_due) begin
      fail($sformatf("verdict valid %b, expected %b", verdict.valid, verdict_due));
    end
    if (!verdict_due) return;

    message = messages[id];
    fields = reported(message);
    reject_due = fields.reason != REASON_NONE;
    if (verdict.reason !== fields.reason || verdict.release_message !== !reject_due
        || verdict.session !== fields.session || verdict.timestamp !== fields.timestamp
        || verdict.matched !== fields.matched || verdict.template_index !== fields.template_index
        || verdict.kind !== fields.kind || verdict.byte_count !== fields.byte_count
        || verdict.clordid !== fields.clordid || verdict.account !== fields.account
        || verdict.instrument !== fields.instrument || verdict.side !== fields.side
        || verdict.quantity !== fields.quantity || verdict.price !== fields.price) begin
      fail($sformatf(
           "verdict of message at c0 %0d: reason %0d release %b, expected reason %0d",
           message.c0,
           verdict.reason,
           verdict.release_message,
           fields.reason
           ));
    end
    expect_records(message);
  endtask

  // one merged parity event per message, a cycle after its verdict
  task automatic check_order_parity();
    bit due;
    due = parity_expected.exists(cycle);
    if (order_parity.event_valid !== due) begin
      fail($sformatf("order parity event %b, expected %b", order_parity.event_valid, due));
    end else if (due) begin
      parity_events++;
      parity_by_table[int'(parity_expected[cycle].table_id)]++;
      if (order_parity.table_id !== parity_expected[cycle].table_id
          || order_parity.index !== parity_expected[cycle].index) begin
        fail($sformatf(
             "order parity table %0d index %0d, expected %0d %0d",
             order_parity.table_id,
             order_parity.index,
             parity_expected[cycle].table_id,
             parity_expected[cycle].index
             ));
      end
    end
    if (due) parity_expected.delete(cycle);
  endtask

  task automatic clear_for_reset();
    if (cycle == 0 || rst_n_previous) begin
      lost_in_reset += egress_expected.size() + notice_expected.size() + audit_expected.size()
          + pipeline.size();
      if (cycle != 0) resets++;
    end
    pipeline.delete();
    parity_expected.delete();
    held_expected.delete();
    egress_expected.delete();
    notice_expected.delete();
    audit_expected.delete();
    in_message  = 1'b0;
    transfer_id = -1;
    cancels.delete();
    cancel_records.delete();
    record_wanted = 1'b0;
    record_waited = 1'b0;
    claim_held_from = -1;
    claim_moving = 0;
    last_presented = 0;
    expected_room = AUDIT_ENABLE ? 0 : AuditDepth;
    cancel_beat = 0;
    model_cancel_active = 1'b0;
    model_order_active = 1'b0;
    model_order_waiting = 1'b0;
    head_was_due = 1'b0;
    last_cancel_end = -2;
    done_pointer = messages.size();
    owed_done = 0;
    expected_done_strobe = 1'b0;
    last_c0 = -MSG_SPACING;
    last_end = -1;
    force_start = 1'b1;
    egress_waiting = 0;
    last_departure = -1;
    expected_egress_ok = 1'b1;
    expected_notice_ok = 1'b1;
    expected_audit_ok = 1'b1;
    notice_records = 0;
    audit_records = 0;
    cancel_recent = 0;
    in_flight = 0;
    for (int stream = 0; stream < StreamCount; stream++) position[stream] = 0;
  endtask

  task automatic sample_cycle();
    bit verdict_due;
    bit reject_due;
    bit notice_done;
    bit audit_done;
    reason_e notice_reason;
    reason_e audit_reason;

    if (!rst_n) begin
      if (m_egress_tvalid !== 1'b0 || m_notice_tvalid !== 1'b0 || m_audit_tvalid !== 1'b0) begin
        fail("stream valid during reset");
      end
      clear_for_reset();
      rst_n_previous = 1'b0;
      return;
    end
    rst_n_previous = 1'b1;

    // credits, registered from the previous cycle
    if (credit.egress_ok !== expected_egress_ok) begin
      fail($sformatf("egress_ok %b, expected %b", credit.egress_ok, expected_egress_ok));
    end
    if (credit.notice_ok !== expected_notice_ok) begin
      fail($sformatf("notice_ok %b, expected %b", credit.notice_ok, expected_notice_ok));
    end
    if (credit.audit_ok !== expected_audit_ok) begin
      fail($sformatf("audit_ok %b, expected %b", credit.audit_ok, expected_audit_ok));
    end
    if (cancel_record.room !== AUDIT_ROOM_WIDTH'(expected_room)) begin
      fail($sformatf("audit room %0d, expected %0d", cancel_record.room, expected_room));
    end

    check_held();
    check_egress();
    check_records("notice", m_notice_tvalid, m_notice_tready, m_notice_tdata, m_notice_tkeep,
                  m_notice_tlast, m_notice_tuser, 1'b1, notice_expected, notice_done,
                  notice_reason);
    if (notice_done) begin
      notices_received++;
      reasons_seen[int'(notice_reason)]++;
    end
    if (AUDIT_ENABLE) begin
      check_records("audit", m_audit_tvalid, m_audit_tready, m_audit_tdata, m_audit_tkeep,
                    m_audit_tlast, '0, 1'b0, audit_expected, audit_done, audit_reason);
      if (audit_done) begin
        audits_received++;
        audit_reasons_seen[int'(audit_reason)]++;
      end
    end else begin
      audit_done = 1'b0;
      if (m_audit_tvalid !== 1'b0 || m_audit_tdata !== '0 || m_audit_tkeep !== '0
          || m_audit_tlast !== 1'b0) begin
        fail("audit stream not idle without the audit stream");
      end
    end
    check_verdict(verdict_due, reject_due);
    check_order_parity();
    check_drain();

    check_claim_wait();

    // record occupancy and messages between frame.start and verdict
    expected_notice_ok = RecordDepth - notice_records > in_flight;
    predict_audit(int'(cancel_record.pending), cancel_record.valid && cancel_record.ready);
    if (cancel_record.valid && cancel_record.ready) cancel_recent = CancelHold;
    else if (cancel_recent > 0) cancel_recent--;
    check_cancel_record(verdict_due);
    notice_records += int'(reject_due) - int'(notice_done);
    audit_records += int'(verdict_due && AUDIT_ENABLE) - int'(audit_done);
    in_flight += int'(frame.start) - int'(verdict_due);

    // stall positions
    if (m_egress_tvalid && m_egress_tready) begin
      position[StreamEgress] = m_egress_tlast ? 0 : position[StreamEgress] + 1;
    end
    if (m_notice_tvalid && m_notice_tready) begin
      position[StreamNotice] = m_notice_tlast ? 0 : position[StreamNotice] + 1;
    end
    if (m_audit_tvalid && m_audit_tready) begin
      position[StreamAudit] = m_audit_tlast ? 0 : position[StreamAudit] + 1;
    end
    for (int stream = 0; stream < StreamCount; stream++) begin
      if (stream_valid(
              stream_e'(stream)
          ) && position[stream] == 0 && stall_left[stream] == 0 && phase_index < phases.size() &&
              phases[phase_index].ready_mode[stream] == ReadyPosition) begin
        stall_target[stream] = (stall_target[stream] + 1) % stream_positions(stream_e'(stream));
        stall_left[stream]   = phases[phase_index].stall_cycles;
      end
    end

    // retire verdicts
    while (pipeline.size() != 0 && messages[pipeline[0]].c0 + C_VERDICT <= cycle) begin
      void'(pipeline.pop_front());
    end
  endtask

  // A claim held back is counted from its first held cycle, and once settled, every cycle without
  // a stalled audit beat counts against the limit.
  task automatic check_claim_wait();
    if (!record_wanted) return;
    if (claim_held_from < 0) begin
      claim_held_from = cycle;
      claims_held++;
      if (cancel_recent == 0 && !cancel_record.valid && phase_index < phases.size()) begin
        open_claims_held[phase_index]++;
      end
    end
    if (cycle - claim_held_from < ClaimSettle || (m_audit_tvalid && !m_audit_tready)) return;
    claim_moving++;
    if (claim_moving == ClaimMovingLimit + 1) begin
      fail($sformatf(
           "record claim held since cycle %0d, %0d cycles of a moving audit stream after settling",
           claim_held_from,
           claim_moving
           ));
    end
  endtask

  // Credit and room of the next cycle. A record that leaves in this cycle does not add to the
  // room.
  task automatic predict_audit(input int pending, input bit cancel_push);
    bit fifo_ok;
    bit pending_ok;
    int room;

    fifo_ok = AuditDepth - audit_records
        > in_flight + ((cancel_recent > 0 || cancel_record.valid || cancel_record.waiting)
        ? CancelReserve : 0)
        && !(cancel_record.valid && !cancel_record.ready);
    // a new message also leaves room for the pending records and one more message
    pending_ok = pending == 0 || AuditDepth - audit_records > in_flight + pending + 1;
    expected_audit_ok = !AUDIT_ENABLE || (fifo_ok && pending_ok);
    if (AUDIT_ENABLE && fifo_ok && !pending_ok) credit_held_by_pending++;

    room = AuditDepth - audit_records - in_flight - int'(frame.start) - int'(cancel_push)
        - KeptRecords;
    expected_room = !AUDIT_ENABLE ? AuditDepth : room > 0 ? room : 0;
  endtask

  function automatic bit drained();
    return pipeline.size() == 0 && held_expected.size() == 0 && egress_expected.size() == 0
        && notice_expected.size() == 0 && audit_expected.size() == 0 && !in_message
        && cancels.size() == 0 && cancel_records.size() == 0 && !record_wanted
        && done_pointer == messages.size()
        && owed_done == 0 && !expected_done_strobe;
  endfunction

  // phase sequencing and resets, decided after the checks of a cycle
  task automatic advance_plan();
    phase_t phase;
    if (phase_index >= phases.size()) return;
    phase = phases[phase_index];

    if (phase.reset_after >= 0 && !reset_done_in_phase && phase_started >= phase.reset_after
        && reset_left == 0) begin
      if (egress_waiting > 8 || notice_records > 1
          || cycle - phase_wait_start > ResetWaitLimit) begin
        reset_left = ResetCycles;
        reset_done_in_phase = 1'b1;
      end
    end

    if (phase_started < phase.messages || in_message) begin
      phase_wait_start = cycle;
      return;
    end
    if (phase.drain_after && !drained()) begin
      if (cycle - phase_wait_start > DrainLimit) begin
        fail($sformatf("phase %s did not drain", phase.name));
        finished = 1'b1;
      end
      return;
    end
    phase_index++;
    if (phase_index < phases.size()) start_phase();
  endtask

  task automatic report();
    int unsigned missing;

    $display("messages: %0d released, %0d rejected (%0d framing faults without a first beat)",
             released_messages, rejected_messages, framing_silent);
    $display("egress: %0d beats, fifo peak %0d beats, blocked ingress %0d cycles", egress_beats,
             fifo_peak, blocked_by[StreamEgress]);
    $display("notice: %0d notices, blocked ingress %0d cycles", notices_received,
             blocked_by[StreamNotice]);
    $display("audit: %0d records, blocked ingress %0d cycles", audits_received,
             blocked_by[StreamAudit]);
    $display("resets in traffic: %0d, expectations dropped %0d, first-cycle starts %0d", resets,
             lost_in_reset, first_after_reset);
    foreach (phases[index]) begin
      $display("phase %0d %s: %0d beats at 32 cycles, %0d later, %0d cycles blocked", index,
               phases[index].name, exact_beats[index], delayed_beats[index],
               blocked_in_phase[index]);
    end

    // the run must have reached every case it was built for
    foreach (phases[index]) begin
      if (phases[index].exact_latency) begin
        if (exact_beats[index] == 0 || delayed_beats[index] != 0 || blocked_in_phase[index] != 0)
        begin
          fail(
              $sformatf(
              "phase %s: released beats not all at 32 cycles or ingress blocked", phases[index].name
              ));
        end
      end
    end
    if (!drained()) fail("expected output still waiting at the end");
    if (fifo_peak < MinimumFifoPeak) fail("egress fifo never filled");
    if (blocked_by[StreamEgress] == 0 || blocked_by[StreamNotice] == 0
        || (AUDIT_ENABLE && blocked_by[StreamAudit] == 0)) begin
      fail("a stalled stream never held back the ingress");
    end
    if (resets != 3 || lost_in_reset == 0 || first_after_reset != resets + 1) begin
      fail("resets in traffic or the first message after them not exercised");
    end
    if (framing_silent == 0 || framing_partial == 0) fail("framing faults not exercised");
    $display("state units: %0d rejects decided by a state code, %0d merged parity events",
             state_decided, parity_events);
    if (state_decided == 0) fail("no reject decided by a state unit's code");
    foreach (parity_by_table[table_id]) begin
      if (table_id <= int'(TABLE_ORDER_STORE) && parity_by_table[table_id] == 0) begin
        fail($sformatf("no merged parity event of table %0d", table_id));
      end
    end
    if (parity_by_table[int'(TABLE_BOOK_INDEX)] == 0) fail("no merged parity event of table 12");
    missing = 0;
    for (int beat = 0; beat < MAX_MSG_BEATS; beat++) begin
      if (stall_hits[StreamEgress][beat] == 0) missing++;
    end
    for (int beat = 0; beat < NOTICE_BEATS; beat++) begin
      if (stall_hits[StreamNotice][beat] == 0) missing++;
    end
    if (AUDIT_ENABLE) begin
      for (int beat = 0; beat < AUDIT_BEATS; beat++) begin
        if (stall_hits[StreamAudit][beat] == 0) missing++;
      end
    end
    if (missing != 0) fail($sformatf("%0d beat positions never stalled", missing));
    for (int reason = 1; reason < NUM_REASONS; reason++) begin
      if (reasons_seen[reason] == 0) fail($sformatf("no notice with reason %0d", reason));
    end
    for (int reason = 0; reason < NUM_REASONS; reason++) begin
      if (AUDIT_ENABLE && audit_reasons_seen[reason] == 0) begin
        fail($sformatf("no audit record with reason %0d", reason));
      end
    end

    $display(
        "cancels: %0d sent (%0d beats), %0d back to back, due at %0d boundaries, not due at %0d",
        cancels_sent, cancel_beats_sent, back_to_back_cancels, due_at_boundary,
        not_due_at_boundary);
    $display("drain: %0d strobes, %0d rejects held behind a released message", done_strobes,
             deferred_done);
    $display("cancel records: %0d taken, %0d waited for a verdict", cancel_records_taken,
             cancel_records_behind_verdict);
    $display("audit room: %0d cycles a record waited for room, %0d claims into the last record,",
             records_held_by_room, claims_at_room_edge);
    $display("  credit held by pending records alone %0d cycles", credit_held_by_pending);
    $display("record claims held back: %0d", claims_held);
    foreach (phases[index]) begin
      // the slow audit phases must hold the first claim of a quiet stretch
      if (AUDIT_ENABLE && phases[index].ready_mode[StreamAudit] == ReadyRandom
          && phases[index].ready_percent <= 50 && open_claims_held[index] == 0) begin
        fail($sformatf("phase %s held no claim without the audit reserve", phases[index].name));
      end
      if (longest_claim_wait[index] == 0 && open_claims_held[index] == 0) continue;
      $display("  phase %0d: longest %0d cycles, %0d held without the audit reserve", index,
               longest_claim_wait[index], open_claims_held[index]);
    end
    if (cancels_sent == 0 || back_to_back_cancels == 0 || due_at_boundary == 0
        || not_due_at_boundary == 0) begin
      fail("cancel insertion cases not exercised");
    end
    missing = 0;
    for (int beat = 1; beat < MAX_MSG_BEATS; beat++) begin
      if (due_in_message[beat] == 0) missing++;
    end
    if (missing != 0)
      fail($sformatf("%0d message positions never saw a cancel become due", missing));
    if (done_strobes == 0 || deferred_done == 0) fail("drain strobe cases not exercised");
    if (cancel_records_taken == 0 || (AUDIT_ENABLE && (cancel_records_behind_verdict == 0
        || records_held_by_room == 0 || claims_at_room_edge == 0 || credit_held_by_pending == 0)))
    begin
      fail("cancel record cases not exercised");
    end
  endtask

  initial begin
    int unsigned seed;
    int quiet;

    seed = DefaultSeed;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    $display("egress: seed %0d, audit %0d", seed, AUDIT_ENABLE);

    build_plan();
    cycle = 0;
    failures = 0;
    finished = 1'b0;
    phase_index = 0;
    reset_left = 8;
    rst_n_previous = 1'b0;
    clear_for_reset();
    idle_inputs();
    rst_n = 1'b0;
    m_egress_tready = 1'b0;
    m_notice_tready = 1'b0;
    m_audit_tready = 1'b0;
    start_phase();

    quiet = 0;
    while (!finished) begin
      @(posedge clk);
      sample_cycle();
      advance_plan();
      cycle++;
      if (phase_index >= phases.size()) begin
        if (!drained()) fail("output waiting after the last phase");
        quiet++;
        if (quiet > QuietCycles) finished = 1'b1;
      end
      if (cycle > CycleLimit) begin
        fail("time-out");
        finished = 1'b1;
      end
      if (failures > FailPrintLimit) finished = 1'b1;
      @(negedge clk);
      drive_cycle();
    end

    report();
    if (failures == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("%0d errors", failures);
      $display("TEST FAILED");
      $fatal(1);
    end
  end

endmodule
