module ptg_fifo_formal #(
    parameter int WIDTH = 8,
    parameter int DEPTH = 4,
    localparam int COUNT_WIDTH = $clog2(DEPTH) + 1
) (
    input logic             clk,
    input logic             rst_n,
    input logic             push,
    input logic [WIDTH-1:0] push_data,
    input logic             pop,
    input logic             pick
);

  localparam logic [COUNT_WIDTH-1:0] FullCount = COUNT_WIDTH'(DEPTH);

  logic                   full;
  logic                   empty;
  logic [      WIDTH-1:0] pop_data;
  logic [COUNT_WIDTH-1:0] count;

  ptg_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (push),
      .push_data(push_data),
      .full     (full),
      .pop      (pop),
      .pop_data (pop_data),
      .empty    (empty),
      .count    (count)
  );

  ptg_formal_reset u_reset (
      .clk    (clk),
      .rst_n  (rst_n),
      .started()
  );

  // occupancy from the handshake alone, so pushing when full and popping when empty are allowed
  logic [COUNT_WIDTH-1:0] expected_count;
  logic                   push_taken;
  logic                   pop_taken;

  assign push_taken = push && expected_count != FullCount;
  assign pop_taken  = pop && expected_count != '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      expected_count <= '0;
    end else begin
      expected_count <= expected_count + COUNT_WIDTH'(push_taken) - COUNT_WIDTH'(pop_taken);
    end
  end

  always_comb begin
    if (rst_n) begin
      assert (count == expected_count);
      assert (empty == (expected_count == '0));
      assert (full == (expected_count == FullCount));
    end
  end

  // one pushed entry, chosen by pick, must leave after exactly the entries ahead of it
  logic                   tracking;
  logic [      WIDTH-1:0] tracked_data;
  logic [COUNT_WIDTH-1:0] ahead;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tracking <= 1'b0;
      ahead    <= '0;
    end else if (!tracking) begin
      if (pick && push_taken) begin
        tracking     <= 1'b1;
        tracked_data <= push_data;
        ahead        <= expected_count - COUNT_WIDTH'(pop_taken);
      end
    end else if (pop_taken) begin
      if (ahead == '0) begin
        tracking <= 1'b0;
      end else begin
        ahead <= ahead - 1'b1;
      end
    end
  end

  always_comb begin
    if (rst_n && tracking) begin
      assert (ahead < expected_count);
      if (pop_taken && ahead == '0) begin
        assert (pop_data == tracked_data);
      end
    end
  end

endmodule
