module ptg_table_access
  import ptg_pkg::*;
  import ptg_table_layout_pkg::*;
#(
    parameter bit MASS_CANCEL_EN       = 1'b1,
    parameter bit RATIO_EN             = 1'b1,
    parameter int NUM_ACCOUNTS         = DEFAULT_ACCOUNTS,
    parameter int NUM_INSTRUMENTS      = DEFAULT_INSTRUMENTS,
    parameter int NUM_ORDERS           = DEFAULT_ORDERS,
    parameter int NUM_POSITION_BUCKETS = DEFAULT_POSITION_BUCKETS,
    parameter int NUM_BOOK_BUCKETS     = DEFAULT_BOOK_BUCKETS
) (
    input logic clk,
    input logic rst_n,
    input logic init_done,
    input logic active_bank,
    input logic shadow_hold,

    // host registers
    input  logic                         command_valid,
    input  logic                         command_write,
    input  logic                         command_active,
    input  logic [                  4:0] command_table,
    output logic                         command_error,
    input  logic                         index_write,
    input  logic                         data_write,
    input  logic [                  4:0] data_word,
    input  logic [                 31:0] write_value,
    output logic [TABLE_INDEX_WIDTH-1:0] table_index,
    output logic [    STAGING_WIDTH-1:0] staging,
    output logic                         busy,
    output logic                         table_parity,

    // parity injection and host parity events
    input  logic                           inject_arm,
    input  logic   [                  4:0] inject_table,
    output logic                           inject_taken,
    output logic                           parity_event,
    output table_e                         parity_table,
    output logic   [TABLE_INDEX_WIDTH-1:0] parity_index,

    // parity events of the cancel-layout reads
    output logic                           cancel_parity_event,
    output table_e                         cancel_parity_table,
    output logic   [TABLE_INDEX_WIDTH-1:0] cancel_parity_index,

    // tables
    ptg_template_if.table_side   order_templates,
    ptg_template_if.table_side   report_templates,
    ptg_session_if.table_side    order_session,
    ptg_session_if.table_side    report_session,
    ptg_session_if.table_side    throttle_session,
    ptg_cancel_layout_if.control cancel_layout,
    ptg_table_if.host            lookup_table,
    ptg_table_if.host            exposure_table,
    ptg_table_if.host            position_table,
    ptg_table_if.host            book_table,
    ptg_table_if.host            lists_table,
    ptg_table_if.host            throttle_table
);

  localparam int EntryWidth = TABLE_ENTRY_WIDTH;

  localparam int CountWidth = TABLE_INDEX_WIDTH + 1;
  localparam logic [CountWidth-1:0] TemplateEntries = CountWidth'(NUM_TEMPLATES);
  localparam logic [CountWidth-1:0] SessionEntries = CountWidth'(NUM_SESSIONS);
  localparam logic [CountWidth-1:0] CancelEntries = CountWidth'(NUM_LAYOUTS);
  localparam logic [CountWidth-1:0] InstrumentEntries = CountWidth'(NUM_INSTRUMENTS);
  localparam logic [CountWidth-1:0] AccountEntries = CountWidth'(NUM_ACCOUNTS);
  localparam logic [CountWidth-1:0] PositionEntries = CountWidth'(POSITION_WAYS
      * NUM_POSITION_BUCKETS);
  localparam logic [CountWidth-1:0] OrderEntries = CountWidth'(NUM_ORDERS);
  localparam logic [CountWidth-1:0] BookEntries = CountWidth'(2 * BOOK_WAYS * NUM_BOOK_BUCKETS);
  localparam logic [CountWidth-1:0] ListEntries = CountWidth'(NUM_ORDERS + NUM_SESSIONS
      + NUM_ACCOUNTS);
  localparam logic [TABLE_INDEX_WIDTH-1:0] FirstHead = TABLE_INDEX_WIDTH'(NUM_ORDERS);

  // flop tables, in table-id order: order templates, report templates, sessions, cancel images
  localparam int FlopTables = 4;
  localparam int FlopEntries[FlopTables] = '{
      NUM_TEMPLATES,
      NUM_TEMPLATES,
      NUM_SESSIONS,
      NUM_LAYOUTS
  };
  localparam int FlopWidths[FlopTables] = '{
      TEMPLATE_WIDTH,
      TEMPLATE_WIDTH,
      SESSION_CONFIG_WIDTH,
      CANCEL_IMAGE_WIDTH
  };

  localparam int FanoutLimit = SELECT_FANOUT;

  typedef enum logic [2:0] {
    OWNER_LOOKUP,
    OWNER_EXPOSURE,
    OWNER_POSITION,
    OWNER_BOOK,
    OWNER_LISTS,
    OWNER_THROTTLE
  } owner_e;

  typedef enum logic [2:0] {
    ACCESS_IDLE,
    ACCESS_START,
    ACCESS_REQUEST,
    ACCESS_SELECT,
    ACCESS_FINISH
  } access_state_e;

  // command checks
  logic [CountWidth-1:0] command_entries;

  always_comb begin
    case (command_table)
      ID_ORDER_TEMPLATE, ID_REPORT_TEMPLATE: command_entries = TemplateEntries;
      ID_SESSION_CONFIG, ID_SESSION_THROTTLE: command_entries = SessionEntries;
      ID_CANCEL_IMAGE: command_entries = CancelEntries;
      ID_INSTRUMENT_CONFIG, ID_REFERENCE_PRICE: command_entries = InstrumentEntries;
      ID_ACCOUNT_CONFIG, ID_ACCOUNT_EXPOSURE, ID_ACCOUNT_THROTTLE: command_entries = AccountEntries;
      ID_POSITION: command_entries = PositionEntries;
      ID_ORDER_STORE: command_entries = OrderEntries;
      ID_BOOK_INDEX: command_entries = BookEntries;
      ID_SCOPE_LIST: command_entries = ListEntries;
      default: command_entries = '0;
    endcase
  end

  logic command_read_only;

  assign command_read_only = command_table == ID_ORDER_STORE || command_table == ID_BOOK_INDEX
      || command_table == ID_SCOPE_LIST;

  owner_e command_owner;

  always_comb begin
    case (command_table)
      ID_ACCOUNT_EXPOSURE: command_owner = OWNER_EXPOSURE;
      ID_POSITION: command_owner = OWNER_POSITION;
      ID_ORDER_STORE, ID_BOOK_INDEX: command_owner = OWNER_BOOK;
      ID_SCOPE_LIST: command_owner = OWNER_LISTS;
      ID_ACCOUNT_THROTTLE, ID_SESSION_THROTTLE: command_owner = OWNER_THROTTLE;
      default: command_owner = OWNER_LOOKUP;
    endcase
  end

  logic [TABLE_INDEX_WIDTH-1:0] table_index_q;
  access_state_e state;

  assign busy = state != ACCESS_IDLE;
  assign command_error = busy || !init_done || CountWidth'(table_index_q) >= command_entries
      || (command_write && command_read_only);

  // access in flight
  logic access_write;
  logic access_active;
  logic [4:0] access_table;
  logic [TABLE_INDEX_WIDTH-1:0] access_index;
  owner_e access_owner;
  logic owner_ack;
  entry_bits_t owner_read_data;
  logic owner_parity_error;
  entry_bits_t write_entry;
  logic access_banked;
  logic access_flop;
  logic held;
  logic execute;
  logic inject_hit;
  logic target_bank;
  logic request_done;

  assign access_banked = access_table <= ID_ACCOUNT_CONFIG;
  assign access_flop = access_table <= ID_CANCEL_IMAGE;
  assign held = access_write && access_banked && shadow_hold;
  assign execute = state == ACCESS_START && !held;
  assign inject_hit = inject_arm && inject_table == access_table;
  assign inject_taken = execute && access_write && inject_hit;
  assign target_bank = access_active && !access_write ? active_bank : !active_bank;
  assign request_done = state == ACCESS_REQUEST && owner_ack;

  // the write entry is taken from the staging window when the command is accepted, so later
  // staging writes cannot change an access that is waiting for the shadow hold or the owner
  entry_bits_t command_entry;

  assign command_entry = entry_from_staging(command_table, staging, RATIO_EN);

  always_ff @(posedge clk) begin
    if (command_valid) begin
      write_entry <= command_entry;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state         <= ACCESS_IDLE;
      access_write  <= 1'b0;
      access_active <= 1'b0;
      access_table  <= ID_ORDER_TEMPLATE;
      access_index  <= '0;
      access_owner  <= OWNER_LOOKUP;
    end else begin
      case (state)
        ACCESS_IDLE: begin
          if (command_valid) begin
            state         <= ACCESS_START;
            access_write  <= command_write;
            access_active <= command_active;
            access_table  <= command_table;
            access_index  <= table_index_q;
            access_owner  <= command_owner;
          end
        end
        ACCESS_START: begin
          if (execute) begin
            state <= access_flop ? ACCESS_SELECT : ACCESS_REQUEST;
          end
        end
        ACCESS_REQUEST: begin
          if (owner_ack) begin
            state <= access_write ? ACCESS_IDLE : ACCESS_FINISH;
          end
        end
        ACCESS_SELECT: state <= access_write ? ACCESS_IDLE : ACCESS_FINISH;
        ACCESS_FINISH: state <= ACCESS_IDLE;
        default: state <= ACCESS_IDLE;
      endcase
    end
  end

  // owner request, held until ack
  logic request_q;
  logic request_bank;
  logic request_inject;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      request_q      <= 1'b0;
      request_bank   <= 1'b0;
      request_inject <= 1'b0;
    end else if (execute && !access_flop) begin
      request_q      <= 1'b1;
      request_bank   <= access_banked && target_bank;
      request_inject <= access_write && inject_hit;
    end else if (request_done) begin
      request_q <= 1'b0;
    end
  end

  assign lookup_table.request      = request_q && access_owner == OWNER_LOOKUP;
  assign lookup_table.write        = access_write;
  assign lookup_table.inject       = request_inject;
  assign lookup_table.bank         = request_bank;
  assign lookup_table.table_id     = table_e'(access_table);
  assign lookup_table.index        = access_index;
  assign lookup_table.write_data   = STAGING_WIDTH'(write_entry);

  assign exposure_table.request    = request_q && access_owner == OWNER_EXPOSURE;
  assign exposure_table.write      = access_write;
  assign exposure_table.inject     = request_inject;
  assign exposure_table.bank       = 1'b0;
  assign exposure_table.table_id   = table_e'(access_table);
  assign exposure_table.index      = access_index;
  assign exposure_table.write_data = STAGING_WIDTH'(write_entry);

  assign position_table.request    = request_q && access_owner == OWNER_POSITION;
  assign position_table.write      = access_write;
  assign position_table.inject     = request_inject;
  assign position_table.bank       = 1'b0;
  assign position_table.table_id   = table_e'(access_table);
  assign position_table.index      = access_index;
  assign position_table.write_data = STAGING_WIDTH'(write_entry);

  assign book_table.request        = request_q && access_owner == OWNER_BOOK;
  assign book_table.write          = 1'b0;
  assign book_table.inject         = 1'b0;
  assign book_table.bank           = 1'b0;
  assign book_table.table_id       = table_e'(access_table);
  assign book_table.index          = access_index;
  assign book_table.write_data     = '0;

  assign lists_table.request       = request_q && access_owner == OWNER_LISTS;
  assign lists_table.write         = 1'b0;
  assign lists_table.inject        = 1'b0;
  assign lists_table.bank          = 1'b0;
  assign lists_table.table_id      = table_e'(access_table);
  assign lists_table.index         = access_index;
  assign lists_table.write_data    = '0;

  assign throttle_table.request    = request_q && access_owner == OWNER_THROTTLE;
  assign throttle_table.write      = access_write;
  assign throttle_table.inject     = request_inject;
  assign throttle_table.bank       = 1'b0;
  assign throttle_table.table_id   = table_e'(access_table);
  assign throttle_table.index      = access_index;
  assign throttle_table.write_data = STAGING_WIDTH'(write_entry);

  // answer of the owner in use
  always_comb begin
    case (access_owner)
      OWNER_EXPOSURE: begin
        owner_ack          = exposure_table.ack;
        owner_read_data    = exposure_table.read_data[EntryWidth-1:0];
        owner_parity_error = exposure_table.parity_error;
      end
      OWNER_POSITION: begin
        owner_ack          = position_table.ack;
        owner_read_data    = position_table.read_data[EntryWidth-1:0];
        owner_parity_error = position_table.parity_error;
      end
      OWNER_BOOK: begin
        owner_ack          = book_table.ack;
        owner_read_data    = book_table.read_data[EntryWidth-1:0];
        owner_parity_error = book_table.parity_error;
      end
      OWNER_LISTS: begin
        owner_ack          = lists_table.ack;
        owner_read_data    = lists_table.read_data[EntryWidth-1:0];
        owner_parity_error = lists_table.parity_error;
      end
      OWNER_THROTTLE: begin
        owner_ack          = throttle_table.ack;
        owner_read_data    = throttle_table.read_data[EntryWidth-1:0];
        owner_parity_error = throttle_table.parity_error;
      end
      OWNER_LOOKUP: begin
        owner_ack          = lookup_table.ack;
        owner_read_data    = lookup_table.read_data[EntryWidth-1:0];
        owner_parity_error = lookup_table.parity_error;
      end
      default: begin
        owner_ack          = 1'b0;
        owner_read_data    = '0;
        owner_parity_error = 1'b0;
      end
    endcase
  end

  // A host access to a flop table registers one-hot row selects in the execute cycle, one copy
  // per FanoutLimit bits of the entry, and writes or reads in the next cycle (ACCESS_SELECT). No
  // select, enable or data net then reaches more than FanoutLimit flops or gates.
  logic stored_parity;
  logic [FlopTables-1:0] flop_hit;
  entry_bits_t [FlopTables-1:0] flop_read_bits;
  logic [FlopTables-1:0] flop_read_parity;

  assign stored_parity = ^write_entry ^ inject_hit;

  for (genvar table_id = 0; table_id < FlopTables; table_id++) begin : g_flop
    localparam int Entries = FlopEntries[table_id];
    localparam int Rows = 2 * Entries;
    localparam int Width = FlopWidths[table_id];
    localparam int SlotWidth = $clog2(Entries);
    localparam int Chunks = (Width + FanoutLimit - 1) / FanoutLimit;
    localparam int DataCopies = (Rows + FanoutLimit - 1) / FanoutLimit;
    localparam int RowsPerCopy = Rows / DataCopies;

    // Row is {bank, slot}. The flops are packed arrays, one per chunk, so that synthesis keeps
    // them as flops rather than inferring memories, which the flow refuses above 4,096 bits.
    wire [Rows-1:0][Width-1:0] entry_q;
    logic [Rows-1:0] parity_q;

    // Each bank has its own slot copy and enables, so that no enable or slot bit reaches more than
    // one bank's rows.
    logic [1:0][SlotWidth-1:0] slot_q;
    logic [1:0] write_enable;
    logic [1:0] read_enable;
    logic [Rows-1:0] write_hit;
    logic [Rows-1:0] read_hit;

    assign flop_hit[table_id] = access_table == 5'(unsigned'(table_id));

    (* keep *)
    always_ff @(posedge clk) begin
      if (command_valid) begin
        for (int bank = 0; bank < 2; bank++) begin
          slot_q[bank] <= table_index_q[SlotWidth-1:0];
        end
      end
    end

    always_comb begin
      for (int bank = 0; bank < 2; bank++) begin
        write_enable[bank] = execute && access_write && flop_hit[table_id]
            && target_bank == bank[0];
        read_enable[bank] = execute && !access_write && flop_hit[table_id]
            && target_bank == bank[0];
      end
      for (int row = 0; row < Rows; row++) begin
        logic match;
        match = slot_q[row/Entries] == SlotWidth'(unsigned'(row % Entries));
        write_hit[row] = write_enable[row/Entries] && match;
        read_hit[row] = read_enable[row/Entries] && match;
      end
    end

    logic [Chunks-1:0][Rows-1:0] write_select_q;
    logic [Chunks-1:0][Rows-1:0] read_select_q;
    logic [DataCopies-1:0][Width-1:0] data_q;
    logic [DataCopies-1:0] data_parity_q;

    (* keep *)
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        write_select_q <= '0;
        read_select_q  <= '0;
      end else begin
        for (int chunk = 0; chunk < Chunks; chunk++) begin
          write_select_q[chunk] <= write_hit;
          read_select_q[chunk]  <= read_hit;
        end
      end
    end

    // The write entry holds still from the command to the end of the access, so the copies
    // follow it in every cycle and need no enable.
    (* keep *)
    always_ff @(posedge clk) begin
      for (int copy = 0; copy < DataCopies; copy++) begin
        data_q[copy]        <= write_entry[Width-1:0];
        data_parity_q[copy] <= stored_parity;
      end
    end

    // one block of flops per chunk, written under its own select copy
    for (genvar chunk = 0; chunk < Chunks; chunk++) begin : g_chunk
      localparam int Low = chunk * FanoutLimit;
      localparam int Bits = Width - Low < FanoutLimit ? Width - Low : FanoutLimit;

      logic [Rows-1:0][Bits-1:0] bits_q;

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          for (int row = 0; row < Rows; row++) begin
            bits_q[row] <= '0;
          end
        end else begin
          for (int row = 0; row < Rows; row++) begin
            if (write_select_q[chunk][row]) begin
              bits_q[row] <= data_q[row/RowsPerCopy][Low+:Bits];
            end
          end
        end
      end

      for (genvar row = 0; row < Rows; row++) begin : g_row
        assign entry_q[row][Low+:Bits] = bits_q[row];
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        parity_q <= '0;
      end else begin
        for (int row = 0; row < Rows; row++) begin
          if (write_select_q[0][row]) begin
            parity_q[row] <= data_parity_q[row/RowsPerCopy];
          end
        end
      end
    end

    // read as an and-or of the selected row
    entry_bits_t read_bits;

    always_comb begin
      read_bits = '0;
      flop_read_parity[table_id] = 1'b0;
      for (int row = 0; row < Rows; row++) begin
        logic [SELECT_CHUNKS-1:0] column;
        column = '0;
        for (int chunk = 0; chunk < Chunks; chunk++) begin
          column[chunk] = read_select_q[chunk][row];
        end
        read_bits[Width-1:0] |= entry_q[row] & Width'(select_mask(column));
        flop_read_parity[table_id] |= read_select_q[0][row] && parity_q[row];
      end
    end

    assign flop_read_bits[table_id] = read_bits;
  end

  // pipeline read ports
  always_comb begin
    for (int i = 0; i < NUM_TEMPLATES; i++) begin
      order_templates.entry[i]   = template_t'(g_flop[0].entry_q[{order_templates.bank, 4'(i)}]);
      order_templates.parity[i]  = g_flop[0].parity_q[{order_templates.bank, 4'(i)}];
      report_templates.entry[i]  = template_t'(g_flop[1].entry_q[{report_templates.bank, 4'(i)}]);
      report_templates.parity[i] = g_flop[1].parity_q[{report_templates.bank, 4'(i)}];
    end
  end

  assign order_session.entry = session_config_t'(g_flop[2].entry_q[{
    order_session.bank, order_session.session
  }]);
  assign order_session.parity = g_flop[2].parity_q[{order_session.bank, order_session.session}];
  assign report_session.entry = session_config_t'(g_flop[2].entry_q[{
    report_session.bank, report_session.session
  }]);
  assign report_session.parity = g_flop[2].parity_q[{report_session.bank, report_session.session}];
  assign throttle_session.entry = session_config_t'(g_flop[2].entry_q[{
    throttle_session.bank, throttle_session.session
  }]);
  assign throttle_session.parity = g_flop[2].parity_q[{
    throttle_session.bank, throttle_session.session
  }];

  // host read of a flop table, every table but the one selected reads zero
  entry_bits_t flop_bits;
  logic flop_parity;

  always_comb begin
    flop_bits   = '0;
    flop_parity = 1'b0;
    for (int table_id = 0; table_id < FlopTables; table_id++) begin
      flop_bits |= flop_read_bits[table_id];
      flop_parity |= flop_read_parity[table_id];
    end
  end

  // The entry read is registered and its parity checked in the next cycle, so that the entry mux
  // and the parity tree are in separate stages. TABLE_BUSY covers that extra cycle.
  logic flop_select;
  logic flop_read;
  logic read_done;
  logic read_finish;
  entry_bits_t read_entry;
  logic read_flop;
  logic read_parity;
  logic read_owner_error;
  logic read_error;

  assign flop_select = state == ACCESS_SELECT;
  assign flop_read   = flop_select && !access_write;
  assign read_done   = flop_read || (request_done && !access_write);
  assign read_finish = state == ACCESS_FINISH;

  always_ff @(posedge clk) begin
    if (read_done) begin
      read_entry       <= flop_read ? flop_bits : owner_read_data;
      read_flop        <= flop_read;
      read_parity      <= flop_parity;
      read_owner_error <= owner_parity_error;
    end
  end

  assign read_error = read_flop ? read_parity != ^read_entry : read_owner_error;

  // without the ratio window its fields of the account throttle read as zero
  entry_bits_t staged_entry;

  always_comb begin
    account_throttle_t throttle;
    throttle = account_throttle_t'(read_entry[ACCOUNT_THROTTLE_WIDTH-1:0]);
    throttle.ratio_valid = 1'b0;
    throttle.ratio_window = '0;
    throttle.ratio_credits = '0;
    staged_entry = read_entry;
    if (!RATIO_EN && access_table == ID_ACCOUNT_THROTTLE) begin
      staged_entry = EntryWidth'(throttle);
    end
  end

  // staging window and index
  staging_t staging_q;
  logic table_parity_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      staging_q      <= '0;
      table_parity_q <= 1'b0;
    end else if (read_finish) begin
      staging_q      <= entry_to_staging(access_table, access_index >= FirstHead, staged_entry);
      table_parity_q <= read_error;
    end else if (data_write) begin
      staging_q[{data_word, 5'd0}+:32] <= write_value;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      table_index_q <= '0;
    end else if (index_write) begin
      table_index_q <= write_value[TABLE_INDEX_WIDTH-1:0];
    end
  end

  assign staging      = staging_q;
  assign table_index  = table_index_q;
  assign table_parity = table_parity_q;

  // host parity events
  logic parity_event_q;
  table_e parity_table_q;
  logic [TABLE_INDEX_WIDTH-1:0] parity_index_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      parity_event_q <= 1'b0;
      parity_table_q <= TABLE_ORDER_TEMPLATE;
      parity_index_q <= '0;
    end else begin
      parity_event_q <= read_finish && read_error;
      parity_table_q <= table_e'(access_table);
      parity_index_q <= access_index;
    end
  end

  assign parity_event = parity_event_q;
  assign parity_table = parity_table_q;
  assign parity_index = parity_index_q;

  // cancel-layout reads
  if (MASS_CANCEL_EN) begin : g_cancel_layout
    ptg_cancel_layout_read u_cancel_layout_read (
        .clk             (clk),
        .rst_n           (rst_n),
        .active_bank     (active_bank),
        .session_entries (g_flop[2].entry_q),
        .session_parity  (g_flop[2].parity_q),
        .image_entries   (g_flop[3].entry_q),
        .image_parity    (g_flop[3].parity_q),
        .template_entries(g_flop[0].entry_q),
        .template_parity (g_flop[0].parity_q),
        .cancel_layout   (cancel_layout),
        .parity_event    (cancel_parity_event),
        .parity_table    (cancel_parity_table),
        .parity_index    (cancel_parity_index)
    );
  end else begin : g_no_cancel_layout
    assign cancel_layout.response        = 1'b0;
    assign cancel_layout.layout          = '0;
    assign cancel_layout.image           = '0;
    assign cancel_layout.cancel_template = '0;
    assign cancel_parity_event           = 1'b0;
    assign cancel_parity_table           = TABLE_ORDER_TEMPLATE;
    assign cancel_parity_index           = '0;
  end

endmodule
