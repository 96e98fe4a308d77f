module ptg_pass_cover
  import ptg_pkg::*;
(
    input logic        clk,
    input logic        rst_n,
    input logic        pass_take,
    input kill_scope_e pass_scope,
    input logic        pass_active,
    input logic        pass_pending,
    input logic        pass_done,
    input logic        cancel_built,
    input logic        record_valid,
    input logic        record_ready,
    input logic        visit_valid,
    input int          record_pending,
    input int          record_room,
    input logic        list_answer,
    input logic        list_error,
    input logic        lists_untrusted
);

  logic built_in_pass;

  always_ff @(posedge clk) begin
    if (!rst_n || pass_take) begin
      built_in_pass <= 1'b0;
    end else if (cancel_built) begin
      built_in_pass <= 1'b1;
    end
  end

  covergroup pass_cg @(posedge clk);
    scope: coverpoint pass_scope iff (rst_n && pass_take) {
      bins global = {KILL_GLOBAL};
      bins session = {KILL_SESSION};
      bins account = {KILL_ACCOUNT};
    }
  endgroup

  pass_cg pass_group = new;

  pass_without_cancel :
  cover property (@(posedge clk) disable iff (!rst_n) pass_done && !built_in_pass && !cancel_built);

  pass_waits_for_pass :
  cover property (@(posedge clk) disable iff (!rst_n) pass_active && pass_pending);

  cancel_record_waits :
  cover property (@(posedge clk) disable iff (!rst_n) record_valid && !record_ready);

  cancel_waits_for_audit_room :
  cover property (@(posedge clk) disable iff (!rst_n)
      visit_valid && record_pending >= record_room);

  walk_finds_list_error :
  cover property (@(posedge clk) disable iff (!rst_n) list_answer && list_error);

  pass_starts_as_scan :
  cover property (@(posedge clk) disable iff (!rst_n) pass_take && lists_untrusted);

endmodule

bind ptg_gate ptg_pass_cover u_pass_cover (
    .clk            (clk),
    .rst_n          (rst_n),
    .pass_take      (walk_kill.pass_take),
    .pass_scope     (walk_kill.pass_scope),
    .pass_active    (pass_status.pass_active),
    .pass_pending   (pass_status.pass_pending),
    .pass_done      (pass_status.pass_done),
    .cancel_built   (pass_status.cancel_built),
    .record_valid   (cancel_record.valid),
    .record_ready   (cancel_record.ready),
    .visit_valid    (cancel_order.valid),
    .record_pending (int'(cancel_record.pending)),
    .record_room    (int'(cancel_record.room)),
    .list_answer    (walk_list.answer),
    .list_error     (walk_list.answer_error),
    .lists_untrusted(walk_list.untrusted)
);
