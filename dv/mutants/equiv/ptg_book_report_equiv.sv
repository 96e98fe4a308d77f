module ptg_book_report_equiv
  import ptg_pkg::*;
  import ptg_book_pkg::*;
(
    input  logic                                      clk,
    input  logic                                      rst_n,
    input  logic                                      push,
    input  book_context_t                             push_context,
    input  book_match_t                               push_same,
    input  logic                                      pop,
    input  logic                                      c1_valid,
    input  book_key_t                                 c1_key,
    input  bucket_t         [                    1:0] c1_bucket,
    input  logic                                      apply,
    input  book_candidate_t                           candidate,
    output book_context_t                             head_state,
    output book_match_t                               head_same,
    output logic            [     NOTIONAL_WIDTH-1:0] product_open,
    output logic            [     NOTIONAL_WIDTH-1:0] product_pending,
    output logic                                      prefetch_valid,
    output logic                                      prefetch_found,
    output logic            [   ACCOUNT_ID_WIDTH-1:0] prefetch_account,
    output logic            [INSTRUMENT_ID_WIDTH-1:0] prefetch_instrument,
    output side_e                                     prefetch_side
);

  localparam int QueueDepth = REPORT_QUEUE_DEPTH;
  localparam int CountWidth = $clog2(QueueDepth + 1);

  // reset in the first cycle, so that both designs start alike
  logic started = 1'b0;
  logic reset_n;

  always_ff @(posedge clk) started <= 1'b1;

  assign reset_n = rst_n && started;

  // The book pops only a queued report and pushes only into room, as the bound checker asserts.
  logic [CountWidth-1:0] queued;
  logic                  pop_ready;
  logic                  push_ready;

  assign pop_ready  = pop && queued != '0;
  assign push_ready = push && (queued != CountWidth'(QueueDepth) || pop_ready);

  always_ff @(posedge clk) begin
    if (!reset_n) begin
      queued <= '0;
    end else begin
      queued <= queued - CountWidth'(pop_ready) + CountWidth'(push_ready);
    end
  end

  // report queue under test
  book_context_t head_raw;
  book_match_t   same_raw;
  ptg_prefetch_if prefetch ();

  ptg_book_report u_report (
      .clk            (clk),
      .rst_n          (reset_n),
      .push           (push_ready),
      .push_context   (push_context),
      .push_same      (push_same),
      .pop            (pop_ready),
      .c1_valid       (c1_valid),
      .c1_key         (c1_key),
      .c1_bucket      (c1_bucket),
      .apply          (apply),
      .candidate      (candidate),
      .head_state     (head_raw),
      .head_same      (same_raw),
      .product_open   (product_open),
      .product_pending(product_pending),
      .prefetch       (prefetch)
  );

  // The head counts only while a report is queued. It is cut into parts of 64 bits, so that eqy
  // proves each part in a partition of its own.
  localparam int HeadWidth = $bits(book_context_t);
  localparam int PartWidth = 64;
  localparam int Parts = (HeadWidth + PartWidth - 1) / PartWidth;

  for (genvar part = 0; part < Parts; part++) begin : g_head
    localparam int Low = part * PartWidth;
    localparam int Width = HeadWidth - Low < PartWidth ? HeadWidth - Low : PartWidth;

    logic [Width-1:0] bits;

    assign bits = queued != '0 ? head_raw[Low+:Width] : '0;
    assign head_state[Low+:Width] = bits;
  end

  assign head_same           = queued != '0 ? same_raw : '0;
  assign prefetch_valid      = prefetch.valid;
  assign prefetch_found      = prefetch.found;
  assign prefetch_account    = prefetch.account;
  assign prefetch_instrument = prefetch.instrument;
  assign prefetch_side       = prefetch.side;

endmodule
