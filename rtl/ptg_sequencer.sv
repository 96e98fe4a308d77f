module ptg_sequencer
  import ptg_pkg::*;
#(
    parameter bit RATIO_EN = 1'b1
) (
    input logic clk,
    input logic rst_n,

    ptg_frame_if.sink          order_frame,
    ptg_frame_if.sink          report_frame,
    ptg_table_if.monitor       exposure_table,
    ptg_table_if.monitor       position_table,
    ptg_table_if.monitor       throttle_table,
    ptg_verdict_if.sink        verdict,
    ptg_result_if.merge        book_result,
    ptg_result_if.merge        exposure_result,
    ptg_result_if.merge        position_result,
    ptg_result_if.merge        throttle_result,
    ptg_commit_if.sequencer    commit,
    ptg_report_event_if.source report_event,
    ptg_parity_if.source       report_parity,
    ptg_kill_host_if.raiser    kill_raise
);

  // order_frame.start is in c1 and the order commits in c25
  localparam int OrderLead = C_COMMIT - 1;

  // report_frame.done is in r_sched + 1 and the report is ready in r_sched + T_R
  localparam int ReportLead = T_R - 1;

  // A waiting operation enters the queue two cycles before its ready cycle, so that the pick for
  // the next cycle works from registered entries only.
  localparam int PushLead = 2;
  localparam int ReportPipeDepth = ReportLead - PushLead;

  localparam int QueueDepth = 4;
  localparam int CountWidth = $clog2(QueueDepth + 1);

  if (HOST_COMMIT_AFTER_REQUEST != PushLead) begin : g_host_lead_mismatch
    $error("ptg_sequencer: host writes must be ready PushLead cycles after their request");
  end

  typedef struct packed {
    logic   host;
    table_e host_table;
  } waiting_t;

  // orders ahead: order_ahead[i] is set in cycle t when an order commits in t + i
  logic [OrderLead-1:0] order_ahead;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      order_ahead <= '0;
    end else begin
      order_ahead <= {order_frame.start, order_ahead[OrderLead-1:1]};
    end
  end

  // reports: push two cycles before the ready cycle
  logic [ReportPipeDepth-1:0] report_pipe;
  logic                       report_push;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      report_pipe <= '0;
    end else begin
      report_pipe <= {report_pipe[ReportPipeDepth-2:0], report_frame.done};
    end
  end

  assign report_push = report_pipe[ReportPipeDepth-1];

  // host writes to the state tables: push in the cycle the request rises
  logic   exposure_pending;
  logic   position_pending;
  logic   throttle_pending;
  logic   exposure_push;
  logic   position_push;
  logic   throttle_push;
  logic   host_push;
  table_e host_table;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      exposure_pending <= 1'b0;
      position_pending <= 1'b0;
      throttle_pending <= 1'b0;
    end else begin
      exposure_pending <= exposure_table.request && !exposure_table.ack;
      position_pending <= position_table.request && !position_table.ack;
      throttle_pending <= throttle_table.request && !throttle_table.ack;
    end
  end

  assign exposure_push = exposure_table.request && exposure_table.write && !exposure_pending;
  assign position_push = position_table.request && position_table.write && !position_pending;
  assign throttle_push = throttle_table.request && throttle_table.write && !throttle_pending;
  assign host_push = exposure_push || position_push || throttle_push;

  always_comb begin
    if (exposure_push) begin
      host_table = TABLE_ACCOUNT_EXPOSURE;
    end else if (position_push) begin
      host_table = TABLE_POSITION;
    end else begin
      host_table = throttle_table.table_id;
    end
  end

  // waiting reports and host writes in ready order, a report first on a tie
  waiting_t [QueueDepth-1:0] queue;
  logic [CountWidth-1:0] queue_count;
  logic serve;
  logic [CountWidth-1:0] kept_count;
  waiting_t host_entry;
  waiting_t report_entry;

  assign host_entry.host = 1'b1;
  assign host_entry.host_table = host_table;
  assign report_entry.host = 1'b0;
  assign report_entry.host_table = TABLE_ACCOUNT_EXPOSURE;

  assign kept_count = queue_count - CountWidth'(serve);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queue_count <= '0;
    end else begin
      queue_count <= kept_count + CountWidth'(report_push) + CountWidth'(host_push);
    end
  end

  waiting_t [QueueDepth-1:0] queue_next;

  always_comb begin
    queue_next = serve ? queue >> $bits(waiting_t) : queue;
    for (int i = 0; i < QueueDepth; i++) begin
      if (report_push && CountWidth'(unsigned'(i)) == kept_count) begin
        queue_next[i] = report_entry;
      end
      if (host_push && CountWidth'(unsigned'(i)) == kept_count + CountWidth'(report_push)) begin
        queue_next[i] = host_entry;
      end
    end
  end

  always_ff @(posedge clk) begin
    queue <= queue_next;
  end

  // pick for the next cycle: no order commit in it or next to it, no commit in this cycle
  logic free_next;

  assign free_next = order_ahead[2:0] == '0 && !commit.c0;
  assign serve = queue_count != '0 && free_next;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      commit.c0 <= 1'b0;
    end else begin
      commit.c0 <= order_ahead[1] || serve;
    end
  end

  always_ff @(posedge clk) begin
    if (order_ahead[1]) begin
      commit.source     <= SOURCE_ORDER;
      commit.host_table <= TABLE_ACCOUNT_EXPOSURE;
    end else begin
      commit.source     <= queue[0].host ? SOURCE_HOST : SOURCE_REPORT;
      commit.host_table <= queue[0].host_table;
    end
  end

  // C0 + 1 and C0 + 2
  logic    c1_valid;
  source_e c1_source;
  logic    c2_valid;
  source_e c2_source;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      c1_valid <= 1'b0;
      c2_valid <= 1'b0;
    end else begin
      c1_valid <= commit.c0;
      c2_valid <= c1_valid;
    end
  end

  always_ff @(posedge clk) begin
    c1_source <= commit.source;
    c2_source <= c1_source;
  end

  // report decision in C0 + 2, from the registered results
  // A report uses its exposure and position entries, and a fill its account config and account
  // throttle entries, only when it applies to its order, so their parity counts only for a report
  // that the book did not mark unknown.
  logic report_done;
  logic report_valid;
  logic book_bad;
  logic exposure_bad;
  logic position_bad;
  logic throttle_bad;
  logic state_bad;
  logic report_bad;
  logic report_apply;

  assign report_done = c2_valid && c2_source == SOURCE_REPORT;
  assign report_valid = !book_result.invalid;
  assign book_bad = book_result.parity_error;
  assign exposure_bad = exposure_result.parity_error && !book_result.unknown;
  assign position_bad = position_result.parity_error && !book_result.unknown;
  assign throttle_bad = RATIO_EN && throttle_result.parity_error && !book_result.unknown;
  assign state_bad = exposure_bad || position_bad || throttle_bad;
  assign report_bad = report_valid && (book_bad || state_bad);
  assign report_apply = report_valid && !book_result.unknown && !book_bad && !state_bad;

  always_comb begin
    commit.apply_valid = c2_valid;
    case (c2_source)
      SOURCE_ORDER: commit.apply = c2_valid && verdict.valid && verdict.release_message;
      SOURCE_REPORT: commit.apply = c2_valid && report_apply;
      SOURCE_HOST: commit.apply = c2_valid;
      default: commit.apply = 1'b0;
    endcase
  end

  // report events, state parity event and kill raise
  assign report_event.extracted = report_done && report_valid;
  assign report_event.kind = book_result.kind;
  assign report_event.unknown = report_done && report_valid && book_result.unknown && !book_bad
      && !state_bad;
  assign report_event.invalid = report_done && (!report_valid || report_bad);

  assign report_parity.event_valid = report_done && report_bad;

  // logged entry, lowest table first
  ptg_parity_select #(
      .COUNT(4)
  ) u_parity_select (
      .flag({throttle_bad, exposure_bad, position_bad, book_bad}),
      .flag_table({
        throttle_result.parity_table,
        exposure_result.parity_table,
        position_result.parity_table,
        book_result.parity_table
      }),
      .flag_index({
        throttle_result.parity_index,
        exposure_result.parity_index,
        position_result.parity_index,
        book_result.parity_index
      }),
      .table_id(report_parity.table_id),
      .index(report_parity.index)
  );

  assign kill_raise.raise = report_done && report_bad;
  assign kill_raise.raise_global = book_bad;
  assign kill_raise.raise_account = book_result.account;

endmodule
