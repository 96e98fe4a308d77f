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
  localparam int AgeWidth = $clog2(Delay + 1);
  localparam logic [AgeWidth-1:0] AgeLimit = AgeWidth'(Delay);

  // cycles since reset, saturating at the delay
  logic [AgeWidth-1:0] reset_age;
  logic                history_clean;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reset_age <= '0;
    end else if (!history_clean) begin
      reset_age <= reset_age + 1'b1;
    end
  end

  assign history_clean = reset_age == AgeLimit;

  // delay
  // the 31-cycle $past is the delay under check, so its cost in simulation is accepted
  /* verilator lint_off TICKCOUNT */
  valid_delayed :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> ##Delay out_valid);

  valid_has_source :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> history_clean && $past(
      in_valid, Delay
  ));

  fields_delayed :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid |-> {out_sop, out_last, out_data, out_keep, out_index, out_session}
          == $past(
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
