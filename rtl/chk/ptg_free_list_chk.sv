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
    input logic [PrefetchCountWidth-1:0] staged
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
    .staged      (staged)
);
