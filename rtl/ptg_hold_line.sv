module ptg_hold_line
  import ptg_pkg::*;
(
    input logic              clk,
    input logic              rst_n,
          ptg_beat_if.sink   in_beat,
          ptg_beat_if.source out_beat
);

  // The entries and the output register together give the 31 cycles from in_beat to out_beat.
  // Every entry is read and rewritten in the same cycle, 30 cycles after it was written.
  localparam int Depth = HOLD_CYCLES - 2;
  localparam int PointerWidth = $clog2(Depth);
  localparam logic [PointerWidth-1:0] LastEntry = PointerWidth'(Depth - 1);

  typedef struct packed {
    logic                        sop;
    logic                        last;
    logic [DATA_WIDTH-1:0]       data;
    logic [KEEP_WIDTH-1:0]       keep;
    logic [BEAT_INDEX_WIDTH-1:0] index;
    logic [SESSION_WIDTH-1:0]    session;
  } held_beat_t;

  logic       [PointerWidth-1:0] pointer;
  logic       [       Depth-1:0] entry_valid;
  held_beat_t                    entry       [Depth];
  held_beat_t                    read_beat;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pointer <= '0;
    end else if (pointer == LastEntry) begin
      pointer <= '0;
    end else begin
      pointer <= pointer + 1'b1;
    end
  end

  // valid bits
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      entry_valid    <= '0;
      out_beat.valid <= 1'b0;
    end else begin
      entry_valid[pointer] <= in_beat.valid;
      out_beat.valid       <= entry_valid[pointer];
    end
  end

  // beat fields
  always_ff @(posedge clk) begin
    if (in_beat.valid) begin
      entry[pointer] <= '{
          sop: in_beat.sop,
          last: in_beat.last,
          data: in_beat.data,
          keep: in_beat.keep,
          index: in_beat.index,
          session: in_beat.session
      };
    end
  end

  assign read_beat = entry[pointer];

  always_ff @(posedge clk) begin
    if (entry_valid[pointer]) begin
      out_beat.sop     <= read_beat.sop;
      out_beat.last    <= read_beat.last;
      out_beat.data    <= read_beat.data;
      out_beat.keep    <= read_beat.keep;
      out_beat.index   <= read_beat.index;
      out_beat.session <= read_beat.session;
    end
  end

endmodule
