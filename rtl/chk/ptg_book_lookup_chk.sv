module ptg_book_lookup_chk (
    input logic       clk,
    input logic       rst_n,
    input logic       allocate,
    input logic       release_context,
    input logic [2:0] state,
    input logic       index_capture,
    input logic       entry_read,
    input logic       entry_capture
);

  localparam logic [2:0] Idle = 3'd0;
  localparam logic [2:0] Ready = 3'd4;

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // one operation per lookup
  allocate_when_idle :
  assert property (allocate |-> state == Idle);

  release_when_done :
  assert property (release_context |-> state == Ready || entry_capture);

  // fixed read timing, so that the two lookups of a kind never wait at the same time
  index_in_time :
  assert property (allocate |-> ##[3:4] index_capture);

  entry_asked_once :
  assert property (entry_read |=> !entry_read);

  entry_in_time :
  assert property (entry_read |-> ##[3:4] entry_capture);

endmodule

bind ptg_book_lookup ptg_book_lookup_chk u_ptg_book_lookup_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .allocate       (allocate),
    .release_context(release_context),
    .state          (state),
    .index_capture  (index_capture),
    .entry_read     (entry_read),
    .entry_capture  (entry_capture)
);
