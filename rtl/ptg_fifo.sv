module ptg_fifo #(
    parameter int WIDTH = 8,
    parameter int DEPTH = 4,
    localparam int COUNT_WIDTH = $clog2(DEPTH) + 1
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   push,
    input  logic [      WIDTH-1:0] push_data,
    output logic                   full,
    input  logic                   pop,
    output logic [      WIDTH-1:0] pop_data,
    output logic                   empty,
    output logic [COUNT_WIDTH-1:0] count
);

  localparam int POINTER_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam logic [COUNT_WIDTH-1:0] FULL_COUNT = COUNT_WIDTH'(DEPTH);

  if (DEPTH < 1 || (DEPTH & (DEPTH - 1)) != 0) begin : g_bad_depth
    $error("ptg_fifo DEPTH must be a power of two");
  end

  // Packed storage keeps the entries out of memory inference, so they stay flops whatever
  // their size.
  logic [DEPTH-1:0][WIDTH-1:0] storage;
  logic [POINTER_WIDTH-1:0] write_pointer;
  logic [POINTER_WIDTH-1:0] read_pointer;
  logic push_accepted;
  logic pop_accepted;

  function automatic logic [POINTER_WIDTH-1:0] advance(logic [POINTER_WIDTH-1:0] pointer);
    return (DEPTH > 1) ? pointer + 1'b1 : '0;
  endfunction

  assign full = count == FULL_COUNT;
  assign empty = count == '0;
  assign push_accepted = push && !full;
  assign pop_accepted = pop && !empty;
  assign pop_data = storage[read_pointer];

  always_ff @(posedge clk) begin
    if (push_accepted) begin
      storage[write_pointer] <= push_data;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_pointer <= '0;
      read_pointer <= '0;
      count <= '0;
    end else begin
      if (push_accepted) begin
        write_pointer <= advance(write_pointer);
      end
      if (pop_accepted) begin
        read_pointer <= advance(read_pointer);
      end
      if (push_accepted && !pop_accepted) begin
        count <= count + 1'b1;
      end else if (pop_accepted && !push_accepted) begin
        count <= count - 1'b1;
      end
    end
  end

endmodule
