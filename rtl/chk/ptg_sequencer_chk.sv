module ptg_sequencer_chk
  import ptg_pkg::*;
#(
    parameter int QUEUE_DEPTH = 4
) (
    input logic    clk,
    input logic    rst_n,
    input logic    order_start,
    input logic    report_done,
    input logic    exposure_push,
    input logic    position_push,
    input logic    throttle_push,
    input table_e  push_table,
    input logic    report_push,
    input logic    host_push,
    input logic    serve,
    input logic    queue_head_host,
    input int      queue_count,
    input logic    c0,
    input source_e source,
    input table_e  host_table,
    input logic    apply_valid,
    input logic    verdict_valid,
    input logic    book_valid,
    input source_e book_source,
    input logic    exposure_valid,
    input source_e exposure_source,
    input logic    position_valid,
    input source_e position_source,
    input logic    throttle_valid,
    input source_e throttle_source,
    input logic    report_extracted,
    input logic    report_unknown,
    input logic    report_invalid,
    input logic    parity_event,
    input logic    kill_raise
);

  localparam int OrderDelay = C_COMMIT - 1;
  localparam int ReportDelay = T_R - 1;
  localparam int MaxWait = 8;

  // cycles since reset, saturating beyond the longest delay
  int reset_age;

  ptg_reset_age #(.LIMIT(T_R + 1)) u_reset_age (.clk, .rst_n, .age(reset_age));

  // commit spacing and order commits
  commits_apart :
  assert property (@(posedge clk) disable iff (!rst_n) c0 |=> !c0);

  // the 24-cycle $past is the commit schedule under check
  /* verilator lint_off TICKCOUNT */
  order_commit_on_time :
  assert property (@(posedge clk) disable iff (!rst_n)
      order_start |-> ##OrderDelay c0 && source == SOURCE_ORDER);

  order_commit_has_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      c0 && source == SOURCE_ORDER |-> reset_age > OrderDelay && $past(
      order_start, OrderDelay
  ));
  /* verilator lint_on TICKCOUNT */

  other_commit_clear_of_orders :
  assert property (@(posedge clk) disable iff (!rst_n)
      reset_age >= 1 && c0 && source != SOURCE_ORDER |-> !$past(
      c0 && source == SOURCE_ORDER
  ) ##1 !(c0 && source == SOURCE_ORDER));

  // queue
  one_host_push :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {exposure_push, position_push, throttle_push}
  ));

  host_push_table :
  assert property (@(posedge clk) disable iff (!rst_n) host_push |->
      (exposure_push && push_table == TABLE_ACCOUNT_EXPOSURE)
      || (position_push && push_table == TABLE_POSITION)
      || (throttle_push && (push_table == TABLE_ACCOUNT_THROTTLE
          || push_table == TABLE_SESSION_THROTTLE)));

  queue_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) queue_count <= QUEUE_DEPTH);

  queue_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      queue_count - int'(serve) + int'(report_push) + int'(host_push) <= QUEUE_DEPTH);

  serve_has_entry :
  assert property (@(posedge clk) disable iff (!rst_n) serve |-> queue_count > 0);

  serve_announced :
  assert property (@(posedge clk) disable iff (!rst_n) serve |=> c0 && source == ($past(
      queue_head_host
  ) ? SOURCE_HOST : SOURCE_REPORT));

  // ready cycles of the waiting operations, kept here independently of the queue
  typedef struct {
    logic   host;
    table_e host_table;
    int     ready;
  } ready_t;

  ready_t ready_queue[$];
  int now;
  logic report_ready_pipe[ReportDelay];
  logic [HOST_COMMIT_AFTER_REQUEST-1:0] host_ready_pipe;
  table_e host_table_pipe[HOST_COMMIT_AFTER_REQUEST];

  // a model of the ready order, so it keeps a queue and uses blocking assignments
  always @(posedge clk) begin
    if (!rst_n) begin
      now <= 0;
      ready_queue.delete();
      host_ready_pipe <= '0;
      for (int i = 0; i < ReportDelay; i++) report_ready_pipe[i] <= 1'b0;
    end else begin
      ready_t entry;
      now <= now + 1;
      report_ready_pipe[0] <= report_done;
      for (int i = 1; i < ReportDelay; i++) report_ready_pipe[i] <= report_ready_pipe[i-1];
      host_ready_pipe <= {
        host_ready_pipe[HOST_COMMIT_AFTER_REQUEST-2:0],
        exposure_push || position_push || throttle_push
      };
      host_table_pipe[0] <= push_table;
      for (int i = 1; i < HOST_COMMIT_AFTER_REQUEST; i++) begin
        host_table_pipe[i] <= host_table_pipe[i-1];
      end
      if (report_ready_pipe[ReportDelay-1]) begin
        ready_queue.push_back('{host: 1'b0, host_table: TABLE_ACCOUNT_EXPOSURE, ready: now});
      end
      if (host_ready_pipe[HOST_COMMIT_AFTER_REQUEST-1]) begin
        ready_queue.push_back(
            '{host: 1'b1, host_table: host_table_pipe[HOST_COMMIT_AFTER_REQUEST-1], ready: now});
      end
      if (c0 && source != SOURCE_ORDER) begin
        commit_has_ready_operation : assert (ready_queue.size() != 0);
        if (ready_queue.size() != 0) begin
          entry = ready_queue.pop_front();
          commit_in_ready_order : assert (entry.host == (source == SOURCE_HOST));
          if (entry.host) begin
            commit_of_host_table : assert (host_table == entry.host_table);
          end
          commit_not_before_ready : assert (now >= entry.ready);
        end
      end
      if (ready_queue.size() != 0) begin
        wait_bounded : assert (now - ready_queue[0].ready <= MaxWait);
      end
    end
  end

  // results of every unit in C0 + 2
  logic    c1_valid;
  logic    c2_valid;
  source_e c1_source;
  source_e c2_source;

  always_ff @(posedge clk) begin
    c1_valid  <= rst_n && c0;
    c2_valid  <= rst_n && c1_valid;
    c1_source <= source;
    c2_source <= c1_source;
  end

  apply_in_c2 :
  assert property (@(posedge clk) disable iff (!rst_n) apply_valid == c2_valid);

  results_in_c2 :
  assert property (@(posedge clk) disable iff (!rst_n)
      c2_valid |-> book_valid && exposure_valid && position_valid && throttle_valid
          && book_source == c2_source && exposure_source == c2_source
          && position_source == c2_source && throttle_source == c2_source);

  verdict_with_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      c2_valid && c2_source == SOURCE_ORDER |-> verdict_valid);

  // report events only for reports, every report counted at its commit
  report_events_for_reports :
  assert property (@(posedge clk) disable iff (!rst_n)
      report_extracted || report_unknown || report_invalid || parity_event || kill_raise
      |-> c2_valid && c2_source == SOURCE_REPORT);

  report_counted :
  assert property (@(posedge clk) disable iff (!rst_n)
      c2_valid && c2_source == SOURCE_REPORT |-> report_extracted || report_invalid);

  unknown_or_invalid :
  assert property (@(posedge clk) disable iff (!rst_n)
      report_unknown |-> report_extracted && !report_invalid);

  parity_raises_kill :
  assert property (@(posedge clk) disable iff (!rst_n)
      parity_event == kill_raise && parity_event == (report_extracted && report_invalid));

  // age of every waiting operation, for the ready order and the wait limit in concurrent form
  localparam int AgeWidth = 4;

  typedef struct packed {
    logic                host;
    table_e              host_table;
    logic [AgeWidth-1:0] age;
  } aged_t;

  aged_t aged        [QUEUE_DEPTH];
  aged_t aged_now    [QUEUE_DEPTH];
  int    aged_count;
  int    aged_count_now;
  logic  report_ready;
  logic  host_ready;
  logic  served;

  assign report_ready = report_ready_pipe[ReportDelay-1];
  assign host_ready = host_ready_pipe[HOST_COMMIT_AFTER_REQUEST-1];
  assign served = c0 && source != SOURCE_ORDER;
  assign aged_count_now = aged_count + int'(report_ready) + int'(host_ready);

  always_comb begin
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      aged_now[i] = aged[i];
      if (report_ready && i == aged_count) begin
        aged_now[i] = '{host: 1'b0, host_table: TABLE_ACCOUNT_EXPOSURE, age: '0};
      end
      if (host_ready && i == aged_count + int'(report_ready)) begin
        aged_now[i] = '{
            host: 1'b1,
            host_table: host_table_pipe[HOST_COMMIT_AFTER_REQUEST-1],
            age: '0
        };
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aged_count <= 0;
    end else begin
      aged_count <= aged_count_now - int'(served);
      for (int i = 0; i < QUEUE_DEPTH; i++) begin
        if (!served) begin
          aged[i] <= aged_now[i];
          aged[i].age <= aged_now[i].age + 1'b1;
        end else if (i < QUEUE_DEPTH - 1) begin
          aged[i] <= aged_now[i+1];
          aged[i].age <= aged_now[i+1].age + 1'b1;
        end
      end
    end
  end

  ready_within_queue :
  assert property (@(posedge clk) disable iff (!rst_n) aged_count_now <= QUEUE_DEPTH);

  serve_only_ready :
  assert property (@(posedge clk) disable iff (!rst_n) served |-> aged_count_now != 0);

  serve_oldest :
  assert property (@(posedge clk) disable iff (!rst_n)
      served |-> source == (aged_now[0].host ? SOURCE_HOST : SOURCE_REPORT)
          && (!aged_now[0].host || host_table == aged_now[0].host_table));

  oldest_within_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
      aged_count_now != 0 && !served |-> aged_now[0].age < AgeWidth'(unsigned'(MaxWait)));

