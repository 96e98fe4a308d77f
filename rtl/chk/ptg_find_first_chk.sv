module ptg_find_first_chk #(
    parameter int WIDTH = 64,
    localparam int INDEX_WIDTH = WIDTH > 1 ? $clog2(WIDTH) : 1
) (
    input logic [      WIDTH-1:0] bits,
    input logic [INDEX_WIDTH-1:0] index
);

  logic index_set;
  logic lower_set;

  always_comb begin
    index_set = 1'b0;
    lower_set = 1'b0;
    for (int position = 0; position < WIDTH; position++) begin
      if (bits[position] && INDEX_WIDTH'(unsigned'(position)) == index) index_set = 1'b1;
      if (bits[position] && INDEX_WIDTH'(unsigned'(position)) < index) lower_set = 1'b1;
    end
  end

  // The encoder has no clock, so its output is checked at the end of each time step.
  always_comb begin
    if (bits != '0) begin
      index_is_set : assert final (index_set);
      index_is_lowest : assert final (!lower_set);
    end else begin
      index_zero_when_clear : assert final (index == '0);
    end
  end

endmodule

bind ptg_find_first ptg_find_first_chk #(
    .WIDTH(WIDTH)
) u_ptg_find_first_chk (
    .bits (bits),
    .index(index)
);
