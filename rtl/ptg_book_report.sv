module ptg_book_report
  import ptg_pkg::*;
  import ptg_book_pkg::*;
(
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  logic                                     push,
    input  book_context_t                            push_context,
    input  book_match_t                              push_same,
    input  logic                                     pop,
    input  logic                                     c1_valid,
    input  book_key_t                                c1_key,
    input  bucket_t             [               1:0] c1_bucket,
    input  logic                                     apply,
    input  book_candidate_t                          candidate,
    output book_context_t                            head_state,
    output book_match_t                              head_same,
    output logic                [NOTIONAL_WIDTH-1:0] product_open,
    output logic                [NOTIONAL_WIDTH-1:0] product_pending,
           ptg_prefetch_if.book                      prefetch
);

  localparam int QueueDepth = REPORT_QUEUE_DEPTH;
  localparam int QueueCountWidth = $clog2(QueueDepth + 1);
  localparam int QueueIndexWidth = $clog2(QueueDepth);

  // prefetch strobe, one per report in report order
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      prefetch.valid <= 1'b0;
    end else begin
      prefetch.valid <= push;
    end
  end

  always_ff @(posedge clk) begin
    if (push) begin
      prefetch.found      <= push_context.found && !push_context.invalid;
      prefetch.account    <= push_context.entry.account;
      prefetch.instrument <= push_context.entry.instrument;
      prefetch.side       <= push_context.entry.side;
    end
  end

  // report queue, oldest at the head, every entry following the candidates
  book_context_t                       queue       [QueueDepth];
  book_match_t                         same        [QueueDepth];
  book_context_t                       snooped     [QueueDepth];
  book_match_t                         same_next   [QueueDepth];
  logic          [QueueCountWidth-1:0] queue_count;
  logic          [QueueCountWidth-1:0] queue_kept;

  assign queue_kept = queue_count - QueueCountWidth'(pop);

  always_comb begin
    for (int position = 0; position < QueueDepth; position++) begin
      snooped[position] = book_snoop(queue[position], apply, candidate, same[position]);
      same_next[position] = c1_valid ?
          book_compare(c1_key, c1_bucket, queue[position].key, queue[position].bucket) : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queue_count <= '0;
    end else begin
      queue_count <= queue_kept + QueueCountWidth'(push);
    end
  end

  always_ff @(posedge clk) begin
    for (int position = 0; position < QueueDepth; position++) begin
      if (pop && position < QueueDepth - 1) begin
        queue[position] <= snooped[position+1];
        same[position]  <= same_next[position+1];
      end else begin
        queue[position] <= snooped[position];
        same[position]  <= same_next[position];
      end
    end
    if (push) begin
      queue[queue_kept[QueueIndexWidth-1:0]] <= push_context;
      same[queue_kept[QueueIndexWidth-1:0]]  <= push_same;
    end
  end

  assign head_state = queue[0];
  assign head_same  = same[0];

  // The prices are registered before the multipliers, because their first stage negates and the
  // pushed context comes straight from the apply multiplexer of the lookup.
  logic                             launch;
  logic signed [   PRICE_WIDTH-1:0] launch_open_price;
  logic signed [   PRICE_WIDTH-1:0] launch_pending_price;
  logic        [QUANTITY_WIDTH-1:0] launch_quantity;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      launch <= 1'b0;
    end else begin
      launch <= push;
    end
  end

  always_ff @(posedge clk) begin
    if (push) begin
      launch_open_price    <= push_context.entry.price;
      launch_pending_price <= push_context.entry.pending_price;
      launch_quantity      <= push_context.quantity;
    end
  end

  // fill notional at the open and at the pending price
  logic                             open_valid;
  logic signed [NOTIONAL_WIDTH-1:0] open_signed;
  logic                             pending_valid;
  logic signed [NOTIONAL_WIDTH-1:0] pending_signed;

  ptg_mul_sat #(
      .TAG_WIDTH(1)
  ) u_open_mul (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_valid     (launch),
      .in_a         (launch_open_price),
      .in_b         (launch_quantity),
      .in_tag       (1'b0),
      .out_valid    (open_valid),
      .out_product  (open_signed),
      // a saturated product is the notional cap itself, and no tag is carried
      .out_saturated(),
      .out_tag      ()
  );

  ptg_mul_sat #(
      .TAG_WIDTH(1)
  ) u_pending_mul (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_valid     (launch),
      .in_a         (launch_pending_price),
      .in_b         (launch_quantity),
      .in_tag       (1'b0),
      .out_valid    (pending_valid),
      .out_product  (pending_signed),
      .out_saturated(),
      .out_tag      ()
  );

  // magnitudes, registered, then queued beside the reports
  logic                      magnitude_valid;
  logic [NOTIONAL_WIDTH-1:0] open_magnitude;
  logic [NOTIONAL_WIDTH-1:0] pending_magnitude;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      magnitude_valid <= 1'b0;
    end else begin
      magnitude_valid <= open_valid && pending_valid;
    end
  end

  always_ff @(posedge clk) begin
    open_magnitude    <= $unsigned(open_signed < 0 ? -open_signed : open_signed);
    pending_magnitude <= $unsigned(pending_signed < 0 ? -pending_signed : pending_signed);
  end

  // products queue, popped with its report
  logic [NOTIONAL_WIDTH-1:0] products_open   [QueueDepth];
  logic [NOTIONAL_WIDTH-1:0] products_pending[QueueDepth];
  logic [QueueCountWidth-1:0] product_count;
  logic [QueueCountWidth-1:0] product_kept;

  assign product_kept = product_count - QueueCountWidth'(pop);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      product_count <= '0;
    end else begin
      product_count <= product_kept + QueueCountWidth'(magnitude_valid);
    end
  end

  always_ff @(posedge clk) begin
    if (pop) begin
      for (int position = 0; position < QueueDepth - 1; position++) begin
        products_open[position]    <= products_open[position+1];
        products_pending[position] <= products_pending[position+1];
      end
    end
    if (magnitude_valid) begin
      products_open[product_kept[QueueIndexWidth-1:0]]    <= open_magnitude;
      products_pending[product_kept[QueueIndexWidth-1:0]] <= pending_magnitude;
    end
  end

  assign product_open    = products_open[0];
  assign product_pending = products_pending[0];

endmodule
