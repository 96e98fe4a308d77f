module ptg_extractor_shift
  import ptg_pkg::*;
#(
    parameter  int RESULT_BYTES = MAX_FIELD_BYTES,
    localparam int ShiftLevels  = $clog2(WINDOW_BYTES)
) (
    input  logic                      clk,
    input  logic [   ShiftLevels-1:0] offset,
    input  logic [  WINDOW_WIDTH-1:0] window,
    output logic [8*RESULT_BYTES-1:0] shifted
);

  typedef logic [ShiftLevels-1:0][WINDOW_BEATS-1:0] shift_select_t;

  // Shift selects are replicated so that no flop drives more than one word of a shift level.
  // After level L the result is needed up to byte result_bytes + 2^L - 2.
  function automatic int select_copies(input int result_bytes, input int level);
    return (result_bytes + (1 << level) - 1 + BEAT_BYTES - 1) / BEAT_BYTES;
  endfunction

  // window moved down by a byte offset, zero filled, each word of a level on its own select
  function automatic logic [8*RESULT_BYTES-1:0] shift_window(input logic [WINDOW_WIDTH-1:0] bytes,
                                                             input shift_select_t shift_select);
    logic [WINDOW_WIDTH-1:0] result;
    logic [WINDOW_WIDTH-1:0] moved;
    result = bytes;
    for (int level = ShiftLevels - 1; level >= 0; level--) begin
      moved = result >> (8 << level);
      for (int word = 0; word < WINDOW_BEATS; word++) begin
        if (shift_select[level][word]) begin
          result[DATA_WIDTH*word+:DATA_WIDTH] = moved[DATA_WIDTH*word+:DATA_WIDTH];
        end
      end
    end
    return result[8*RESULT_BYTES-1:0];
  endfunction

  // offset selects, registered
  shift_select_t select;

  for (genvar level = 0; level < ShiftLevels; level++) begin : g_level
    localparam int Copies = select_copies(RESULT_BYTES, level);

    logic [Copies-1:0] level_select;

    for (genvar copy = 0; copy < Copies; copy++) begin : g_copy
      logic select_q;

      (* keep *)
      always_ff @(posedge clk) begin
        select_q <= offset[level];
      end

      assign level_select[copy] = select_q;
    end

    // words past the last copy are never read
    for (genvar word = 0; word < WINDOW_BEATS; word++) begin : g_word
      localparam int Source = word < Copies ? word : Copies - 1;

      assign select[level][word] = level_select[Source];
    end
  end

  assign shifted = shift_window(window, select);

endmodule
