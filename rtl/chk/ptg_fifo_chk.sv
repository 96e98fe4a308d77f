module ptg_fifo_chk #(
    parameter int WIDTH = 8,
    parameter int DEPTH = 4,
    localparam int COUNT_WIDTH = $clog2(DEPTH) + 1
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   push,
    input logic                   full,
    input logic                   pop,
    input logic                   empty,
    input logic [COUNT_WIDTH-1:0] count,
    input logic [      WIDTH-1:0] push_data,
    input logic [      WIDTH-1:0] pop_data
);

  localparam logic [COUNT_WIDTH-1:0] FULL_COUNT = COUNT_WIDTH'(DEPTH);

  logic push_accepted;
  logic pop_accepted;
  logic [COUNT_WIDTH-1:0] next_count;

  assign push_accepted = push && !full;
  assign pop_accepted = pop && !empty;
  assign next_count = count + COUNT_WIDTH'(push_accepted) - COUNT_WIDTH'(pop_accepted);

  // cycles since reset
  int reset_age;

  ptg_reset_age #(.LIMIT(1)) u_reset_age (.clk, .rst_n, .age(reset_age));

  // handshake
  controls_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({push, pop}));

  no_push_when_full :
  assert property (@(posedge clk) disable iff (!rst_n) !(push && full));

  no_pop_when_empty :
  assert property (@(posedge clk) disable iff (!rst_n) !(pop && empty));

  // occupancy
  empty_after_reset :
  assert property (@(posedge clk) !rst_n |=> count == '0);

  // a one-entry count cannot exceed its range
  if (DEPTH > 1) begin : g_range
    count_in_range :
    assert property (@(posedge clk) disable iff (!rst_n) count <= FULL_COUNT);
  end

  flags_match_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      empty == (count == '0) && full == (count == FULL_COUNT));

  count_follows_handshake :
  assert property (@(posedge clk) disable iff (!rst_n)
      reset_age >= 1 |-> count == $past(next_count));

  // entries in push order, kept apart from the fifo's own storage
  logic [WIDTH-1:0] expected     [DEPTH];
  int               expected_head;
  int               expected_tail;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      expected_head <= 0;
      expected_tail <= 0;
    end else begin
      if (push_accepted) begin
        expected[expected_tail] <= push_data;
        expected_tail <= (expected_tail + 1) % DEPTH;
      end
      if (pop_accepted) begin
        expected_head <= (expected_head + 1) % DEPTH;
      end
    end
  end

  pop_in_push_order :
  assert property (@(posedge clk) disable iff (!rst_n) pop_accepted |-> pop_data == expected[
      expected_head
  ]);

endmodule

bind ptg_fifo ptg_fifo_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_ptg_fifo_chk (
    .clk  (clk),
    .rst_n(rst_n),
    .push (push),
    .full (full),
    .pop  (pop),
    .empty(empty),
    .count(count),
    .push_data(push_data),
    .pop_data(pop_data)
);
