module tb_ptg_free_list_drain;
  import ptg_pkg::*;

  localparam int NUM_ORDERS = 64;
  localparam int SLOT_INDEX_WIDTH = $clog2(NUM_ORDERS);
  localparam int PREFILL_ORDERS = 8;
  localparam int REPORT_GAPS = 3;
  localparam int REPORT_OFFSET[REPORT_GAPS] = '{0, 2, 4};
  localparam int ORDER_SPACING = 6;
  localparam int APPLY_DELAY = 2;
  localparam int CYCLE_LIMIT = 2000;

  logic  clk;
  logic  rst_n;
  logic  init_start;
  logic  init_done;
  logic  push;
  slot_t push_slot;
  logic  pop;
  logic  head_valid;
  slot_t head_slot;
  logic  ring_empty;
  logic  parity_event;

  ptg_free_list #(
      .NUM_ORDERS(NUM_ORDERS)
  ) u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .init_start  (init_start),
      .init_done   (init_done),
      .push        (push),
      .push_slot   (push_slot),
      .pop         (pop),
      .head_valid  (head_valid),
      .head_slot   (head_slot),
      .ring_empty  (ring_empty),
      .parity_event(parity_event)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  int failures;

  task automatic fail(input string text);
    failures++;
    $display("ERROR at %0t: %s", $time, text);
  endtask

  // slots held by orders, set and cleared in the cycle of their pop or push
  bit held[NUM_ORDERS];
  int lost;

  function automatic logic [SLOT_INDEX_WIDTH-1:0] index(slot_t slot);
    return slot[SLOT_INDEX_WIDTH-1:0];
  endfunction

  // The free slots are the prefetch stage, the reads in flight and the stored words, less the
  // words with bad parity that are still to be dropped. None may be held or appear twice.
  task automatic check_free_set();
    bit free[NUM_ORDERS];
    logic [SLOT_INDEX_WIDTH-1:0] address;
    slot_t slot;

    for (int k = 0; k < int'(u_dut.staged); k++) begin
      slot = u_dut.prefetched[k];
      if (int'(slot) >= NUM_ORDERS) fail($sformatf("slot %0d out of range", slot));
      if (held[index(slot)]) fail($sformatf("slot %0d is held and in the prefetch stage", slot));
      if (free[index(slot)]) fail($sformatf("slot %0d is free twice", slot));
      free[index(slot)] = 1'b1;
    end

    address = u_dut.read_pointer - SLOT_INDEX_WIDTH'(u_dut.in_flight);
    for (int k = 0; k < int'(u_dut.in_flight) + int'(u_dut.stored); k++) begin
      if (!(^u_dut.u_ram.g_flop.mem[address])) begin
        slot = u_dut.u_ram.g_flop.mem[address][SLOT_WIDTH-1:0];
        if (int'(slot) >= NUM_ORDERS) fail($sformatf("slot %0d out of range", slot));
        if (held[index(slot)]) begin
          fail($sformatf("slot %0d is held and stored at word %0d", slot, address));
        end
        if (free[index(slot)]) fail($sformatf("slot %0d is free twice", slot));
        free[index(slot)] = 1'b1;
      end
      address++;
    end
  endtask

  task automatic start_list();
    rst_n = 1'b0;
    init_start = 1'b0;
    push = 1'b0;
    push_slot = '0;
    pop = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    init_start <= 1'b1;
    @(posedge clk);
    init_start <= 1'b0;
    for (int cycle = 0; cycle < CYCLE_LIMIT && init_done !== 1'b1; cycle++) @(posedge clk);
    if (init_done !== 1'b1) fail("init sweep did not end");
    held = '{default: 1'b0};
    lost = 0;
  endtask

  // Commits at the full order rate: a new order every ORDER_SPACING cycles and, in the gaps after
  // the bad run is placed, reports at the offsets of REPORT_OFFSET that free the oldest held
  // slot. Every operation applies two cycles after its C0, so the report at offset 4 frees its
  // slot in the C0 of the next order. An insert takes the head or, with no head, a slot freed in
  // its own C0 when the free list shows an empty ring, as the book commit does.
  typedef struct {
    int    cycle;
    bit    insert;
    slot_t slot;
  } apply_t;

  task automatic run_load(input int bad_words, input int lead, output int windows,
                          output int book_full);
    apply_t applies[$];
    slot_t  held_order[$];
    apply_t operation;
    int     orders;
    int     gap;
    int     commit_slot;
    int     held_count;
    bit     empty;
    int     cycle;

    windows = 0;
    book_full = 0;
    orders = 0;
    empty = 1'b0;

    cycle = 0;
    while (!empty && cycle < CYCLE_LIMIT) begin
      @(negedge clk);
      check_free_set();
      if (parity_event) lost++;
      push = 1'b0;
      pop  = 1'b0;

      // bad run at the read pointer
      if (cycle == (PREFILL_ORDERS - 1) * ORDER_SPACING + lead) begin
        for (int k = 0; k < bad_words; k++) begin
          logic [SLOT_INDEX_WIDTH-1:0] address;
          address = u_dut.read_pointer + SLOT_INDEX_WIDTH'(k);
          u_dut.u_ram.g_flop.mem[address][SLOT_WIDTH] =
              ~u_dut.u_ram.g_flop.mem[address][SLOT_WIDTH];
        end
      end

      // apply
      if (applies.size() > 0 && applies[0].cycle == cycle) begin
        operation = applies.pop_front();
        if (!operation.insert) begin
          push = 1'b1;
          push_slot = operation.slot;
          held[index(operation.slot)] = 1'b0;
        end else begin
          if (!head_valid) begin
            fail($sformatf("no head at the apply of the insert into slot %0d", operation.slot));
          end else if (head_slot != operation.slot) begin
            fail($sformatf("the insert holds slot %0d, its apply pops slot %0d", operation.slot,
                           head_slot));
          end
          if (held[index(operation.slot)]) begin
            fail($sformatf("slot %0d given to a second order", operation.slot));
          end
          pop = 1'b1;
          held[index(operation.slot)] = 1'b1;
          held_order.push_back(operation.slot);
        end
      end

      // C0
      commit_slot = cycle % ORDER_SPACING;
      gap = orders - PREFILL_ORDERS - 1;
      if (commit_slot == 0) begin
        orders++;
        if (push && !head_valid && !ring_empty) begin
          windows++;
          $display("%0d bad words, lead %0d: no head in C0 of order %0d, %0d stored, %0d in flight",
                   bad_words, lead, orders, u_dut.stored, u_dut.in_flight);
        end
        if (head_valid || (push && ring_empty)) begin
          applies.push_back('{cycle + APPLY_DELAY, 1'b1, head_valid ? head_slot : push_slot});
        end else begin
          book_full++;
          empty = ring_empty && !push && applies.size() == 0;
        end
      end else if (gap >= 0 && gap < REPORT_GAPS && commit_slot == REPORT_OFFSET[gap]
                   && held_order.size() > 0) begin
        applies.push_back('{cycle + APPLY_DELAY, 1'b0, held_order.pop_front()});
      end
      cycle++;
    end
    @(negedge clk);
    check_free_set();
    if (parity_event) lost++;

    held_count = 0;
    foreach (held[slot]) held_count += int'(held[slot]);
    if (!empty) fail($sformatf("%0d bad words, lead %0d: the free list did not run empty",
                               bad_words, lead));
    if (lost != bad_words) begin
      fail($sformatf("%0d bad words, lead %0d: %0d parity drops", bad_words, lead, lost));
    end
    if (held_count + lost != NUM_ORDERS) begin
      fail($sformatf("%0d bad words, lead %0d: %0d slots held and %0d lost on a list of %0d",
                     bad_words, lead, held_count, lost, NUM_ORDERS));
    end
  endtask

  // With the list empty and no fault, an insert takes the slot freed in its own C0.
  task automatic run_bypass();
    slot_t slot;
    slot = '0;
    for (int s = 0; s < NUM_ORDERS; s++) begin
      if (held[s]) begin
        slot = slot_t'(s);
        break;
      end
    end

    @(negedge clk);
    check_free_set();
    if (head_valid || !ring_empty) fail("free list not empty before the bypass insert");
    push = 1'b1;
    push_slot = slot;
    held[index(slot)] = 1'b0;

    @(negedge clk);
    check_free_set();
    push = 1'b0;

    @(negedge clk);
    check_free_set();
    if (!head_valid || head_slot != slot) begin
      fail($sformatf("bypass of slot %0d not at the head", slot));
    end
    pop = 1'b1;
    held[index(slot)] = 1'b1;

    @(negedge clk);
    check_free_set();
    pop = 1'b0;
    if (head_valid || !ring_empty) fail("free list not empty after the bypass insert");
  endtask

  // Eight bad words drain the prefetch stage too early for the next order at this timing, and
  // nine leave it empty with reads due in that order's C0.
  initial begin
    int windows;
    int total;
    int book_full;

    total = 0;
    for (int bad_words = 8; bad_words <= 9; bad_words++) begin
      for (int lead = 0; lead < ORDER_SPACING; lead++) begin
        start_list();
        run_load(bad_words, lead, windows, book_full);
        $display("%0d bad words, lead %0d: %0d BOOK_FULL inserts", bad_words, lead, book_full);
        total += windows;
        run_bypass();
      end
    end
    if (total == 0) fail("no order found an empty head with slots stored and a free in its C0");

    if (failures == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d failures)", failures);
    $finish;
  end

endmodule
