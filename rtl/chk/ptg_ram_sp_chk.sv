module ptg_ram_sp_chk #(
    parameter int DEPTH = 1024,
    localparam int ADDR_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic                  clk,
    input logic                  en,
    input logic                  we,
    input logic [ADDR_WIDTH-1:0] addr
);

  localparam logic [31:0] DEPTH_LIMIT = DEPTH;

  // The first edge samples enables that have not been through reset yet, so it is skipped.
  logic started;

  initial begin
    started = 1'b0;
  end

  always @(posedge clk) begin
    started <= 1'b1;
  end

  control_known :
  assert property (@(posedge clk) disable iff (!started) !$isunknown({en, we}));

  addr_known :
  assert property (@(posedge clk) disable iff (!started) en |-> !$isunknown(addr));

  addr_in_range :
  assert property (@(posedge clk) disable iff (!started) en |-> 32'(addr) < DEPTH_LIMIT);

endmodule

bind ptg_ram_sp ptg_ram_sp_chk #(
    .DEPTH(DEPTH)
) u_ptg_ram_sp_chk (
    .clk (clk),
    .en  (en),
    .we  (we),
    .addr(addr)
);
