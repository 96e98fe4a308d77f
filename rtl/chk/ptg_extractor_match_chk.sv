module ptg_extractor_match_chk
  import ptg_pkg::*;
#(
    localparam int PickGroups = 4
) (
    input logic                                 clk,
    input logic                                 rst_n,
    input logic                                 probe_valid,
    input logic                                 hit_valid,
    input logic                                 pick_valid,
    input template_t [       NUM_TEMPLATES-1:0] template_entry,
    input logic      [       NUM_TEMPLATES-1:0] template_parity,
    input logic      [        WINDOW_WIDTH-1:0] window,
    input logic      [    8*MAX_TYPE_BYTES-1:0] type_field     [NUM_TEMPLATES],
    input logic      [       NUM_TEMPLATES-1:0] hit_copy       [   PickGroups],
    input logic      [          PickGroups-1:0] pick_load,
    input logic      [       NUM_TEMPLATES-1:0] match_select,
    input logic      [        TEMPLATE_WIDTH:0] select_bits,
    input logic      [TEMPLATE_INDEX_WIDTH-1:0] select_index,
    input template_t                            pick_template,
    input logic                                 pick_parity,
    input logic                                 pick_matched,
    input logic      [TEMPLATE_INDEX_WIDTH-1:0] pick_index
);

  function automatic logic [7:0] window_at(input logic [WINDOW_WIDTH-1:0] bytes, input int address);
    return address < WINDOW_BYTES ? bytes[8*address+:8] : 8'd0;
  endfunction

  // cycles since reset
  int reset_age;

  ptg_reset_age #(.LIMIT(1)) u_reset_age (.clk, .rst_n, .age(reset_age));

  // type fields against a plain byte select at the offset of the cycle before
  logic [5:0] entry_offset_q[NUM_TEMPLATES];
  logic [NUM_TEMPLATES-1:0] type_field_ok;

  always_ff @(posedge clk) begin
    for (int t = 0; t < NUM_TEMPLATES; t++) begin
      entry_offset_q[t] <= template_entry[t].type_offset;
    end
  end

  always_comb begin
    for (int t = 0; t < NUM_TEMPLATES; t++) begin
      type_field_ok[t] = 1'b1;
      for (int j = 0; j < MAX_TYPE_BYTES; j++) begin
        if (type_field[t][8*j+:8] != window_at(window, int'(entry_offset_q[t]) + j)) begin
          type_field_ok[t] = 1'b0;
        end
      end
    end
  end

  type_field_from_window :
  assert property (@(posedge clk) disable iff (!rst_n)
      reset_age >= 1 && probe_valid |-> &type_field_ok);

  // replicated hits and load enables
  logic hit_copies_same;

  always_comb begin
    hit_copies_same = 1'b1;
    for (int group = 1; group < PickGroups; group++) begin
      if (hit_copy[group] != hit_copy[0]) hit_copies_same = 1'b0;
    end
  end

  hit_copies_agree :
  assert property (@(posedge clk) disable iff (!rst_n) hit_valid |-> hit_copies_same);

  pick_loads_agree :
  assert property (@(posedge clk) disable iff (!rst_n) pick_load == {PickGroups{hit_valid}});

  // lowest hit, its entry and parity, against the grouped select
  logic [NUM_TEMPLATES-1:0] lowest_hit;
  logic [TEMPLATE_WIDTH:0] lowest_bits;
  logic [TEMPLATE_INDEX_WIDTH-1:0] lowest_index;

  always_comb begin
    lowest_hit   = '0;
    lowest_bits  = '0;
    lowest_index = '0;
    for (int t = NUM_TEMPLATES - 1; t >= 0; t--) begin
      if (hit_copy[0][t]) begin
        lowest_hit = '0;
        lowest_hit[t] = 1'b1;
        lowest_bits = {template_parity[t], template_entry[t]};
        lowest_index = t[TEMPLATE_INDEX_WIDTH-1:0];
      end
    end
  end

  one_template_selected :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(match_select));

  lowest_template_selected :
  assert property (@(posedge clk) disable iff (!rst_n)
      hit_valid |-> match_select == lowest_hit && select_bits == lowest_bits
      && select_index == lowest_index);

  pick_holds_selection :
  assert property (@(posedge clk) disable iff (!rst_n)
      reset_age >= 1 && pick_valid |-> {pick_parity, pick_template} == $past(
      select_bits
  ) && pick_index == $past(
      select_index
  ) && pick_matched == $past(
      |match_select
  ));

endmodule

bind ptg_extractor_match ptg_extractor_match_chk u_ptg_extractor_match_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .probe_valid    (probe_valid),
    .hit_valid      (hit_valid),
    .pick_valid     (pick_valid),
    .template_entry (template_entry),
    .template_parity(template_parity),
    .window         (window),
    .type_field     (type_field),
    .hit_copy       (hit_copy),
    .pick_load      (pick_load),
    .match_select   (match_select),
    .select_bits    (select_bits),
    .select_index   (select_index),
    .pick_template  (pick_template),
    .pick_parity    (pick_parity),
    .pick_matched   (pick_matched),
    .pick_index     (pick_index)
);
