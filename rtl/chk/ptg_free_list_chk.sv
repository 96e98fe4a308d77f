module ptg_free_list_chk #(
    parameter int NUM_ORDERS = 65536,
    parameter int PREFETCH_DEPTH = 4,
    localparam int CountWidth = $clog2(NUM_ORDERS) + 1,
    localparam int PrefetchCountWidth = $clog2(PREFETCH_DEPTH + 1)
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic                          init_start,
    input logic                          init_done,
    input logic                          push,
    input logic                          pop,
    input logic                          head_valid,
    input logic                          parity_event,
    input logic                          ram_en,
    input logic                          ram_we,
    input logic                          read_now,
    input logic                          write_now,
    input logic [        CountWidth-1:0] stored,
    input logic [PrefetchCountWidth-1:0] in_flight,
    input logic [PrefetchCountWidth-1:0] staged,
    input ptg_pkg::slot_t                push_slot,
    input ptg_pkg::slot_t                head_slot
);

  localparam logic [CountWidth-1:0] FullCount = CountWidth'(NUM_ORDERS);
  localparam logic [PrefetchCountWidth-1:0] PrefetchFull = PrefetchCountWidth'(PREFETCH_DEPTH);
  localparam int InitLimit = 2 * NUM_ORDERS;

  // cycles since the init sweep started
  logic                init_running;
  logic [CountWidth:0] init_cycles;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      init_running <= 1'b0;
      init_cycles  <= '0;
    end else if (init_start) begin
      init_running <= 1'b1;
      init_cycles  <= '0;
    end else if (init_done) begin
      init_running <= 1'b0;
    end else if (init_running) begin
      init_cycles <= init_cycles + 1'b1;
    end
  end

  // every slot is free, taken or lost to a parity error
  logic [CountWidth-1:0] free_count;
  logic [CountWidth-1:0] held_count;

  always_ff @(posedge clk) begin
    if (!rst_n || init_start) begin
      free_count <= FullCount;
    end else begin
      free_count <= free_count + CountWidth'(push) - CountWidth'(pop) - CountWidth'(parity_event);
    end
  end

  assign held_count = stored + CountWidth'(in_flight) + CountWidth'(staged);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // handshake
  pop_needs_head :
  assert property (pop |-> head_valid);

  no_free_before_init :
  assert property ((push || pop) |-> init_done);

  free_list_never_overflows :
  assert property (push |-> free_count != FullCount);

  // the prefetch stage holds at most its depth, counting reads on their way
  prefetch_in_range :
  assert property (staged + in_flight <= PrefetchFull);

  stored_in_range :
  assert property (stored <= FullCount);

  // a dropped slot leaves the stage a cycle before its event
  count_matches :
  assert property (init_done |-> held_count + CountWidth'(parity_event) == free_count);

  // The new-order check reads only the head, so the head must be valid whenever a slot is free.
  head_kept_full :
  assert property (init_done && !head_valid |-> stored == '0 && in_flight == '0);

  one_access :
  assert property (!(read_now && write_now));

  read_without_write :
  assert property (read_now |-> ram_en && !ram_we);

  init_finishes :
  assert property (init_running |-> init_cycles < (CountWidth + 1)'(unsigned'(InitLimit)));

  // slots at the ports: taken from the head and not yet returned, or dropped with a parity error
  localparam int SlotIndexWidth = $clog2(NUM_ORDERS);

  logic                      live       [NUM_ORDERS];
  int                        live_count;
  int                        lost_count;
  logic [SlotIndexWidth-1:0] head_index;
  logic [SlotIndexWidth-1:0] push_index;

  assign head_index = head_slot[SlotIndexWidth-1:0];
  assign push_index = push_slot[SlotIndexWidth-1:0];

  always_ff @(posedge clk) begin
    if (!rst_n || init_start) begin
      for (int slot = 0; slot < NUM_ORDERS; slot++) live[slot] <= 1'b0;
      live_count <= 0;
      lost_count <= 0;
    end else begin
      if (pop && int'(head_slot) < NUM_ORDERS) begin
        live[head_index] <= 1'b1;
      end
      if (push && int'(push_slot) < NUM_ORDERS) begin
        live[push_index] <= 1'b0;
      end
      live_count <= live_count + int'(pop) - int'(push);
      lost_count <= lost_count + int'(parity_event);
    end
  end

  head_slot_in_range :
  assert property (init_done && head_valid |-> int'(head_slot) < NUM_ORDERS);

  slot_taken_once :
  assert property (pop |-> !live[head_index]);

  slot_returned_live :
  assert property (push |-> int'(push_slot) < NUM_ORDERS && live[push_index]);

  // A free slot always reaches the head, so an empty head means every slot is live or lost.
  slot_never_lost :
  assert property (init_done && !head_valid
      |-> live_count + lost_count + int'(parity_event) == NUM_ORDERS);

endmodule

bind ptg_free_list ptg_free_list_chk #(
    .NUM_ORDERS    (NUM_ORDERS),
    .PREFETCH_DEPTH(PrefetchDepth)
) u_ptg_free_list_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .init_start  (init_start),
    .init_done   (init_done),
    .push        (push),
    .pop         (pop),
    .head_valid  (head_valid),
    .parity_event(parity_event),
    .ram_en      (ram_en),
    .ram_we      (ram_we),
    .read_now    (read_now),
    .write_now   (write_now),
    .stored      (stored),
    .in_flight   (in_flight),
    .staged      (staged),
    .push_slot   (push_slot),
    .head_slot   (head_slot)
);
