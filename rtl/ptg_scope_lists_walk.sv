module ptg_scope_lists_walk
  import ptg_pkg::*;
#(
    parameter int NUM_ACCOUNTS = DEFAULT_ACCOUNTS,
    parameter int NUM_ORDERS = DEFAULT_ORDERS,
    parameter int TABLE_LATENCY = 3,
    localparam int WORD_WIDTH = LINK_WIDTH + 1
) (
    input logic clk,
    input logic rst_n,

    ptg_walk_list_if.lists walk,

    // session heads and their write of this cycle
    input logic  [ NUM_SESSIONS-1:0][WORD_WIDTH-1:0] session_head_word,
    input logic                                      session_head_write,
    input logic  [SESSION_WIDTH-1:0]                 session_head_session,
    input link_t                                     session_head_link,

    // operation in the update stage, with the links read for it
    input logic                                remove,
    input slot_t                               remove_slot,
    input logic         [   SESSION_WIDTH-1:0] remove_session,
    input logic         [ACCOUNT_ID_WIDTH-1:0] remove_account,
    input scope_links_t                        remove_links,

    // table walk ports and the links they answer
    output logic  session_next_read,
    output logic  account_next_read,
    output logic  account_head_read,
    input  logic  session_next_ready,
    input  logic  account_next_ready,
    input  logic  account_head_ready,
    input  logic  session_next_error,
    input  logic  account_next_error,
    input  logic  account_head_error,
    input  link_t session_next_link,
    input  link_t account_next_link,
    input  link_t account_head_link,

    // parity events, each waiting while a maintenance event takes the cycle
    input  logic                           maintenance_event,
    output logic                           list_event_pending,
    output logic   [TABLE_INDEX_WIDTH-1:0] list_event_index,
    output logic                           walker_event_held,
    output table_e                         walker_event_table,
    output logic   [TABLE_INDEX_WIDTH-1:0] walker_event_index,
    input  logic                           untrusted
);

  localparam int SLOT_ADDRESS_WIDTH = $clog2(NUM_ORDERS);
  localparam int ACCOUNT_ADDRESS_WIDTH = $clog2(NUM_ACCOUNTS);
  localparam int ANSWER_STAGE = TABLE_LATENCY + 1;

  typedef logic [TABLE_INDEX_WIDTH-1:0] table_index_t;
  localparam table_index_t SESSION_HEAD_BASE = table_index_t'(NUM_ORDERS);
  localparam table_index_t ACCOUNT_HEAD_BASE = table_index_t'(NUM_ORDERS + NUM_SESSIONS);

  typedef struct packed {
    logic                        valid;
    logic                        head;
    logic                        account;
    logic [ACCOUNT_ID_WIDTH-1:0] index;
  } walk_step_t;

  // A walker read takes a cycle in which its table has no read or queued write, and its answer
  // leaves the unit four cycles after the issue, from whichever table it read.
  logic                        issue;
  walk_step_t                  answer_step;
  walk_step_t                  step             [1:ANSWER_STAGE];
  logic                        answer_error;
  logic       [WORD_WIDTH-1:0] answer_head_word;

  always_comb begin
    case ({
      walk.read_head, walk.read_account
    })
      2'b10:   walk.ready = 1'b1;
      2'b11:   walk.ready = account_head_ready;
      2'b00:   walk.ready = session_next_ready;
      default: walk.ready = account_next_ready;
    endcase
  end

  assign issue = walk.read && walk.ready;
  assign session_next_read = issue && !walk.read_head && !walk.read_account;
  assign account_next_read = issue && !walk.read_head && walk.read_account;
  assign account_head_read = issue && walk.read_head && walk.read_account;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int stage = 1; stage <= ANSWER_STAGE; stage++) begin
        step[stage] <= '0;
      end
    end else begin
      step[1] <= '{
          valid: issue,
          head: walk.read_head,
          account: walk.read_account,
          index: walk.read_index
      };
      for (int stage = 2; stage <= ANSWER_STAGE; stage++) begin
        step[stage] <= step[stage-1];
      end
    end
  end

  // session heads sampled a cycle before the answer, as the tables forward their writes
  always_ff @(posedge clk) begin
    answer_head_word <= session_head_word[step[TABLE_LATENCY].index[SESSION_WIDTH-1:0]];
  end

  assign answer_step = step[ANSWER_STAGE];

  always_comb begin
    case ({
      answer_step.head, answer_step.account
    })
      2'b10: begin
        walk.answer_link = answer_head_word[LINK_WIDTH-1:0];
        answer_error = ^answer_head_word;
      end
      2'b11: begin
        walk.answer_link = account_head_link;
        answer_error = account_head_error;
      end
      2'b00: begin
        walk.answer_link = session_next_link;
        answer_error = session_next_error;
      end
      default: begin
        walk.answer_link = account_next_link;
        answer_error = account_next_error;
      end
    endcase
  end

  assign walk.answer = answer_step.valid;
  assign walk.answer_error = answer_step.valid && answer_error;

  // head of the session the walker takes next
  logic [WORD_WIDTH-1:0] next_head_word;

  always_ff @(posedge clk) begin
    if (session_head_write && session_head_session == walk.head_session) begin
      next_head_word <= {^session_head_link, session_head_link};
    end else begin
      next_head_word <= session_head_word[walk.head_session];
    end
  end

  assign walk.head_link  = next_head_word[LINK_WIDTH-1:0];
  assign walk.head_error = ^next_head_word;

  // occupied session lists
  always_comb begin
    for (int session = 0; session < NUM_SESSIONS; session++) begin
      walk.session_occupied[session] = session_head_word[session][LINK_WIDTH-1]
          || ^session_head_word[session];
    end
  end

  // unlinks in commit order
  assign walk.remove = remove;
  assign walk.remove_slot = remove_slot;
  assign walk.remove_session = remove_session;
  assign walk.remove_account = remove_account;
  assign walk.remove_links = remove_links;

  // list event of a walker read
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      list_event_pending <= 1'b0;
    end else if (walk.answer_error) begin
      list_event_pending <= 1'b1;
    end else if (!maintenance_event) begin
      list_event_pending <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (walk.answer_error) begin
      if (!answer_step.head) begin
        list_event_index <= table_index_t'(answer_step.index[SLOT_ADDRESS_WIDTH-1:0]);
      end else if (!answer_step.account) begin
        list_event_index <= SESSION_HEAD_BASE
            + table_index_t'(answer_step.index[SESSION_WIDTH-1:0]);
      end else begin
        list_event_index <= ACCOUNT_HEAD_BASE
            + table_index_t'(answer_step.index[ACCOUNT_ADDRESS_WIDTH-1:0]);
      end
    end
  end

  // walker event of an order-store entry or a mark word, held until the event stage is free
  assign walk.parity_ready = !walker_event_held;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      walker_event_held <= 1'b0;
    end else if (walk.parity_event && !walker_event_held) begin
      walker_event_held <= 1'b1;
    end else if (!maintenance_event && !list_event_pending) begin
      walker_event_held <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (walk.parity_event && !walker_event_held) begin
      walker_event_table <= walk.parity_table;
      walker_event_index <= walk.parity_index;
    end
  end

  assign walk.untrusted = untrusted;

endmodule
