module ptg_extractor_chk
  import ptg_pkg::*;
#(
    parameter  bit ORDER_SIDE  = 1'b1,
    localparam int ShiftLevels = $clog2(WINDOW_BYTES),
    localparam int PickGroups  = 4
) (
    input logic                                                  clk,
    input logic                                                  rst_n,
    input logic                                                  beat_valid,
    input logic                                                  beat_sop,
    input logic                                                  frame_start,
    input logic                                                  frame_done,
    input logic                                                  key_valid,
    input logic                                                  matched,
    input logic                                                  price_valid,
    input logic        [    NUM_TEMPLATES-1:0]                   match_select,
    input logic                                                  job_valid,
    input logic                                                  probe_valid,
    input logic                                                  hit_valid,
    input logic                                                  pick_valid,
    input logic                                                  job_bank,
    input logic                                                  template_bank,
    input logic                                                  session_bank,
    input logic        [       WINDOW_BEATS:0]                   read_copy,
    input logic        [     WINDOW_WIDTH-1:0]                   window,
    input template_t   [    NUM_TEMPLATES-1:0]                   template_entry,
    input logic        [      ShiftLevels-1:0][WINDOW_BEATS-1:0] type_select   [NUM_TEMPLATES],
    input logic        [ 8*MAX_TYPE_BYTES-1:0]                   type_field    [NUM_TEMPLATES],
    input logic        [    NUM_TEMPLATES-1:0]                   hit_copy      [   PickGroups],
    input logic        [       PickGroups-1:0]                   pick_load,
    input field_desc_t [       NUM_FIELDS-1:0]                   pick_fields,
    input logic        [      ShiftLevels-1:0][WINDOW_BEATS-1:0] field_select  [   NUM_FIELDS],
    input logic        [8*MAX_FIELD_BYTES-1:0]                   field_bytes   [   NUM_FIELDS]
);

  localparam int StartToKeys = C_KEYS - 1;
  localparam int DoneToKeys = C_KEYS - C_WINDOW;
  localparam int KeysToPrice = C_PRICE - C_KEYS;
  localparam int SelectToKeys = 3;
  localparam int Depth = ORDER_SIDE ? StartToKeys : DoneToKeys;

  // the strobe that starts a message, and rst_n, at the last edges
  logic launch;
  logic [Depth-1:0] launch_history;
  logic [Depth-1:0] reset_history;
  logic [SelectToKeys-1:0] select_history;

  assign launch = ORDER_SIDE ? frame_start : frame_done;

  always_ff @(posedge clk) begin
    launch_history <= {launch_history[Depth-2:0], launch};
    reset_history  <= {reset_history[Depth-2:0], rst_n};
    select_history <= {select_history[SelectToKeys-2:0], |match_select};
  end

  // strobes
  strobes_known :
  assert property (@(posedge clk) rst_n |-> !$isunknown({key_valid, price_valid}));

  strobes_low_after_reset :
  assert property (@(posedge clk) !rst_n |=> !key_valid && !price_valid);

  // keys a fixed time after the start on the order side, after done on the report side
  keys_follow_launch :
  assert property (@(posedge clk) disable iff (!rst_n) launch |-> ##Depth key_valid);

  keys_have_launch :
  assert property (@(posedge clk) disable iff (!rst_n)
      key_valid |-> &reset_history && launch_history[Depth-1]);

  // price
  price_follows_keys :
  assert property (@(posedge clk) disable iff (!rst_n) key_valid |-> ##KeysToPrice price_valid);

  price_has_keys :
  assert property (@(posedge clk) disable iff (!rst_n)
      price_valid |-> &reset_history[KeysToPrice-1:0] && $past(
      key_valid, KeysToPrice
  ));

  // template choice
  one_template_selected :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(match_select));

  matched_has_template :
  assert property (@(posedge clk) disable iff (!rst_n)
      key_valid |-> matched == select_history[SelectToKeys-1]);

  // the first beat of a message comes with its start
  sop_with_start :
  assert property (@(posedge clk) disable iff (!rst_n) beat_valid && beat_sop |-> frame_start);

  // replicated selects, equal to their source while a message uses them
  function automatic logic [ShiftLevels-1:0] shift_offset(
      input logic [ShiftLevels-1:0][WINDOW_BEATS-1:0] select);
    logic [ShiftLevels-1:0] offset;
    for (int level = 0; level < ShiftLevels; level++) begin
      offset[level] = select[level][0];
    end
    return offset;
  endfunction

  function automatic logic copies_agree(input logic [ShiftLevels-1:0][WINDOW_BEATS-1:0] select);
    for (int level = 0; level < ShiftLevels; level++) begin
      if (select[level] != {WINDOW_BEATS{select[level][0]}}) return 1'b0;
    end
    return 1'b1;
  endfunction

  logic [NUM_TEMPLATES-1:0] type_copies_agree;
  logic [NUM_TEMPLATES-1:0] type_offset_kept;
  logic [NUM_FIELDS-1:0] field_copies_agree;
  logic [NUM_FIELDS-1:0] field_offset_kept;
  logic hit_copies_same;
  logic [5:0] entry_offset[NUM_TEMPLATES];
  logic [5:0] entry_offset_q[NUM_TEMPLATES];

  always_comb begin
    for (int t = 0; t < NUM_TEMPLATES; t++) begin
      entry_offset[t] = template_entry[t].type_offset;
      type_copies_agree[t] = copies_agree(type_select[t]);
      type_offset_kept[t] = shift_offset(type_select[t]) == entry_offset_q[t];
    end
    hit_copies_same = 1'b1;
    for (int group = 1; group < PickGroups; group++) begin
      if (hit_copy[group] != hit_copy[0]) hit_copies_same = 1'b0;
    end
    for (int f = 0; f < NUM_FIELDS; f++) begin
      field_copies_agree[f] = copies_agree(field_select[f]);
      field_offset_kept[f]  = shift_offset(field_select[f]) == pick_fields[f].offset;
    end
  end

  always_ff @(posedge clk) begin
    entry_offset_q <= entry_offset;
  end

  bank_copies_agree :
  assert property (@(posedge clk) disable iff (!rst_n)
      job_valid |-> template_bank == job_bank && session_bank == job_bank);

  buffer_copies_agree :
  assert property (@(posedge clk) disable iff (!rst_n)
      job_valid |-> read_copy == {(WINDOW_BEATS + 1) {read_copy[0]}});

  type_selects_follow_template :
  assert property (@(posedge clk) disable iff (!rst_n)
      probe_valid |-> &type_copies_agree && &type_offset_kept);

  hit_copies_agree :
  assert property (@(posedge clk) disable iff (!rst_n) hit_valid |-> hit_copies_same);

  pick_loads_agree :
  assert property (@(posedge clk) disable iff (!rst_n) pick_load == {PickGroups{hit_valid}});

  field_selects_follow_template :
  assert property (@(posedge clk) disable iff (!rst_n)
      pick_valid |-> &field_copies_agree && &field_offset_kept);

  // shifted window bytes against a plain byte select at the same address
  function automatic logic [7:0] window_at(input logic [WINDOW_WIDTH-1:0] bytes, input int address);
    return address < WINDOW_BYTES ? bytes[8*address+:8] : 8'd0;
  endfunction

  logic [NUM_TEMPLATES-1:0] type_field_ok;
  logic [NUM_FIELDS-1:0] field_bytes_ok;

  always_comb begin
    for (int t = 0; t < NUM_TEMPLATES; t++) begin
      int offset;
      offset = int'(shift_offset(type_select[t]));
      type_field_ok[t] = 1'b1;
      for (int j = 0; j < MAX_TYPE_BYTES; j++) begin
        if (type_field[t][8*j+:8] != window_at(window, offset + j)) type_field_ok[t] = 1'b0;
      end
    end
    for (int f = 0; f < NUM_FIELDS; f++) begin
      field_desc_t desc;
      logic [7:0] expected;
      desc = pick_fields[f];
      field_bytes_ok[f] = 1'b1;
      for (int j = 0; j < MAX_FIELD_BYTES; j++) begin
        if (!desc.present || j > int'(desc.width_m1)) begin
          expected = 8'd0;
        end else if (desc.big_endian) begin
          expected = window_at(window, int'(desc.offset) + int'(desc.width_m1) - j);
        end else begin
          expected = window_at(window, int'(desc.offset) + j);
        end
        if (field_bytes[f][8*j+:8] != expected) field_bytes_ok[f] = 1'b0;
      end
    end
  end

  type_field_from_window :
  assert property (@(posedge clk) disable iff (!rst_n) probe_valid |-> &type_field_ok);

  field_bytes_from_window :
  assert property (@(posedge clk) disable iff (!rst_n) pick_valid |-> &field_bytes_ok);

endmodule

bind ptg_extractor ptg_extractor_chk #(
    .ORDER_SIDE(ORDER_SIDE)
) u_ptg_extractor_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .beat_valid    (beat.valid),
    .beat_sop      (beat.sop),
    .frame_start   (frame.start),
    .frame_done    (frame.done),
    .key_valid     (record.key_valid),
    .matched       (record.matched),
    .price_valid   (price_valid),
    .match_select  (match_select),
    .job_valid     (job_valid),
    .probe_valid   (probe_valid),
    .hit_valid     (hit_valid),
    .pick_valid    (pick_valid),
    .job_bank      (job_bank),
    .template_bank (template_bank),
    .session_bank  (session_bank),
    .read_copy     (read_copy),
    .window        (window),
    .template_entry(templates.entry),
    .type_select   (type_select),
    .type_field    (type_field),
    .hit_copy      (hit_copy),
    .pick_load     (pick_load),
    .pick_fields   (pick_template.fields),
    .field_select  (field_select),
    .field_bytes   (field_bytes)
);
