module ptg_scope_lists_table_chk #(
    parameter int HISTORY_DEPTH = 16,
    parameter int LATENCY = 3,
    localparam int POINTER_WIDTH = $clog2(HISTORY_DEPTH),
    localparam int COUNT_WIDTH = POINTER_WIDTH + 1
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     clear,
    input logic                     read,
    input logic                     walk_read,
    input logic                     walk_ready,
    input logic [              1:0] write,
    input logic                     issue,
    input logic [  COUNT_WIDTH-1:0] tail,
    input logic [  COUNT_WIDTH-1:0] issue_pointer,
    input logic [  COUNT_WIDTH-1:0] retire_pointer,
    input logic [HISTORY_DEPTH-1:0] entry_live
);

  localparam logic [COUNT_WIDTH-1:0] FULL_COUNT = COUNT_WIDTH'(HISTORY_DEPTH);

  logic [COUNT_WIDTH-1:0] occupancy;
  logic [COUNT_WIDTH-1:0] queued;
  logic [COUNT_WIDTH-1:0] written;
  logic [POINTER_WIDTH-1:0] tail_entry;
  logic [POINTER_WIDTH-1:0] second_entry;
  logic [COUNT_WIDTH-1:0] live_count;
  int reset_age;

  assign occupancy = tail - retire_pointer;
  assign queued = tail - issue_pointer;
  assign written = issue_pointer - retire_pointer;
  assign tail_entry = tail[POINTER_WIDTH-1:0];
  assign second_entry = tail_entry + POINTER_WIDTH'(write[0]);
  assign live_count = COUNT_WIDTH'($unsigned($countones(entry_live)));

  // cycles since reset, until the issue trail holds only values from after it
  ptg_reset_age #(.LIMIT(LATENCY)) u_reset_age (.clk, .rst_n, .age(reset_age));

  // port use
  controls_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({clear, read, write}));

  no_read_during_clear :
  assert property (@(posedge clk) disable iff (!rst_n) !(clear && read));

  no_write_during_clear :
  assert property (@(posedge clk) disable iff (!rst_n) !(clear && write != '0));

  second_write_with_first :
  assert property (@(posedge clk) disable iff (!rst_n) write[1] |-> write[0]);

  walk_read_in_free_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) walk_read |-> walk_ready && !issue);

  issue_in_free_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) issue |-> !read && !clear);

  // the ring never overruns an entry that a read may still need
  history_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) occupancy <= FULL_COUNT);

  history_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      occupancy + COUNT_WIDTH'(write[0]) + COUNT_WIDTH'(write[1]) <= FULL_COUNT);

  pointers_ordered :
  assert property (@(posedge clk) disable iff (!rst_n) queued <= occupancy && written <= occupancy);

  enqueue_into_free_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!write[0] || !entry_live[tail_entry]) && (!write[1] || !entry_live[second_entry]));

  live_matches_pointers :
  assert property (@(posedge clk) disable iff (!rst_n) occupancy == live_count);

  // A write stays visible until every read issued before it has returned, so no lookup misses
  // a write that its ram word does not hold yet.
  if (LATENCY > 1) begin : g_retention
    logic [COUNT_WIDTH-1:0] issue_trail  [LATENCY-1];
    logic [COUNT_WIDTH-1:0] issue_before;

    always_ff @(posedge clk) begin
      issue_trail[0] <= issue_pointer;
      for (int stage = 1; stage < LATENCY - 1; stage++) begin
        issue_trail[stage] <= issue_trail[stage-1];
      end
    end

    assign issue_before = issue_trail[LATENCY-2];

    retire_trails_issue :
    assert property (@(posedge clk) disable iff (!rst_n)
        reset_age >= LATENCY |-> retire_pointer == issue_before);
  end

endmodule

bind ptg_scope_lists_table ptg_scope_lists_table_chk #(
    .HISTORY_DEPTH(HISTORY_DEPTH),
    .LATENCY      (LATENCY)
) u_ptg_scope_lists_table_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .clear         (clear),
    .read          (read),
    .walk_read     (walk_read),
    .walk_ready    (walk_ready),
    .write         (write),
    .issue         (issue),
    .tail          (tail),
    .issue_pointer (issue_pointer),
    .retire_pointer(retire_pointer),
    .entry_live    (entry_live)
);
