module ptg_cancel_gen_visit
  import ptg_pkg::*;
#(
    parameter int DEPTH = 8,
    localparam int COUNT_WIDTH = $clog2(DEPTH) + 1
) (
    input logic clk,
    input logic rst_n,

    // scope of the running pass, and its start
    input logic                               pass_start,
    input logic                               pass_pushed,
    input kill_scope_e                        scope,
    input logic        [ACCOUNT_ID_WIDTH-1:0] scope_id,

    // slot to visit, from the list walk (watched for unlinks) or from the scan
    input  logic                    push,
    input  slot_t                   push_slot,
    input  logic                    push_walk,
    output logic  [COUNT_WIDTH-1:0] count,

    // a walked slot still waiting in the queue
    input  slot_t probe_slot,
    output logic  probe_walked,

    // unlinks in commit order
    input logic  remove,
    input slot_t remove_slot,

    // kill state and marks of the handed orders
    ptg_walk_order_if.walker store,
    output logic [SESSION_WIDTH-1:0] visit_session,
    output logic [ACCOUNT_ID_WIDTH-1:0] visit_account,
    input logic visit_killed,
    output logic mark,
    output slot_t mark_slot,
    input logic mark_space,

    // order-store entry read with bad parity, skipped once its event is taken
    output logic  parity_event,
    output slot_t parity_slot,
    input  logic  parity_ready,

    ptg_cancel_order_if.walker cancel,
    output logic handed
);

  localparam int POINTER_WIDTH = $clog2(DEPTH);
  localparam int KILL_LATENCY = 3;
  localparam int AGE_WIDTH = 3;

  // The store answer at cycle r holds every commit before r. The unlink of a commit in cycle
  // r - 1 reaches the snoop in r + 4, so a walked slot is watched until then and decided in r + 5.
  localparam logic [AGE_WIDTH-1:0] DECIDE_AGE = AGE_WIDTH'(5);

  if (DEPTH < 2 || (DEPTH & (DEPTH - 1)) != 0) begin : g_bad_depth
    $error("ptg_cancel_gen_visit DEPTH must be a power of two");
  end

  typedef struct packed {
    slot_t                slot;
    logic                 walk;
    logic                 dead;
    logic                 answered;
    logic [AGE_WIDTH-1:0] age;
    logic                 usable;
    logic                 bad;
    logic                 killed;
  } item_t;

  item_t        [DEPTH-1:0] items;
  order_entry_t [DEPTH-1:0] entries;

  typedef logic [POINTER_WIDTH:0] pointer_t;

  pointer_t head;
  pointer_t issue_pointer;
  pointer_t answer_pointer;
  pointer_t kill_pointer;
  pointer_t tail;

  logic [POINTER_WIDTH-1:0] head_entry;
  logic [POINTER_WIDTH-1:0] issue_entry;
  logic [POINTER_WIDTH-1:0] answer_entry;
  logic [POINTER_WIDTH-1:0] kill_entry;
  logic [POINTER_WIDTH-1:0] tail_entry;

  assign head_entry   = head[POINTER_WIDTH-1:0];
  assign issue_entry  = issue_pointer[POINTER_WIDTH-1:0];
  assign answer_entry = answer_pointer[POINTER_WIDTH-1:0];
  assign kill_entry   = kill_pointer[POINTER_WIDTH-1:0];
  assign tail_entry   = tail[POINTER_WIDTH-1:0];
  assign count        = tail - head;

  always_comb begin
    probe_walked = 1'b0;
    for (int entry = 0; entry < DEPTH; entry++) begin
      logic [POINTER_WIDTH-1:0] offset;
      offset = POINTER_WIDTH'(unsigned'(entry)) - head_entry;
      if (COUNT_WIDTH'(offset) < count && items[entry].walk
          && items[entry].slot == probe_slot) begin
        probe_walked = 1'b1;
      end
    end
  end

  // order-store reads in push order
  logic store_issue;

  assign store.read  = issue_pointer != tail;
  assign store.slot  = items[issue_entry].slot;
  assign store_issue = store.read && store.ready;

  // kill lookups, one per answer
  logic [KILL_LATENCY-1:0] kill_trail;
  logic                    entry_in_scope;

  assign visit_session = store.entry.session;
  assign visit_account = store.entry.account;

  always_comb begin
    case (scope)
      KILL_GLOBAL: entry_in_scope = 1'b1;
      KILL_SESSION: entry_in_scope = store.entry.session == scope_id[SESSION_WIDTH-1:0];
      KILL_ACCOUNT: entry_in_scope = store.entry.account == scope_id;
      default: entry_in_scope = 1'b1;
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      kill_trail <= '0;
    end else begin
      kill_trail <= {kill_trail[KILL_LATENCY-2:0], store.answer};
    end
  end

  // decision at the head
  item_t head_item;
  logic  head_decided;
  logic  head_keep;
  logic  pop;

  assign head_item = items[head_entry];
  assign head_decided = head != tail && head_item.answered && head_item.age >= DECIDE_AGE;
  assign head_keep = !head_item.dead && head_item.usable && head_item.killed;

  // The first cancel of a pass starts its 8-cycle clock, so it waits one interval after its
  // decision to give the later visits a margin against the order-store read jitter. When the pass
  // has pushed its last visit and no other waits, there is nothing to keep a margin for.
  localparam int FIRST_HOLD = 8;
  localparam int HOLD_WIDTH = $clog2(FIRST_HOLD + 1);

  logic                  first_pending;
  logic [HOLD_WIDTH-1:0] first_hold;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      first_pending <= 1'b0;
      first_hold    <= '0;
    end else if (pass_start) begin
      first_pending <= 1'b1;
      first_hold    <= HOLD_WIDTH'(FIRST_HOLD);
    end else begin
      if (handed) begin
        first_pending <= 1'b0;
      end
      if (first_pending && head_decided && head_keep && first_hold != '0) begin
        first_hold <= first_hold - 1'b1;
      end
    end
  end

  assign cancel.pass_start = pass_start;
  assign cancel.valid = head_decided && head_keep && (!head_item.walk || mark_space)
      && (!first_pending || first_hold == '0 || (pass_pushed && count == COUNT_WIDTH'(1'b1)));
  assign cancel.order = entries[head_entry];
  assign handed = cancel.valid && cancel.ready;
  assign pop = head_decided && (head_keep ? handed : !head_item.bad || parity_ready);

  assign parity_event = head_decided && head_item.bad;
  assign parity_slot = head_item.slot;

  assign mark = handed && head_item.walk;
  assign mark_slot = head_item.slot;

  // queue
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head           <= '0;
      issue_pointer  <= '0;
      answer_pointer <= '0;
      kill_pointer   <= '0;
      tail           <= '0;
      items          <= '0;
    end else begin
      if (push) begin
        tail <= tail + 1'b1;
      end
      if (pop) begin
        head <= head + 1'b1;
      end
      if (store_issue) begin
        issue_pointer <= issue_pointer + 1'b1;
      end
      if (store.answer) begin
        answer_pointer <= answer_pointer + 1'b1;
      end
      if (kill_trail[KILL_LATENCY-1]) begin
        kill_pointer <= kill_pointer + 1'b1;
      end

      for (int entry = 0; entry < DEPTH; entry++) begin
        if (items[entry].answered && items[entry].age != '1) begin
          items[entry].age <= items[entry].age + 1'b1;
        end
        // unlinks up to the decision cycle
        if (remove && items[entry].walk && items[entry].slot == remove_slot
            && (!items[entry].answered || items[entry].age < DECIDE_AGE)) begin
          items[entry].dead <= 1'b1;
        end
      end

      if (store.answer) begin
        items[answer_entry].answered <= 1'b1;
        items[answer_entry].age <= AGE_WIDTH'(1);
        items[answer_entry].usable   <= store.entry.live && !store.entry.ended && entry_in_scope
            && !store.entry_error;
        items[answer_entry].bad <= store.entry_error;
      end
      if (kill_trail[KILL_LATENCY-1]) begin
        items[kill_entry].killed <= visit_killed;
      end

      if (push) begin
        items[tail_entry] <= '{
            slot: push_slot,
            walk: push_walk,
            dead: push_walk && remove && remove_slot == push_slot,
            answered: 1'b0,
            age: '0,
            usable: 1'b0,
            bad: 1'b0,
            killed: 1'b0
        };
      end
    end
  end

  always_ff @(posedge clk) begin
    if (store.answer) begin
      entries[answer_entry] <= store.entry;
    end
  end

endmodule
