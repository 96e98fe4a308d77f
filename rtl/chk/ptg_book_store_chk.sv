module ptg_book_store_chk #(
    parameter  int QUEUE_DEPTH = 4,
    localparam int CountWidth  = $clog2(QUEUE_DEPTH + 1)
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  init_start,
    input logic                  init_done,
    input logic                  sweep_active,
    input logic                  order_read,
    input logic                  report_read,
    input logic                  order_hold,
    input logic                  host_read,
    input logic                  host_hold,
    input logic                  host_valid,
    input logic                  read_valid,
    input logic                  write,
    input logic                  write_issue,
    input logic                  read_issue,
    input logic [CountWidth-1:0] queue_count,
    input logic                  walk_issue,
    input logic                  walk_valid
);

  localparam int DrainLimit = 8;
  localparam int HostLimit = 16;

  // cycles since reset
  int reset_age;

  ptg_reset_age #(.LIMIT(4)) u_reset_age (.clk, .rst_n, .age(reset_age));

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // lookups
  lookups_after_sweep :
  assert property ((order_read || report_read || write) |-> !sweep_active && !init_start);

  one_held_order :
  assert property (order_read |-> !order_hold);

  // a report read goes at once, and an order read that meets one waits a cycle
  report_read_returns :
  assert property (report_read |-> ##3 read_valid);

  order_read_returns :
  assert property (order_read |-> ##[3:4] read_valid);

  // a queued write never shares a cycle with a read, so every read sees it either in the RAM
  // or in the queue
  write_apart_from_reads :
  assert property (write_issue |-> !read_issue);

  queue_drains :
  assert property (queue_count != '0 |-> ##[0:DrainLimit] write_issue);

  // host reads, one at a time
  host_one_at_a_time :
  assert property (host_read |-> !host_hold);

  host_returns :
  assert property (host_read |-> ##[3:HostLimit] host_valid);

  // walker reads take only cycles that nothing else wants
  walk_read_alone :
  assert property (walk_issue |-> !read_issue && !write_issue && !sweep_active
      && queue_count == '0);

  walk_read_returns :
  assert property (walk_issue |-> ##4 walk_valid);

  walk_answer_of_read :
  assert property (reset_age >= 4 && walk_valid |-> $past(walk_issue, 4));

  // init
  done_held :
  assert property (init_done && !init_start |=> init_done);

endmodule

bind ptg_book_store ptg_book_store_chk #(
    .QUEUE_DEPTH(QueueDepth)
) u_ptg_book_store_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .init_start  (init_start),
    .init_done   (init_done),
    .sweep_active(sweep_active),
    .order_read  (order_read),
    .report_read (report_read),
    .order_hold  (order_hold),
    .host_read   (host_read),
    .host_hold   (host_hold),
    .host_valid  (host_valid),
    .read_valid  (read_valid),
    .write       (write),
    .write_issue (write_issue),
    .read_issue  (order_issue || report_issue || host_issue),
    .queue_count (queue_count),
    .walk_issue  (walk_issue),
    .walk_valid  (walk_valid)
);
