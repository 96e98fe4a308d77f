module ptg_parity_select
  import ptg_pkg::*;
#(
    parameter int COUNT = 2
) (
    input  logic   [            COUNT-1:0]                        flag,
    input  table_e [            COUNT-1:0]                        flag_table,
    input  logic   [            COUNT-1:0][TABLE_INDEX_WIDTH-1:0] flag_index,
    output table_e                                                table_id,
    output logic   [TABLE_INDEX_WIDTH-1:0]                        index
);

  localparam int TableWidth = $bits(table_e);

  // A flagged entry is taken unless another flagged entry has a lower table number, or the same
  // number at a lower position. At most one entry is taken, so the outputs are an OR over them.
  logic [     COUNT-1:0] taken;
  logic [TableWidth-1:0] table_bits;

  always_comb begin
    for (int candidate = 0; candidate < COUNT; candidate++) begin
      taken[candidate] = flag[candidate];
      for (int other = 0; other < COUNT; other++) begin
        if (other != candidate && flag[other] && (flag_table[other] < flag_table[candidate]
            || (flag_table[other] == flag_table[candidate] && other < candidate))) begin
          taken[candidate] = 1'b0;
        end
      end
    end
  end

  always_comb begin
    table_bits = '0;
    index = '0;
    for (int candidate = 0; candidate < COUNT; candidate++) begin
      if (taken[candidate]) begin
        table_bits = table_bits | TableWidth'(flag_table[candidate]);
        index = index | flag_index[candidate];
      end
    end
  end

  assign table_id = table_e'(table_bits);

endmodule
