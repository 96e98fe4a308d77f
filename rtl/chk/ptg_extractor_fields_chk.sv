module ptg_extractor_fields_chk
  import ptg_pkg::*;
#(
    localparam int RecordGroups = 6
) (
    input logic                                clk,
    input logic                                rst_n,
    input logic                                pick_valid,
    input logic                                raw_valid,
    input logic        [     RecordGroups-1:0] record_load,
    input logic        [     WINDOW_WIDTH-1:0] window,
    input field_desc_t [       NUM_FIELDS-1:0] pick_fields,
    input logic        [8*MAX_FIELD_BYTES-1:0] field_bytes[NUM_FIELDS]
);

  function automatic logic [7:0] window_at(input logic [WINDOW_WIDTH-1:0] bytes, input int address);
    return address < WINDOW_BYTES ? bytes[8*address+:8] : 8'd0;
  endfunction

  // field bytes against a plain byte select, in the order of their endianness
  logic [NUM_FIELDS-1:0] field_bytes_ok;

  always_comb begin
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

  field_bytes_from_window :
  assert property (@(posedge clk) disable iff (!rst_n) pick_valid |-> &field_bytes_ok);

  // replicated record load enables
  record_loads_agree :
  assert property (@(posedge clk) disable iff (!rst_n) record_load == {RecordGroups{raw_valid}});

endmodule

bind ptg_extractor_fields ptg_extractor_fields_chk u_ptg_extractor_fields_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .pick_valid (pick_valid),
    .raw_valid  (raw_valid),
    .record_load(record_load),
    .window     (window),
    .pick_fields(pick_template.fields),
    .field_bytes(field_bytes)
);
