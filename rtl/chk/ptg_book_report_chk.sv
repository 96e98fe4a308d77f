module ptg_book_report_chk #(
    parameter  int QUEUE_DEPTH = 4,
    localparam int CountWidth  = $clog2(QUEUE_DEPTH + 1)
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  push,
    input logic                  pop,
    input logic                  prefetch_valid,
    input logic                  magnitude_valid,
    input logic [CountWidth-1:0] queue_count,
    input logic [CountWidth-1:0] queue_kept,
    input logic [CountWidth-1:0] product_count,
    input logic [CountWidth-1:0] product_kept
);

  localparam logic [CountWidth-1:0] QueueFull = CountWidth'(QUEUE_DEPTH);

  // cycles since reset
  int reset_age;

  ptg_reset_age #(.LIMIT(1)) u_reset_age (.clk, .rst_n, .age(reset_age));

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // report queue
  queue_never_overflows :
  assert property (push |-> queue_kept != QueueFull);

  pop_needs_report :
  assert property (pop |-> queue_count != '0);

  // the products of a report are queued before its commit
  pop_needs_products :
  assert property (pop |-> product_count != '0);

  products_never_overflow :
  assert property (magnitude_valid |-> product_kept != QueueFull);

  products_trail_reports :
  assert property (product_count <= queue_count);

  // one prefetch strobe per report
  prefetch_follows_push :
  assert property (push |=> prefetch_valid);

  prefetch_has_push :
  assert property (reset_age >= 1 && prefetch_valid |-> $past(push));

endmodule

bind ptg_book_report ptg_book_report_chk #(
    .QUEUE_DEPTH(QueueDepth)
) u_ptg_book_report_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .push           (push),
    .pop            (pop),
    .prefetch_valid (prefetch.valid),
    .magnitude_valid(magnitude_valid),
    .queue_count    (queue_count),
    .queue_kept     (queue_kept),
    .product_count  (product_count),
    .product_kept   (product_kept)
);
