module tb_ptg_framer;
  import ptg_pkg::*;

  localparam int unsigned DefaultSeed = 32'd61_125;
  localparam int unsigned MessageTarget = 6000;
  localparam int unsigned FailPrintLimit = 30;
  localparam int DrainCycles = 100;
  localparam longint TimeoutCycles = 4_000_000;
  localparam int unsigned ResetCycles = 8;
  localparam int unsigned HeldMinimum = 20_000;

  localparam int OrderSide = 0;
  localparam int ReportSide = 1;
  localparam int HeldStream = 2;
  localparam int RandomStream = 3;
  localparam int unsigned StreamCount = 4;

  localparam int MaxBeats = MAX_MSG_BEATS + 4;
  localparam int unsigned LastBeat = unsigned'(MAX_MSG_BEATS - 1);
  localparam logic [BYTE_COUNT_WIDTH-1:0] FullCount = BYTE_COUNT_WIDTH'(MAX_MSG_BYTES);
  localparam longint NeverCycle = -1000;
  localparam longint HoldDelay = longint'(HOLD_CYCLES) - 1;
  localparam longint HoldCycles = longint'(HOLD_CYCLES);
  localparam longint Spacing = longint'(MSG_SPACING);
  localparam longint DoneDelay = longint'(C_STATIC);

  typedef enum int {
    KIND_LEGAL,
    KIND_GAP,
    KIND_SESSION,
    KIND_TOO_LONG,
    KIND_KEEP_MIDDLE,
    KIND_KEEP_LAST_ZERO,
    KIND_KEEP_LAST_HOLE,
    KIND_COUNT
  } message_kind_e;

  localparam int unsigned LastKind = unsigned'(int'(KIND_COUNT) - 1);

  // stimulus that must each be seen
  typedef enum int {
    BinOrderLength1,
    BinOrderLength192,
    BinReportLength1,
    BinReportLength192,
    BinOrderBackToBack,
    BinReportBackToBack,
    BinEgressHold,
    BinNoticeHold,
    BinAuditHold,
    BinReportIgnoresCredit,
    BinOrderDoneBeforeLast,
    BinFaultFirstBeat,
    BinFaultBeat23,
    BinReportWaitZero,
    BinReportWaitMax,
    BinReportEndAdjacent,
    BinReportGap,
    BinResetInTraffic,
    BinCount
  } bin_e;

  typedef struct packed {
    logic                        sop;
    logic                        last;
    logic [DATA_WIDTH-1:0]       data;
    logic [KEEP_WIDTH-1:0]       keep;
    logic [BEAT_INDEX_WIDTH-1:0] index;
    logic [SESSION_WIDTH-1:0]    session;
  } beat_t;

  typedef struct {
    longint due;
    beat_t  beat;
  } expected_beat_t;

  typedef struct {
    longint                   due;
    logic [SESSION_WIDTH-1:0] session;
    logic [TIME_WIDTH-1:0]    timestamp;
    logic                     bank;
  } expected_start_t;

  typedef struct {
    longint                      due;
    logic [BYTE_COUNT_WIDTH-1:0] byte_count;
    logic                        fault;
  } expected_done_t;

  typedef struct {
    int unsigned                 beats;
    logic [DATA_WIDTH-1:0]       data[MaxBeats];
    logic [KEEP_WIDTH-1:0]       keep[MaxBeats];
    logic [SESSION_WIDTH-1:0]    user[MaxBeats];
    int unsigned                 gap_before[MaxBeats];
    int unsigned                 idle_before;
    message_kind_e               kind;
    int unsigned                 fault_beat;
    int unsigned                 sent_beats;
    bit                          fault;
    logic [BYTE_COUNT_WIDTH-1:0] byte_count;
  } message_t;

  // dut ports
  logic                     clk;
  logic                     rst_n;
  logic [   TIME_WIDTH-1:0] time_ns;
  logic [              1:0] side_tvalid;
  logic [              1:0] side_tready;
  logic [   DATA_WIDTH-1:0] side_tdata  [2];
  logic [   KEEP_WIDTH-1:0] side_tkeep  [2];
  logic [              1:0] side_tlast;
  logic [SESSION_WIDTH-1:0] side_tuser  [2];

  ptg_status_if status ();
  ptg_credit_if credit ();
  ptg_beat_if order_beat ();
  ptg_beat_if held_beat ();
  ptg_frame_if order_frame ();
  ptg_beat_if report_beat ();
  ptg_frame_if report_frame ();
  ptg_beat_if random_beat ();
  ptg_beat_if random_held ();

  ptg_framer #(
      .ORDER_SIDE(1'b1)
  ) u_order_framer (
      .clk     (clk),
      .rst_n   (rst_n),
      .s_tvalid(side_tvalid[OrderSide]),
      .s_tready(side_tready[OrderSide]),
      .s_tdata (side_tdata[OrderSide]),
      .s_tkeep (side_tkeep[OrderSide]),
      .s_tlast (side_tlast[OrderSide]),
      .s_tuser (side_tuser[OrderSide]),
      .time_ns (time_ns),
      .status  (status),
      .credit  (credit),
      .beat    (order_beat),
      .frame   (order_frame)
  );

  ptg_hold_line u_hold_line (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_beat (order_beat),
      .out_beat(held_beat)
  );

  ptg_framer #(
      .ORDER_SIDE(1'b0)
  ) u_report_framer (
      .clk     (clk),
      .rst_n   (rst_n),
      .s_tvalid(side_tvalid[ReportSide]),
      .s_tready(side_tready[ReportSide]),
      .s_tdata (side_tdata[ReportSide]),
      .s_tkeep (side_tkeep[ReportSide]),
      .s_tlast (side_tlast[ReportSide]),
      .s_tuser (side_tuser[ReportSide]),
      .time_ns (time_ns),
      .status  (status),
      .credit  (credit),
      .beat    (report_beat),
      .frame   (report_frame)
  );

  // second hold line on a dense random stream
  ptg_hold_line u_random_hold_line (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_beat (random_beat),
      .out_beat(random_held)
  );

  initial clk = 1'b0;
  always #1.28 clk = ~clk;

  // observed outputs
  logic  [     StreamCount-1:0] observed_valid;
  beat_t                        observed_beat   [StreamCount];
  logic  [                 1:0] observed_start;
  logic  [                 1:0] observed_done;
  logic  [   SESSION_WIDTH-1:0] observed_session[          2];
  logic  [      TIME_WIDTH-1:0] observed_time   [          2];
  logic  [                 1:0] observed_bank;
  logic  [BYTE_COUNT_WIDTH-1:0] observed_count  [          2];
  logic  [                 1:0] observed_fault;

  always_comb begin
    observed_valid[OrderSide] = order_beat.valid;
    observed_beat[OrderSide] = {
      order_beat.sop,
      order_beat.last,
      order_beat.data,
      order_beat.keep,
      order_beat.index,
      order_beat.session
    };
    observed_valid[ReportSide] = report_beat.valid;
    observed_beat[ReportSide] = {
      report_beat.sop,
      report_beat.last,
      report_beat.data,
      report_beat.keep,
      report_beat.index,
      report_beat.session
    };
    observed_valid[HeldStream] = held_beat.valid;
    observed_beat[HeldStream] = {
      held_beat.sop,
      held_beat.last,
      held_beat.data,
      held_beat.keep,
      held_beat.index,
      held_beat.session
    };
    observed_valid[RandomStream] = random_held.valid;
    observed_beat[RandomStream] = {
      random_held.sop,
      random_held.last,
      random_held.data,
      random_held.keep,
      random_held.index,
      random_held.session
    };

    observed_start[OrderSide] = order_frame.start;
    observed_session[OrderSide] = order_frame.start_session;
    observed_time[OrderSide] = order_frame.start_time;
    observed_bank[OrderSide] = order_frame.start_bank;
    observed_done[OrderSide] = order_frame.done;
    observed_count[OrderSide] = order_frame.byte_count;
    observed_fault[OrderSide] = order_frame.fault;

    observed_start[ReportSide] = report_frame.start;
    observed_session[ReportSide] = report_frame.start_session;
    observed_time[ReportSide] = report_frame.start_time;
    observed_bank[ReportSide] = report_frame.start_bank;
    observed_done[ReportSide] = report_frame.done;
    observed_count[ReportSide] = report_frame.byte_count;
    observed_fault[ReportSide] = report_frame.fault;
  end

  string stream_name[StreamCount] = '{"order beat", "report beat", "held beat", "random held beat"};
  string side_name[2] = '{"order", "report"};

  // expected outputs
  expected_beat_t beat_queue[StreamCount][$];
  expected_start_t start_queue[2][$];
  expected_done_t done_queue[2][$];

  // sources and the reference model
  message_t current[2];
  bit active[2];
  int unsigned position[2];
  int unsigned wait_left[2];
  int unsigned completed[2];
  int unsigned abandoned[2];
  logic in_message[2];
  longint last_start[2];
  longint previous_schedule;
  longint previous_report_end;

  // results
  int unsigned failed;
  int unsigned compared_beats[StreamCount];
  int unsigned compared_starts[2];
  int unsigned compared_dones[2];
  int unsigned kind_seen[2][KIND_COUNT];
  int unsigned last_keep_seen[2][KEEP_WIDTH];
  int unsigned bin_hits[BinCount];
  int unsigned resets_applied;
  longint cycle;

  // stimulus state
  logic [2:0] credit_state;
  int unsigned credit_left[3];
  int unsigned reset_left;
  int unsigned ready_delay;
  logic reset_ready;
  int unsigned reset_marks[$];
  longint reset_due;

  function automatic void fail_message(input string text);
    failed++;
    if (failed <= FailPrintLimit) $display("FAIL cycle %0d: %s", cycle, text);
  endfunction

  function automatic bit legal_last_keep(input logic [KEEP_WIDTH-1:0] keep);
    case (keep)
      8'h01, 8'h03, 8'h07, 8'h0f, 8'h1f, 8'h3f, 8'h7f, 8'hff: return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  function automatic logic [KEEP_WIDTH-1:0] keep_for_bytes(input int unsigned bytes);
    return KEEP_WIDTH'((32'd1 << bytes) - 32'd1);
  endfunction

  function automatic logic [KEEP_WIDTH-1:0] random_middle_keep();
    logic [KEEP_WIDTH-1:0] keep;
    case ($urandom_range(
        3, 0
    ))
      0: keep = '0;
      1: keep = keep_for_bytes($urandom_range(7, 1));
      default: begin
        do keep = KEEP_WIDTH'($urandom); while (keep == '1);
      end
    endcase
    return keep;
  endfunction

  function automatic logic [KEEP_WIDTH-1:0] random_hole_keep();
    logic [KEEP_WIDTH-1:0] keep;
    do keep = KEEP_WIDTH'($urandom_range(255, 1)); while (legal_last_keep(keep));
    return keep;
  endfunction

  function automatic int unsigned random_length();
    int unsigned pick;
    pick = $urandom_range(99, 0);
    if (pick < 12) return $urandom_range(8, 1);
    if (pick < 22) return $urandom_range(MAX_MSG_BYTES, MAX_MSG_BYTES - 8);
    if (pick < 32) return 8 * $urandom_range(MAX_MSG_BEATS, 1);
    return $urandom_range(MAX_MSG_BYTES, 1);
  endfunction

  function automatic int unsigned random_gap();
    if ($urandom_range(4, 0) != 0) return $urandom_range(3, 1);
    return $urandom_range(40, 4);
  endfunction

  function automatic int unsigned random_idle();
    int unsigned pick;
    pick = $urandom_range(99, 0);
    if (pick < 45) return 0;
    if (pick < 80) return $urandom_range(8, 1);
    return $urandom_range(60, 9);
  endfunction

  // framing rules of the specification, beat by beat
  function automatic message_t evaluate(input message_t message, input int side);
    int unsigned beats;
    bit last;
    bit bad;
    beats = message.beats;
    message.fault = 1'b0;
    message.sent_beats = beats;
    for (int unsigned i = 0; i < beats; i++) begin
      last = i == beats - 1;
      bad  = 1'b0;
      if (side == OrderSide && i != 0 && message.gap_before[i] != 0) bad = 1'b1;
      if (message.user[i] != message.user[0]) bad = 1'b1;
      if (last && !legal_last_keep(message.keep[i])) bad = 1'b1;
      if (!last && message.keep[i] != '1) bad = 1'b1;
      if (!last && i == LastBeat) bad = 1'b1;
      if (bad) begin
        message.fault = 1'b1;
        message.sent_beats = i;
        break;
      end
    end
    if (message.fault) begin
      message.byte_count = '0;
    end else begin
      message.byte_count =
          BYTE_COUNT_WIDTH'(8 * (beats - 1) + unsigned'($countones(message.keep[beats-1])));
    end
    return message;
  endfunction

  function automatic message_t generate_message(input int side);
    message_t message;
    int unsigned length;
    int unsigned beats;
    int unsigned fault_beat;
    logic [SESSION_WIDTH-1:0] session;

    if ($urandom_range(99, 0) < 50) begin
      message.kind = KIND_LEGAL;
    end else begin
      do begin
        message.kind = message_kind_e'($urandom_range(LastKind, 1));
      end while (side == ReportSide && message.kind == KIND_GAP);
    end

    // faults inside a message need a second beat
    length = random_length();
    if (message.kind inside {KIND_GAP, KIND_SESSION, KIND_KEEP_MIDDLE} && length <= 8) begin
      length = $urandom_range(MAX_MSG_BYTES, 9);
    end
    beats = (length + 7) / 8;
    if (message.kind == KIND_TOO_LONG) begin
      beats  = $urandom_range(MAX_MSG_BEATS + 4, MAX_MSG_BEATS + 1);
      length = 8 * (beats - 1) + $urandom_range(8, 1);
    end

    session = SESSION_WIDTH'($urandom);
    message.beats = beats;
    for (int i = 0; i < MaxBeats; i++) begin
      message.data[i] = {$urandom, $urandom};
      message.keep[i] = '1;
      message.user[i] = session;
      message.gap_before[i] = 0;
    end
    message.keep[beats-1] = keep_for_bytes(length - 8 * (beats - 1));

    // reports may pause between beats
    if (side == ReportSide && $urandom_range(2, 0) == 0) begin
      for (int unsigned i = 1; i < beats; i++) begin
        if ($urandom_range(3, 0) == 0) message.gap_before[i] = random_gap();
      end
    end

    fault_beat = beats;
    case (message.kind)
      KIND_GAP: begin
        fault_beat = $urandom_range(beats - 1, 1);
        message.gap_before[fault_beat] = random_gap();
      end
      KIND_SESSION: begin
        fault_beat = $urandom_range(beats - 1, 1);
        message.user[fault_beat] = session ^ SESSION_WIDTH'($urandom_range(63, 1));
      end
      KIND_TOO_LONG: fault_beat = MAX_MSG_BEATS - 1;
      KIND_KEEP_MIDDLE: begin
        fault_beat = $urandom_range(beats - 2, 0);
        message.keep[fault_beat] = random_middle_keep();
      end
      KIND_KEEP_LAST_ZERO: begin
        fault_beat = beats - 1;
        message.keep[fault_beat] = '0;
      end
      KIND_KEEP_LAST_HOLE: begin
        fault_beat = beats - 1;
        message.keep[fault_beat] = random_hole_keep();
      end
      KIND_LEGAL, KIND_COUNT: ;
      default: ;
    endcase
    message.fault_beat = fault_beat;

    // further faults after the first one change nothing
    if (message.kind != KIND_LEGAL && $urandom_range(3, 0) == 0) begin
      for (int unsigned i = fault_beat + 1; i < beats; i++) begin
        case ($urandom_range(
            5, 0
        ))
          0: message.user[i] = ~message.user[i];
          1: message.keep[i] = random_middle_keep();
          2: if (side == OrderSide) message.gap_before[i] = random_gap();
          default: ;
        endcase
      end
    end

    message.idle_before = random_idle();
    message = evaluate(message, side);

    if (message.fault != (message.kind != KIND_LEGAL)
        || (message.fault && message.sent_beats != fault_beat)) begin
      fail_message($sformatf(
                   "generator: %s message kind %s, rules give fault %b at beat %0d",
                   side_name[side],
                   message.kind.name(),
                   message.fault,
                   message.sent_beats
                   ));
    end
    return message;
  endfunction

  // outputs in the current cycle
  task automatic check_beats(input logic [1:0] stream);
    expected_beat_t item;
    logic expect_valid;
    while (beat_queue[stream].size() != 0 && beat_queue[stream][0].due < cycle) begin
      fail_message(
          $sformatf(
          "%s due in cycle %0d never checked", stream_name[stream], beat_queue[stream][0].due));
      void'(beat_queue[stream].pop_front());
    end
    expect_valid = beat_queue[stream].size() != 0 && beat_queue[stream][0].due == cycle;
    if (observed_valid[stream] !== expect_valid) begin
      fail_message(
          $sformatf(
          "%s valid %b, expected %b", stream_name[stream], observed_valid[stream], expect_valid));
    end
    if (!expect_valid) return;
    item = beat_queue[stream].pop_front();
    if (observed_valid[stream] === 1'b1 && observed_beat[stream] !== item.beat) begin
      fail_message($sformatf(
                   "%s fields %b %b %h %h %0d %0d, expected %b %b %h %h %0d %0d",
                   stream_name[stream],
                   observed_beat[stream].sop,
                   observed_beat[stream].last,
                   observed_beat[stream].data,
                   observed_beat[stream].keep,
                   observed_beat[stream].index,
                   observed_beat[stream].session,
                   item.beat.sop,
                   item.beat.last,
                   item.beat.data,
                   item.beat.keep,
                   item.beat.index,
                   item.beat.session
                   ));
    end else if (observed_valid[stream] === 1'b1) begin
      compared_beats[stream]++;
    end
  endtask

  task automatic check_frame(input logic side);
    expected_start_t start_item;
    expected_done_t done_item;
    logic expect_start;
    logic expect_done;

    expect_start = start_queue[side].size() != 0 && start_queue[side][0].due == cycle;
    if (observed_start[side] !== expect_start) begin
      fail_message($sformatf(
                   "%s start %b, expected %b", side_name[side], observed_start[side], expect_start
                   ));
    end
    if (expect_start) begin
      start_item = start_queue[side].pop_front();
      if (observed_session[side] !== start_item.session
          || observed_time[side] !== start_item.timestamp
          || observed_bank[side] !== start_item.bank) begin
        fail_message($sformatf(
                     "%s start session %0d time %h bank %b, expected %0d %h %b",
                     side_name[side],
                     observed_session[side],
                     observed_time[side],
                     observed_bank[side],
                     start_item.session,
                     start_item.timestamp,
                     start_item.bank
                     ));
      end else if (observed_start[side] === 1'b1) begin
        compared_starts[side]++;
      end
    end

    expect_done = done_queue[side].size() != 0 && done_queue[side][0].due == cycle;
    if (observed_done[side] !== expect_done) begin
      fail_message($sformatf(
                   "%s done %b, expected %b", side_name[side], observed_done[side], expect_done));
    end
    if (expect_done) begin
      done_item = done_queue[side].pop_front();
      if (observed_count[side] !== done_item.byte_count
          || observed_fault[side] !== done_item.fault) begin
        fail_message($sformatf(
                     "%s done byte count %0d fault %b, expected %0d %b",
                     side_name[side],
                     observed_count[side],
                     observed_fault[side],
                     done_item.byte_count,
                     done_item.fault
                     ));
      end else if (observed_done[side] === 1'b1) begin
        compared_dones[side]++;
      end
    end
  endtask

  function automatic bit queues_empty();
    foreach (beat_queue[stream]) begin
      if (beat_queue[stream].size() != 0) return 1'b0;
    end
    foreach (start_queue[side]) begin
      if (start_queue[side].size() != 0 || done_queue[side].size() != 0) return 1'b0;
    end
    return 1'b1;
  endfunction

  task automatic clear_model();
    foreach (beat_queue[stream]) beat_queue[stream].delete();
    for (int side = 0; side < 2; side++) begin
      start_queue[side].delete();
      done_queue[side].delete();
      if (active[side]) abandoned[side]++;
      active[side] = 1'b0;
      position[side] = 0;
      wait_left[side] = 0;
      in_message[side] = 1'b0;
      last_start[side] = NeverCycle;
    end
    previous_schedule   = NeverCycle;
    previous_report_end = NeverCycle;
  endtask

  // inputs for the current cycle
  task automatic drive_side(input int side, input bit traffic);
    if (traffic && !active[side] && completed[side] < MessageTarget) begin
      current[side] = generate_message(side);
      active[side] = 1'b1;
      position[side] = 0;
      wait_left[side] = current[side].idle_before;
    end
    side_tdata[side]  = {$urandom, $urandom};
    side_tkeep[side]  = KEEP_WIDTH'($urandom);
    side_tlast[side]  = 1'($urandom);
    side_tuser[side]  = SESSION_WIDTH'($urandom);
    side_tvalid[side] = 1'b0;
    if (traffic && active[side] && wait_left[side] == 0) begin
      side_tvalid[side] = 1'b1;
      side_tdata[side]  = current[side].data[position[side]];
      side_tkeep[side]  = current[side].keep[position[side]];
      side_tlast[side]  = position[side] == current[side].beats - 1;
      side_tuser[side]  = current[side].user[position[side]];
    end
  endtask

  task automatic drive_random_beat();
    random_beat.valid = rst_n && $urandom_range(9, 0) < 6;
    random_beat.sop = 1'($urandom);
    random_beat.last = 1'($urandom);
    random_beat.data = {$urandom, $urandom};
    random_beat.keep = KEEP_WIDTH'($urandom);
    random_beat.index = BEAT_INDEX_WIDTH'($urandom);
    random_beat.session = SESSION_WIDTH'($urandom);
    if (random_beat.valid) begin
      beat_queue[RandomStream].push_back('{due: cycle + HoldDelay,
                                         beat: {
                                           random_beat.sop,
                                           random_beat.last,
                                           random_beat.data,
                                           random_beat.keep,
                                           random_beat.index,
                                           random_beat.session
                                         }
                                         });
    end
  endtask

  task automatic drive_credits();
    for (int k = 0; k < 3; k++) begin
      if (credit_left[k] == 0) begin
        credit_state[k] = $urandom_range(99, 0) < 80;
        credit_left[k]  = credit_state[k] ? $urandom_range(60, 1) : $urandom_range(12, 1);
      end else begin
        credit_left[k]--;
      end
    end
    credit.egress_ok = credit_state[0];
    credit.notice_ok = credit_state[1];
    credit.audit_ok  = credit_state[2];
  endtask

  // ready rule between messages
  function automatic logic expected_ready(input int side);
    logic consumers_ok;
    consumers_ok = side == ReportSide || (credit.egress_ok && credit.notice_ok && credit.audit_ok);
    return in_message[side] || (status.ports_ready && cycle >= last_start[side] + Spacing
        && consumers_ok);
  endfunction

  task automatic note_hold_bins(input int side);
    if (side == OrderSide && side_tvalid[side] && !in_message[side] && status.ports_ready
        && cycle >= last_start[side] + Spacing) begin
      if (!credit.egress_ok && credit.notice_ok && credit.audit_ok) bin_hits[BinEgressHold]++;
      if (credit.egress_ok && !credit.notice_ok && credit.audit_ok) bin_hits[BinNoticeHold]++;
      if (credit.egress_ok && credit.notice_ok && !credit.audit_ok) bin_hits[BinAuditHold]++;
    end
    if (side == ReportSide && side_tready[side] && !in_message[side]
        && !(credit.egress_ok && credit.notice_ok && credit.audit_ok)) begin
      bin_hits[BinReportIgnoresCredit]++;
    end
  endtask

  // one transfer through the reference model
  task automatic accept_beat(input int side);
    message_t message;
    int unsigned beats;
    int unsigned index;
    bit last;
    beat_t beat;
    longint schedule;

    message = current[side];
    beats = message.beats;
    index = position[side];
    last = index == beats - 1;

    if (index == 0) begin
      if (last_start[side] != NeverCycle && cycle == last_start[side] + Spacing) begin
        bin_hits[side==OrderSide?BinOrderBackToBack : BinReportBackToBack]++;
      end
      last_start[side] = cycle;
      start_queue[side].push_back('{due: cycle + 1, session: message.user[0], timestamp: time_ns,
                                  bank: status.active_bank});
      if (side == OrderSide) begin
        done_queue[side].push_back('{due: cycle + DoneDelay, byte_count: message.byte_count,
                                   fault: message.fault});
      end
    end

    if (index < message.sent_beats) begin
      beat = {
        index == 0,
        last,
        message.data[index],
        message.keep[index],
        BEAT_INDEX_WIDTH'(index),
        message.user[0]
      };
      beat_queue[side].push_back('{due: cycle + 1, beat: beat});
      if (side == OrderSide)
        beat_queue[HeldStream].push_back('{due: cycle + HoldCycles, beat: beat});
    end

    in_message[side] = !last;
    position[side]++;
    if (!last) begin
      wait_left[side] = message.gap_before[position[side]];
      return;
    end

    // message complete
    if (side == ReportSide) begin
      schedule = cycle;
      if (previous_schedule + Spacing > schedule) schedule = previous_schedule + Spacing;
      if (schedule == cycle) bin_hits[BinReportWaitZero]++;
      if (schedule == cycle + Spacing - 1) bin_hits[BinReportWaitMax]++;
      if (cycle == previous_report_end + 1) bin_hits[BinReportEndAdjacent]++;
      done_queue[side].push_back('{due: schedule + 1, byte_count: message.byte_count,
                                 fault: message.fault});
      previous_schedule   = schedule;
      previous_report_end = cycle;
    end else if (cycle > last_start[side] + DoneDelay) begin
      bin_hits[BinOrderDoneBeforeLast]++;
    end

    kind_seen[side][message.kind]++;
    if (!message.fault) last_keep_seen[side][$countones(message.keep[beats-1])-1]++;
    if (!message.fault && message.byte_count == 1) begin
      bin_hits[side==OrderSide?BinOrderLength1 : BinReportLength1]++;
    end
    if (!message.fault && message.byte_count == FullCount) begin
      bin_hits[side==OrderSide?BinOrderLength192 : BinReportLength192]++;
    end
    if (message.fault && message.sent_beats == 0) bin_hits[BinFaultFirstBeat]++;
    if (message.fault && message.sent_beats == LastBeat) bin_hits[BinFaultBeat23]++;
    if (side == ReportSide && !message.fault) begin
      for (int unsigned i = 1; i < beats; i++) begin
        if (message.gap_before[i] != 0) begin
          bin_hits[BinReportGap]++;
          break;
        end
      end
    end

    completed[side]++;
    active[side] = 1'b0;
    if (side == OrderSide && completed[side] % 1500 == 0) reset_marks.push_back(completed[side]);
  endtask

  initial begin
    int unsigned seed;
    bit traffic;
    bit first_reset_cycle;
    logic previous_rst_n;

    seed = DefaultSeed;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(int'(seed)));
    $display("framer: seed %0d", seed);

    cycle = 0;
    rst_n = 1'b0;
    previous_rst_n = 1'b1;
    reset_left = ResetCycles;
    reset_ready = 1'b0;
    ready_delay = 0;
    reset_due = NeverCycle;
    time_ns = '0;
    credit_state = '1;
    for (int k = 0; k < 3; k++) credit_left[k] = 0;
    status.ports_ready = 1'b0;
    status.active_bank = 1'b0;
    for (int side = 0; side < 2; side++) begin
      completed[side] = 0;
      abandoned[side] = 0;
      active[side] = 1'b0;
    end
    clear_model();
    for (int side = 0; side < 2; side++) abandoned[side] = 0;

    forever begin
      @(negedge clk);
      cycle++;

      for (int unsigned stream = 0; stream < StreamCount; stream++) check_beats(2'(stream));
      for (int side = 0; side < 2; side++) check_frame(side == ReportSide);

      if (completed[OrderSide] >= MessageTarget && completed[ReportSide] >= MessageTarget
          && !active[OrderSide] && !active[ReportSide]) begin
        break;
      end
      if (cycle > TimeoutCycles) begin
        fail_message("time-out");
        break;
      end

      // reset under traffic
      if (reset_marks.size() != 0 && reset_due == NeverCycle) begin
        void'(reset_marks.pop_front());
        reset_due = cycle + longint'($urandom_range(30, 0));
      end
      if (reset_due != NeverCycle && cycle >= reset_due) begin
        reset_due   = NeverCycle;
        reset_left  = $urandom_range(6, 1);
        reset_ready = 1'($urandom);
        if (!queues_empty() || active[OrderSide] || active[ReportSide]) begin
          bin_hits[BinResetInTraffic]++;
        end
        resets_applied++;
      end
      rst_n = reset_left == 0;
      first_reset_cycle = !rst_n && previous_rst_n;
      previous_rst_n = rst_n;
      if (!rst_n) begin
        reset_left--;
        clear_model();
        ready_delay = $urandom_range(40, 1);
      end

      // control and time
      if (!rst_n) begin
        status.ports_ready = reset_ready;
      end else if (ready_delay != 0) begin
        status.ports_ready = 1'b0;
        ready_delay--;
      end else begin
        status.ports_ready = 1'b1;
      end
      status.active_bank = 1'($urandom);
      time_ns = {$urandom, $urandom};
      drive_credits();
      drive_random_beat();

      traffic = rst_n;
      for (int side = 0; side < 2; side++) drive_side(side, traffic);

      // ready is settled once the inputs are applied
      #0.5;
      for (int side = 0; side < 2; side++) begin
        if (!rst_n) begin
          if (!first_reset_cycle && side_tready[side] !== 1'b0) begin
            fail_message($sformatf("%s ready high in reset", side_name[side]));
          end
          continue;
        end
        if (side_tready[side] !== expected_ready(side)) begin
          fail_message($sformatf(
                       "%s ready %b, expected %b (in message %b, last start %0d)",
                       side_name[side],
                       side_tready[side],
                       expected_ready(
                           side
                       ),
                       in_message[side],
                       last_start[side]
                       ));
        end
        note_hold_bins(side);
        if (side_tvalid[side] && side_tready[side]) begin
          accept_beat(side);
        end else if (wait_left[side] != 0) begin
          wait_left[side]--;
        end
      end
    end

    // nothing further may appear
    for (int side = 0; side < 2; side++) side_tvalid[side] = 1'b0;
    random_beat.valid = 1'b0;
    repeat (DrainCycles) begin
      @(negedge clk);
      cycle++;
      for (int unsigned stream = 0; stream < StreamCount; stream++) check_beats(2'(stream));
      for (int side = 0; side < 2; side++) check_frame(side == ReportSide);
      random_beat.valid = 1'b0;
    end
    if (!queues_empty()) fail_message("expected outputs left after the drain");

    // summary
    for (int side = 0; side < 2; side++) begin
      $display("%s: %0d messages, %0d abandoned by reset, %0d starts and %0d dones compared",
               side_name[side], completed[side], abandoned[side], compared_starts[side],
               compared_dones[side]);
      for (message_kind_e kind = message_kind_e'(0); kind < KIND_COUNT; kind = kind.next()) begin
        if (side == ReportSide && kind == KIND_GAP) continue;
        if (kind_seen[side][kind] == 0) begin
          fail_message($sformatf("%s messages of kind %s never sent", side_name[side], kind.name()
                       ));
        end else begin
          $display("  %s %0d", kind.name(), kind_seen[side][kind]);
        end
      end
      for (int bytes = 1; bytes <= KEEP_WIDTH; bytes++) begin
        if (last_keep_seen[side][bytes-1] == 0) begin
          fail_message($sformatf(
                       "%s legal last beat of %0d bytes never sent", side_name[side], bytes));
        end
      end
      if (completed[side] != MessageTarget || compared_dones[side] == 0) begin
        fail_message($sformatf("%s completed %0d messages", side_name[side], completed[side]));
      end
    end
    foreach (compared_beats[stream]) begin
      $display("%s: %0d compared", stream_name[stream], compared_beats[stream]);
    end
    if (compared_beats[HeldStream] < HeldMinimum
        || compared_beats[RandomStream] < HeldMinimum) begin
      fail_message("too few held beats compared");
    end
    for (bin_e bin = bin_e'(0); bin < BinCount; bin = bin.next()) begin
      if (bin_hits[bin] == 0) begin
        fail_message($sformatf("stimulus %s never seen", bin.name()));
      end else begin
        $display("stimulus %s seen %0d times", bin.name(), bin_hits[bin]);
      end
    end
    $display("framer: %0d resets, %0d cycles, %0d failures", resets_applied, cycle, failed);

    if (failed != 0) begin
      $display("TEST FAILED");
      $fatal(1);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
