module ptg_find_first #(
    parameter int WIDTH = 64,
    localparam int INDEX_WIDTH = WIDTH > 1 ? $clog2(WIDTH) : 1
) (
    input  logic [      WIDTH-1:0] bits,
    output logic [INDEX_WIDTH-1:0] index
);

  // lowest set bit, 0 when none is set
  always_comb begin
    index = '0;
    for (int position = WIDTH - 1; position >= 0; position--) begin
      if (bits[position]) index = INDEX_WIDTH'(unsigned'(position));
    end
  end

endmodule
