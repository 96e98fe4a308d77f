module ptg_free_list_formal
  import ptg_pkg::*;
#(
    parameter int NUM_ORDERS = 8
) (
    input logic  clk,
    input logic  rst_n,
    input logic  push,
    input slot_t push_slot,
    input logic  pop
);

  localparam int SlotIndexWidth = $clog2(NUM_ORDERS);
  localparam int CountWidth = SlotIndexWidth + 1;
  localparam int InitLimit = 2 * NUM_ORDERS;
  localparam int InitAgeWidth = $clog2(InitLimit + 1);
  localparam logic [CountWidth-1:0] AllSlots = CountWidth'(NUM_ORDERS);

  logic  init_start;
  logic  init_done;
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

  // one init sweep right after reset
  logic started;
  logic swept = 1'b0;

  ptg_formal_reset u_reset (
      .clk    (clk),
      .rst_n  (rst_n),
      .started(started)
  );

  always_ff @(posedge clk) swept <= started;

  assign init_start = started && !swept;

  // slots taken from the head and not yet returned
  logic [    NUM_ORDERS-1:0] live;
  logic [    CountWidth-1:0] live_count;
  logic [SlotIndexWidth-1:0] head_index;
  logic [SlotIndexWidth-1:0] push_index;

  assign head_index = head_slot[SlotIndexWidth-1:0];
  assign push_index = push_slot[SlotIndexWidth-1:0];

  always_comb begin
    live_count = '0;
    for (int slot = 0; slot < NUM_ORDERS; slot++) begin
      live_count = live_count + CountWidth'(live[slot]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || init_start) begin
      live <= '0;
    end else begin
      if (pop) begin
        live[head_index] <= 1'b1;
      end
      if (push) begin
        live[push_index] <= 1'b0;
      end
    end
  end

  // The book takes or returns one slot per commit, and commits are COMMIT_SPACING apart. Slots
  // are taken only from a valid head after init, and only live slots are returned.
  logic [COMMIT_SPACING-2:0] recent_access;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      recent_access <= '0;
    end else begin
      recent_access <= (COMMIT_SPACING - 1)'({recent_access, push || pop});
    end
  end

  always_comb begin
    if (rst_n) begin
      assume (!(push && pop));
      assume (!(push || pop) || recent_access == '0);
      assume (!pop || (init_done && head_valid && !init_start));
      assume (!push || (init_done && !init_start));
      assume (!push || (push_slot < slot_t'(NUM_ORDERS) && live[push_index]));
    end
  end

  // cycles since init_start
  logic                    init_running;
  logic [InitAgeWidth-1:0] init_age;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      init_running <= 1'b0;
      init_age     <= '0;
    end else if (init_start) begin
      init_running <= 1'b1;
      init_age     <= '0;
    end else if (init_done) begin
      init_running <= 1'b0;
    end else if (init_running) begin
      init_age <= init_age + 1'b1;
    end
  end

  always_comb begin
    if (rst_n) begin
      assert (!parity_event);
      assert (!init_running || init_done || init_age < InitAgeWidth'(InitLimit));
      if (init_done && head_valid) begin
        assert (head_slot < slot_t'(NUM_ORDERS));
        assert (!live[head_index]);
      end
      assert (!(init_done && !head_valid) || live_count == AllSlots);
      assert (!(init_done && !head_valid) || ring_empty);
    end
  end

endmodule
