module ptg_hold_line_chk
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
    input logic                        out_valid,
    input logic                        out_sop,
    input logic                        out_last,
    input logic [      DATA_WIDTH-1:0] out_data,
    input logic [      KEEP_WIDTH-1:0] out_keep,
    input logic [BEAT_INDEX_WIDTH-1:0] out_index,
    input logic [   SESSION_WIDTH-1:0] out_session
);

  localparam int Delay = HOLD_CYCLES - 1;

  // cycles since reset
  int reset_age;

  ptg_reset_age #(.LIMIT(Delay)) u_reset_age (.clk, .rst_n, .age(reset_age));

  // delay
  // the 31-cycle $past is the delay under check, so its cost in simulation is accepted
  /* verilator lint_off TICKCOUNT */
  valid_delayed :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> ##Delay out_valid);

  valid_has_source :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> reset_age >= Delay && $past(
      in_valid, Delay
  ));

  fields_delayed :
  assert property (@(posedge clk) disable iff (!rst_n)
      reset_age >= Delay && out_valid
      |-> {out_sop, out_last, out_data, out_keep, out_index, out_session} == $past(
      {in_sop, in_last, in_data, in_keep, in_index, in_session}, Delay
  ));
  /* verilator lint_on TICKCOUNT */

  // reset and unknowns
  valid_low_after_reset :
  assert property (@(posedge clk) !rst_n |=> !out_valid);

  valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(out_valid));

  fields_known :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> !$isunknown(
      {out_sop, out_last, out_data, out_keep, out_index, out_session}
  ));

endmodule

bind ptg_hold_line ptg_hold_line_chk u_ptg_hold_line_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .in_valid   (in_beat.valid),
    .in_sop     (in_beat.sop),
    .in_last    (in_beat.last),
    .in_data    (in_beat.data),
    .in_keep    (in_beat.keep),
    .in_index   (in_beat.index),
    .in_session (in_beat.session),
    .out_valid  (out_beat.valid),
    .out_sop    (out_beat.sop),
    .out_last   (out_beat.last),
    .out_data   (out_beat.data),
    .out_keep   (out_beat.keep),
    .out_index  (out_beat.index),
    .out_session(out_beat.session)
);
