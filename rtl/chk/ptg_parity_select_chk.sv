module ptg_parity_select_chk
  import ptg_pkg::*;
#(
    parameter int COUNT = 2
) (
    input logic   [            COUNT-1:0]                        flag,
    input table_e [            COUNT-1:0]                        flag_table,
    input logic   [            COUNT-1:0][TABLE_INDEX_WIDTH-1:0] flag_index,
    input table_e                                                table_id,
    input logic   [TABLE_INDEX_WIDTH-1:0]                        index
);

  logic selected_flagged;
  logic lower_flagged;

  always_comb begin
    selected_flagged = 1'b0;
    lower_flagged = 1'b0;
    for (int candidate = 0; candidate < COUNT; candidate++) begin
      if (flag[candidate] && flag_table[candidate] == table_id
          && flag_index[candidate] == index) begin
        selected_flagged = 1'b1;
      end
      if (flag[candidate] && flag_table[candidate] < table_id) begin
        lower_flagged = 1'b1;
      end
    end
  end

  // The selection has no clock, so its outputs are checked at the end of each time step.
  always_comb begin
    if (flag != '0) begin
      selected_is_flagged : assert final (selected_flagged);
      selected_is_lowest : assert final (!lower_flagged);
    end
  end

endmodule

bind ptg_parity_select ptg_parity_select_chk #(
    .COUNT(COUNT)
) u_ptg_parity_select_chk (
    .flag      (flag),
    .flag_table(flag_table),
    .flag_index(flag_index),
    .table_id  (table_id),
    .index     (index)
);
