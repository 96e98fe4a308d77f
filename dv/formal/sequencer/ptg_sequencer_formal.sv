module ptg_sequencer_formal
  import ptg_pkg::*;
(
    input logic                         clk,
    input logic                         rst_n,
    input logic                         order_wanted,
    input logic                         report_wanted,
    input logic                         host_wanted,
    input logic [                  1:0] host_target,
    input logic                         host_write,
    input logic                         host_session_table,
    input logic                         host_answer,
    input logic                         verdict_release,
    input logic [                  4:0] result_flags,
    input logic [TABLE_INDEX_WIDTH-1:0] parity_index
);

  localparam int OrderDelay = C_COMMIT - 1;
  localparam int ReportDelay = T_R - 1;
  localparam int HostDelay = HOST_COMMIT_AFTER_REQUEST;
  localparam int MaxWait = 8;
  localparam int QueueDepth = 4;
  localparam int CountWidth = 4;
  localparam int AgeWidth = 4;

  ptg_frame_if order_frame ();
  ptg_frame_if report_frame ();
  ptg_table_if exposure_table ();
  ptg_table_if position_table ();
  ptg_table_if throttle_table ();
  ptg_verdict_if verdict ();
  ptg_result_if book_result ();
  ptg_result_if exposure_result ();
  ptg_result_if position_result ();
  ptg_result_if throttle_result ();
  ptg_commit_if commit ();
  ptg_report_event_if report_event ();
  ptg_parity_if report_parity ();
  ptg_kill_host_if kill_raise ();

  ptg_sequencer u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .order_frame    (order_frame),
      .report_frame   (report_frame),
      .exposure_table (exposure_table),
      .position_table (position_table),
      .throttle_table (throttle_table),
      .verdict        (verdict),
      .book_result    (book_result),
      .exposure_result(exposure_result),
      .position_result(position_result),
      .throttle_result(throttle_result),
      .commit         (commit),
      .report_event   (report_event),
      .report_parity  (report_parity),
      .kill_raise     (kill_raise)
  );

  ptg_formal_reset u_reset (
      .clk    (clk),
      .rst_n  (rst_n),
      .started()
  );

  // order starts and report framing results, each at least MSG_SPACING cycles apart
  logic [MSG_SPACING-2:0] order_recent;
  logic [MSG_SPACING-2:0] report_recent;
  logic                   order_start;
  logic                   report_done;

  assign order_start = order_wanted && order_recent == '0;
  assign report_done = report_wanted && report_recent == '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      order_recent  <= '0;
      report_recent <= '0;
    end else begin
      order_recent  <= {order_recent[MSG_SPACING-3:0], order_start};
      report_recent <= {report_recent[MSG_SPACING-3:0], report_done};
    end
  end

  assign order_frame.start  = order_start;
  assign report_frame.done  = report_done;

  // Host: one table access at a time, held until its ack. The access unit raises the next
  // request no earlier than three cycles after an ack, and a state write is acknowledged
  // three cycles after its commit, once applied.
  localparam int AckAfterCommit = 3;
  localparam int RequestAfterAck = 3;
  localparam int HostCountWidth = 2;

  logic                      host_active;
  logic                      host_active_before;
  logic                      host_is_write;
  logic                      host_write_open;
  logic                      host_ack;
  logic                      host_rise;
  logic [               1:0] host_unit;
  table_e                    host_table;
  logic                      host_commit;
  logic [HostCountWidth-1:0] since_commit;
  logic [HostCountWidth-1:0] since_ack;
  logic                      write_ack_due;

  assign host_commit = rst_n && commit.c0 && commit.source == SOURCE_HOST;
  assign write_ack_due = !host_write_open && since_commit == HostCountWidth'(AckAfterCommit);
  assign host_ack = host_active && host_answer && (!host_is_write || write_ack_due);
  assign host_rise = host_active && !host_active_before;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      host_active        <= 1'b0;
      host_active_before <= 1'b0;
      host_write_open    <= 1'b0;
      since_commit       <= '0;
      since_ack          <= HostCountWidth'(RequestAfterAck);
    end else begin
      host_active_before <= host_active;
      if (host_ack) begin
        host_active <= 1'b0;
        since_ack   <= HostCountWidth'(1);
      end else if (!host_active && since_ack == HostCountWidth'(RequestAfterAck) && host_wanted
          && host_target != 2'd3) begin
        host_active     <= 1'b1;
        host_unit       <= host_target;
        host_is_write   <= host_write;
        host_write_open <= host_write;
        host_table      <= host_target == 2'd0 ? TABLE_ACCOUNT_EXPOSURE
            : host_target == 2'd1 ? TABLE_POSITION
            : host_session_table ? TABLE_SESSION_THROTTLE : TABLE_ACCOUNT_THROTTLE;
      end else if (since_ack != HostCountWidth'(RequestAfterAck)) begin
        since_ack <= since_ack + 1'b1;
      end
      if (host_commit) begin
        host_write_open <= 1'b0;
        since_commit    <= HostCountWidth'(1);
      end else if (!host_write_open && since_commit != HostCountWidth'(AckAfterCommit)) begin
        since_commit <= since_commit + 1'b1;
      end
    end
  end

  assign exposure_table.request  = host_active && host_unit == 2'd0;
  assign position_table.request  = host_active && host_unit == 2'd1;
  assign throttle_table.request  = host_active && host_unit == 2'd2;
  assign exposure_table.write    = host_is_write;
  assign position_table.write    = host_is_write;
  assign throttle_table.write    = host_is_write;
  assign exposure_table.ack      = host_ack && host_unit == 2'd0;
  assign position_table.ack      = host_ack && host_unit == 2'd1;
  assign throttle_table.ack      = host_ack && host_unit == 2'd2;
  assign exposure_table.table_id = TABLE_ACCOUNT_EXPOSURE;
  assign position_table.table_id = TABLE_POSITION;
  assign throttle_table.table_id = host_table;

  // results, which do not steer the commit schedule
  assign verdict.valid                = 1'b1;
  assign verdict.release_message      = verdict_release;
  assign book_result.parity_error     = result_flags[0];
  assign book_result.kind             = '0;
  assign book_result.invalid          = result_flags[1];
  assign book_result.unknown          = result_flags[2];
  assign book_result.parity_table     = TABLE_ORDER_STORE;
  assign book_result.parity_index     = parity_index;
  assign book_result.account          = '0;
  assign exposure_result.parity_error = result_flags[3];
  assign exposure_result.parity_table = TABLE_ACCOUNT_EXPOSURE;
  assign exposure_result.parity_index = parity_index;
  assign position_result.parity_error = result_flags[4];
  assign position_result.parity_table = TABLE_POSITION;
  assign position_result.parity_index = parity_index;
  assign throttle_result.parity_error = 1'b0;
  assign throttle_result.parity_table = TABLE_ACCOUNT_THROTTLE;
  assign throttle_result.parity_index = parity_index;

  // ready cycles, from the strobes at the ports
  logic [ReportDelay-1:0] report_ready_pipe;
  logic [  HostDelay-1:0] host_ready_pipe;
  table_e                 host_table_pipe [HostDelay];
  logic [ OrderDelay-1:0] order_pipe;
  logic                   report_ready;
  logic                   host_ready;
  table_e                 ready_table;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      report_ready_pipe <= '0;
      host_ready_pipe   <= '0;
      order_pipe        <= '0;
    end else begin
      report_ready_pipe <= {report_ready_pipe[ReportDelay-2:0], report_done};
      host_ready_pipe   <= {host_ready_pipe[HostDelay-2:0], host_rise && host_is_write};
      order_pipe        <= {order_pipe[OrderDelay-2:0], order_start};
    end
  end

  always_ff @(posedge clk) begin
    host_table_pipe[0] <= host_table;
    for (int stage = 1; stage < HostDelay; stage++) begin
      host_table_pipe[stage] <= host_table_pipe[stage-1];
    end
  end

  assign report_ready = report_ready_pipe[ReportDelay-1];
  assign host_ready   = host_ready_pipe[HostDelay-1];
  assign ready_table  = host_table_pipe[HostDelay-1];

  // commit spacing and order commits
  logic c0_before;
  logic order_commit;
  logic served;

  assign order_commit = commit.c0 && commit.source == SOURCE_ORDER;
  assign served = commit.c0 && commit.source != SOURCE_ORDER;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      c0_before <= 1'b0;
    end else begin
      c0_before <= commit.c0;
    end
  end

  always_comb begin
    if (rst_n) begin
      assert (!(commit.c0 && c0_before));
      assert (order_commit == order_pipe[OrderDelay-1]);
      assert (!served || commit.source == SOURCE_REPORT || commit.source == SOURCE_HOST);
    end
  end

  // operations ready and not yet committed
  logic [CountWidth-1:0] waiting;
  logic [CountWidth-1:0] waiting_now;
  logic [CountWidth-1:0] queued_soon;

  assign waiting_now = waiting + CountWidth'(report_ready) + CountWidth'(host_ready);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      waiting <= '0;
    end else begin
      waiting <= waiting_now - CountWidth'(served);
    end
  end

  // The queue takes an operation two cycles ahead of its ready cycle, so those count as queued.
  assign queued_soon = waiting_now - CountWidth'(served)
      + CountWidth'(report_ready_pipe[ReportDelay-2]) + CountWidth'(report_ready_pipe[ReportDelay-3])
      + CountWidth'(host_ready_pipe[HostDelay-2]) + CountWidth'(host_rise && host_is_write);

  always_comb begin
    if (rst_n) begin
      assert (!served || waiting_now != '0);
      assert (queued_soon <= CountWidth'(QueueDepth));
    end
  end

  // Every waiting operation is kept with its age, and each commit must serve the oldest one,
  // which must not wait beyond MaxWait. A report goes ahead of a host write ready in the same
  // cycle.
  typedef struct packed {
    logic                host;
    table_e              host_table;
    logic [AgeWidth-1:0] age;
  } ready_op_t;

  ready_op_t ready_ops      [QueueDepth];
  ready_op_t ready_ops_now  [QueueDepth];
  ready_op_t oldest;

  always_comb begin
    for (int slot = 0; slot < QueueDepth; slot++) begin
      ready_ops_now[slot] = ready_ops[slot];
      if (report_ready && CountWidth'(unsigned'(slot)) == waiting) begin
        ready_ops_now[slot] = '{host: 1'b0, host_table: TABLE_ACCOUNT_EXPOSURE, age: '0};
      end
      if (host_ready && CountWidth'(unsigned'(slot)) == waiting + CountWidth'(report_ready)) begin
        ready_ops_now[slot] = '{host: 1'b1, host_table: ready_table, age: '0};
      end
    end
  end

  assign oldest = ready_ops_now[0];

  always_ff @(posedge clk) begin
    for (int slot = 0; slot < QueueDepth; slot++) begin
      if (served && slot < QueueDepth - 1) begin
        ready_ops[slot] <= ready_ops_now[slot+1];
        ready_ops[slot].age <= ready_ops_now[slot+1].age + 1'b1;
      end else if (!served) begin
        ready_ops[slot] <= ready_ops_now[slot];
        ready_ops[slot].age <= ready_ops_now[slot].age + 1'b1;
      end
    end
  end

  always_comb begin
    if (rst_n && waiting_now != '0) begin
      if (served) begin
        assert (commit.source == (oldest.host ? SOURCE_HOST : SOURCE_REPORT));
        if (oldest.host) begin
          assert (commit.host_table == oldest.host_table);
        end
      end else begin
        assert (oldest.age < AgeWidth'(MaxWait));
      end
    end
  end

endmodule
