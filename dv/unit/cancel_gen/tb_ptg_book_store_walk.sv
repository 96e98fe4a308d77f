module tb_ptg_book_store_walk;
  import ptg_pkg::*;
  import ptg_book_pkg::*;

  parameter int NUM_ORDERS = 64;

  localparam int ResetCycles = 5;
  localparam int AnswerLatency = 4;
  localparam int FailPrintLimit = 20;
  localparam int HotSlots = 8;
  localparam int BadAnswerTarget = 10;
  localparam int DirectedLimit = 10_000;
  localparam int None = -1;

  logic         clk;
  logic         rst_n;
  logic         init_start;
  logic         init_done;
  logic         order_read;
  slot_t        order_slot;
  logic         report_read;
  slot_t        report_slot;
  logic         read_valid;
  logic         read_report;
  order_word_t  read_word;
  logic         write;
  slot_t        write_slot;
  order_entry_t write_entry;
  logic         host_read;
  slot_t        host_slot;
  logic         host_valid;
  order_word_t  host_word;
  logic         walk_read;
  slot_t        walk_slot;
  logic         walk_ready;
  logic         walk_valid;
  order_entry_t walk_entry;
  logic         walk_error;

  ptg_book_store #(
      .NUM_ORDERS(NUM_ORDERS)
  ) dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .init_start (init_start),
      .init_done  (init_done),
      .order_read (order_read),
      .order_slot (order_slot),
      .report_read(report_read),
      .report_slot(report_slot),
      .read_valid (read_valid),
      .read_report(read_report),
      .read_word  (read_word),
      .write      (write),
      .write_slot (write_slot),
      .write_entry(write_entry),
      .host_read  (host_read),
      .host_slot  (host_slot),
      .host_valid (host_valid),
      .host_word  (host_word),
      .walk_read  (walk_read),
      .walk_slot  (walk_slot),
      .walk_ready (walk_ready),
      .walk_valid (walk_valid),
      .walk_entry (walk_entry),
      .walk_error (walk_error)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  int seed;
  int cycle_limit;
  int cycle;
  int failures;
  int answers;
  int forwarded;
  int read_percent;
  int order_position;
  int report_position;
  int write_position[2];
  bit host_busy;
  order_entry_t model[NUM_ORDERS];
  bit model_bad[NUM_ORDERS];
  int bad_answers;
  int injections;
  int last_ram_write;
  int expected_cycle[$];
  int expected_slot[$];
  bit directed;
  int directed_slot;

  task automatic fail(input string text);
    failures++;
    if (failures <= FailPrintLimit) $display("ERROR cycle %0d: %s", cycle, text);
  endtask

  function automatic order_entry_t random_entry();
    order_entry_t entry;
    entry = '0;
    entry.live = 1'($urandom);
    entry.ended = 1'($urandom);
    entry.session = SESSION_WIDTH'($urandom);
    entry.clordid = {32'($urandom), 32'($urandom)};
    entry.account = ACCOUNT_ID_WIDTH'($urandom);
    entry.open_quantity = QUANTITY_WIDTH'($urandom);
    entry.price = PRICE_WIDTH'({32'($urandom), 32'($urandom)});
    return entry;
  endfunction

  // writes land on a few hot slots so that the answer often needs a write still in flight
  function automatic slot_t pick_slot();
    if ($urandom_range(99) < 70) return slot_t'($urandom_range(HotSlots - 1));
    return slot_t'($urandom_range(NUM_ORDERS - 1));
  endfunction

  always @(negedge clk) begin
    if (rst_n && init_done) begin
      cycle++;

      // answer of this cycle against every write before it
      if (walk_valid) begin
        answers++;
        if (expected_cycle.size() == 0 || expected_cycle[0] != cycle) begin
          fail("walker answer without a read four cycles before");
        end else begin
          if (walk_entry != model[expected_slot[0]]) begin
            fail($sformatf("walker answer of slot %0d differs from the last write", expected_slot[0]
                 ));
          end
          if (walk_error != model_bad[expected_slot[0]]) begin
            fail($sformatf(
                 "walker parity error %0b for slot %0d, expected %0b",
                 walk_error,
                 expected_slot[0],
                 model_bad[expected_slot[0]]
                 ));
          end
          if (walk_error) bad_answers++;
          void'(expected_cycle.pop_front());
          void'(expected_slot.pop_front());
        end
      end else if (expected_cycle.size() != 0 && expected_cycle[0] == cycle) begin
        fail("walker answer missing");
      end
      if (host_valid) host_busy = 1'b0;

      // Traffic of this cycle at the book's rates: per six cycles one order read, one report read
      // and two commits at most.
      if (cycle % 6 == 0) begin
        order_position = $urandom_range(99) < read_percent ? $urandom_range(4) : -1;
        report_position = $urandom_range(99) < read_percent ? $urandom_range(5) : -1;
        write_position[0] = $urandom_range(99) < 80 ? $urandom_range(5) : -1;
        write_position[1] = $urandom_range(99) < 80 ? $urandom_range(5) : -1;
      end
      order_read  = cycle % 6 == order_position;
      order_slot  = pick_slot();
      report_read = cycle % 6 == report_position;
      report_slot = pick_slot();
      host_read   = !host_busy && $urandom_range(99) < 5;
      host_slot   = pick_slot();
      if (host_read) host_busy = 1'b1;
      write = cycle % 6 == write_position[0] || cycle % 6 == write_position[1];
      write_slot = pick_slot();
      write_entry = random_entry();
      if (directed) begin
        write = 1'b0;
        walk_read = directed_slot != None;
        if (walk_read) walk_slot = slot_t'(directed_slot);
      end else if (!walk_read || $urandom_range(99) < 20) begin
        walk_read = $urandom_range(99) < 80;
        walk_slot = pick_slot();
      end
      // queued writes reach the RAM core a few cycles after they leave the queue
      if (dut.queue_count != '0 || write) last_ram_write = cycle;

      // Parity flips go to a stored word with no write queued or in flight and no read in
      // flight, so that the model knows which answers must carry the error.
      if (dut.queue_count == '0 && dut.walk_stage == '0 && !walk_read
          && cycle - last_ram_write > 4 && (directed || $urandom_range(
              99
          ) < 40)) begin
        int target;
        target = int'(pick_slot());
        while (directed && model_bad[target]) target = int'(pick_slot());
        dut.u_ram.g_flop.mem[target][ORDER_WORD_WIDTH-1] ^= 1'b1;
        model_bad[target] = !model_bad[target];
        injections++;
        if (directed) directed_slot = target;
      end
      if (write) begin
        model[int'(write_slot)] = write_entry;
        model_bad[int'(write_slot)] = 1'b0;
        if (expected_slot.size() != 0
            && expected_slot[expected_slot.size()-1] == int'(write_slot)) begin
          forwarded++;
        end
      end

      // the ready follows this cycle's reads, so it is read once they have settled
      #0.5;
      if (walk_read && walk_ready) begin
        expected_cycle.push_back(cycle + AnswerLatency);
        expected_slot.push_back(int'(walk_slot));
      end
    end
  end

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", cycle_limit)) cycle_limit = 50_000;
    void'($urandom(seed));
    foreach (model[slot]) model[slot] = '0;
    foreach (model_bad[slot]) model_bad[slot] = 1'b0;
    read_percent = 50;
    directed = 1'b0;
    directed_slot = None;
    order_position = -1;
    report_position = -1;
    write_position = '{-1, -1};
    init_start = 1'b0;
    order_read = 1'b0;
    report_read = 1'b0;
    host_read = 1'b0;
    write = 1'b0;
    walk_read = 1'b0;
    order_slot = '0;
    report_slot = '0;
    host_slot = '0;
    write_slot = '0;
    write_entry = '0;
    walk_slot = '0;
    rst_n = 1'b0;
    repeat (ResetCycles) @(negedge clk);
    rst_n = 1'b1;
    init_start = 1'b1;
    @(negedge clk);
    init_start = 1'b0;
    wait (init_done);
    @(negedge clk);

    while (cycle < cycle_limit) begin
      @(negedge clk);
      // heavier read load in the second half leaves the walker few free cycles
      if (cycle == cycle_limit / 2) read_percent = 100;
    end

    // A seed can end the random phase with few answers of bad parity. Writes then stop, and the
    // walker reads one flipped slot until the count is reached.
    if (bad_answers < BadAnswerTarget) begin
      int start;
      $display("%0d answers with bad parity after the random phase", bad_answers);
      directed = 1'b1;
      start = cycle;
      while (bad_answers < BadAnswerTarget && cycle - start < DirectedLimit) @(negedge clk);
      directed = 1'b0;
    end
    repeat (10) @(negedge clk);

    $display("%0d walker answers, %0d with a write to the slot after the read", answers, forwarded);
    if (answers < cycle_limit / 20) fail("too few walker answers");
    if (forwarded < 100) fail("too few writes met a read in flight");
    $display("%0d parity flips, %0d answers with bad parity", injections, bad_answers);
    if (bad_answers < BadAnswerTarget) fail("too few answers with bad parity");
    if (failures == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d failures)", failures);
    $finish;
  end

endmodule
