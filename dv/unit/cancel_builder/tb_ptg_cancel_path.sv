module tb_ptg_cancel_path;
  import ptg_pkg::*;

  localparam int unsigned DefaultSeed = 32'd52_711;
  localparam int FailPrintLimit = 20;
  // a cancel taken in cycle t is on the builder output from t + BuildLatency
  localparam int BuildLatency = CANCEL_LAYOUT_LATENCY + 6;
  localparam int CycleLimit = 400_000;
  localparam int DrainLimit = 4_000;
  // With the egress and the audit always ready, no cancel of a lone pass leaves later than this
  // after it is due. A pass that starts while the builder still holds cancels of the previous
  // one starts behind by up to the four buffered cancels, which 64-byte cancels never make up.
  localparam int LatenessLimit = 16;
  localparam int FollowingPassLimit = LatenessLimit + 4 * CANCEL_INTERVAL;
  // Without order messages, the audit FIFO takes the records of this many cancels, because two
  // records are kept for a message not yet seen and the next message.
  localparam int RoomLimit = AUDIT_RECORD_DEPTH - 2;
  localparam int BufferDepth = 4;
  localparam int CancelHold = 64;
  // A held visit keeps the audit reserve, so no message is let in while it has no room. The cancels
  // taken before it are due within 8 x BufferDepth cycles and leave an always ready egress back to
  // back, and their records are written sooner. The room then lacks at most three records. They
  // leave within fifteen cycles of a moving audit stream, and the visit is taken a cycle after the
  // last.
  localparam int HoldSettle = BufferDepth * (CANCEL_INTERVAL + CANCEL_MAX_BEATS);
  localparam int HoldMovingLimit = 3 * AUDIT_BEATS + 1;

  typedef struct {
    string name;
    int    passes;
    int    pass_length;
    int    visit_percent;
    int    egress_percent;
    int    audit_percent;
    bit    full_length;
    bit    measure;
    int    lateness_limit;
    // audit stream stalls, started with this chance per 1000 cycles
    int    stall_per_mille;
    int    stall_min;
    int    stall_max;
    // short messages back to back while the walker is busy
    bit    orders;
  } phase_t;

  typedef struct {
    int                             pass_id;
    int                             index;
    int                             due_at;
    logic [SESSION_WIDTH-1:0]       session;
    logic [CLORDID_WIDTH-1:0]       clordid;
    int                             length;
    logic [ACCOUNT_ID_WIDTH-1:0]    account;
    logic [INSTRUMENT_ID_WIDTH-1:0] instrument;
    logic [QUANTITY_WIDTH-1:0]      quantity;
    logic [PRICE_WIDTH-1:0]         price;
    logic [TIME_WIDTH-1:0]          timestamp;
    bit                             order_record;
    reason_e                        reason;
    logic [2:0]                     kind;
  } expected_t;

  // a message of the stand-in ingress, from its first beat to its verdict
  typedef struct {
    int        c0;
    expected_t fields;
  } message_t;

  typedef struct {
    int                       at;
    logic [SESSION_WIDTH-1:0] session;
  } request_t;

  logic clk;
  logic rst_n;
  logic [TIME_WIDTH-1:0] time_ns;

  ptg_cancel_order_if visit ();
  ptg_cancel_layout_if layout ();
  ptg_cancel_if cancel ();
  ptg_cancel_record_if cancel_record ();
  ptg_beat_if held ();
  ptg_verdict_if verdict ();
  ptg_credit_if credit ();
  ptg_drain_if drain ();
  ptg_frame_if frame ();

  logic                     m_egress_tvalid;
  logic                     m_egress_tready;
  logic [   DATA_WIDTH-1:0] m_egress_tdata;
  logic [   KEEP_WIDTH-1:0] m_egress_tkeep;
  logic                     m_egress_tlast;
  logic [SESSION_WIDTH-1:0] m_egress_tuser;
  logic                     m_audit_tvalid;
  logic                     m_audit_tready;
  logic [   DATA_WIDTH-1:0] m_audit_tdata;
  logic [   KEEP_WIDTH-1:0] m_audit_tkeep;
  logic                     m_audit_tlast;

  ptg_cancel_builder u_builder (
      .clk    (clk),
      .rst_n  (rst_n),
      .time_ns(time_ns),
      .visit  (visit),
      .layout (layout),
      .cancel (cancel),
      .record (cancel_record)
  );

  ptg_egress u_egress (
      .clk     (clk),
      .rst_n   (rst_n),
      .held    (held),
      .verdict (verdict),
      .credit  (credit),
      .cancel  (cancel),
      .drain   (drain),
      .m_tvalid(m_egress_tvalid),
      .m_tready(m_egress_tready),
      .m_tdata (m_egress_tdata),
      .m_tkeep (m_egress_tkeep),
      .m_tlast (m_egress_tlast),
      .m_tuser (m_egress_tuser)
  );

  ptg_audit u_audit (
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

  // Order-side messages have no held beats and are all rejected, so only their audit records and
  // drain strobes show.
  assign held.valid = 1'b0;
  assign held.sop = 1'b0;
  assign held.last = 1'b0;
  assign held.data = '0;
  assign held.keep = '0;
  assign held.index = '0;
  assign held.session = '0;
  assign frame.start_bank = 1'b0;
  assign frame.done = 1'b0;
  assign frame.byte_count = '0;
  assign frame.fault = 1'b0;
  assign verdict.release_message = 1'b0;
  assign verdict.matched = 1'b1;
  assign verdict.template_index = '0;
  assign verdict.side = SIDE_BUY;
  assign credit.notice_ok = 1'b1;

  // one cancel image per layout, sessions on layout session mod 4, template 0 writes CLORDID
  cancel_image_t images[NUM_LAYOUTS];
  template_t cancel_template;

  phase_t phases[$];
  expected_t taken[$];
  expected_t egress_expected[$];
  expected_t record_expected[$];
  expected_t audit_expected[$];
  message_t messages[$];
  request_t requests[$];

  int cycle;
  int unsigned failures;
  int phase_index;
  int passes_started;
  int pass_orders;
  int pass_id;
  // cycle in which the first order of the pass was taken
  int first_take_cycle;
  int pass_index;
  bit walker_valid;
  order_entry_t walker_order;
  int egress_beat;
  int audit_beat;
  int measured;
  int max_lateness;
  int first_departure;
  int first_lateness;
  int last_departure;
  int wait_start;
  int unsigned cancels_out;
  int unsigned records_out;
  int unsigned back_to_back;
  int last_cancel_end;

  // audit room
  int audit_stall_left;
  bit audit_stalled;
  int unsigned cancels_taken;
  int unsigned cancels_started;
  int unsigned records_written;
  int unsigned stalls;
  int unsigned room_held;
  int unsigned room_filled;
  int unsigned stall_filled;
  int most_held;

  // stand-in ingress and held visits
  int last_c0;
  int unsigned messages_started;
  int unsigned verdicts;
  int unsigned done_strobes;
  int unsigned order_records_out;
  int last_record_write;
  int hold_from;
  int hold_moving;
  int longest_hold[$];
  int unsigned open_holds[$];

  task automatic fail(input string text);
    failures++;
    if (failures <= FailPrintLimit) $display("FAIL cycle %0d: %s", cycle, text);
  endtask

  task automatic build_plan();
    phases.push_back('{"one pass of 64-byte cancels", 1, 600, 100, 100, 100, 1'b1, 1'b1,
                     LatenessLimit, 0, 0, 0, 1'b0});
    phases.push_back('{"one pass of short cancels", 1, 600, 100, 100, 100, 1'b0, 1'b1,
                     LatenessLimit, 0, 0, 0, 1'b0});
    phases.push_back('{"64-byte passes back to back", 4, 150, 100, 100, 100, 1'b1, 1'b1,
                     FollowingPassLimit, 0, 0, 0, 1'b0});
    phases.push_back('{"random walker and egress", 40, 50, 60, 70, 100, 1'b0, 1'b0, 0, 0, 0, 0,
                     1'b0});
    phases.push_back('{"audit slower than the cancels", 10, 100, 100, 100, 15, 1'b0, 1'b0, 0, 0, 0,
                     0, 1'b0});
    phases.push_back('{"audit stalls in 64-byte passes", 3, 300, 100, 100, 100, 1'b1, 1'b0, 0, 6,
                     200, 700, 1'b0});
    phases.push_back('{"audit stalls in short passes", 6, 150, 80, 70, 80, 1'b0, 1'b0, 0, 8, 150,
                     500, 1'b0});
    // one cancel per pass, most of them after a stretch without cancel records
    phases.push_back('{"lone cancels among messages, audit at half rate", 60, 1, 1, 100, 50, 1'b0,
                     1'b0, 0, 0, 0, 0, 1'b1});
    phases.push_back('{"lone cancels among messages, audit at 30 percent", 60, 1, 1, 100, 30, 1'b0,
                     1'b0, 0, 0, 0, 0, 1'b1});
    phases.push_back('{"short passes among messages in audit stalls", 20, 4, 20, 100, 60, 1'b0,
                     1'b0, 0, 4, 100, 300, 1'b1});
    foreach (phases[index]) begin
      longest_hold.push_back(0);
      open_holds.push_back(0);
    end
  endtask

  task automatic set_tables();
    cancel_template = '0;
    cancel_template.valid = 1'b1;
    cancel_template.kind = 3'(ORDER_CANCEL);
    cancel_template.fields[FIELD_CLORDID] = '{
        big_endian: 1'b0,
        width_m1: 3'd7,
        offset: 6'd0,
        present: 1'b1
    };
    for (int index = 0; index < NUM_LAYOUTS; index++) begin
      images[index].image = {16{$urandom}};
      images[index].template_index = '0;
      images[index].length = phases[phase_index].full_length ? 8'(WINDOW_BYTES) :
          8'($urandom_range(16, 8));
    end
  endtask

  task automatic drive_cycle();
    phase_t phase;
    request_t request;
    bit active;

    time_ns = time_ns + 64'd3;
    active  = phase_index < phases.size();
    if (active) phase = phases[phase_index];

    // messages: frame.start in c0 + 1, verdict in c0 + C_VERDICT
    frame.start = 1'b0;
    frame.start_session = SESSION_WIDTH'($urandom);
    frame.start_time = {$urandom, $urandom};
    idle_verdict();
    foreach (messages[slot]) begin
      if (messages[slot].c0 + 1 == cycle) begin
        frame.start = 1'b1;
        frame.start_session = messages[slot].fields.session;
        frame.start_time = messages[slot].fields.timestamp;
      end
      if (messages[slot].c0 + C_VERDICT == cycle) drive_verdict(messages[slot].fields);
    end
    if (rst_n && active && phase.orders && (passes_started < phase.passes
        || pass_orders < phase.pass_length || walker_valid) && cycle >= last_c0 + MSG_SPACING
        && credit.audit_ok && credit.egress_ok) begin
      start_message();
    end

    visit.pass_start = 1'b0;
    if (rst_n && active && !walker_valid) begin
      if (pass_orders >= phase.pass_length && passes_started < phase.passes) begin
        visit.pass_start = 1'b1;
        pass_orders = 0;
        passes_started++;
      end
      if (pass_orders < phase.pass_length && $urandom_range(99) < phase.visit_percent) begin
        walker_valid = 1'b1;
        walker_order = order_entry_t'({14{$urandom}});
        walker_order.side = SIDE_BUY;
        pass_orders++;
      end
    end
    visit.valid = walker_valid;
    visit.order = walker_order;

    layout.response = 1'b0;
    layout.layout = '0;
    layout.image = images[0];
    layout.cancel_template = cancel_template;
    if (requests.size() != 0 && requests[0].at == cycle) begin
      request = requests.pop_front();
      layout.response = 1'b1;
      layout.layout = LAYOUT_WIDTH'(request.session);
      layout.image = images[LAYOUT_WIDTH'(request.session)];
    end

    m_egress_tready = rst_n && active && $urandom_range(99) < phase.egress_percent;
    m_audit_tready  = rst_n && active && $urandom_range(99) < phase.audit_percent;
    if (!active) begin
      m_egress_tready = rst_n;
      m_audit_tready  = rst_n;
    end

    // audit stream stalls
    if (audit_stall_left == 0 && active && $urandom_range(999) < phase.stall_per_mille) begin
      audit_stall_left = $urandom_range(phase.stall_max, phase.stall_min);
      stalls++;
    end
    audit_stalled = audit_stall_left > 0;
    if (audit_stalled) begin
      audit_stall_left--;
      m_audit_tready = 1'b0;
    end
  endtask

  task automatic idle_verdict();
    verdict.valid = 1'b0;
    verdict.reason = REASON_NONE;
    verdict.session = '0;
    verdict.timestamp = '0;
    verdict.kind = '0;
    verdict.byte_count = '0;
    verdict.clordid = '0;
    verdict.account = '0;
    verdict.instrument = '0;
    verdict.quantity = '0;
    verdict.price = '0;
  endtask

  task automatic drive_verdict(input expected_t fields);
    verdict.valid = 1'b1;
    verdict.reason = fields.reason;
    verdict.session = fields.session;
    verdict.timestamp = fields.timestamp;
    verdict.kind = fields.kind;
    verdict.byte_count = BYTE_COUNT_WIDTH'(fields.length);
    verdict.clordid = fields.clordid;
    verdict.account = fields.account;
    verdict.instrument = fields.instrument;
    verdict.quantity = fields.quantity;
    verdict.price = fields.price;
  endtask

  task automatic start_message();
    message_t message;
    message.c0 = cycle;
    message.fields.order_record = 1'b1;
    message.fields.reason = reason_e'($urandom_range(int'(REASON_RATIO), int'(REASON_FRAMING)));
    message.fields.kind = 3'($urandom_range(2));
    message.fields.session = SESSION_WIDTH'($urandom);
    message.fields.clordid = {$urandom, $urandom};
    message.fields.length = $urandom_range(24, 1);
    message.fields.account = ACCOUNT_ID_WIDTH'($urandom);
    message.fields.instrument = INSTRUMENT_ID_WIDTH'($urandom);
    message.fields.quantity = $urandom;
    message.fields.price = {$urandom, $urandom};
    message.fields.timestamp = {$urandom, $urandom};
    messages.push_back(message);
    last_c0 = cycle;
    messages_started++;
  endtask

  // The records of taken cancels fit the audit FIFO, so a record waits only for an order verdict,
  // no cancel leaves before its record is presented and the cancels taken beyond the records read
  // out stay within the room.
  task automatic check_room();
    int pending;
    int room;
    int held;

    pending = int'(cancels_taken - records_written);
    room = int'(cancel_record.room);
    if (cancel_record.pending !== CANCEL_PENDING_WIDTH'(pending)) begin
      fail($sformatf("pending %0d, expected %0d", cancel_record.pending, pending));
    end
    if (visit.valid && visit.ready) begin
      if (pending >= room) begin
        fail($sformatf("cancel taken with %0d records pending and room %0d", pending, room));
      end
      cancels_taken++;
    end else if (visit.valid && pending >= room) begin
      room_held++;
    end
    if (cancel_record.valid === 1'b1 && cancel_record.ready !== 1'b1 && !verdict.valid) begin
      fail($sformatf("cancel record waits, %0d records in the audit path", pending));
    end
    if (cancel_record.valid && cancel_record.ready) begin
      records_written++;
      last_record_write = cycle;
      if (record_expected.size() == 0) fail("cancel record written before its layout request");
      else audit_expected.push_back(record_expected.pop_front());
    end
    if (verdict.valid) begin
      if (messages.size() == 0 || messages[0].c0 + C_VERDICT != cycle) begin
        fail("verdict without a message");
      end else begin
        audit_expected.push_back(messages.pop_front().fields);
        verdicts++;
      end
    end
    if (m_egress_tvalid && m_egress_tready && egress_beat == 0) cancels_started++;

    held = int'(cancels_taken - records_out);
    if (held > most_held) most_held = held;
    if (held == RoomLimit) begin
      room_filled++;
      if (audit_stalled) stall_filled++;
    end
    if (held > RoomLimit) begin
      fail($sformatf(
           "%0d cancels taken with their records not read out, at most %0d", held, RoomLimit));
    end
    // A record presented with its cancel can still wait a cycle behind an order verdict.
    if (cancels_started > records_written + int'(cancel_record.valid && verdict.valid)) begin
      fail($sformatf("cancel %0d sent with %0d records written", cancels_started, records_written));
    end
    check_hold();
  endtask

  // A visit held back must be taken soon once the audit stream moves. The bound needs an always
  // ready egress.
  task automatic check_hold();
    if (cancel_record.waiting !== (hold_from >= 0)) begin
      fail($sformatf("record waiting %b, visit held from cycle %0d", cancel_record.waiting,
                     hold_from));
    end
    if (!visit.valid || visit.ready) begin
      if (hold_from >= 0 && cycle - hold_from > longest_hold[phase_index]) begin
        longest_hold[phase_index] = cycle - hold_from;
      end
      hold_from = -1;
      hold_moving = 0;
      return;
    end
    if (hold_from < 0) begin
      hold_from = cycle;
      if (cycle - last_record_write > CancelHold && !cancel_record.valid) open_holds[phase_index]++;
    end
    if (phases[phase_index].egress_percent != 100 || cycle - hold_from < HoldSettle
        || (m_audit_tvalid && !m_audit_tready)) begin
      return;
    end
    hold_moving++;
    if (hold_moving == HoldMovingLimit + 1) begin
      fail($sformatf(
           "visit held since cycle %0d, %0d cycles of a moving audit stream after settling",
           hold_from,
           hold_moving
           ));
    end
  endtask

  task automatic sample_cycle();
    expected_t item;
    int lateness;
    int beats;

    check_room();
    if (visit.pass_start) begin
      pass_id++;
      pass_index = 0;
    end
    if (visit.valid && visit.ready) begin
      item.pass_id = pass_id;
      item.index   = pass_index;
      if (pass_index == 0) first_take_cycle = cycle;
      item.due_at = first_take_cycle + BuildLatency + CANCEL_INTERVAL * pass_index;
      item.session = visit.order.session;
      item.clordid = visit.order.clordid;
      item.length = 0;
      item.account = visit.order.account;
      item.instrument = visit.order.instrument;
      item.quantity = visit.order.open_quantity;
      item.price = visit.order.price;
      item.timestamp = time_ns;
      item.order_record = 1'b0;
      item.reason = REASON_NONE;
      item.kind = 3'(ORDER_CANCEL);
      taken.push_back(item);
      pass_index++;
      walker_valid = 1'b0;
    end
    if (layout.request) begin
      item = taken.pop_front();
      item.length = int'(images[LAYOUT_WIDTH'(item.session)].length);
      egress_expected.push_back(item);
      record_expected.push_back(item);
      requests.push_back('{cycle + CANCEL_LAYOUT_LATENCY, item.session});
    end

    // one strobe per rejected message, never ahead of its verdict
    if (drain.message_done === 1'b1) done_strobes++;
    else if (drain.message_done !== 1'b0) fail("message_done unknown");
    if (done_strobes > verdicts) fail("message_done without a verdict");

    // egress: cancels in order, never before they are due
    if (m_egress_tvalid === 1'b1) begin
      if (egress_expected.size() == 0) begin
        fail("egress beat with no cancel expected");
      end else begin
        item  = egress_expected[0];
        beats = (item.length + BEAT_BYTES - 1) / BEAT_BYTES;
        if (m_egress_tuser !== item.session || m_egress_tlast !== (egress_beat == beats - 1)
            || (egress_beat == 0 && m_egress_tdata !== item.clordid)) begin
          fail($sformatf(
               "cancel %0d of pass %0d beat %0d: user %0d last %b data %h",
               item.index,
               item.pass_id,
               egress_beat,
               m_egress_tuser,
               m_egress_tlast,
               m_egress_tdata
               ));
        end
        if (egress_beat == 0 && cycle < item.due_at) begin
          fail($sformatf(
               "cancel %0d of pass %0d presented before it is due", item.index, item.pass_id));
        end
        if (m_egress_tready === 1'b1) begin
          if (egress_beat == 0) begin
            if (last_cancel_end == cycle - 1 && item.due_at < cycle) back_to_back++;
            if (phases[phase_index].measure) begin
              lateness = cycle - item.due_at;
              if (lateness > max_lateness) max_lateness = lateness;
              if (measured == 0) begin
                first_departure = cycle;
                first_lateness  = lateness;
              end
              // a lone pass on an idle egress leaves exactly on its due clock
              if (phases[phase_index].passes == 1 && lateness != first_lateness) begin
                fail($sformatf(
                     "cancel %0d of pass %0d left %0d cycles after it was due, the first %0d",
                     item.index,
                     item.pass_id,
                     lateness,
                     first_lateness
                     ));
              end
              last_departure = cycle;
              measured++;
              if (lateness > phases[phase_index].lateness_limit) begin
                fail($sformatf(
                     "cancel %0d of pass %0d left %0d cycles after it was due",
                     item.index,
                     item.pass_id,
                     lateness
                     ));
              end
            end
          end
          if (egress_beat == beats - 1) begin
            void'(egress_expected.pop_front());
            egress_beat = 0;
            cancels_out++;
            last_cancel_end = cycle;
          end else begin
            egress_beat++;
          end
        end
      end
    end

    // audit: the records of cancels and messages in the order they were written
    if (m_audit_tvalid === 1'b1 && m_audit_tready === 1'b1) begin
      if (audit_expected.size() == 0) begin
        fail("audit beat with no record expected");
      end else begin
        item = audit_expected[0];
        if (audit_beat == 0 && m_audit_tdata !== audit_header(item)) begin
          fail($sformatf(
               "audit header %h, expected %h (%s)",
               m_audit_tdata,
               audit_header(item),
               item.order_record ? "message" : $sformatf(
                   "cancel %0d of pass %0d", item.index, item.pass_id)
               ));
        end
        if (audit_beat == 1 && m_audit_tdata !== item.clordid) begin
          fail($sformatf("audit order ID %h, expected %h", m_audit_tdata, item.clordid));
        end
        if (audit_beat == 2 && m_audit_tdata !== {item.account, item.instrument, item.quantity})
        begin
          fail($sformatf("audit size beat %h of order %h", m_audit_tdata, item.clordid));
        end
        if (audit_beat == 3 && m_audit_tdata !== item.price) begin
          fail($sformatf("audit price %h, expected %h", m_audit_tdata, item.price));
        end
        if (audit_beat == 4 && m_audit_tdata !== item.timestamp) begin
          fail($sformatf("audit time %h, expected %h", m_audit_tdata, item.timestamp));
        end
        if (m_audit_tlast !== (audit_beat == AUDIT_BEATS - 1)) fail("audit tlast misplaced");
        if (audit_beat == AUDIT_BEATS - 1) begin
          void'(audit_expected.pop_front());
          audit_beat = 0;
          if (item.order_record) order_records_out++;
          else records_out++;
        end else begin
          audit_beat++;
        end
      end
    end
  endtask

  function automatic logic [DATA_WIDTH-1:0] audit_header(input expected_t item);
    logic [DATA_WIDTH-1:0] header;
    header = '0;
    header[7:0] = item.reason;
    header[13:8] = item.session;
    header[20] = 1'b1;
    header[23:21] = item.kind;
    header[31:24] = 8'(item.length);
    header[33:32] = item.order_record ? AUDIT_ORDER : AUDIT_CANCEL;
    return header;
  endfunction

  function automatic bit drained();
    return !walker_valid && taken.size() == 0 && egress_expected.size() == 0
        && record_expected.size() == 0 && audit_expected.size() == 0 && requests.size() == 0
        && messages.size() == 0;
  endfunction

  task automatic start_phase();
    passes_started = 0;
    pass_orders = 1 << 30;
    measured = 0;
    max_lateness = 0;
    wait_start = cycle;
    set_tables();
    $display("phase %0d: %s", phase_index, phases[phase_index].name);
  endtask

  task automatic advance_plan();
    phase_t phase;
    real interval;
    if (phase_index >= phases.size()) return;
    phase = phases[phase_index];
    if (passes_started < phase.passes || pass_orders < phase.pass_length || !drained()) begin
      if (passes_started < phase.passes || pass_orders < phase.pass_length) wait_start = cycle;
      if (cycle - wait_start > DrainLimit) begin
        fail($sformatf("phase %s did not drain", phase.name));
        phase_index = phases.size();
      end
      return;
    end
    if (phase.measure) begin
      interval = real'(last_departure - first_departure) / real'(measured - 1);
      $display("%s: %0d cancels, mean interval %0.3f cycles, latest %0d cycles after due",
               phase.name, measured, interval, max_lateness);
      if (measured != phase.passes * phase.pass_length) fail("cancels missing at full rate");
      if (interval > real'(CANCEL_INTERVAL) + 0.05) fail("cancel rate below one per 8 cycles");
    end
    phase_index++;
    if (phase_index < phases.size()) start_phase();
  endtask

  initial begin
    int unsigned seed;
    seed = DefaultSeed;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    $display("cancel path: seed %0d", seed);

    build_plan();
    cycle = 0;
    failures = 0;
    phase_index = 0;
    pass_id = 0;
    egress_beat = 0;
    audit_beat = 0;
    last_cancel_end = -2;
    walker_valid = 1'b0;
    audit_stall_left = 0;
    audit_stalled = 1'b0;
    most_held = 0;
    last_c0 = -MSG_SPACING;
    last_record_write = -CancelHold - 1;
    hold_from = -1;
    hold_moving = 0;
    time_ns = 64'd1000;
    rst_n = 1'b0;
    start_phase();
    drive_cycle();
    repeat (4) begin
      @(posedge clk);
      cycle++;
      @(negedge clk);
      drive_cycle();
    end
    rst_n = 1'b1;
    drive_cycle();

    while (phase_index < phases.size()) begin
      @(posedge clk);
      sample_cycle();
      advance_plan();
      cycle++;
      if (cycle > CycleLimit) begin
        fail("time-out");
        break;
      end
      if (failures > FailPrintLimit) break;
      @(negedge clk);
      drive_cycle();
    end

    $display("cancels %0d, records %0d, %0d back to back", cancels_out, records_out, back_to_back);
    $display("audit stalls %0d, walker held by the room %0d cycles, room filled %0d cycles,",
             stalls, room_held, room_filled);
    $display("  %0d of them in a stall, most cancels held %0d", stall_filled, most_held);
    $display("messages %0d, verdicts %0d, drain strobes %0d, message records %0d",
             messages_started, verdicts, done_strobes, order_records_out);
    foreach (phases[index]) begin
      if (phases[index].orders) begin
        $display("  phase %0d: longest hold %0d cycles, %0d held without the audit reserve", index,
                 longest_hold[index], open_holds[index]);
        if (phases[index].audit_percent <= 50 && open_holds[index] == 0) begin
          fail($sformatf("phase %s held no visit without the audit reserve", phases[index].name));
        end
      end
    end
    if (messages_started == 0 || verdicts != messages_started || done_strobes != verdicts
        || order_records_out != verdicts) begin
      fail("messages, verdicts, drain strobes and message records differ");
    end
    if (cancels_out == 0 || cancels_out != records_out || back_to_back == 0) begin
      fail("cancels and records not all out, or no cancels back to back");
    end
    if (cancels_taken != cancels_out || records_written != records_out) begin
      fail("taken cancels and written records not all out");
    end
    if (stalls == 0 || room_held == 0 || stall_filled == 0) begin
      fail("audit FIFO never filled by a stall during a pass");
    end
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
