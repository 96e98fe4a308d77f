module ptg_extractor_shift_chk
  import ptg_pkg::*;
#(
    parameter  int RESULT_BYTES = MAX_FIELD_BYTES,
    localparam int ShiftLevels  = $clog2(WINDOW_BYTES)
) (
    input logic                                        clk,
    input logic [   ShiftLevels-1:0]                   offset,
    input logic [   ShiftLevels-1:0][WINDOW_BEATS-1:0] select,
    input logic [  WINDOW_WIDTH-1:0]                   window,
    input logic [8*RESULT_BYTES-1:0]                   shifted
);

  function automatic logic [7:0] window_at(input logic [WINDOW_WIDTH-1:0] bytes, input int address);
    return address < WINDOW_BYTES ? bytes[8*address+:8] : 8'd0;
  endfunction

  logic [ShiftLevels-1:0] select_offset;
  logic copies_same;
  logic shifted_ok;

  always_comb begin
    copies_same = 1'b1;
    for (int level = 0; level < ShiftLevels; level++) begin
      select_offset[level] = select[level][0];
      if (select[level] != {WINDOW_BEATS{select[level][0]}}) copies_same = 1'b0;
    end
    shifted_ok = 1'b1;
    for (int j = 0; j < RESULT_BYTES; j++) begin
      if (shifted[8*j+:8] != window_at(window, int'(select_offset) + j)) shifted_ok = 1'b0;
    end
  end

  // The shifter has no reset and its selects load on every edge, so each check starts one edge
  // after the first.
  select_copies_agree :
  assert property (@(posedge clk) 1'b1 |=> copies_same);

  select_follows_offset :
  assert property (@(posedge clk) 1'b1 |=> select_offset == $past(offset));

  shifted_from_window :
  assert property (@(posedge clk) 1'b1 |=> shifted_ok);

endmodule

bind ptg_extractor_shift ptg_extractor_shift_chk #(
    .RESULT_BYTES(RESULT_BYTES)
) u_ptg_extractor_shift_chk (
    .clk    (clk),
    .offset (offset),
    .select (select),
    .window (window),
    .shifted(shifted)
);
