module tb_ptg_cancel_builder;
  import ptg_pkg::*;

  localparam int unsigned DefaultSeed = 32'd40_961;
  localparam int FailPrintLimit = 20;
  // a cancel taken in cycle t is on the builder output from t + BuildLatency
  localparam int BuildLatency = CANCEL_LAYOUT_LATENCY + 6;
  localparam int ResetCycles = 5;
  localparam int CycleLimit = 2_000_000;
  localparam int DrainLimit = 5_000;
  // a built cancel and its record are presented within this many cycles of the layout answer
  localparam int PresentLimit = 8;
  // in the throughput phases a cancel never leaves later than this after it is due
  localparam int LatenessLimit = 16;
  localparam int LongStallMin = 40;
  localparam int LongStallMax = 200;
  localparam int BufferDepth = 4;
  // stretches of one kind of audit room, in cycles
  localparam int RoomStretchMin = 20;
  localparam int RoomStretchMax = 250;
  localparam int RoomShutMax = 400;
  localparam int RoomTightMax = 3;

  typedef enum int {
    ReadyAlways,
    ReadyRandom,
    ReadyLongStall
  } ready_mode_e;

  typedef enum int {
    RoomWhole,
    RoomStretches
  } room_mode_e;

  typedef enum int {
    RoomShut,
    RoomTight,
    RoomOpen
  } room_kind_e;

  typedef enum int {
    LengthAny,
    LengthFull,
    LengthShort
  } length_mode_e;

  typedef struct {
    string        name;
    int           orders;
    int           pass_length;
    int           visit_percent;
    ready_mode_e  egress_mode;
    ready_mode_e  audit_mode;
    room_mode_e   room_mode;
    int           ready_percent;
    length_mode_e lengths;
    int           table_change_percent;
    int           reset_after;
    bit           measure;
  } phase_t;

  typedef struct {
    order_entry_t          order;
    int                    due_at;
    int                    pass_id;
    int                    index;
    logic [TIME_WIDTH-1:0] timestamp;
  } taken_t;

  typedef struct {
    int                      answer_at;
    taken_t                  taken;
    logic [LAYOUT_WIDTH-1:0] layout;
    cancel_image_t           image;
    template_t               cancel_template;
  } answer_t;

  typedef struct {
    logic [7:0]               bytes[WINDOW_BYTES];
    int                       length;
    logic [SESSION_WIDTH-1:0] session;
    int                       due_at;
    int                       pass_id;
    int                       index;
    int                       answered;
    bit                       measured;
  } expected_cancel_t;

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
    int                              answered;
  } expected_record_t;

  // dut connections
  logic clk;
  logic rst_n;
  logic [TIME_WIDTH-1:0] time_ns;

  ptg_cancel_order_if visit ();
  ptg_cancel_layout_if layout ();
  ptg_cancel_if cancel ();
  ptg_cancel_record_if record ();

  ptg_cancel_builder u_builder (
      .clk    (clk),
      .rst_n  (rst_n),
      .time_ns(time_ns),
      .visit  (visit),
      .layout (layout),
      .cancel (cancel),
      .record (record)
  );

  initial clk = 1'b0;
  always #1.28 clk = ~clk;

  // tables as the control unit answers them
  logic [LAYOUT_WIDTH-1:0] session_layout[NUM_SESSIONS];
  cancel_image_t images[NUM_LAYOUTS];
  template_t templates[NUM_TEMPLATES];

  // test state
  phase_t phases[$];
  taken_t taken[$];
  answer_t answers[$];
  expected_cancel_t expected_cancels[$];
  expected_record_t expected_records[$];

  int cycle;
  int unsigned failures;
  bit finished;
  bit rst_n_previous;
  int phase_index;
  int phase_taken;
  int phase_wait_start;
  bit reset_done_in_phase;
  int reset_left;

  bit walker_valid;
  order_entry_t walker_order;
  bit pass_start_now;
  int pass_id;
  // cycle in which the first order of the pass was taken
  int first_take_cycle;
  int pass_index;
  int pass_orders;

  int cancel_beat;
  bit egress_ready;
  bit audit_ready;
  int stall_left[2];
  room_kind_e room_kind;
  int room_left;
  int room_value;

  // take rule seen from the ports: cancels taken and not yet sent, records taken and not written
  int unsent_cancels;
  int pending_records;
  bit held_by_room;
  // a visit held back in the previous cycle, as record.waiting must show it
  bit visit_waited;

  // results
  int unsigned orders_taken;
  int unsigned cancels_out;
  int unsigned records_out;
  int unsigned passes;
  int unsigned passes_with_order;
  int unsigned visit_held;
  int unsigned audit_held;
  int unsigned egress_held;
  int unsigned resets;
  int unsigned lost_cancels;
  int unsigned lost_records;
  int unsigned lengths_seen[WINDOW_BYTES + 1];
  int unsigned width_seen[2][MAX_FIELD_BYTES];
  int unsigned sides_seen[3];
  int unsigned locate_seen;
  int unsigned overlap_seen;
  int unsigned past_length_seen;
  int unsigned past_window_seen;
  int measured_cancels;
  int max_lateness;
  int first_measured_departure;
  int last_measured_departure;
  int unsigned rate_phases;
  int unsigned room_held;
  int unsigned room_resumed;
  int unsigned room_edge_takes;
  int unsigned waiting_cycles;
  int unsigned waiting_after_room;

  task automatic fail(input string text);
    failures++;
    if (failures <= FailPrintLimit) $display("FAIL cycle %0d: %s", cycle, text);
  endtask

  function automatic logic [63:0] random_word();
    return {$urandom, $urandom};
  endfunction

  // test plan
  function automatic phase_t make_phase(string name, int orders, int pass_length, int visit_percent,
                                        ready_mode_e egress_mode, ready_mode_e audit_mode,
                                        length_mode_e lengths);
    phase_t phase;
    phase.name = name;
    phase.orders = orders;
    phase.pass_length = pass_length;
    phase.visit_percent = visit_percent;
    phase.egress_mode = egress_mode;
    phase.audit_mode = audit_mode;
    phase.room_mode = RoomWhole;
    phase.ready_percent = 70;
    phase.lengths = lengths;
    phase.table_change_percent = 2;
    phase.reset_after = -1;
    phase.measure = 1'b0;
    return phase;
  endfunction

  task automatic build_plan();
    phase_t phase;

    phase = make_phase(
        "one pass of 64-byte cancels at full rate",
        400,
        400,
        100,
        ReadyAlways,
        ReadyAlways,
        LengthFull
    );
    phase.table_change_percent = 0;
    phase.measure = 1'b1;
    phases.push_back(phase);

    phase = make_phase(
        "one pass of short cancels at full rate",
        400,
        400,
        100,
        ReadyAlways,
        ReadyAlways,
        LengthShort
    );
    phase.table_change_percent = 0;
    phase.measure = 1'b1;
    phases.push_back(phase);

    phase = make_phase("random passes", 6000, 60, 60, ReadyRandom, ReadyRandom, LengthAny);
    phase.room_mode = RoomStretches;
    phases.push_back(phase);

    phase =
        make_phase("short passes back to back", 2000, 3, 90, ReadyRandom, ReadyAlways, LengthAny);
    phase.room_mode = RoomStretches;
    phases.push_back(phase);

    phase = make_phase("long passes in audit room stretches", 3000, 400, 100, ReadyAlways,
                       ReadyAlways, LengthAny);
    phase.room_mode = RoomStretches;
    phases.push_back(phase);

    phase = make_phase("egress stalls", 2000, 200, 90, ReadyLongStall, ReadyRandom, LengthAny);
    phases.push_back(phase);

    phase = make_phase("audit stalls", 2000, 200, 90, ReadyAlways, ReadyLongStall, LengthAny);
    phase.room_mode = RoomStretches;
    phases.push_back(phase);

    phase = make_phase("reset in traffic", 1500, 100, 80, ReadyRandom, ReadyLongStall, LengthAny);
    phase.room_mode = RoomStretches;
    phase.reset_after = 700;
    phases.push_back(phase);

    phase =
        make_phase("random passes after reset", 4000, 40, 70, ReadyRandom, ReadyRandom, LengthAny);
    phases.push_back(phase);
  endtask

  // tables
  function automatic template_t random_template();
    template_t entry;
    entry = template_t'({$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom});
    entry.valid = 1'b1;
    entry.layout = LAYOUT_WIDTH'($urandom);
    entry.kind = 3'($urandom_range(7));
    for (int field = 0; field < NUM_FIELDS; field++) begin
      entry.fields[field].present = $urandom_range(99) < 70;
      entry.fields[field].offset = 6'($urandom);
      entry.fields[field].width_m1 = 3'($urandom);
      entry.fields[field].big_endian = 1'($urandom);
    end
    return entry;
  endfunction

  function automatic cancel_image_t random_image(length_mode_e lengths);
    cancel_image_t entry;
    for (int position = 0; position < WINDOW_BYTES; position++) begin
      entry.image[8*position+:8] = 8'($urandom);
    end
    entry.template_index = TEMPLATE_INDEX_WIDTH'($urandom);
    case (lengths)
      LengthFull: entry.length = 8'(WINDOW_BYTES);
      LengthShort: entry.length = 8'($urandom_range(BEAT_BYTES, 1));
      default: entry.length = 8'($urandom_range(WINDOW_BYTES, 1));
    endcase
    return entry;
  endfunction

  task automatic fill_tables(length_mode_e lengths);
    foreach (session_layout[session]) session_layout[session] = LAYOUT_WIDTH'($urandom);
    foreach (images[index]) images[index] = random_image(lengths);
    foreach (templates[index]) templates[index] = random_template();
  endtask

  task automatic change_table(length_mode_e lengths);
    case ($urandom_range(
        2
    ))
      0: session_layout[$urandom_range(NUM_SESSIONS-1)] = LAYOUT_WIDTH'($urandom);
      1: images[$urandom_range(NUM_LAYOUTS-1)] = random_image(lengths);
      default: templates[$urandom_range(NUM_TEMPLATES-1)] = random_template();
    endcase
  endtask

  // The cancel image up to LENGTH, with the present fields of the cancel template written over it
  // in descriptor order. LOCATE is not written.
  function automatic expected_cancel_t reference_cancel(answer_t answer);
    expected_cancel_t expected;
    order_entry_t order;
    logic [63:0] value;
    int width;
    int position;
    int writes[WINDOW_BYTES];

    order = answer.taken.order;
    for (int index = 0; index < WINDOW_BYTES; index++) begin
      expected.bytes[index] = answer.image.image[8*index+:8];
      writes[index] = 0;
    end
    expected.length = int'(answer.image.length);

    for (int field = 0; field < NUM_FIELDS; field++) begin
      if (!answer.cancel_template.fields[field].present) continue;
      case (field_e'(field))
        FIELD_ACCOUNT: value = 64'(order.account);
        FIELD_INSTRUMENT: value = 64'(order.instrument);
        FIELD_CLORDID: value = order.clordid;
        FIELD_SIDE: begin
          case (order.side)
            SIDE_BUY:  value = 64'(answer.cancel_template.side_buy);
            SIDE_SELL: value = 64'(answer.cancel_template.side_sell);
            default:   value = 64'(answer.cancel_template.side_short);
          endcase
          sides_seen[int'(order.side)]++;
        end
        FIELD_QUANTITY: value = 64'(order.open_quantity);
        FIELD_PRICE: value = order.price;
        FIELD_LENGTH: value = 64'(answer.image.length);
        default: begin
          locate_seen++;
          continue;
        end
      endcase
      width = int'(answer.cancel_template.fields[field].width_m1) + 1;
      for (int j = 0; j < width; j++) begin
        position = int'(answer.cancel_template.fields[field].offset) + j;
        if (position >= WINDOW_BYTES) begin
          past_window_seen++;
          continue;
        end
        if (position >= expected.length) past_length_seen++;
        if (answer.cancel_template.fields[field].big_endian) begin
          expected.bytes[position] = value[8*(width-1-j)+:8];
        end else begin
          expected.bytes[position] = value[8*j+:8];
        end
        writes[position]++;
      end
      if (int'(answer.cancel_template.fields[field].offset) < expected.length) begin
        width_seen[answer.cancel_template.fields[field].big_endian][width-1]++;
      end
    end
    foreach (writes[index]) if (writes[index] > 1 && index < expected.length) overlap_seen++;

    expected.session = order.session;
    expected.due_at = answer.taken.due_at;
    expected.pass_id = answer.taken.pass_id;
    expected.index = answer.taken.index;
    expected.answered = answer.answer_at;
    expected.measured = phases[phase_index].measure;
    return expected;
  endfunction

  // walker
  function automatic order_entry_t random_order();
    order_entry_t order;
    order = order_entry_t'({
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom
    });
    order.live = 1'b1;
    order.ended = 1'b0;
    order.session = SESSION_WIDTH'($urandom);
    order.side = side_e'($urandom_range(2));
    return order;
  endfunction

  function automatic bit ready_decision(int stream, ready_mode_e mode);
    case (mode)
      ReadyRandom: return $urandom_range(99) < phases[phase_index].ready_percent;
      ReadyLongStall: begin
        if (stall_left[stream] > 0) begin
          stall_left[stream]--;
          return 1'b0;
        end
        if ($urandom_range(999) < 8)
          stall_left[stream] = $urandom_range(LongStallMax, LongStallMin);
        return 1'b1;
      end
      default: return 1'b1;
    endcase
  endfunction

  // Room stays in one kind for a stretch: none, one to three records, or four up to the whole
  // audit FIFO. Within a stretch the value is drawn again now and then.
  function automatic int room_decision(room_mode_e mode);
    int pick;
    if (mode == RoomWhole) return AUDIT_RECORD_DEPTH;
    if (room_left == 0) begin
      pick = $urandom_range(99);
      if (pick < 30) begin
        room_kind = RoomShut;
        room_left = $urandom_range(RoomShutMax, RoomStretchMin);
      end else begin
        room_kind = pick < 65 ? RoomTight : RoomOpen;
        room_left = $urandom_range(RoomStretchMax, RoomStretchMin);
      end
      room_value = -1;
    end
    room_left--;
    if (room_value < 0 || $urandom_range(99) < 20) begin
      case (room_kind)
        RoomShut:  room_value = 0;
        RoomTight: room_value = $urandom_range(RoomTightMax, 1);
        default:   room_value = $urandom_range(AUDIT_RECORD_DEPTH, RoomTightMax + 1);
      endcase
    end
    return room_value;
  endfunction

  // inputs for the current cycle, driven away from the rising edge
  task automatic drive_cycle();
    answer_t answer;
    phase_t phase;
    bit active;

    rst_n = reset_left == 0;
    if (reset_left > 0) reset_left--;
    time_ns = time_ns + 64'($urandom_range(5, 1));

    active  = phase_index < phases.size() && !finished;
    if (active) phase = phases[phase_index];

    // walker
    pass_start_now = 1'b0;
    if (rst_n && active && phase_taken < phase.orders) begin
      if (pass_orders >= phase.pass_length && !walker_valid) begin
        pass_start_now = 1'b1;
        pass_orders = 0;
      end
      if (!walker_valid && $urandom_range(
              99
          ) < phase.visit_percent && (!pass_start_now || $urandom_range(
              1
          ) == 0)) begin
        walker_valid = 1'b1;
        walker_order = random_order();
        pass_orders++;
      end
    end
    visit.pass_start = pass_start_now;
    visit.valid = walker_valid;
    visit.order = walker_valid ? walker_order : random_order();

    // tables change between cancels
    if (active && $urandom_range(99) < phase.table_change_percent) change_table(phase.lengths);

    // layout answer, noise in every other cycle
    layout.response = 1'b0;
    layout.layout = LAYOUT_WIDTH'($urandom);
    layout.image = random_image(LengthAny);
    layout.cancel_template = random_template();
    if (answers.size() != 0 && answers[0].answer_at == cycle) begin
      answer = answers.pop_front();
      layout.response = 1'b1;
      layout.layout = answer.layout;
      layout.image = answer.image;
      layout.cancel_template = answer.cancel_template;
      expect_cancel(answer);
    end

    // egress and audit
    egress_ready = 1'b0;
    audit_ready  = 1'b0;
    if (rst_n) begin
      egress_ready = ready_decision(0, active ? phase.egress_mode : ReadyAlways);
      audit_ready  = ready_decision(1, active ? phase.audit_mode : ReadyAlways);
    end
    // the egress starts a cancel only when it is due
    cancel.ready = egress_ready && (cancel_beat != 0 || cancel.due === 1'b1);
    record.ready = audit_ready;
    record.room  = AUDIT_ROOM_WIDTH'(room_decision(active ? phase.room_mode : RoomWhole));
  endtask

  task automatic expect_cancel(answer_t answer);
    expected_record_t expected;
    expected_cancels.push_back(reference_cancel(answer));
    expected.session = answer.taken.order.session;
    expected.template_index = answer.image.template_index;
    expected.kind = answer.cancel_template.kind;
    expected.byte_count = answer.image.length;
    expected.clordid = answer.taken.order.clordid;
    expected.account = answer.taken.order.account;
    expected.instrument = answer.taken.order.instrument;
    expected.quantity = answer.taken.order.open_quantity;
    expected.price = answer.taken.order.price;
    expected.timestamp = answer.taken.timestamp;
    expected.answered = answer.answer_at;
    expected_records.push_back(expected);
  endtask

  // checks on the values before the rising edge
  task automatic check_visit();
    taken_t  item;
    answer_t answer;
    int      room;
    bit      room_only;
    logic    expect_ready;

    if (visit.pass_start) begin
      pass_id++;
      pass_index = 0;
      passes++;
      if (visit.valid) passes_with_order++;
    end
    if (visit.valid && !visit.ready) visit_held++;

    // take rule: buffer room, record room and audit room for the records still pending
    room = int'(record.room);
    if (record.pending !== CANCEL_PENDING_WIDTH'(pending_records)) begin
      fail($sformatf("pending %0d, expected %0d", record.pending, pending_records));
    end
    expect_ready = unsent_cancels < BufferDepth && pending_records < CANCEL_RECORD_DEPTH
        && pending_records < room;
    if (visit.ready !== expect_ready) begin
      fail($sformatf(
           "visit ready %b, expected %b (%0d cancels unsent, %0d records pending, room %0d)",
           visit.ready,
           expect_ready,
           unsent_cancels,
           pending_records,
           room
           ));
    end
    if (record.waiting !== visit_waited) begin
      fail($sformatf("record waiting %b, expected %b", record.waiting, visit_waited));
    end
    if (visit_waited) waiting_cycles++;
    if (visit_waited && held_by_room) waiting_after_room++;
    visit_waited = visit.valid && !expect_ready;

    if (visit.valid && visit.ready && pending_records >= room) begin
      fail($sformatf("visit taken with %0d records pending and room %0d", pending_records, room));
    end
    room_only = visit.valid && unsent_cancels < BufferDepth
        && pending_records < CANCEL_RECORD_DEPTH && pending_records >= room;
    if (room_only) room_held++;
    if (visit.valid && visit.ready) begin
      if (held_by_room) room_resumed++;
      if (pending_records == room - 1 && room <= RoomTightMax) room_edge_takes++;
      unsent_cancels++;
      pending_records++;

      item.order   = visit.order;
      item.pass_id = pass_id;
      item.index   = pass_index;
      if (pass_index == 0) first_take_cycle = cycle;
      item.due_at = first_take_cycle + BuildLatency + CANCEL_INTERVAL * pass_index;
      item.timestamp = time_ns;
      taken.push_back(item);
      pass_index++;
      orders_taken++;
      phase_taken++;
      walker_valid = 1'b0;
    end
    held_by_room = room_only;

    if (layout.request) begin
      if (taken.size() == 0) begin
        fail("layout request without a taken order");
        return;
      end
      item = taken.pop_front();
      if (layout.session !== item.order.session) begin
        fail($sformatf(
             "layout request for session %0d, expected %0d", layout.session, item.order.session));
      end
      answer.answer_at = cycle + CANCEL_LAYOUT_LATENCY;
      answer.taken = item;
      answer.layout = session_layout[item.order.session];
      answer.image = images[answer.layout];
      answer.cancel_template = templates[answer.image.template_index];
      answers.push_back(answer);
    end
  endtask

  task automatic check_cancel();
    expected_cancel_t expected;
    int beats;
    int remaining;
    int lateness;
    int waiting;
    int position;
    bit settled;
    logic [KEEP_WIDTH-1:0] keep;

    // waiting beats, exact once every answered cancel has had time to be built
    waiting = -cancel_beat;
    settled = taken.size() == 0 && answers.size() == 0;
    foreach (expected_cancels[slot]) begin
      waiting += (expected_cancels[slot].length + BEAT_BYTES - 1) / BEAT_BYTES;
      if (expected_cancels[slot].answered + PresentLimit > cycle) settled = 1'b0;
    end
    if (expected_cancels.size() == 0) waiting = 0;
    if (int'(cancel.waiting_beats) > waiting || (settled && int'(cancel.waiting_beats) != waiting))
    begin
      fail($sformatf(
           "waiting_beats %0d, expected %0s%0d",
           cancel.waiting_beats,
           settled ? "" : "at most ",
           waiting
           ));
    end

    if (expected_cancels.size() != 0 && !cancel.valid
        && expected_cancels[0].answered + PresentLimit <= cycle) begin
      fail("cancel not presented after its layout answer");
    end
    if (cancel.valid !== 1'b1) begin
      if (cancel.valid !== 1'b0) fail("cancel valid unknown");
      return;
    end
    if (expected_cancels.size() == 0) begin
      fail("cancel presented with none expected");
      return;
    end

    expected = expected_cancels[0];
    beats = (expected.length + BEAT_BYTES - 1) / BEAT_BYTES;
    remaining = expected.length - BEAT_BYTES * cancel_beat;
    keep = remaining >= BEAT_BYTES ? '1 : KEEP_WIDTH'((16'd1 << remaining) - 16'd1);
    if (cancel.last !== (cancel_beat == beats - 1) || cancel.keep !== keep
        || cancel.session !== expected.session) begin
      fail($sformatf(
           "cancel %0d of pass %0d beat %0d: last %b keep %h session %0d, expected %b %h %0d",
           expected.index,
           expected.pass_id,
           cancel_beat,
           cancel.last,
           cancel.keep,
           cancel.session,
           cancel_beat == beats - 1,
           keep,
           expected.session
           ));
    end
    for (int lane = 0; lane < BEAT_BYTES; lane++) begin
      position = BEAT_BYTES * cancel_beat + lane;
      if (keep[lane] && cancel.data[8*lane+:8] !== expected.bytes[position]) begin
        fail($sformatf(
             "cancel %0d of pass %0d byte %0d: %h, expected %h",
             expected.index,
             expected.pass_id,
             position,
             cancel.data[8*lane+:8],
             expected.bytes[position]
             ));
      end
    end
    if (cancel.due !== (cancel_beat != 0 || cycle >= expected.due_at)) begin
      fail($sformatf(
           "cancel %0d of pass %0d: due %b, due from cycle %0d",
           expected.index,
           expected.pass_id,
           cancel.due,
           expected.due_at
           ));
    end

    if (!cancel.ready) begin
      if (cancel.due) egress_held++;
      return;
    end
    if (cancel_beat == 0) begin
      lengths_seen[expected.length]++;
      if (expected.measured) begin
        lateness = cycle - expected.due_at;
        if (lateness > max_lateness) max_lateness = lateness;
        if (measured_cancels == 0) first_measured_departure = cycle;
        last_measured_departure = cycle;
        measured_cancels++;
        if (lateness > LatenessLimit) begin
          fail($sformatf(
               "cancel %0d of pass %0d left %0d cycles after it was due",
               expected.index,
               expected.pass_id,
               lateness
               ));
        end
      end
    end
    if (cancel_beat == beats - 1) begin
      void'(expected_cancels.pop_front());
      cancel_beat = 0;
      cancels_out++;
      unsent_cancels--;
    end else begin
      cancel_beat++;
    end
  endtask

  task automatic check_record();
    expected_record_t expected;
    if (expected_records.size() != 0 && !record.valid
        && expected_records[0].answered + PresentLimit <= cycle) begin
      fail("record not presented after its layout answer");
    end
    if (record.valid !== 1'b1) return;
    if (expected_records.size() == 0) begin
      fail("record presented with none expected");
      return;
    end
    expected = expected_records[0];
    if (record.session !== expected.session || record.template_index !== expected.template_index
        || record.kind !== expected.kind || record.byte_count !== expected.byte_count
        || record.clordid !== expected.clordid || record.account !== expected.account
        || record.instrument !== expected.instrument || record.quantity !== expected.quantity
        || record.price !== expected.price || record.timestamp !== expected.timestamp) begin
      fail($sformatf(
           "record of order %h: session %0d index %0d kind %0d bytes %0d time %h",
           expected.clordid,
           record.session,
           record.template_index,
           record.kind,
           record.byte_count,
           record.timestamp
           ));
    end
    if (!record.ready) begin
      audit_held++;
      return;
    end
    void'(expected_records.pop_front());
    records_out++;
    pending_records--;
  endtask

  task automatic clear_for_reset();
    if (cycle != 0 && rst_n_previous) begin
      resets++;
      lost_cancels += taken.size() + answers.size() + expected_cancels.size();
      lost_records += taken.size() + answers.size() + expected_records.size();
    end
    taken.delete();
    answers.delete();
    expected_cancels.delete();
    expected_records.delete();
    walker_valid = 1'b0;
    cancel_beat = 0;
    pass_orders = 1 << 30;
    unsent_cancels = 0;
    pending_records = 0;
    held_by_room = 1'b0;
    visit_waited = 1'b0;
  endtask

  task automatic sample_cycle();
    if (!rst_n) begin
      if (visit.ready !== 1'b0 || cancel.valid !== 1'b0 || record.valid !== 1'b0) begin
        fail("ready or valid high in reset");
      end
      clear_for_reset();
      rst_n_previous = 1'b0;
      return;
    end
    rst_n_previous = 1'b1;
    check_visit();
    check_cancel();
    check_record();
  endtask

  function automatic bit drained();
    return !walker_valid && taken.size() == 0 && answers.size() == 0
        && expected_cancels.size() == 0 && expected_records.size() == 0;
  endfunction

  task automatic advance_plan();
    phase_t phase;
    if (phase_index >= phases.size()) return;
    phase = phases[phase_index];

    if (phase.reset_after >= 0 && !reset_done_in_phase && phase_taken >= phase.reset_after
        && expected_cancels.size() >= 2 && reset_left == 0) begin
      reset_left = ResetCycles;
      reset_done_in_phase = 1'b1;
    end
    if (phase_taken < phase.orders || walker_valid) begin
      phase_wait_start = cycle;
      return;
    end
    if (!drained()) begin
      if (cycle - phase_wait_start > DrainLimit) begin
        fail($sformatf("phase %s did not drain", phase.name));
        finished = 1'b1;
      end
      return;
    end
    if (phase.measure) report_rate(phase);
    phase_index++;
    if (phase_index < phases.size()) start_phase();
  endtask

  task automatic start_phase();
    phase_taken = 0;
    phase_wait_start = cycle;
    reset_done_in_phase = 1'b0;
    stall_left[0] = 0;
    stall_left[1] = 0;
    room_left = 0;
    // every phase starts with a new pass
    pass_orders = 1 << 30;
    measured_cancels = 0;
    max_lateness = 0;
    fill_tables(phases[phase_index].lengths);
    $display("phase %0d: %s", phase_index, phases[phase_index].name);
  endtask

  // one cancel every 8 cycles, late by no more than a constant
  task automatic report_rate(phase_t phase);
    real interval;
    if (measured_cancels < phase.orders) begin
      fail($sformatf("phase %s: %0d cancels measured", phase.name, measured_cancels));
      return;
    end
    interval = real'(last_measured_departure - first_measured_departure)
        / real'(measured_cancels - 1);
    $display("%s: %0d cancels, mean interval %0.3f cycles, latest %0d cycles after due",
             phase.name, measured_cancels, interval, max_lateness);
    if (interval > real'(CANCEL_INTERVAL) + 0.05) fail("cancel rate below one per 8 cycles");
    rate_phases++;
  endtask

  task automatic report();
    int missing;

    $display(
        "orders taken %0d, cancels %0d, records %0d, passes %0d (%0d with an order at the start)",
        orders_taken, cancels_out, records_out, passes, passes_with_order);
    $display("walker held %0d cycles, due cancel held by the egress %0d, record held %0d",
             visit_held, egress_held, audit_held);
    $display("fields: %0d overlapping bytes, %0d bytes past LENGTH, %0d past byte 63, LOCATE %0d",
             overlap_seen, past_length_seen, past_window_seen, locate_seen);
    $display("audit room: walker held %0d cycles by the room alone, %0d takes as it reopened,",
             room_held, room_resumed);
    $display("  %0d takes into the last record of a room of 1 to %0d", room_edge_takes,
             RoomTightMax);
    $display("record waiting %0d cycles, %0d of them after a hold by the room alone",
             waiting_cycles, waiting_after_room);

    if (!drained()) fail("expected output still waiting at the end");
    $display("reset dropped %0d cancels and %0d records", lost_cancels, lost_records);
    if (cancels_out + lost_cancels != orders_taken || records_out + lost_records != orders_taken)
    begin
      fail("a taken order has no cancel or no record");
    end
    if (resets != 1) fail("reset in traffic not exercised");
    if (rate_phases != 2) fail("full-rate passes not measured");
    missing = 0;
    for (int length = 1; length <= WINDOW_BYTES; length++) begin
      if (lengths_seen[length] == 0) missing++;
    end
    if (missing != 0) fail($sformatf("%0d image lengths never built", missing));
    missing = 0;
    foreach (width_seen[byte_order, width]) if (width_seen[byte_order][width] == 0) missing++;
    if (missing != 0) fail($sformatf("%0d field widths and byte orders never written", missing));
    foreach (sides_seen[side])
      if (sides_seen[side] == 0) fail($sformatf("side %0d never coded", side));
    if (locate_seen == 0 || overlap_seen == 0 || past_length_seen == 0) begin
      fail("field placement cases not exercised");
    end
    if (past_window_seen == 0) fail("no field ran past byte 63");
    if (passes_with_order == 0 || visit_held == 0 || egress_held == 0 || audit_held == 0) begin
      fail("handshake cases not exercised");
    end
    if (room_held == 0 || room_resumed == 0 || room_edge_takes == 0 || waiting_after_room == 0)
    begin
      fail("audit room cases not exercised");
    end
  endtask

  initial begin
    int unsigned seed;

    seed = DefaultSeed;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    $display("cancel builder: seed %0d", seed);

    build_plan();
    cycle = 0;
    failures = 0;
    finished = 1'b0;
    phase_index = 0;
    reset_left = 4;
    rst_n_previous = 1'b0;
    pass_id = 0;
    first_take_cycle = 0;
    pass_index = 0;
    max_lateness = 0;
    measured_cancels = 0;
    time_ns = random_word() >> 2;
    clear_for_reset();
    start_phase();
    drive_cycle();

    while (!finished) begin
      @(posedge clk);
      sample_cycle();
      advance_plan();
      cycle++;
      if (phase_index >= phases.size()) finished = 1'b1;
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
