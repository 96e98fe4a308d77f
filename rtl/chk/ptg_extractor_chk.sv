module ptg_extractor_chk
  import ptg_pkg::*;
#(
    parameter bit ORDER_SIDE = 1'b1
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     beat_valid,
    input logic                     beat_sop,
    input logic                     frame_start,
    input logic                     frame_done,
    input logic                     key_valid,
    input logic                     matched,
    input logic                     price_valid,
    input logic [NUM_TEMPLATES-1:0] match_select,
    input logic                     job_valid,
    input logic                     job_bank,
    input logic                     template_bank,
    input logic                     session_bank,
    input logic [   WINDOW_BEATS:0] read_copy
);

  localparam int StartToKeys = C_KEYS - 1;
  localparam int DoneToKeys = C_KEYS - C_WINDOW;
  localparam int KeysToPrice = C_PRICE - C_KEYS;
  localparam int SelectToKeys = 3;
  localparam int Depth = ORDER_SIDE ? StartToKeys : DoneToKeys;
  localparam int AgeLimit = Depth > SelectToKeys ? Depth : SelectToKeys;

  // the strobe that starts a message, and the template select, at the last edges
  logic launch;
  logic [Depth-1:0] launch_history;
  logic [SelectToKeys-1:0] select_history;

  assign launch = ORDER_SIDE ? frame_start : frame_done;

  always_ff @(posedge clk) begin
    launch_history <= {launch_history[Depth-2:0], launch};
    select_history <= {select_history[SelectToKeys-2:0], |match_select};
  end

  // cycles since reset
  int reset_age;

  ptg_reset_age #(.LIMIT(AgeLimit)) u_reset_age (.clk, .rst_n, .age(reset_age));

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
      key_valid |-> reset_age >= Depth && launch_history[Depth-1]);

  // price
  price_follows_keys :
  assert property (@(posedge clk) disable iff (!rst_n) key_valid |-> ##KeysToPrice price_valid);

  price_has_keys :
  assert property (@(posedge clk) disable iff (!rst_n)
      price_valid |-> reset_age >= KeysToPrice && $past(
      key_valid, KeysToPrice
  ));

  // template choice
  matched_has_template :
  assert property (@(posedge clk) disable iff (!rst_n)
      reset_age >= SelectToKeys && key_valid |-> matched == select_history[SelectToKeys-1]);

  // the first beat of a message comes with its start
  sop_with_start :
  assert property (@(posedge clk) disable iff (!rst_n) beat_valid && beat_sop |-> frame_start);

  // replicated bank and buffer selects
  bank_copies_agree :
  assert property (@(posedge clk) disable iff (!rst_n)
      job_valid |-> template_bank == job_bank && session_bank == job_bank);

  buffer_copies_agree :
  assert property (@(posedge clk) disable iff (!rst_n)
      job_valid |-> read_copy == {(WINDOW_BEATS + 1) {read_copy[0]}});

endmodule

bind ptg_extractor ptg_extractor_chk #(
    .ORDER_SIDE(ORDER_SIDE)
) u_ptg_extractor_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .beat_valid   (beat.valid),
    .beat_sop     (beat.sop),
    .frame_start  (frame.start),
    .frame_done   (frame.done),
    .key_valid    (record.key_valid),
    .matched      (record.matched),
    .price_valid  (record.price_valid),
    .match_select (u_match.match_select),
    .job_valid    (job_valid),
    .job_bank     (job_bank),
    .template_bank(template_bank),
    .session_bank (session_bank),
    .read_copy    (read_copy)
);
