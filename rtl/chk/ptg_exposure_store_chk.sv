module ptg_exposure_store_chk #(
    parameter int ADDRESS_WIDTH = 12,
    parameter int TAG_WIDTH = 1,
    parameter int SLOTS = 6,
    parameter int ORDER_SLOTS = 2,
    parameter int REPORT_SLOTS = 4,
    parameter int DEPTH = 4096,
    parameter int WAYS = 1,
    parameter int ENTRY_WIDTH = 1,
    localparam int SlotIndexWidth = $clog2(SLOTS)
) (
    input logic clk,
    input logic rst_n,
    input logic init_start,
    input logic init_done,
    input logic sweep_active,
    input logic c0,
    input ptg_pkg::source_e source,
    input logic apply_valid,
    input logic apply,
    input logic order_push,
    input logic order_read,
    input logic order_pop,
    input logic [1:0] order_count,
    input logic report_push,
    input logic report_read,
    input logic report_pop,
    input logic [$clog2(REPORT_SLOTS):0] report_count,
    input logic [SlotIndexWidth-1:0] order_slot_in,
    input logic [SlotIndexWidth-1:0] report_slot_in,
    input logic [SlotIndexWidth-1:0] consumer,
    input logic [SLOTS-1:0] slot_pending,
    input logic order_issue,
    input logic report_issue,
    input logic host_issue,
    input logic [SlotIndexWidth-1:0] issue_slot,
    input logic return_slot_now,
    input logic [SlotIndexWidth-1:0] return_target,
    input logic write_reserved,
    input logic write_now,
    input logic [ADDRESS_WIDTH-1:0] candidate_address,
    input logic c1_active,
    input logic [TAG_WIDTH-1:0] c1_tag,
    input logic [SLOTS-1:0] same_address,
    input logic [SLOTS-1:0] same_tag,
    input logic [SLOTS-1:0][ADDRESS_WIDTH-1:0] slot_address,
    input logic [SLOTS-1:0][TAG_WIDTH-1:0] slot_tag,
    // exposure entries carry no pair, and leave these unused with a one-bit tag
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [SLOTS-1:0][WAYS-1:0][ENTRY_WIDTH-1:0] slot_data,
    input logic [SLOTS-1:0][WAYS-1:0] slot_match,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic request,
    input logic write,
    input logic ack
);

  import ptg_pkg::*;

  localparam int HostAccessLimit = 50;

  // slot occupancy and outstanding reads, tracked here from the handshakes
  logic [SLOTS-1:0] slot_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [SLOTS-1:0] slot_read;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [SLOTS-1:0] slot_issued;
  logic [TAG_WIDTH-1:0] candidate_tag;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_valid  <= '0;
      slot_read   <= '0;
      slot_issued <= '0;
    end else begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        if ((order_pop || report_pop) && consumer == SlotIndexWidth'(unsigned'(slot))) begin
          slot_valid[slot] <= 1'b0;
        end
        if ((order_issue || report_issue) && issue_slot == SlotIndexWidth'(unsigned'(slot))) begin
          slot_issued[slot] <= 1'b1;
        end
        if (return_slot_now && return_target == SlotIndexWidth'(unsigned'(slot))) begin
          slot_issued[slot] <= 1'b0;
        end
        if (order_push && order_slot_in == SlotIndexWidth'(unsigned'(slot))) begin
          slot_valid[slot] <= 1'b1;
          slot_read[slot]  <= order_read;
        end
        if (report_push && report_slot_in == SlotIndexWidth'(unsigned'(slot))) begin
          slot_valid[slot] <= 1'b1;
          slot_read[slot]  <= report_read;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (c1_active) begin
      candidate_tag <= c1_tag;
    end
  end

  // cycles since reset
  int reset_age;

  ptg_reset_age #(.LIMIT(2)) u_reset_age (.clk, .rst_n, .age(reset_age));

  // control known
  controls_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {c0, order_push, report_push, request, apply_valid, init_start}
  ));

  // commit window
  commits_two_apart :
  assert property (@(posedge clk) disable iff (!rst_n) c0 |=> !c0);

  apply_follows_commit :
  assert property (@(posedge clk) disable iff (!rst_n) c0 |-> ##2 apply_valid);

  apply_has_commit :
  assert property (@(posedge clk) disable iff (!rst_n)
      reset_age >= 2 && apply_valid |-> $past(c0, 2));

  apply_known :
  assert property (@(posedge clk) disable iff (!rst_n) apply_valid |-> !$isunknown(apply));

  // rings never overflow or underflow
  order_ring_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      order_push && !order_pop |-> order_count < 2'(unsigned'(ORDER_SLOTS)));

  order_ring_filled :
  assert property (@(posedge clk) disable iff (!rst_n) order_pop |-> order_count != '0);

  report_ring_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      report_push && !report_pop |-> int'(report_count) < REPORT_SLOTS);

  report_ring_filled :
  assert property (@(posedge clk) disable iff (!rst_n) report_pop |-> report_count != '0);

  push_into_free_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      order_push |-> !slot_valid[order_slot_in] || (order_pop && consumer == order_slot_in));

  // an operation finds its prefetch complete at C0
  prefetch_done_at_c0 :
  assert property (@(posedge clk) disable iff (!rst_n)
      c0 && source != SOURCE_HOST |->
      slot_valid[consumer] && !slot_pending[consumer] && !slot_issued[consumer]);

  // reads go to pending slots, and come back to slots still waiting for them
  read_for_pending_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      order_issue || report_issue |-> slot_valid[issue_slot] && slot_pending[issue_slot]);

  return_to_waiting_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      return_slot_now |-> slot_valid[return_target] && slot_issued[return_target]);

  pending_only_with_read :
  assert property (@(posedge clk) disable iff (!rst_n) order_push |=> slot_pending[$past(
      order_slot_in
  )] == $past(
      order_read
  ));

  report_pending_only_with_read :
  assert property (@(posedge clk) disable iff (!rst_n) report_push |=> slot_pending[$past(
      report_slot_in
  )] == $past(
      report_read
  ));

  // one user of the RAM port per cycle, and no read in a cycle held for a write
  port_single :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {sweep_active, write_reserved, order_issue, report_issue, host_issue}
  ));

  write_only_when_held :
  assert property (@(posedge clk) disable iff (!rst_n) write_now |-> write_reserved && apply);

  // Every applied write reaches every slot that holds its row, so no prefetch loses it. The keys
  // are compared here directly against the flags computed a cycle ahead.
  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot
    write_reaches_slot :
    assert property (@(posedge clk) disable iff (!rst_n)
        write_now && slot_valid[slot] |->
        same_address[slot] == (slot_address[slot] == candidate_address)
        && same_tag[slot] == (slot_tag[slot] == candidate_tag));
  end

  // The match flags are the key compare of the held words, kept a cycle ahead. Exposure entries
  // carry no pair, so their one-bit tag is not checked.
  if (TAG_WIDTH > 1) begin : g_tags
    for (genvar slot = 0; slot < SLOTS; slot++) begin : g_tag_slot
      for (genvar way = 0; way < WAYS; way++) begin : g_tag_way
        match_follows_data :
        assert property (@(posedge clk) disable iff (!rst_n)
            slot_valid[slot] && slot_read[slot] && !slot_pending[slot] && !slot_issued[slot] |->
            slot_match[slot][way] == (slot_data[slot][way][TAG_WIDTH-1:0] == slot_tag[slot]));
      end
    end
  end

  // host access
  ack_while_requested :
  assert property (@(posedge clk) disable iff (!rst_n) ack |-> request);

  ack_single :
  assert property (@(posedge clk) disable iff (!rst_n) ack |=> !ack);

  access_completes :
  assert property (@(posedge clk) disable iff (!rst_n) reset_age >= 1 && $rose(
      request
  ) |-> ##[1:HostAccessLimit] ack);

  host_read_after_settle :
  assert property (@(posedge clk) disable iff (!rst_n)
      reset_age >= 2 && host_issue |-> request && !write && $past(
      request
  ) && $past(
      request, 2
  ));

  // init sweep
  sweep_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      sweep_active |-> !c0 && !order_push && !report_push && !request);

  // one row per cycle, so the sweep ends after DEPTH cycles
  int sweep_cycles;

  always_ff @(posedge clk) begin
    if (!rst_n || init_start) begin
      sweep_cycles <= 0;
    end else if (sweep_active) begin
      sweep_cycles <= sweep_cycles + 1;
    end
  end

  sweep_length :
  assert property (@(posedge clk) disable iff (!rst_n) sweep_active |-> sweep_cycles < DEPTH);

  sweep_ends :
  assert property (@(posedge clk) disable iff (!rst_n) reset_age >= 1 && $fell(
      sweep_active
  ) && !init_start |-> init_done && sweep_cycles == DEPTH);

  done_held :
  assert property (@(posedge clk) disable iff (!rst_n) init_done && !init_start |=> init_done);

