module ptg_extractor_match
  import ptg_pkg::*;
#(
    parameter  bit ORDER_SIDE = 1'b1,
    localparam int CountWidth = $clog2(WINDOW_BYTES) + 1
) (
    input logic clk,
    input logic rst_n,

    // job, window and table entries
    input logic                                job_valid,
    input logic            [ WINDOW_WIDTH-1:0] window,
    input logic            [   CountWidth-1:0] window_bytes,
    input template_t       [NUM_TEMPLATES-1:0] template_entry,
    input logic            [NUM_TEMPLATES-1:0] template_parity,
    input session_config_t                     session_entry,
    input logic                                session_parity,

    // session entry of the job
    output logic [  CountWidth-1:0] probe_count,
    output logic [LAYOUT_WIDTH-1:0] probe_layout,
    output logic                    probe_enable,
    output logic                    probe_session_parity_error,

    // chosen template, and the field offsets of the choice one cycle ahead
    output logic                                      pick_valid,
    output logic                                      pick_matched,
    output logic      [TEMPLATE_INDEX_WIDTH-1:0]      pick_index,
    output template_t                                 pick_template,
    output logic                                      pick_parity,
    output logic      [          NUM_FIELDS-1:0][5:0] select_offset
);

  // template pick split into equal groups
  localparam int PickBits = TEMPLATE_WIDTH + 1;
  localparam int PickGroups = 4;
  localparam int PickGroupBits = PickBits / PickGroups;

  if (PickGroups * PickGroupBits != PickBits) begin : g_pick_split_mismatch
    $error("ptg_extractor_match: the pick groups must split the entry and its parity evenly");
  end

  typedef logic [CountWidth-1:0] count_t;
  typedef logic [$clog2(MAX_TYPE_BYTES)-1:0] type_index_t;
  typedef logic [8*MAX_TYPE_BYTES-1:0] type_bytes_t;

  // stage 1: session entry, static match terms and type values in window order
  logic probe_valid;
  logic [NUM_TEMPLATES-1:0] probe_static;
  type_bytes_t probe_type_value[NUM_TEMPLATES];
  logic [MAX_TYPE_BYTES-1:0] probe_type_mask[NUM_TEMPLATES];

  logic [NUM_TEMPLATES-1:0] static_match;
  type_bytes_t type_value[NUM_TEMPLATES];
  logic [MAX_TYPE_BYTES-1:0] type_mask[NUM_TEMPLATES];

  // A type value with bits above the field width can never match, which leaves the window side
  // of the compare to bytes within the width.
  always_comb begin
    for (int t = 0; t < NUM_TEMPLATES; t++) begin
      logic [5:0] offset;
      type_index_t width_m1;
      count_t type_end;
      logic kind_ok;
      logic value_fits;
      offset = template_entry[t].type_offset;
      width_m1 = template_entry[t].type_width_m1;
      type_end = count_t'(offset) + count_t'(width_m1) + count_t'(1);
      kind_ok = ORDER_SIDE ? template_entry[t].kind <= 3'(ORDER_REPLACE)
          : template_entry[t].kind <= 3'(REPORT_CANCEL_REJ);
      value_fits = 1'b1;
      for (int j = 0; j < MAX_TYPE_BYTES; j++) begin
        type_index_t source;
        source = template_entry[t].type_big_endian ? width_m1 - type_index_t'(j) : type_index_t'(j);
        type_mask[t][j] = j <= int'(width_m1);
        type_value[t][8*j+:8] = type_mask[t][j] ?
            template_entry[t].type_value[{source, 3'b000}+:8] : 8'd0;
        if (!type_mask[t][j] && template_entry[t].type_value[8*j+:8] != '0) begin
          value_fits = 1'b0;
        end
      end
      static_match[t] = template_entry[t].valid && kind_ok
          && template_entry[t].layout == session_entry.layout
          && type_end <= window_bytes && value_fits;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      probe_valid <= 1'b0;
    end else begin
      probe_valid <= job_valid;
    end
  end

  always_ff @(posedge clk) begin
    probe_static     <= static_match;
    probe_type_value <= type_value;
    probe_type_mask  <= type_mask;
  end

  always_ff @(posedge clk) begin
    if (job_valid) begin
      probe_count                <= window_bytes;
      probe_layout               <= session_entry.layout;
      probe_enable               <= session_entry.enable;
      probe_session_parity_error <= (^session_entry) != session_parity;
    end
  end

  // type fields, shifted on offsets registered with the probe
  type_bytes_t type_field[NUM_TEMPLATES];

  for (genvar t = 0; t < NUM_TEMPLATES; t++) begin : g_type
    ptg_extractor_shift #(
        .RESULT_BYTES(MAX_TYPE_BYTES)
    ) u_shift (
        .clk    (clk),
        .offset (template_entry[t].type_offset),
        .window (window),
        .shifted(type_field[t])
    );
  end

  // stage 2: type field compare
  logic hit_valid;
  logic [NUM_TEMPLATES-1:0] hit_next;

  always_comb begin
    for (int t = 0; t < NUM_TEMPLATES; t++) begin
      logic type_equal;
      type_equal = 1'b1;
      for (int j = 0; j < MAX_TYPE_BYTES; j++) begin
        if (probe_type_mask[t][j] && type_field[t][8*j+:8] != probe_type_value[t][8*j+:8]) begin
          type_equal = 1'b0;
        end
      end
      hit_next[t] = probe_static[t] && type_equal;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hit_valid <= 1'b0;
    end else begin
      hit_valid <= probe_valid;
    end
  end

  // every pick group gets its own copy of the hits and of the load enable
  logic [NUM_TEMPLATES-1:0] hit_copy[PickGroups];
  logic [PickGroups-1:0] pick_load;

  for (genvar group = 0; group < PickGroups; group++) begin : g_pick_copy
    logic [NUM_TEMPLATES-1:0] hit_q;
    logic load_q;

    (* keep *)
    always_ff @(posedge clk) begin
      hit_q <= hit_next;
    end

    (* keep *)
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        load_q <= 1'b0;
      end else begin
        load_q <= probe_valid;
      end
    end

    assign hit_copy[group]  = hit_q;
    assign pick_load[group] = load_q;
  end

  // stage 3: lowest matching template
  logic [NUM_TEMPLATES-1:0] group_select[PickGroups];
  logic [NUM_TEMPLATES-1:0] match_select;
  logic [PickBits-1:0] select_bits;
  template_t select_template;
  logic [TEMPLATE_INDEX_WIDTH-1:0] select_index;

  always_comb begin
    for (int group = 0; group < PickGroups; group++) begin
      group_select[group] = '0;
      for (int t = NUM_TEMPLATES - 1; t >= 0; t--) begin
        if (hit_copy[group][t]) begin
          group_select[group] = '0;
          group_select[group][t] = 1'b1;
        end
      end
    end
  end

  assign match_select = group_select[0];

  always_comb begin
    select_bits  = '0;
    select_index = '0;
    for (int t = 0; t < NUM_TEMPLATES; t++) begin
      logic [PickBits-1:0] entry_bits;
      entry_bits = {template_parity[t], template_entry[t]};
      for (int group = 0; group < PickGroups; group++) begin
        select_bits[group*PickGroupBits+:PickGroupBits] |= {PickGroupBits{group_select[group][t]}}
            & entry_bits[group*PickGroupBits+:PickGroupBits];
      end
      select_index = select_index | (match_select[t] ? t[TEMPLATE_INDEX_WIDTH-1:0] : '0);
    end
  end

  assign select_template = template_t'(select_bits[TEMPLATE_WIDTH-1:0]);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pick_valid <= 1'b0;
    end else begin
      pick_valid <= hit_valid;
    end
  end

  always_ff @(posedge clk) begin
    for (int group = 0; group < PickGroups; group++) begin
      for (int i = 0; i < PickGroupBits; i++) begin
        if (pick_load[group] && group * PickGroupBits + i < TEMPLATE_WIDTH) begin
          pick_template[group*PickGroupBits+i] <= select_template[group*PickGroupBits+i];
        end
      end
    end
    if (pick_load[PickGroups-1]) begin
      pick_parity <= select_bits[TEMPLATE_WIDTH];
    end
    if (pick_load[0]) begin
      pick_matched <= |hit_copy[0];
      pick_index   <= select_index;
    end
  end

  // the field shifters register these offsets beside the pick
  for (genvar f = 0; f < NUM_FIELDS; f++) begin : g_select_offset
    assign select_offset[f] = select_template.fields[f].offset;
  end

endmodule
