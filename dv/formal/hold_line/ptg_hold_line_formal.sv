module ptg_hold_line_formal
  import ptg_pkg::*;
(
    input logic                        clk,
    input logic                        rst_n,
    input logic                        in_valid,
    input logic                        in_sop,
    input logic                        in_last,
    input logic [      DATA_WIDTH-1:0] in_data,
    input logic [      KEEP_WIDTH-1:0] in_keep,
    input logic [BEAT_INDEX_WIDTH-1:0] in_index,
    input logic [   SESSION_WIDTH-1:0] in_session,
    input logic                        pick
);

  localparam int Delay = HOLD_CYCLES - 1;
  localparam int AgeWidth = $clog2(Delay + 1);

  ptg_beat_if in_beat ();
  ptg_beat_if out_beat ();

  assign in_beat.valid   = in_valid;
  assign in_beat.sop     = in_sop;
  assign in_beat.last    = in_last;
  assign in_beat.data    = in_data;
  assign in_beat.keep    = in_keep;
  assign in_beat.index   = in_index;
  assign in_beat.session = in_session;

  ptg_hold_line u_dut (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_beat (in_beat),
      .out_beat(out_beat)
  );

  ptg_formal_reset u_reset (
      .clk    (clk),
      .rst_n  (rst_n),
      .started()
  );

  // One cycle, chosen by pick, is followed whether or not it carries a beat.
  typedef struct packed {
    logic                        valid;
    logic                        sop;
    logic                        last;
    logic [DATA_WIDTH-1:0]       data;
    logic [KEEP_WIDTH-1:0]       keep;
    logic [BEAT_INDEX_WIDTH-1:0] index;
    logic [SESSION_WIDTH-1:0]    session;
  } beat_t;

  logic                tracking;
  logic                tracked_done;
  logic [AgeWidth-1:0] age;
  beat_t               tracked;
  beat_t               observed;

  assign observed = '{
      valid: out_beat.valid,
      sop: out_beat.sop,
      last: out_beat.last,
      data: out_beat.data,
      keep: out_beat.keep,
      index: out_beat.index,
      session: out_beat.session
  };

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tracking     <= 1'b0;
      tracked_done <= 1'b0;
      age          <= '0;
    end else if (!tracking && !tracked_done && pick) begin
      tracking <= 1'b1;
      age      <= AgeWidth'(1);
      tracked  <= '{
          valid: in_valid,
          sop: in_sop,
          last: in_last,
          data: in_data,
          keep: in_keep,
          index: in_index,
          session: in_session
      };
    end else if (tracking) begin
      age <= age + 1'b1;
      if (age == AgeWidth'(Delay)) begin
        tracking     <= 1'b0;
        tracked_done <= 1'b1;
      end
    end
  end

  // the chosen cycle reappears at the output exactly Delay cycles later, fields and all
  always_comb begin
    if (rst_n && tracking && age == AgeWidth'(Delay)) begin
      assert (observed.valid == tracked.valid);
      if (tracked.valid) begin
        assert (observed == tracked);
      end
    end
  end

  always_comb begin
    if (rst_n && tracking) begin
      assert (age >= AgeWidth'(1) && age <= AgeWidth'(Delay));
    end
  end

endmodule
