module ptg_framer
  import ptg_pkg::*;
#(
    parameter bit ORDER_SIDE = 1'b1
) (
    input  logic                                    clk,
    input  logic                                    rst_n,
    input  logic                                    s_tvalid,
    output logic                                    s_tready,
    input  logic                [   DATA_WIDTH-1:0] s_tdata,
    input  logic                [   KEEP_WIDTH-1:0] s_tkeep,
    input  logic                                    s_tlast,
    input  logic                [SESSION_WIDTH-1:0] s_tuser,
    input  logic                [   TIME_WIDTH-1:0] time_ns,
           ptg_status_if.unit                       status,
           ptg_credit_if.framer                     credit,
           ptg_beat_if.source                       beat,
           ptg_frame_if.source                      frame
);

  localparam logic [BEAT_INDEX_WIDTH-1:0] LastIndex = BEAT_INDEX_WIDTH'(MAX_MSG_BEATS - 1);
  localparam logic [3:0] WaitAfterSchedule = 4'(MSG_SPACING - 1);
  localparam logic [3:0] WaitAtSchedule = 4'(MSG_SPACING);

  typedef enum logic [1:0] {
    STATE_IDLE    = 2'd0,
    STATE_RECEIVE = 2'd1,
    STATE_DISCARD = 2'd2
  } state_e;

  state_e                        state;
  logic   [BEAT_INDEX_WIDTH-1:0] next_index;
  logic   [   SESSION_WIDTH-1:0] session;

  // flow control
  logic                          in_message;
  logic                          spacing_ok;
  logic   [     MSG_SPACING-3:0] recent_start;
  logic                          consumers_ok;
  logic                          transfer;
  logic                          first_beat;

  assign in_message = state != STATE_IDLE;
  assign consumers_ok = ORDER_SIDE ? credit.egress_ok && credit.notice_ok && credit.audit_ok : 1'b1;

  // Only registers and rst_n feed s_tready. The credit flags are already registered by their owners
  // and are used in the cycle they are valid, so a drained egress FIFO opens the port in the next
  // cycle. rst_n closes the port in the first reset cycle, before the state has cleared.
  assign s_tready = rst_n && (in_message || (spacing_ok && status.ports_ready && consumers_ok));
  assign transfer = s_tvalid && s_tready;
  assign first_beat = transfer && !in_message;

  // spacing_ok is low from c1 to c5
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      recent_start <= '0;
      spacing_ok   <= 1'b0;
    end else begin
      recent_start <= {recent_start[MSG_SPACING-4:0], first_beat};
      spacing_ok   <= !first_beat && recent_start == '0;
    end
  end

  // beat rules
  logic [BEAT_INDEX_WIDTH-1:0] index;
  logic                        keep_full;
  logic                        keep_contiguous;
  logic                        session_changed;
  logic                        keep_bad;
  logic                        too_long;
  logic                        checking;
  logic                        beat_fault;
  logic                        gap_fault;
  logic                        fault;
  logic                        beat_good;

  assign index = in_message ? next_index : '0;
  assign keep_full = s_tkeep == '1;
  assign keep_contiguous = s_tkeep[0] && (s_tkeep & (s_tkeep + 1'b1)) == '0;
  assign session_changed = in_message && s_tuser != session;
  assign keep_bad = s_tlast ? !keep_contiguous : !keep_full;
  assign too_long = !s_tlast && index == LastIndex;

  assign checking = state != STATE_DISCARD;
  assign beat_fault = transfer && checking && (session_changed || keep_bad || too_long);
  assign gap_fault = ORDER_SIDE && state == STATE_RECEIVE && !s_tvalid;
  assign fault = beat_fault || gap_fault;
  assign beat_good = transfer && checking && !beat_fault;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= STATE_IDLE;
    end else if (transfer && s_tlast) begin
      state <= STATE_IDLE;
    end else if (fault) begin
      state <= STATE_DISCARD;
    end else if (first_beat) begin
      state <= STATE_RECEIVE;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      next_index <= '0;
    end else if (beat_good) begin
      next_index <= index + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (first_beat) begin
      session <= s_tuser;
    end
  end

  // message result
  logic [                 3:0] last_bytes;
  logic [BYTE_COUNT_WIDTH-1:0] message_bytes;
  logic                        finish;
  logic                        finish_fault;
  logic [BYTE_COUNT_WIDTH-1:0] finish_count;

  always_comb begin
    last_bytes = 4'd8;
    for (int unsigned lane = KEEP_WIDTH; lane > 0; lane--) begin
      if (!s_tkeep[lane-1]) last_bytes = 4'(lane - 1);
    end
  end

  assign message_bytes = {index, 3'b000} + BYTE_COUNT_WIDTH'(last_bytes);

  // An order result is final at its first fault, a report result only at tlast, because the
  // report timeline starts from the cycle of its tlast.
  if (ORDER_SIDE) begin : g_order_finish
    assign finish = checking && (fault || (transfer && s_tlast));
    assign finish_fault = fault;
  end else begin : g_report_finish
    assign finish = transfer && s_tlast;
    assign finish_fault = !checking || beat_fault;
  end

  assign finish_count = finish_fault ? '0 : message_bytes;

  // beat stream
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat.valid <= 1'b0;
    end else begin
      beat.valid <= beat_good;
    end
  end

  always_ff @(posedge clk) begin
    if (transfer) begin
      beat.sop     <= !in_message;
      beat.last    <= s_tlast;
      beat.data    <= s_tdata;
      beat.keep    <= s_tkeep;
      beat.index   <= index;
      beat.session <= in_message ? session : s_tuser;
    end
  end

  // message start
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      frame.start <= 1'b0;
    end else begin
      frame.start <= first_beat;
    end
  end

  always_ff @(posedge clk) begin
    if (first_beat) begin
      frame.start_session <= s_tuser;
      frame.start_time    <= time_ns;
      frame.start_bank    <= status.active_bank;
    end
  end

  // done event
  logic                        done_next;
  logic                        done_fault_next;
  logic [BYTE_COUNT_WIDTH-1:0] done_count_next;

  if (ORDER_SIDE) begin : g_order_done
    localparam int ResultDepth = (C_STATIC + MSG_SPACING - 1) / MSG_SPACING;
    localparam int PointerWidth = $clog2(ResultDepth) + 1;

    logic [C_STATIC-2:0] done_timer;
    logic [PointerWidth-1:0] write_pointer;
    logic [PointerWidth-1:0] read_pointer;
    logic [PointerWidth-2:0] write_slot;
    logic [PointerWidth-2:0] read_slot;
    logic [BYTE_COUNT_WIDTH-1:0] result_count[ResultDepth];
    logic result_fault[ResultDepth];
    logic result_empty;

    // bit k is set in c(k+1)
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        done_timer <= '0;
      end else begin
        done_timer <= {done_timer[C_STATIC-3:0], first_beat};
      end
    end

    // Results wait here in message order. Starts are 6 cycles apart, so at most four messages lie
    // between their result and their done in c24.
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        write_pointer <= '0;
        read_pointer  <= '0;
      end else begin
        if (finish) begin
          write_pointer <= write_pointer + 1'b1;
        end
        if (done_next) begin
          read_pointer <= read_pointer + 1'b1;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (finish) begin
        result_count[write_slot] <= finish_count;
        result_fault[write_slot] <= finish_fault;
      end
    end

    // a message whose result arrives in c23 bypasses the queue
    assign write_slot = write_pointer[PointerWidth-2:0];
    assign read_slot = read_pointer[PointerWidth-2:0];
    assign result_empty = write_pointer == read_pointer;
    assign done_next = done_timer[C_STATIC-2];
    assign done_count_next = result_empty ? finish_count : result_count[read_slot];
    assign done_fault_next = result_empty ? finish_fault : result_fault[read_slot];
  end else begin : g_report_done
    logic [3:0] schedule_wait;
    logic pending;
    logic pending_fault;
    logic [BYTE_COUNT_WIDTH-1:0] pending_count;

    // schedule_wait counts down to the previous r_sched + 6
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        schedule_wait <= '0;
      end else if (finish) begin
        schedule_wait <= schedule_wait + WaitAfterSchedule;
      end else if (schedule_wait != '0) begin
        schedule_wait <= schedule_wait - 1'b1;
      end
    end

    // One pending done is enough. With first beats 6 cycles apart, r_sched of a report is below
    // the first beat of the next one, so a done is issued before the next tlast can arrive.
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        pending <= 1'b0;
      end else if (finish && schedule_wait != '0) begin
        pending <= 1'b1;
      end else if (done_next) begin
        pending <= 1'b0;
      end
    end

    always_ff @(posedge clk) begin
      if (finish) begin
        pending_count <= finish_count;
        pending_fault <= finish_fault;
      end
    end

    assign done_next = (finish && schedule_wait == '0)
        || (pending && schedule_wait == WaitAtSchedule);
    assign done_count_next = pending ? pending_count : finish_count;
    assign done_fault_next = pending ? pending_fault : finish_fault;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      frame.done <= 1'b0;
    end else begin
      frame.done <= done_next;
    end
  end

  always_ff @(posedge clk) begin
    if (done_next) begin
      frame.byte_count <= done_count_next;
      frame.fault      <= done_fault_next;
    end
  end

endmodule
