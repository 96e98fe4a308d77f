module ptg_shift_queue #(
    parameter  int  DEPTH      = 4,
    parameter  type entry_t    = logic,
    localparam int  CountWidth = $clog2(DEPTH + 1)
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    clear,
    input  logic                    push,
    input  entry_t                  push_entry,
    input  logic                    pop,
    output logic   [CountWidth-1:0] count,
    output entry_t                  entries   [DEPTH]
);

  localparam int IndexWidth = $clog2(DEPTH);

  if (DEPTH < 2 || DEPTH != 2 ** IndexWidth) begin : g_bad_depth
    $error("DEPTH must be a power of two of at least 2");
  end

  // oldest entry at position 0
  logic [CountWidth-1:0] kept;

  assign kept = count - CountWidth'(pop);

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      count <= '0;
    end else begin
      count <= kept + CountWidth'(push);
    end
  end

  always_ff @(posedge clk) begin
    if (pop) begin
      for (int position = 0; position < DEPTH - 1; position++) begin
        entries[position] <= entries[position+1];
      end
    end
    if (push) begin
      entries[kept[IndexWidth-1:0]] <= push_entry;
    end
  end

endmodule
