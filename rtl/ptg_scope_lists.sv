module ptg_scope_lists
  import ptg_pkg::*;
#(
    parameter int NUM_ACCOUNTS = DEFAULT_ACCOUNTS,
    parameter int NUM_ORDERS = DEFAULT_ORDERS,
    parameter bit MASS_CANCEL_EN = 1'b1
) (
    input logic clk,
    input logic rst_n,

    ptg_list_if.lists      list,
    ptg_table_if.owner     table_access,
    ptg_parity_if.source   parity,
    ptg_ctrl_if.unit       ctrl,
    ptg_walk_list_if.lists walk
);

  localparam int TABLE_LATENCY = 3;
  localparam int HISTORY_DEPTH = 16;
  localparam int SLOT_ADDRESS_WIDTH = $clog2(NUM_ORDERS);
  localparam int ACCOUNT_ADDRESS_WIDTH = $clog2(NUM_ACCOUNTS);
  localparam int WORD_WIDTH = LINK_WIDTH + 1;

  // stages of an operation, counted from the cycle it arrives on the list port
  localparam int READ_STAGE = 1;
  localparam int PATCH_STAGE = READ_STAGE + TABLE_LATENCY;
  localparam int UPDATE_STAGE = PATCH_STAGE + 1;

  localparam int SWEEP_ENTRIES = NUM_ORDERS > NUM_ACCOUNTS ? NUM_ORDERS : NUM_ACCOUNTS;
  localparam int SWEEP_WIDTH = $clog2(SWEEP_ENTRIES);

  // host index ranges
  typedef logic [TABLE_INDEX_WIDTH-1:0] table_index_t;
  localparam table_index_t SESSION_HEAD_BASE = table_index_t'(NUM_ORDERS);
  localparam table_index_t ACCOUNT_HEAD_BASE = table_index_t'(NUM_ORDERS + NUM_SESSIONS);
  localparam table_index_t TABLE_ENTRIES = table_index_t'(NUM_ORDERS + NUM_SESSIONS + NUM_ACCOUNTS);

  // init sweep bounds
  typedef logic [SWEEP_WIDTH:0] sweep_count_t;
  localparam sweep_count_t SWEEP_LAST = sweep_count_t'(SWEEP_ENTRIES - 1);
  localparam sweep_count_t ORDER_COUNT = sweep_count_t'(NUM_ORDERS);
  localparam sweep_count_t ACCOUNT_COUNT = sweep_count_t'(NUM_ACCOUNTS);

  if (NUM_ORDERS < 2 || NUM_ORDERS > 2 ** SLOT_WIDTH) begin : g_bad_orders
    $error("ptg_scope_lists NUM_ORDERS must be 2 to %0d", 2 ** SLOT_WIDTH);
  end

  if (NUM_ACCOUNTS < 2 || NUM_ACCOUNTS > 2 ** ACCOUNT_ID_WIDTH) begin : g_bad_accounts
    $error("ptg_scope_lists NUM_ACCOUNTS must be 2 to %0d", 2 ** ACCOUNT_ID_WIDTH);
  end

  typedef logic [SLOT_ADDRESS_WIDTH-1:0] slot_address_t;
  typedef logic [ACCOUNT_ADDRESS_WIDTH-1:0] account_address_t;

  typedef struct packed {
    logic                        insert;
    logic                        remove;
    slot_t                       slot;
    logic [SESSION_WIDTH-1:0]    session;
    logic [ACCOUNT_ID_WIDTH-1:0] account;
  } operation_t;

  typedef enum logic [1:0] {
    HOST_SLOT    = 2'd0,
    HOST_SESSION = 2'd1,
    HOST_ACCOUNT = 2'd2,
    HOST_NONE    = 2'd3
  } host_kind_e;

  // init sweep
  logic                   sweep_active;
  logic [SWEEP_WIDTH-1:0] sweep_address;
  logic                   init_done;
  logic                   link_clear;
  logic                   head_clear;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sweep_active  <= 1'b0;
      sweep_address <= '0;
      init_done     <= 1'b0;
    end else if (ctrl.init_start) begin
      sweep_active  <= 1'b1;
      sweep_address <= '0;
      init_done     <= 1'b0;
    end else if (sweep_active) begin
      sweep_address <= sweep_address + 1'b1;
      if (sweep_count_t'(sweep_address) == SWEEP_LAST) begin
        sweep_active <= 1'b0;
        init_done    <= 1'b1;
      end
    end
  end

  assign ctrl.init_done = init_done;
  assign link_clear = sweep_active && sweep_count_t'(sweep_address) < ORDER_COUNT;
  assign head_clear = sweep_active && sweep_count_t'(sweep_address) < ACCOUNT_COUNT;

  // operation pipeline
  operation_t operation[1:UPDATE_STAGE];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int stage = 1; stage <= UPDATE_STAGE; stage++) begin
        operation[stage] <= '0;
      end
    end else begin
      operation[1] <= '{
          insert: list.insert,
          remove: list.remove,
          slot: list.slot,
          session: list.session,
          account: list.account
      };
      for (int stage = 2; stage <= UPDATE_STAGE; stage++) begin
        operation[stage] <= operation[stage-1];
      end
    end
  end

  // host access
  // A host read takes the read stage only when no operation arrived in the two cycles before,
  // so that every earlier operation has its writes in the history by the time the read returns
  // and no later one has.
  logic                                 host_busy;
  logic                                 host_waiting;
  logic                                 host_accept;
  logic                                 host_issue;
  logic             [  TABLE_LATENCY:0] host_step;
  host_kind_e                           host_kind;
  host_kind_e                           host_kind_next;
  slot_address_t                        host_slot;
  logic             [SESSION_WIDTH-1:0] host_session;
  account_address_t                     host_account;
  logic             [SESSION_WIDTH-1:0] session_offset;
  account_address_t                     account_offset;

  assign host_accept = table_access.request && !host_busy && init_done;
  assign host_issue = host_waiting && !operation[1].insert && !operation[1].remove
      && !operation[2].insert && !operation[2].remove;
  assign session_offset = SESSION_WIDTH'(table_access.index - SESSION_HEAD_BASE);
  assign account_offset = ACCOUNT_ADDRESS_WIDTH'(table_access.index - ACCOUNT_HEAD_BASE);

  // the table is read only, so a write is answered without effect
  always_comb begin
    if (table_access.write || table_access.table_id != TABLE_SCOPE_LIST) begin
      host_kind_next = HOST_NONE;
    end else if (table_access.index < SESSION_HEAD_BASE) begin
      host_kind_next = HOST_SLOT;
    end else if (table_access.index < ACCOUNT_HEAD_BASE) begin
      host_kind_next = HOST_SESSION;
    end else if (table_access.index < TABLE_ENTRIES) begin
      host_kind_next = HOST_ACCOUNT;
    end else begin
      host_kind_next = HOST_NONE;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      host_busy    <= 1'b0;
      host_waiting <= 1'b0;
      host_step    <= '0;
      host_kind    <= HOST_NONE;
    end else begin
      host_step <= {host_step[TABLE_LATENCY-1:0], host_issue};
      if (host_accept) begin
        host_busy    <= 1'b1;
        host_waiting <= 1'b1;
        host_kind    <= host_kind_next;
      end else begin
        if (host_issue) begin
          host_waiting <= 1'b0;
        end
        if (table_access.ack) begin
          host_busy <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (host_accept) begin
      host_slot    <= table_access.index[SLOT_ADDRESS_WIDTH-1:0];
      host_session <= session_offset;
      host_account <= account_offset;
    end
  end

  // table reads
  logic             link_read;
  slot_address_t    link_read_address;
  logic             head_read;
  account_address_t head_read_address;
  slot_address_t    read_slot;
  account_address_t read_account;

  assign read_slot = operation[READ_STAGE].slot[SLOT_ADDRESS_WIDTH-1:0];
  assign read_account = operation[READ_STAGE].account[ACCOUNT_ADDRESS_WIDTH-1:0];
  assign link_read = operation[READ_STAGE].remove || (host_issue && host_kind == HOST_SLOT);
  assign link_read_address = operation[READ_STAGE].remove ? read_slot : host_slot;
  assign head_read = operation[READ_STAGE].insert || (host_issue && host_kind == HOST_ACCOUNT);
  assign head_read_address = operation[READ_STAGE].insert ? read_account : host_account;

  // session heads, in flops with parity
  logic [NUM_SESSIONS-1:0][WORD_WIDTH-1:0] session_head_word;
  logic [SESSION_WIDTH-1:0] session_select;
  logic [WORD_WIDTH-1:0] session_word;

  assign session_select = host_step[TABLE_LATENCY-1] ? host_session
      : operation[PATCH_STAGE].session;

  always_ff @(posedge clk) begin
    session_word <= session_head_word[session_select];
  end

  // new links of the operation in the update stage
  link_t session_head;
  logic  session_head_error;
  link_t session_next;
  link_t session_previous;
  link_t account_next;
  link_t account_previous;
  link_t account_head;
  logic  session_next_error;
  logic  session_previous_error;
  logic  account_next_error;
  logic  account_previous_error;
  logic  account_head_error;
  link_t inserted;

  assign session_head = session_word[LINK_WIDTH-1:0];
  assign session_head_error = ^session_word;
  assign inserted = '{valid: 1'b1, slot: operation[UPDATE_STAGE].slot};

  logic             [1:0] session_next_write;
  slot_address_t    [1:0] session_next_address;
  link_t            [1:0] session_next_link;
  logic             [1:0] session_previous_write;
  slot_address_t    [1:0] session_previous_address;
  link_t            [1:0] session_previous_link;
  logic             [1:0] account_next_write;
  slot_address_t    [1:0] account_next_address;
  link_t            [1:0] account_next_link;
  logic             [1:0] account_previous_write;
  slot_address_t    [1:0] account_previous_address;
  link_t            [1:0] account_previous_link;
  logic             [1:0] account_head_write;
  account_address_t [1:0] account_head_address;
  link_t            [1:0] account_head_link;
  logic                   session_head_write;
  link_t                  session_head_link;

  always_comb begin
    session_next_write       = '0;
    session_next_address     = '0;
    session_next_link        = '0;
    session_previous_write   = '0;
    session_previous_address = '0;
    session_previous_link    = '0;
    account_next_write       = '0;
    account_next_address     = '0;
    account_next_link        = '0;
    account_previous_write   = '0;
    account_previous_address = '0;
    account_previous_link    = '0;
    account_head_write       = '0;
    account_head_address     = '0;
    account_head_link        = '0;
    session_head_write       = 1'b0;
    session_head_link        = '0;

    if (operation[UPDATE_STAGE].insert) begin
      // new slot at the head, old heads point back to it
      session_next_write[0]       = 1'b1;
      session_next_address[0]     = operation[UPDATE_STAGE].slot[SLOT_ADDRESS_WIDTH-1:0];
      session_next_link[0]        = session_head;
      session_previous_write[0]   = 1'b1;
      session_previous_address[0] = operation[UPDATE_STAGE].slot[SLOT_ADDRESS_WIDTH-1:0];
      session_previous_write[1]   = session_head.valid;
      session_previous_address[1] = session_head.slot[SLOT_ADDRESS_WIDTH-1:0];
      session_previous_link[1]    = inserted;
      account_next_write[0]       = 1'b1;
      account_next_address[0]     = operation[UPDATE_STAGE].slot[SLOT_ADDRESS_WIDTH-1:0];
      account_next_link[0]        = account_head;
      account_previous_write[0]   = 1'b1;
      account_previous_address[0] = operation[UPDATE_STAGE].slot[SLOT_ADDRESS_WIDTH-1:0];
      account_previous_write[1]   = account_head.valid;
      account_previous_address[1] = account_head.slot[SLOT_ADDRESS_WIDTH-1:0];
      account_previous_link[1]    = inserted;
      account_head_write[0]       = 1'b1;
      account_head_address[0]     = operation[UPDATE_STAGE].account[ACCOUNT_ADDRESS_WIDTH-1:0];
      account_head_link[0]        = inserted;
      session_head_write          = 1'b1;
      session_head_link           = inserted;
    end else if (operation[UPDATE_STAGE].remove) begin
      // session list unlink
      if (session_previous.valid) begin
        session_next_write[0]   = 1'b1;
        session_next_address[0] = session_previous.slot[SLOT_ADDRESS_WIDTH-1:0];
        session_next_link[0]    = session_next;
      end else begin
        session_head_write = 1'b1;
        session_head_link  = session_next;
      end
      session_previous_write[0]   = session_next.valid;
      session_previous_address[0] = session_next.slot[SLOT_ADDRESS_WIDTH-1:0];
      session_previous_link[0]    = session_previous;

      // account list unlink
      if (account_previous.valid) begin
        account_next_write[0]   = 1'b1;
        account_next_address[0] = account_previous.slot[SLOT_ADDRESS_WIDTH-1:0];
        account_next_link[0]    = account_next;
      end else begin
        account_head_write[0]   = 1'b1;
        account_head_address[0] = operation[UPDATE_STAGE].account[ACCOUNT_ADDRESS_WIDTH-1:0];
        account_head_link[0]    = account_next;
      end
      account_previous_write[0]   = account_next.valid;
      account_previous_address[0] = account_next.slot[SLOT_ADDRESS_WIDTH-1:0];
      account_previous_link[0]    = account_previous;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || ctrl.init_start) begin
      session_head_word <= '0;
    end else if (session_head_write) begin
      session_head_word[operation[UPDATE_STAGE].session] <= {^session_head_link, session_head_link};
    end
  end

  // walker reads
  // A walker read takes a cycle in which its table has no read or queued write, and its answer
  // leaves the unit four cycles after the issue, from whichever table it read.
  typedef struct packed {
    logic                        valid;
    logic                        head;
    logic                        account;
    logic [ACCOUNT_ID_WIDTH-1:0] index;
  } walk_step_t;

  localparam int WALK_ANSWER_STAGE = TABLE_LATENCY + 1;

  // the build without the walker leaves the walk outputs of the tables unread
  /* verilator lint_off UNUSEDSIGNAL */
  logic         walk_session_next_ready;
  logic         walk_account_next_ready;
  logic         walk_account_head_ready;
  logic         walk_session_next_error;
  logic         walk_account_next_error;
  logic         walk_account_head_error;
  /* verilator lint_on UNUSEDSIGNAL */
  logic         walk_session_next_read;
  logic         walk_account_next_read;
  logic         walk_account_head_read;
  logic         event_next;
  logic         untrusted;
  table_index_t walk_event_index;
  logic         walk_event_pending;

  if (MASS_CANCEL_EN) begin : g_walk
    logic                        walk_issue;
    walk_step_t                  walk_answer_step;
    walk_step_t                  walk_step         [1:WALK_ANSWER_STAGE];
    logic                        walk_error;
    logic       [WORD_WIDTH-1:0] walk_session_word;

    always_comb begin
      case ({
        walk.read_head, walk.read_account
      })
        2'b10:   walk.ready = 1'b1;
        2'b11:   walk.ready = walk_account_head_ready;
        2'b00:   walk.ready = walk_session_next_ready;
        default: walk.ready = walk_account_next_ready;
      endcase
    end

    assign walk_issue = walk.read && walk.ready;
    assign walk_session_next_read = walk_issue && !walk.read_head && !walk.read_account;
    assign walk_account_next_read = walk_issue && !walk.read_head && walk.read_account;
    assign walk_account_head_read = walk_issue && walk.read_head && walk.read_account;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        for (int stage = 1; stage <= WALK_ANSWER_STAGE; stage++) begin
          walk_step[stage] <= '0;
        end
      end else begin
        walk_step[1] <= '{
            valid: walk_issue,
            head: walk.read_head,
            account: walk.read_account,
            index: walk.read_index
        };
        for (int stage = 2; stage <= WALK_ANSWER_STAGE; stage++) begin
          walk_step[stage] <= walk_step[stage-1];
        end
      end
    end

    // session heads sampled a cycle before the answer, as the tables forward their writes
    always_ff @(posedge clk) begin
      walk_session_word <= session_head_word[walk_step[TABLE_LATENCY].index[SESSION_WIDTH-1:0]];
    end

    assign walk_answer_step = walk_step[WALK_ANSWER_STAGE];

    always_comb begin
      case ({
        walk_answer_step.head, walk_answer_step.account
      })
        2'b10: begin
          walk.answer_link = walk_session_word[LINK_WIDTH-1:0];
          walk_error = ^walk_session_word;
        end
        2'b11: begin
          walk.answer_link = account_head;
          walk_error = walk_account_head_error;
        end
        2'b00: begin
          walk.answer_link = session_next;
          walk_error = walk_session_next_error;
        end
        default: begin
          walk.answer_link = account_next;
          walk_error = walk_account_next_error;
        end
      endcase
    end

    assign walk.answer = walk_answer_step.valid;
    assign walk.answer_error = walk_answer_step.valid && walk_error;

    // a walker event waits while a maintenance event takes the cycle
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        walk_event_pending <= 1'b0;
      end else if (walk.answer_error) begin
        walk_event_pending <= 1'b1;
      end else if (!event_next) begin
        walk_event_pending <= 1'b0;
      end
    end

    always_ff @(posedge clk) begin
      if (walk.answer_error) begin
        if (!walk_answer_step.head) begin
          walk_event_index <= table_index_t'(walk_answer_step.index[SLOT_ADDRESS_WIDTH-1:0]);
        end else if (!walk_answer_step.account) begin
          walk_event_index <= SESSION_HEAD_BASE
              + table_index_t'(walk_answer_step.index[SESSION_WIDTH-1:0]);
        end else begin
          walk_event_index <= ACCOUNT_HEAD_BASE
              + table_index_t'(walk_answer_step.index[ACCOUNT_ADDRESS_WIDTH-1:0]);
        end
      end
    end

    // unlinks in commit order
    assign walk.remove = operation[UPDATE_STAGE].remove;
    assign walk.remove_slot = operation[UPDATE_STAGE].slot;
    assign walk.remove_session = operation[UPDATE_STAGE].session;
    assign walk.remove_account = operation[UPDATE_STAGE].account;
    assign walk.remove_links = '{
            account_prev: account_previous,
            account_next: account_next,
            session_prev: session_previous,
            session_next: session_next
        };
    assign walk.untrusted = untrusted;

    // occupied session lists
    always_comb begin
      for (int session = 0; session < NUM_SESSIONS; session++) begin
        walk.session_occupied[session] = session_head_word[session][LINK_WIDTH-1]
            || ^session_head_word[session];
      end
    end
  end else begin : g_no_walk
    assign walk.ready = 1'b0;
    assign walk.answer = 1'b0;
    assign walk.answer_link = '0;
    assign walk.answer_error = 1'b0;
    assign walk.remove = 1'b0;
    assign walk.remove_slot = '0;
    assign walk.remove_session = '0;
    assign walk.remove_account = '0;
    assign walk.remove_links = '0;
    assign walk.untrusted = 1'b0;
    assign walk.session_occupied = '0;
    assign walk_session_next_read = 1'b0;
    assign walk_account_next_read = 1'b0;
    assign walk_account_head_read = 1'b0;
    assign walk_event_pending = 1'b0;
    assign walk_event_index = '0;
  end

  // tables
  ptg_scope_lists_table #(
      .DEPTH        (NUM_ORDERS),
      .HISTORY_DEPTH(HISTORY_DEPTH),
      .LATENCY      (TABLE_LATENCY)
  ) u_session_next (
      .clk              (clk),
      .rst_n            (rst_n),
      .clear            (link_clear),
      .clear_address    (slot_address_t'(sweep_address)),
      .read             (link_read),
      .read_address     (link_read_address),
      .read_link        (session_next),
      .read_parity_error(session_next_error),
      .walk_read        (walk_session_next_read),
      .walk_address     (slot_address_t'(walk.read_index)),
      .walk_ready       (walk_session_next_ready),
      .walk_parity_error(walk_session_next_error),
      .write            (session_next_write),
      .write_address    (session_next_address),
      .write_link       (session_next_link)
  );

  ptg_scope_lists_table #(
      .DEPTH        (NUM_ORDERS),
      .HISTORY_DEPTH(HISTORY_DEPTH),
      .LATENCY      (TABLE_LATENCY)
  ) u_session_previous (
      .clk              (clk),
      .rst_n            (rst_n),
      .clear            (link_clear),
      .clear_address    (slot_address_t'(sweep_address)),
      .read             (link_read),
      .read_address     (link_read_address),
      .read_link        (session_previous),
      .read_parity_error(session_previous_error),
      // the walker follows next links only
      .walk_read        (1'b0),
      .walk_address     ('0),
      /* verilator lint_off PINCONNECTEMPTY */
      .walk_ready       (),
      .walk_parity_error(),
      /* verilator lint_on PINCONNECTEMPTY */
      .write            (session_previous_write),
      .write_address    (session_previous_address),
      .write_link       (session_previous_link)
  );

  ptg_scope_lists_table #(
      .DEPTH        (NUM_ORDERS),
      .HISTORY_DEPTH(HISTORY_DEPTH),
      .LATENCY      (TABLE_LATENCY)
  ) u_account_next (
      .clk              (clk),
      .rst_n            (rst_n),
      .clear            (link_clear),
      .clear_address    (slot_address_t'(sweep_address)),
      .read             (link_read),
      .read_address     (link_read_address),
      .read_link        (account_next),
      .read_parity_error(account_next_error),
      .walk_read        (walk_account_next_read),
      .walk_address     (slot_address_t'(walk.read_index)),
      .walk_ready       (walk_account_next_ready),
      .walk_parity_error(walk_account_next_error),
      .write            (account_next_write),
      .write_address    (account_next_address),
      .write_link       (account_next_link)
  );

  ptg_scope_lists_table #(
      .DEPTH        (NUM_ORDERS),
      .HISTORY_DEPTH(HISTORY_DEPTH),
      .LATENCY      (TABLE_LATENCY)
  ) u_account_previous (
      .clk              (clk),
      .rst_n            (rst_n),
      .clear            (link_clear),
      .clear_address    (slot_address_t'(sweep_address)),
      .read             (link_read),
      .read_address     (link_read_address),
      .read_link        (account_previous),
      .read_parity_error(account_previous_error),
      // the walker follows next links only
      .walk_read        (1'b0),
      .walk_address     ('0),
      /* verilator lint_off PINCONNECTEMPTY */
      .walk_ready       (),
      .walk_parity_error(),
      /* verilator lint_on PINCONNECTEMPTY */
      .write            (account_previous_write),
      .write_address    (account_previous_address),
      .write_link       (account_previous_link)
  );

  ptg_scope_lists_table #(
      .DEPTH        (NUM_ACCOUNTS),
      .HISTORY_DEPTH(HISTORY_DEPTH),
      .LATENCY      (TABLE_LATENCY)
  ) u_account_head (
      .clk              (clk),
      .rst_n            (rst_n),
      .clear            (head_clear),
      .clear_address    (account_address_t'(sweep_address)),
      .read             (head_read),
      .read_address     (head_read_address),
      .read_link        (account_head),
      .read_parity_error(account_head_error),
      .walk_read        (walk_account_head_read),
      .walk_address     (account_address_t'(walk.read_index)),
      .walk_ready       (walk_account_head_ready),
      .walk_parity_error(walk_account_head_error),
      .write            (account_head_write),
      .write_address    (account_head_address),
      .write_link       (account_head_link)
  );

  // parity event, lowest index of the operation
  logic                         link_error;
  logic                         event_valid;
  logic [TABLE_INDEX_WIDTH-1:0] event_index;

  assign link_error = session_next_error || session_previous_error || account_next_error
      || account_previous_error;
  assign event_next = (operation[UPDATE_STAGE].insert && (session_head_error || account_head_error))
      || (operation[UPDATE_STAGE].remove && link_error);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      event_valid <= 1'b0;
    end else begin
      event_valid <= event_next || walk_event_pending;
    end
  end

  // Once a maintenance or walker read has found bad parity, the links may be wrong anywhere, so
  // the lists stay untrusted until reset and the walker scans the order store instead.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      untrusted <= 1'b0;
    end else if (event_next || walk.answer_error) begin
      untrusted <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!event_next && walk_event_pending) begin
      event_index <= walk_event_index;
    end else if (operation[UPDATE_STAGE].remove) begin
      event_index <= table_index_t'(operation[UPDATE_STAGE].slot);
    end else if (session_head_error) begin
      event_index <= SESSION_HEAD_BASE + table_index_t'(operation[UPDATE_STAGE].session);
    end else begin
      event_index <= ACCOUNT_HEAD_BASE + table_index_t'(operation[UPDATE_STAGE].account);
    end
  end

  assign parity.event_valid = event_valid;
  assign parity.table_id = TABLE_SCOPE_LIST;
  assign parity.index = event_index;

  // host answer
  scope_links_t                     host_links;
  logic         [STAGING_WIDTH-1:0] host_data;
  logic                             host_error;

  assign host_links = '{
          account_prev: account_previous,
          account_next: account_next,
          session_prev: session_previous,
          session_next: session_next
      };

  always_comb begin
    host_data  = '0;
    host_error = 1'b0;
    if (host_kind == HOST_SLOT) begin
      host_data  = STAGING_WIDTH'(host_links);
      host_error = link_error;
    end else if (host_kind == HOST_SESSION) begin
      host_data  = STAGING_WIDTH'(session_head);
      host_error = session_head_error;
    end else if (host_kind == HOST_ACCOUNT) begin
      host_data  = STAGING_WIDTH'(account_head);
      host_error = account_head_error;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      table_access.ack <= 1'b0;
    end else begin
      table_access.ack <= host_step[TABLE_LATENCY];
    end
  end

  always_ff @(posedge clk) begin
    if (host_step[TABLE_LATENCY]) begin
      table_access.read_data    <= host_data;
      table_access.parity_error <= host_error;
    end
  end

endmodule
