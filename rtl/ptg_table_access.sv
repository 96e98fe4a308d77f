module ptg_table_access
  import ptg_pkg::*;
  import ptg_table_layout_pkg::*;
#(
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

    // tables
    ptg_template_if.table_side order_templates,
    ptg_template_if.table_side report_templates,
    ptg_session_if.table_side  order_session,
    ptg_session_if.table_side  report_session,
    ptg_table_if.host          lookup_table,
    ptg_table_if.host          exposure_table,
    ptg_table_if.host          position_table,
    ptg_table_if.host          book_table,
    ptg_table_if.host          lists_table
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

  typedef enum logic [2:0] {
    OWNER_LOOKUP,
    OWNER_EXPOSURE,
    OWNER_POSITION,
    OWNER_BOOK,
    OWNER_LISTS
  } owner_e;

  typedef enum logic [1:0] {
    ACCESS_IDLE,
    ACCESS_START,
    ACCESS_REQUEST,
    ACCESS_FINISH
  } access_state_e;

  // command checks
  logic [CountWidth-1:0] command_entries;

  always_comb begin
    case (command_table)
      ID_ORDER_TEMPLATE, ID_REPORT_TEMPLATE: command_entries = TemplateEntries;
      ID_SESSION_CONFIG: command_entries = SessionEntries;
      ID_CANCEL_IMAGE: command_entries = CancelEntries;
      ID_INSTRUMENT_CONFIG, ID_REFERENCE_PRICE: command_entries = InstrumentEntries;
      ID_ACCOUNT_CONFIG, ID_ACCOUNT_EXPOSURE: command_entries = AccountEntries;
      ID_POSITION: command_entries = PositionEntries;
      ID_ORDER_STORE: command_entries = OrderEntries;
      ID_BOOK_INDEX: command_entries = BookEntries;
      ID_SCOPE_LIST: command_entries = ListEntries;
      default: command_entries = '0;
    endcase
  end

  // the book and the scope lists are read only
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
  logic flop_write;
  logic flop_read;
  logic request_done;

  assign access_banked = access_table <= ID_ACCOUNT_CONFIG;
  assign access_flop = access_table <= ID_CANCEL_IMAGE;
  assign held = access_write && access_banked && shadow_hold;
  assign execute = state == ACCESS_START && !held;
  assign inject_hit = inject_arm && inject_table == access_table;
  assign inject_taken = execute && access_write && inject_hit;
  assign target_bank = access_active && !access_write ? active_bank : !active_bank;
  assign flop_write = execute && access_flop && access_write;
  assign flop_read = execute && access_flop && !access_write;
  assign request_done = state == ACCESS_REQUEST && owner_ack;

  // the write entry is taken from the staging window when the command is accepted, so later
  // staging writes cannot change an access that is waiting for the shadow hold or the owner
  entry_bits_t command_entry;

  assign command_entry = entry_from_staging(command_table, staging);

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
          if (execute && !access_flop) begin
            state <= ACCESS_REQUEST;
          end else if (execute) begin
            state <= access_write ? ACCESS_IDLE : ACCESS_FINISH;
          end
        end
        ACCESS_REQUEST: begin
          if (owner_ack) begin
            state <= access_write ? ACCESS_IDLE : ACCESS_FINISH;
          end
        end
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

  // flop tables
  logic [TEMPLATE_INDEX_WIDTH-1:0] template_slot;
  logic [SESSION_WIDTH-1:0] session_slot;
  logic [LAYOUT_WIDTH-1:0] layout_slot;

  assign template_slot = access_index[TEMPLATE_INDEX_WIDTH-1:0];
  assign session_slot  = access_index[SESSION_WIDTH-1:0];
  assign layout_slot   = access_index[LAYOUT_WIDTH-1:0];

  // Packed so that synthesis keeps them as flops rather than inferring memories, which the flow
  // refuses above 4,096 bits.
  template_t [1:0][NUM_TEMPLATES-1:0] order_template_entry;
  logic [1:0][NUM_TEMPLATES-1:0] order_template_parity;
  template_t [1:0][NUM_TEMPLATES-1:0] report_template_entry;
  logic [1:0][NUM_TEMPLATES-1:0] report_template_parity;
  session_config_t [1:0][NUM_SESSIONS-1:0] session_entry;
  logic [1:0][NUM_SESSIONS-1:0] session_parity;
  cancel_image_t [1:0][NUM_LAYOUTS-1:0] cancel_entry;
  logic [1:0][NUM_LAYOUTS-1:0] cancel_parity;

  logic stored_parity;

  assign stored_parity = ^write_entry ^ inject_hit;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int bank = 0; bank < 2; bank++) begin
        for (int i = 0; i < NUM_TEMPLATES; i++) begin
          order_template_entry[bank][i]  <= '0;
          order_template_parity[bank][i] <= 1'b0;
        end
      end
    end else if (flop_write && access_table == ID_ORDER_TEMPLATE) begin
      order_template_entry[target_bank][template_slot] <=
          template_t'(write_entry[TEMPLATE_WIDTH-1:0]);
      order_template_parity[target_bank][template_slot] <= stored_parity;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int bank = 0; bank < 2; bank++) begin
        for (int i = 0; i < NUM_TEMPLATES; i++) begin
          report_template_entry[bank][i]  <= '0;
          report_template_parity[bank][i] <= 1'b0;
        end
      end
    end else if (flop_write && access_table == ID_REPORT_TEMPLATE) begin
      report_template_entry[target_bank][template_slot] <=
          template_t'(write_entry[TEMPLATE_WIDTH-1:0]);
      report_template_parity[target_bank][template_slot] <= stored_parity;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int bank = 0; bank < 2; bank++) begin
        for (int i = 0; i < NUM_SESSIONS; i++) begin
          session_entry[bank][i]  <= '0;
          session_parity[bank][i] <= 1'b0;
        end
      end
    end else if (flop_write && access_table == ID_SESSION_CONFIG) begin
      session_entry[target_bank][session_slot] <=
          session_config_t'(write_entry[SESSION_CONFIG_WIDTH-1:0]);
      session_parity[target_bank][session_slot] <= stored_parity;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int bank = 0; bank < 2; bank++) begin
        for (int i = 0; i < NUM_LAYOUTS; i++) begin
          cancel_entry[bank][i]  <= '0;
          cancel_parity[bank][i] <= 1'b0;
        end
      end
    end else if (flop_write && access_table == ID_CANCEL_IMAGE) begin
      cancel_entry[target_bank][layout_slot] <=
          cancel_image_t'(write_entry[CANCEL_IMAGE_WIDTH-1:0]);
      cancel_parity[target_bank][layout_slot] <= stored_parity;
    end
  end

  // pipeline read ports
  always_comb begin
    for (int i = 0; i < NUM_TEMPLATES; i++) begin
      order_templates.entry[i]   = order_template_entry[order_templates.bank][i];
      order_templates.parity[i]  = order_template_parity[order_templates.bank][i];
      report_templates.entry[i]  = report_template_entry[report_templates.bank][i];
      report_templates.parity[i] = report_template_parity[report_templates.bank][i];
    end
  end

  assign order_session.entry   = session_entry[order_session.bank][order_session.session];
  assign order_session.parity  = session_parity[order_session.bank][order_session.session];
  assign report_session.entry  = session_entry[report_session.bank][report_session.session];
  assign report_session.parity = session_parity[report_session.bank][report_session.session];

  // host read of a flop table
  entry_bits_t flop_bits;
  logic flop_parity;

  always_comb begin
    flop_bits   = '0;
    flop_parity = 1'b0;
    case (access_table)
      ID_ORDER_TEMPLATE: begin
        flop_bits   = EntryWidth'(order_template_entry[target_bank][template_slot]);
        flop_parity = order_template_parity[target_bank][template_slot];
      end
      ID_REPORT_TEMPLATE: begin
        flop_bits   = EntryWidth'(report_template_entry[target_bank][template_slot]);
        flop_parity = report_template_parity[target_bank][template_slot];
      end
      ID_SESSION_CONFIG: begin
        flop_bits   = EntryWidth'(session_entry[target_bank][session_slot]);
        flop_parity = session_parity[target_bank][session_slot];
      end
      ID_CANCEL_IMAGE: begin
        flop_bits   = EntryWidth'(cancel_entry[target_bank][layout_slot]);
        flop_parity = cancel_parity[target_bank][layout_slot];
      end
      default: ;
    endcase
  end

  // The entry read is registered and its parity checked in the next cycle, so that the entry mux
  // and the parity tree are in separate stages. TABLE_BUSY covers that extra cycle.
  logic read_done;
  logic read_finish;
  entry_bits_t read_entry;
  logic read_flop;
  logic read_parity;
  logic read_owner_error;
  logic read_error;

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

  // staging window and index
  staging_t staging_q;
  logic table_parity_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      staging_q      <= '0;
      table_parity_q <= 1'b0;
    end else if (read_finish) begin
      staging_q      <= entry_to_staging(access_table, access_index >= FirstHead, read_entry);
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

endmodule
