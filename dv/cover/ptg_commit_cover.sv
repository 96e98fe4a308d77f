module ptg_commit_cover
  import ptg_pkg::*;
(
    input logic       clk,
    input logic       rst_n,
    input logic       c0,
    input source_e    source,
    input logic       report_push,
    input logic       host_push,
    input logic       serve,
    input logic [2:0] queue_count,
    input logic [2:0] orders_near
);

  logic order_commit;
  logic report_commit;
  logic host_commit;
  logic waiting;

  assign order_commit = c0 && source == SOURCE_ORDER;
  assign report_commit = c0 && source == SOURCE_REPORT;
  assign host_commit = c0 && source == SOURCE_HOST;
  assign waiting = queue_count != '0 && !serve;

  report_commit_seen :
  cover property (@(posedge clk) disable iff (!rst_n) report_commit);

  host_commit_seen :
  cover property (@(posedge clk) disable iff (!rst_n) host_commit);

  report_host_tie :
  cover property (@(posedge clk) disable iff (!rst_n) report_push && host_push);

  wait_for_order :
  cover property (@(posedge clk) disable iff (!rst_n) waiting && orders_near != '0);

  wait_for_commit :
  cover property (@(posedge clk) disable iff (!rst_n) waiting && orders_near == '0 && c0);

  two_waiting :
  cover property (@(posedge clk) disable iff (!rst_n) queue_count >= 3'd2);

  // four barred cycles in a row is the longest run the commit rule allows
  long_wait :
  cover property (@(posedge clk) disable iff (!rst_n) waiting [* 4]);

  // served commits packed against order commits
  report_after_order :
  cover property (@(posedge clk) disable iff (!rst_n) order_commit ##2 report_commit);

  order_after_report :
  cover property (@(posedge clk) disable iff (!rst_n) report_commit ##2 order_commit);

  host_after_report :
  cover property (@(posedge clk) disable iff (!rst_n) report_commit ##2 host_commit);

endmodule

bind ptg_sequencer ptg_commit_cover u_commit_cover (
    .clk        (clk),
    .rst_n      (rst_n),
    .c0         (commit.c0),
    .source     (commit.source),
    .report_push(report_push),
    .host_push  (host_push),
    .serve      (serve),
    .queue_count(3'(queue_count)),
    .orders_near(order_ahead[2:0])
);
