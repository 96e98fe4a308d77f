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

  assign session_head = session_word[LINK_WIDTH-1:0];
  assign session_head_error = ^session_word;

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

  ptg_scope_lists_update #(
      .NUM_ACCOUNTS(NUM_ACCOUNTS),
      .NUM_ORDERS  (NUM_ORDERS)
  ) u_update (
      .insert                  (operation[UPDATE_STAGE].insert),
      .remove                  (operation[UPDATE_STAGE].remove),
      .slot                    (operation[UPDATE_STAGE].slot),
      .account                 (operation[UPDATE_STAGE].account[ACCOUNT_ADDRESS_WIDTH-1:0]),
      .session_head            (session_head),
      .account_head            (account_head),
      .session_next            (session_next),
      .session_previous        (session_previous),
      .account_next            (account_next),
      .account_previous        (account_previous),
      .session_next_write      (session_next_write),
      .session_next_address    (session_next_address),
      .session_next_link       (session_next_link),
      .session_previous_write  (session_previous_write),
      .session_previous_address(session_previous_address),
      .session_previous_link   (session_previous_link),
      .account_next_write      (account_next_write),
      .account_next_address    (account_next_address),
      .account_next_link       (account_next_link),
      .account_previous_write  (account_previous_write),
      .account_previous_address(account_previous_address),
      .account_previous_link   (account_previous_link),
      .account_head_write      (account_head_write),
      .account_head_address    (account_head_address),
      .account_head_link       (account_head_link),
      .session_head_write      (session_head_write),
      .session_head_link       (session_head_link)
  );

  always_ff @(posedge clk) begin
    if (!rst_n || ctrl.init_start) begin
      session_head_word <= '0;
    end else if (session_head_write) begin
      session_head_word[operation[UPDATE_STAGE].session] <= {^session_head_link, session_head_link};
    end
  end

  // walker read port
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
  logic         walk_event_pending;
  table_index_t walk_event_index;
  logic         walker_event_held;
  table_e       walker_event_table;
  table_index_t walker_event_index;
  scope_links_t update_links;

  assign update_links = '{
          account_prev: account_previous,
          account_next: account_next,
          session_prev: session_previous,
          session_next: session_next
      };

  if (MASS_CANCEL_EN) begin : g_walk
    ptg_scope_lists_walk #(
        .NUM_ACCOUNTS (NUM_ACCOUNTS),
        .NUM_ORDERS   (NUM_ORDERS),
        .TABLE_LATENCY(TABLE_LATENCY)
    ) u_walk (
        .clk                 (clk),
        .rst_n               (rst_n),
        .walk                (walk),
        .session_head_word   (session_head_word),
        .session_head_write  (session_head_write),
        .session_head_session(operation[UPDATE_STAGE].session),
        .session_head_link   (session_head_link),
        .remove              (operation[UPDATE_STAGE].remove),
        .remove_slot         (operation[UPDATE_STAGE].slot),
        .remove_session      (operation[UPDATE_STAGE].session),
        .remove_account      (operation[UPDATE_STAGE].account),
        .remove_links        (update_links),
        .session_next_read   (walk_session_next_read),
        .account_next_read   (walk_account_next_read),
        .account_head_read   (walk_account_head_read),
        .session_next_ready  (walk_session_next_ready),
        .account_next_ready  (walk_account_next_ready),
        .account_head_ready  (walk_account_head_ready),
        .session_next_error  (walk_session_next_error),
        .account_next_error  (walk_account_next_error),
        .account_head_error  (walk_account_head_error),
        .session_next_link   (session_next),
        .account_next_link   (account_next),
        .account_head_link   (account_head),
        .maintenance_event   (event_next),
        .list_event_pending  (walk_event_pending),
        .list_event_index    (walk_event_index),
        .walker_event_held   (walker_event_held),
        .walker_event_table  (walker_event_table),
        .walker_event_index  (walker_event_index),
        .untrusted           (untrusted)
    );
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
    assign walk.head_link = '0;
    assign walk.head_error = 1'b0;
    assign walk.parity_ready = 1'b0;
    assign walk_session_next_read = 1'b0;
    assign walk_account_next_read = 1'b0;
    assign walk_account_head_read = 1'b0;
    assign walk_event_pending = 1'b0;
    assign walk_event_index = '0;
    assign walker_event_held = 1'b0;
    assign walker_event_table = TABLE_SCOPE_LIST;
    assign walker_event_index = '0;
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

  // parity event, lowest index of the operation, then a walker read, then a walker event
  logic         link_error;
  logic         event_valid;
  table_e       event_table;
  table_index_t event_index;

  assign link_error = session_next_error || session_previous_error || account_next_error
      || account_previous_error;
  assign event_next = (operation[UPDATE_STAGE].insert && (session_head_error || account_head_error))
      || (operation[UPDATE_STAGE].remove && link_error);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      event_valid <= 1'b0;
    end else begin
      event_valid <= event_next || walk_event_pending || walker_event_held;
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
    event_table <= TABLE_SCOPE_LIST;
    if (event_next) begin
      if (operation[UPDATE_STAGE].remove) begin
        event_index <= table_index_t'(operation[UPDATE_STAGE].slot);
      end else if (session_head_error) begin
        event_index <= SESSION_HEAD_BASE + table_index_t'(operation[UPDATE_STAGE].session);
      end else begin
        event_index <= ACCOUNT_HEAD_BASE + table_index_t'(operation[UPDATE_STAGE].account);
      end
    end else if (walk_event_pending) begin
      event_index <= walk_event_index;
    end else begin
      event_table <= walker_event_table;
      event_index <= walker_event_index;
    end
  end

  assign parity.event_valid = event_valid;
  assign parity.table_id = event_table;
  assign parity.index = event_index;

  // host answer
  logic [STAGING_WIDTH-1:0] host_data;
  logic                     host_error;

  always_comb begin
    host_data  = '0;
    host_error = 1'b0;
    if (host_kind == HOST_SLOT) begin
      host_data  = STAGING_WIDTH'(update_links);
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