endmodule

bind ptg_exposure_store ptg_exposure_store_chk #(
    .ADDRESS_WIDTH(ADDRESS_WIDTH),
    .TAG_WIDTH    (TAG_WIDTH),
    .SLOTS        (Slots),
    .ORDER_SLOTS  (OrderSlots),
    .REPORT_SLOTS (ReportSlots),
    .DEPTH        (DEPTH),
    .WAYS         (WAYS),
    .ENTRY_WIDTH  (ENTRY_WIDTH)
) u_ptg_exposure_store_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .init_start       (ctrl.init_start),
    .init_done        (ctrl.init_done),
    .sweep_active     (sweep_active),
    .c0               (commit.c0),
    .source           (commit.source),
    .apply_valid      (commit.apply_valid),
    .apply            (commit.apply),
    .order_push       (order_push),
    .order_read       (order_read),
    .order_pop        (order_pop),
    .order_count      (order_count),
    .report_push      (report_push),
    .report_read      (report_read),
    .report_pop       (report_pop),
    .report_count     (report_count),
    .order_slot_in    (order_slot_in),
    .report_slot_in   (report_slot_in),
    .consumer         (consumer),
    .slot_pending     (slot_pending),
    .order_issue      (order_issue),
    .report_issue     (report_issue),
    .host_issue       (host_issue),
    .issue_slot       (issue_slot),
    .return_slot_now  (return_slot_now),
    .return_target    (return_target),
    .write_reserved   (write_reserved),
    .write_now        (write_now),
    .candidate_address(candidate_address),
    .c1_active        (c1_active),
    .c1_tag           (c1_tag),
    .same_address     (same_address),
    .same_tag         (same_tag),
    .slot_address     (slot_address),
    .slot_tag         (slot_tag),
    .slot_data        (slot_data),
    .slot_match       (slot_match),
    .request          (table_access.request),
    .write            (table_access.write),
    .ack              (table_access.ack)
);
