module ptg_kill_pass_chk
  import ptg_pkg::*;
#(
    parameter  int NUM_ACCOUNTS = DEFAULT_ACCOUNTS,
    localparam int GroupWidth   = NUM_ACCOUNTS < 64 ? NUM_ACCOUNTS : 64
) (
    input logic                               clk,
    input logic                               rst_n,
    input logic                               pass_valid,
    input logic [                        1:0] pass_scope,
    input logic [                       15:0] pass_id,
    input logic                               pass_take,
    input logic                               pass_active,
    input logic                               searching,
    input logic [                       15:0] choice_base,
    input logic [             GroupWidth-1:0] choice_word,
    input logic [NUM_SESSIONS+NUM_ACCOUNTS:0] ready_scopes
);

  localparam int AccountBits = $clog2(NUM_ACCOUNTS);

  // The offer is chosen from the bits of the cycle before the choice, one cycle ahead of a
  // global or session offer and three ahead of an account offer, and it is still ready.
  localparam int ChoiceLead = 2;
  localparam int AccountChoiceLead = 4;

  // cycles since reset, saturating beyond the choice lead
  int reset_age;

  ptg_reset_age #(.LIMIT(AccountChoiceLead + 1)) u_reset_age (.clk, .rst_n, .age(reset_age));

  // pass offers, held until taken
  take_of_offer :
  assert property (@(posedge clk) disable iff (!rst_n) pass_take |-> pass_valid);

  // an offer is held or withdrawn, never swapped for another scope
  offer_held :
  assert property (@(posedge clk) disable iff (!rst_n) pass_valid && !pass_take |=> !pass_valid
      || ($stable(
      pass_scope
  ) && $stable(
      pass_id
  )));

  logic [NUM_SESSIONS+NUM_ACCOUNTS:0] ready_history[1:AccountChoiceLead];

  always_ff @(posedge clk) begin
    ready_history[1] <= ready_scopes;
    for (int k = 2; k <= AccountChoiceLead; k++) begin
      ready_history[k] <= ready_history[k-1];
    end
  end

  // {scope present, scope outranked by another present one}
  function automatic logic [1:0] scope_rank(input logic [NUM_SESSIONS+NUM_ACCOUNTS:0] scopes,
                                            input logic [1:0] scope, input logic [15:0] id);
    logic                    in_global;
    logic [NUM_SESSIONS-1:0] in_session;
    logic [NUM_ACCOUNTS-1:0] in_account;
    {in_global, in_session, in_account} = scopes;
    case (kill_scope_e'(scope))
      KILL_GLOBAL: return {in_global, 1'b0};
      KILL_SESSION:
      return {
        int'(id) < NUM_SESSIONS && in_session[id[SESSION_WIDTH-1:0]],
        in_global || |(in_session & ~({NUM_SESSIONS{1'b1}} << id))
      };
      KILL_ACCOUNT:
      return {
        int'(id) < NUM_ACCOUNTS && in_account[AccountBits'(id)],
        in_global || |in_session || |(in_account & ~({NUM_ACCOUNTS{1'b1}} << id))
      };
      default: return 2'b01;
    endcase
  endfunction

  logic [NUM_SESSIONS+NUM_ACCOUNTS:0] choice_scopes;
  logic                               offer_first;
  logic [                        1:0] offer_rank;
  logic [                        1:0] choice_rank;

  assign choice_scopes = kill_scope_e'(pass_scope) == KILL_ACCOUNT ?
      ready_history[AccountChoiceLead] : ready_history[ChoiceLead];
  logic pass_valid_q;

  always_ff @(posedge clk) begin
    if (!rst_n) pass_valid_q <= 1'b0;
    else pass_valid_q <= pass_valid;
  end

  assign offer_first = pass_valid && !pass_valid_q;
  assign offer_rank  = scope_rank(ready_scopes, pass_scope, pass_id);
  assign choice_rank = scope_rank(choice_scopes, pass_scope, pass_id);

  offer_still_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      pass_valid |-> offer_rank inside {2'b10, 2'b11});

  offer_first_of_choice :
  assert property (@(posedge clk) disable iff (!rst_n) reset_age > AccountChoiceLead && offer_first
      |-> choice_rank == 2'b10);

  // no offer while a pass runs, and one within four cycles once the walker is free
  localparam int OfferGap = 5;

  int unoffered;

  always_ff @(posedge clk) begin
    if (!rst_n || pass_valid || pass_active || ready_scopes == '0) unoffered <= 0;
    else unoffered <= unoffered + 1;
  end

  offer_follows_ready :
  assert property (@(posedge clk) disable iff (!rst_n) unoffered < OfferGap);

  offer_while_free :
  assert property (@(posedge clk) disable iff (!rst_n) pass_valid |-> !pass_active);

  // the choice copies stay as they were when the search began, from the choice to the offer
  choice_held :
  assert property (@(posedge clk) disable iff (!rst_n) searching |=> $stable(
      choice_base
  ) && $stable(
      choice_word
  ));

endmodule

bind ptg_kill_pass ptg_kill_pass_chk #(
    .NUM_ACCOUNTS(NUM_ACCOUNTS)
) u_ptg_kill_pass_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .pass_valid  (walk.pass_valid),
    .pass_scope  (walk.pass_scope),
    .pass_id     (walk.pass_id),
    .pass_take   (walk.pass_take),
    .pass_active (walk.pass_active),
    .searching   (choose || select_state inside {SELECT_BIT, SELECT_ACCOUNT}),
    .choice_base (16'(choice_group) << BitBits),
    .choice_word (choice_word),
    .ready_scopes(ready_scopes)
);