endmodule

bind ptg_sequencer ptg_sequencer_chk #(
    .QUEUE_DEPTH(QueueDepth)
) u_ptg_sequencer_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .order_start     (order_frame.start),
    .report_done     (report_frame.done),
    .exposure_push   (exposure_push),
    .position_push   (position_push),
    .throttle_push   (throttle_push),
    .push_table      (host_table),
    .report_push     (report_push),
    .host_push       (host_push),
    .serve           (serve),
    .queue_head_host (queue[0].host),
    .queue_count     (int'(queue_count)),
    .c0              (commit.c0),
    .source          (commit.source),
    .host_table      (commit.host_table),
    .apply_valid     (commit.apply_valid),
    .verdict_valid   (verdict.valid),
    .book_valid      (book_result.valid),
    .book_source     (book_result.source),
    .exposure_valid  (exposure_result.valid),
    .exposure_source (exposure_result.source),
    .position_valid  (position_result.valid),
    .position_source (position_result.source),
    .throttle_valid  (throttle_result.valid),
    .throttle_source (throttle_result.source),
    .report_extracted(report_event.extracted),
    .report_unknown  (report_event.unknown),
    .report_invalid  (report_event.invalid),
    .parity_event    (report_parity.event_valid),
    .kill_raise      (kill_raise.raise)
);
