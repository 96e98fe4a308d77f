module tb_ptg_free_list_drain;
  import ptg_pkg::*;

  localparam int NUM_ORDERS = 64;
  localparam int BAD_FIRST = 4;
  localparam int BAD_LAST = 11;
  localparam int INSERT_SPACING = 6;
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

  // The book inserts a new order into a slot freed in its own commit cycle when the free list
  // shows no head, and pops the list two cycles later, so that pop must return the freed slot.
  initial begin
    int cycle;
    int last_pop;
    slot_t popped[$];
    bit window;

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
    cycle = 0;
    while (init_done !== 1'b1 && cycle < CYCLE_LIMIT) begin
      @(posedge clk);
      cycle++;
    end
    if (init_done !== 1'b1) fail("init sweep did not end");

    // a run of free-list words with bad parity behind the prefetched head
    for (int address = BAD_FIRST; address <= BAD_LAST; address++) begin
      u_dut.u_ram.g_flop.mem[address][SLOT_WIDTH] = ~u_dut.u_ram.g_flop.mem[address][SLOT_WIDTH];
    end

    // inserts at the full order rate until the prefetch runs dry with reads still due, then a
    // report frees the first slot in the cycle in which an order takes it
    window = 1'b0;
    last_pop = -INSERT_SPACING;
    cycle = 0;
    while (!window && cycle < CYCLE_LIMIT) begin
      @(negedge clk);
      pop = 1'b0;
      if (!head_valid && (u_dut.stored != '0 || u_dut.in_flight != '0)) begin
        window = 1'b1;
        $display("prefetch empty with %0d slots stored and %0d reads in flight after %0d pops",
                 u_dut.stored, u_dut.in_flight, popped.size());
        push = 1'b1;
        push_slot = popped[0];
      end else if (head_valid && cycle - last_pop >= INSERT_SPACING) begin
        popped.push_back(head_slot);
        pop = 1'b1;
        last_pop = cycle;
      end
      cycle++;
    end
    @(negedge clk);
    push = 1'b0;
    pop  = 1'b0;
    if (!window) begin
      fail("the prefetch never ran dry with free slots stored");
    end else begin
      @(negedge clk);
      if (!head_valid) begin
        fail($sformatf("no head two cycles after slot %0d was freed for an insert", popped[0]));
      end else if (head_slot != popped[0]) begin
        fail($sformatf("insert took freed slot %0d, the free list pops slot %0d", popped[0],
                       head_slot));
      end
    end

    if (failures == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d failures)", failures);
    $finish;
  end

endmodule
