module ptg_shift_queue_chk #(
    parameter  int DEPTH      = 4,
    localparam int CountWidth = $clog2(DEPTH + 1)
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  clear,
    input logic                  push,
    input logic                  pop,
    input logic [CountWidth-1:0] count,
    input logic [CountWidth-1:0] kept
);

  localparam logic [CountWidth-1:0] Full = CountWidth'(DEPTH);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // handshake
  controls_known :
  assert property (!$isunknown({clear, push, pop}));

  pop_needs_entry :
  assert property (pop |-> count != '0);

  never_overflows :
  assert property (push |-> kept != Full);

  // occupancy
  count_in_range :
  assert property (count <= Full);

endmodule

bind ptg_shift_queue ptg_shift_queue_chk #(
    .DEPTH(DEPTH)
) u_ptg_shift_queue_chk (
    .clk  (clk),
    .rst_n(rst_n),
    .clear(clear),
    .push (push),
    .pop  (pop),
    .count(count),
    .kept (kept)
);
