module ptg_book_report_miter
  import ptg_pkg::*;
  import ptg_book_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic                  push,
    input book_context_t         push_context,
    input book_match_t           push_same,
    input logic                  pop,
    input logic                  c1_valid,
    input book_key_t             c1_key,
    input bucket_t         [1:0] c1_bucket,
    input logic                  apply,
    input book_candidate_t       candidate
);

  localparam int QueueDepth = REPORT_QUEUE_DEPTH;
  localparam int CountWidth = $clog2(QueueDepth + 1);

  // original and faulty copy on the same inputs
  book_context_t                      gold_head;
  book_match_t                        gold_same;
  logic          [NOTIONAL_WIDTH-1:0] gold_open;
  logic          [NOTIONAL_WIDTH-1:0] gold_pending;
  book_context_t                      gate_head;
  book_match_t                        gate_same;
  logic          [NOTIONAL_WIDTH-1:0] gate_open;
  logic          [NOTIONAL_WIDTH-1:0] gate_pending;

  ptg_prefetch_if gold_prefetch ();
  ptg_prefetch_if gate_prefetch ();

  ptg_book_report u_gold (
      .clk            (clk),
      .rst_n          (rst_n),
      .push           (push),
      .push_context   (push_context),
      .push_same      (push_same),
      .pop            (pop),
      .c1_valid       (c1_valid),
      .c1_key         (c1_key),
      .c1_bucket      (c1_bucket),
      .apply          (apply),
      .candidate      (candidate),
      .head_state     (gold_head),
      .head_same      (gold_same),
      .product_open   (gold_open),
      .product_pending(gold_pending),
      .prefetch       (gold_prefetch)
  );

  ptg_book_report u_gate (
      .clk            (clk),
      .rst_n          (rst_n),
      .push           (push),
      .push_context   (push_context),
      .push_same      (push_same),
      .pop            (pop),
      .c1_valid       (c1_valid),
      .c1_key         (c1_key),
      .c1_bucket      (c1_bucket),
      .apply          (apply),
      .candidate      (candidate),
      .head_state     (gate_head),
      .head_same      (gate_same),
      .product_open   (gate_open),
      .product_pending(gate_pending),
      .prefetch       (gate_prefetch)
  );

  // reset in the first cycle
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  // The registers outside the report queue that reach an output start alike in both copies, as
  // in one chip after power-on, and must stay alike. The queue entries and same bits start free.
  `define ALIKE(name) (u_gold.name == u_gate.name)
  `define MUL_ALIKE(mul) \
      `ALIKE(mul.valid_pipe) && `ALIKE(mul.s1_negative) && `ALIKE(mul.s1_magnitude) \
      && `ALIKE(mul.s1_b) && `ALIKE(mul.s2_negative) && `ALIKE(mul.s3_negative) \
      && `ALIKE(mul.s3_low) && `ALIKE(mul.s3_high) && `ALIKE(mul.s4_negative) \
      && `ALIKE(mul.s4_magnitude) && `ALIKE(mul.out_product)

  logic alike;

  always_comb begin
    alike = `ALIKE(prefetch.valid) && `ALIKE(prefetch.found) && `ALIKE(prefetch.account)
        && `ALIKE(prefetch.instrument) && `ALIKE(prefetch.side) && `ALIKE(queue_count)
        && `ALIKE(launch) && `ALIKE(launch_open_price) && `ALIKE(launch_pending_price)
        && `ALIKE(launch_quantity) && `ALIKE(magnitude_valid) && `ALIKE(open_magnitude)
        && `ALIKE(pending_magnitude) && `ALIKE(product_count)
        && `MUL_ALIKE(u_open_mul) && `MUL_ALIKE(u_pending_mul);
    for (int position = 0; position < QueueDepth; position++) begin
      alike &= `ALIKE(products_open[position]) && `ALIKE(products_pending[position]);
    end
    for (int i = 0; i < 4; i++) begin
      for (int j = 0; j < 2; j++) begin
        alike &= `ALIKE(u_open_mul.s2_partial[i][j]) && `ALIKE(u_pending_mul.s2_partial[i][j]);
      end
    end
  end

  `undef MUL_ALIKE
  `undef ALIKE

  always_comb begin
    if (!started) begin
      assume (!rst_n);
      assume (alike);
    end
  end

  // the book's rules, as the queue's bound checker asserts them
  always_comb begin
    if (rst_n) begin
      assume (!pop || u_gold.queue_count != '0);
      assume (!push || u_gold.queue_kept != CountWidth'(QueueDepth));
    end
  end

  // Every output is compared after the first cycle. The book reads the head only in the two
  // cycles that end at a report's commit, while the report is queued, so the head is compared
  // only while the count is not zero.
  always_comb begin
    if (started) begin
      assert (gold_open == gate_open);
      assert (gold_pending == gate_pending);
      assert (gold_prefetch.valid == gate_prefetch.valid);
      assert (gold_prefetch.found == gate_prefetch.found);
      assert (gold_prefetch.account == gate_prefetch.account);
      assert (gold_prefetch.instrument == gate_prefetch.instrument);
      assert (gold_prefetch.side == gate_prefetch.side);
      if (u_gold.queue_count != '0) begin
        assert (gold_head == gate_head);
        assert (gold_same == gate_same);
      end
    end
  end

  // Induction helpers, proved with the outputs. The registers outside the queue are compared in
  // every cycle, the first included, so that the solver takes their equality as a fact and the
  // multipliers of both copies become one. Compared only after reset, they stall the solver.
  always_comb begin
    assert (alike);
    if (started) begin
      assert (u_gold.queue_count <= CountWidth'(QueueDepth));
      for (int position = 0; position < QueueDepth; position++) begin
        if (CountWidth'(position) < u_gold.queue_count) begin
          assert (u_gold.queue[position] == u_gate.queue[position]);
          assert (u_gold.same[position] == u_gate.same[position]);
        end
      end
    end
  end

endmodule

config ptg_book_report_pair;
  design ptg_book_report_miter;
  instance ptg_book_report_miter.u_gold liblist gold;
  instance ptg_book_report_miter.gold_prefetch liblist gold;
  instance ptg_book_report_miter.u_gate liblist gate;
  instance ptg_book_report_miter.gate_prefetch liblist gate;
endconfig
