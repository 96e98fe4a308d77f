module ptg_find_first #(
    parameter int WIDTH = 64,
    localparam int INDEX_WIDTH = WIDTH > 1 ? $clog2(WIDTH) : 1
) (
    input  logic [      WIDTH-1:0] bits,
    output logic [INDEX_WIDTH-1:0] index
);

  localparam int Leaves = 2 ** INDEX_WIDTH;

  // Lowest set bit, 0 when none is set. Pairs of nodes are merged level by level, so the depth
  // grows with the log of the width rather than with the width.
  logic [INDEX_WIDTH:0][Leaves-1:0]                  node_set;
  logic [INDEX_WIDTH:0][Leaves-1:0][INDEX_WIDTH-1:0] node_index;

  always_comb begin
    node_set = '0;
    node_index = '0;
    node_set[0][WIDTH-1:0] = bits;
    for (int level = 1; level <= INDEX_WIDTH; level++) begin
      for (int node = 0; node < Leaves >> level; node++) begin
        node_set[level][node] = node_set[level-1][2*node] || node_set[level-1][2*node+1];
        if (node_set[level-1][2*node]) begin
          node_index[level][node] = node_index[level-1][2*node];
        end else begin
          node_index[level][node] = node_index[level-1][2*node+1];
          node_index[level][node][level-1] = node_set[level-1][2*node+1];
        end
      end
    end
  end

  assign index = node_index[INDEX_WIDTH][0];

endmodule
