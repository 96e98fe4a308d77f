module ptg_book_chk (
    input logic clk,
    input logic rst_n,
    input logic order_key_valid,
    input logic report_key_valid,
    input logic report_price_valid,
    input logic order_c0,
    input logic report_c0,
    input logic prefetch_valid,
    input logic request,
    input logic write,
    input logic table_index,
    input logic ack,
    input logic init_start,
    input logic init_done
);

  localparam int SpacingGap = ptg_pkg::MSG_SPACING - 1;
  localparam int OrderCommit = ptg_pkg::C_COMMIT - ptg_pkg::C_KEYS;
  localparam int ReportValidity = 5;
  localparam int PrefetchLate = 9;
  localparam int ReportCommitFirst = ptg_pkg::T_R - 7;
  localparam int ReportCommitLast = ReportCommitFirst + 8;
  localparam int HostLimit = 50;
  localparam int InitLimit = 2 * 65536;
  localparam int InitCountWidth = $clog2(InitLimit + 1);

  // order keys of the last cycles, and the length of the init sweep so far
  logic [   OrderCommit-1:0] key_history;
  logic                      init_running;
  logic [InitCountWidth-1:0] init_cycles;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      key_history  <= '0;
      init_running <= 1'b0;
      init_cycles  <= '0;
    end else begin
      key_history <= {key_history[OrderCommit-2:0], order_key_valid};
      if (init_start) begin
        init_running <= 1'b1;
        init_cycles  <= '0;
      end else if (init_done) begin
        init_running <= 1'b0;
      end else if (init_running) begin
        init_cycles <= init_cycles + 1'b1;
      end
    end
  end

  // cycles since reset
  int reset_age;

  ptg_reset_age #(.LIMIT(1)) u_reset_age (.clk, .rst_n, .age(reset_age));

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Orders and reports each arrive at most once per six cycles, which is what lets two lookups
  // per kind and one held read per RAM keep up.
  order_keys_spaced :
  assert property (order_key_valid |=> !order_key_valid [* SpacingGap]);

  report_keys_spaced :
  assert property (report_key_valid |=> !report_key_valid [* SpacingGap]);

  report_validity_follows_key :
  assert property (report_key_valid |-> ##ReportValidity report_price_valid);

  // an order commits eleven cycles after its keys
  order_commit_follows_key :
  assert property (order_key_valid |-> ##OrderCommit order_c0);

  order_commit_has_key :
  assert property (order_c0 |-> key_history[OrderCommit-1]);

  // a report commits between its ready cycle and eight cycles after
  report_commit_in_window :
  assert property (report_key_valid |-> ##[ReportCommitFirst:ReportCommitLast] report_c0);

  // prefetch by r_sched + 16, with the keys in r_sched + 7
  prefetch_in_time :
  assert property (report_key_valid |-> ##[1:PrefetchLate] prefetch_valid);

  // host reads of tables 9 and 12
  host_reads_only :
  assert property (request |-> !write && table_index);

  ack_while_requested :
  assert property (ack |-> request);

  access_completes :
  assert property (reset_age >= 1 && $rose(request) |-> ##[1:HostLimit] ack);

  init_finishes :
  assert property (init_running |-> init_cycles < InitCountWidth'(unsigned'(InitLimit)));

  done_held :
  assert property (init_done && !init_start |=> init_done);

endmodule

bind ptg_book ptg_book_chk u_ptg_book_chk (
    .clk(clk),
    .rst_n(rst_n),
    .order_key_valid(order_record.key_valid),
    .report_key_valid(report_record.key_valid),
    .report_price_valid(report_record.price_valid),
    .order_c0(order_c0),
    .report_c0(report_c0),
    .prefetch_valid(prefetch.valid),
    .request(table_access.request),
    .write(table_access.write),
    .table_index       (table_access.table_id == ptg_pkg::TABLE_ORDER_STORE
                        || table_access.table_id == ptg_pkg::TABLE_BOOK_INDEX),
    .ack(table_access.ack),
    .init_start(ctrl.init_start),
    .init_done(ctrl.init_done)
);
