module ptg_table_access
  import ptg_pkg::*;
#(
    parameter int NUM_ACCOUNTS    = DEFAULT_ACCOUNTS,
    parameter int NUM_INSTRUMENTS = DEFAULT_INSTRUMENTS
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
    ptg_table_if.host          lookup_table
);

  function automatic int widest_entry();
    int width;
    width = TEMPLATE_WIDTH;
    if (SESSION_CONFIG_WIDTH > width) width = SESSION_CONFIG_WIDTH;
    if (CANCEL_IMAGE_WIDTH > width) width = CANCEL_IMAGE_WIDTH;
    if (INSTRUMENT_CONFIG_WIDTH > width) width = INSTRUMENT_CONFIG_WIDTH;
    if (ACCOUNT_CONFIG_WIDTH > width) width = ACCOUNT_CONFIG_WIDTH;
    if (REFERENCE_PRICE_WIDTH > width) width = REFERENCE_PRICE_WIDTH;
    return width;
  endfunction

  localparam int EntryWidth = widest_entry();

  // table ids as plain numbers, so that an id written by the host can be compared with them
  localparam logic [4:0] IdOrderTemplate = TABLE_ORDER_TEMPLATE;
  localparam logic [4:0] IdReportTemplate = TABLE_REPORT_TEMPLATE;
  localparam logic [4:0] IdSessionConfig = TABLE_SESSION_CONFIG;
  localparam logic [4:0] IdCancelImage = TABLE_CANCEL_IMAGE;
  localparam logic [4:0] IdInstrumentConfig = TABLE_INSTRUMENT_CONFIG;
  localparam logic [4:0] IdAccountConfig = TABLE_ACCOUNT_CONFIG;
  localparam logic [4:0] IdReferencePrice = TABLE_REFERENCE_PRICE;

  localparam int CountWidth = TABLE_INDEX_WIDTH + 1;
  localparam logic [CountWidth-1:0] TemplateEntries = CountWidth'(NUM_TEMPLATES);
  localparam logic [CountWidth-1:0] SessionEntries = CountWidth'(NUM_SESSIONS);
  localparam logic [CountWidth-1:0] CancelEntries = CountWidth'(NUM_LAYOUTS);
  localparam logic [CountWidth-1:0] InstrumentEntries = CountWidth'(NUM_INSTRUMENTS);
  localparam logic [CountWidth-1:0] AccountEntries = CountWidth'(NUM_ACCOUNTS);

  typedef logic [STAGING_WIDTH-1:0] staging_t;
  typedef logic [EntryWidth-1:0] entry_bits_t;

  typedef enum logic [1:0] {
    ACCESS_IDLE,
    ACCESS_START,
    ACCESS_REQUEST,
    ACCESS_FINISH
  } access_state_e;

  // staging window to entry
  // a write ignores the staging bits that are not fields of the entry, which lint reports as
  // unused function inputs
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic template_t template_from_staging(input staging_t window);
    template_t entry;
    entry.valid           = window[0];
    entry.kind            = window[3:1];
    entry.layout          = window[5:4];
    entry.type_offset     = window[11:6];
    entry.type_width_m1   = window[13:12];
    entry.type_big_endian = window[14];
    entry.min_length      = window[23:16];
    entry.max_length      = window[31:24];
    entry.type_value      = window[63:32];
    entry.price_scale     = window[95:64];
    entry.side_buy        = window[103:96];
    entry.side_sell       = window[111:104];
    entry.side_short      = window[119:112];
    for (int f = 0; f < NUM_FIELDS; f++) begin
      entry.fields[f] = window[128+32*(f/2)+16*(f%2)+:FIELD_DESC_WIDTH];
    end
    return entry;
  endfunction

  function automatic session_config_t session_from_staging(input staging_t window);
    session_config_t entry;
    entry.enable         = window[0];
    entry.layout         = window[2:1];
    entry.gcra_interval  = window[63:32];
    entry.gcra_tolerance = window[95:64];
    return entry;
  endfunction

  function automatic cancel_image_t cancel_from_staging(input staging_t window);
    cancel_image_t entry;
    entry.image          = window[WINDOW_WIDTH-1:0];
    entry.length         = window[519:512];
    entry.template_index = window[523:520];
    return entry;
  endfunction

  function automatic instrument_config_t instrument_from_staging(input staging_t window);
    instrument_config_t entry;
    entry.enable       = window[0];
    entry.restricted   = window[1];
    entry.collar_bps   = window[31:16];
    entry.max_quantity = window[63:32];
    return entry;
  endfunction

  function automatic account_config_t account_from_staging(input staging_t window);
    account_config_t entry;
    entry.enable                   = window[0];
    entry.ratio_enable             = window[1];
    entry.window_shift             = window[13:8];
    entry.max_notional             = window[95:32];
    entry.open_quantity_limit_buy  = window[127:96];
    entry.open_quantity_limit_sell = window[159:128];
    entry.open_notional_limit_buy  = window[223:160];
    entry.open_notional_limit_sell = window[287:224];
    entry.gcra_interval            = window[319:288];
    entry.gcra_tolerance           = window[351:320];
    entry.base_allowance           = window[367:352];
    entry.fill_ratio               = window[383:368];
    return entry;
  endfunction

  function automatic reference_price_t reference_from_staging(input staging_t window);
    reference_price_t entry;
    entry.valid = window[0];
    entry.price = signed'(window[95:32]);
    return entry;
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  function automatic entry_bits_t entry_from_staging(input logic [4:0] table_id,
                                                     input staging_t window);
    case (table_id)
      IdOrderTemplate, IdReportTemplate: return EntryWidth'(template_from_staging(window));
      IdSessionConfig: return EntryWidth'(session_from_staging(window));
      IdCancelImage: return EntryWidth'(cancel_from_staging(window));
      IdInstrumentConfig: return EntryWidth'(instrument_from_staging(window));
      IdAccountConfig: return EntryWidth'(account_from_staging(window));
      IdReferencePrice: return EntryWidth'(reference_from_staging(window));
      default: return '0;
    endcase
  endfunction

  // entry to staging window, zero beyond the fields
  function automatic staging_t template_to_staging(input template_t entry);
    staging_t window;
    window          = '0;
    window[0]       = entry.valid;
    window[3:1]     = entry.kind;
    window[5:4]     = entry.layout;
    window[11:6]    = entry.type_offset;
    window[13:12]   = entry.type_width_m1;
    window[14]      = entry.type_big_endian;
    window[23:16]   = entry.min_length;
    window[31:24]   = entry.max_length;
    window[63:32]   = entry.type_value;
    window[95:64]   = entry.price_scale;
    window[103:96]  = entry.side_buy;
    window[111:104] = entry.side_sell;
    window[119:112] = entry.side_short;
    for (int f = 0; f < NUM_FIELDS; f++) begin
      window[128+32*(f/2)+16*(f%2)+:FIELD_DESC_WIDTH] = entry.fields[f];
    end
    return window;
  endfunction

  function automatic staging_t session_to_staging(input session_config_t entry);
    staging_t window;
    window        = '0;
    window[0]     = entry.enable;
    window[2:1]   = entry.layout;
    window[63:32] = entry.gcra_interval;
    window[95:64] = entry.gcra_tolerance;
    return window;
  endfunction

  function automatic staging_t cancel_to_staging(input cancel_image_t entry);
    staging_t window;
    window                   = '0;
    window[WINDOW_WIDTH-1:0] = entry.image;
    window[519:512]          = entry.length;
    window[523:520]          = entry.template_index;
    return window;
  endfunction

  function automatic staging_t instrument_to_staging(input instrument_config_t entry);
    staging_t window;
    window        = '0;
    window[0]     = entry.enable;
    window[1]     = entry.restricted;
    window[31:16] = entry.collar_bps;
    window[63:32] = entry.max_quantity;
    return window;
  endfunction

  function automatic staging_t account_to_staging(input account_config_t entry);
    staging_t window;
    window          = '0;
    window[0]       = entry.enable;
    window[1]       = entry.ratio_enable;
    window[13:8]    = entry.window_shift;
    window[95:32]   = entry.max_notional;
    window[127:96]  = entry.open_quantity_limit_buy;
    window[159:128] = entry.open_quantity_limit_sell;
    window[223:160] = entry.open_notional_limit_buy;
    window[287:224] = entry.open_notional_limit_sell;
    window[319:288] = entry.gcra_interval;
    window[351:320] = entry.gcra_tolerance;
    window[367:352] = entry.base_allowance;
    window[383:368] = entry.fill_ratio;
    return window;
  endfunction

  function automatic staging_t reference_to_staging(input reference_price_t entry);
    staging_t window;
    window        = '0;
    window[0]     = entry.valid;
    window[95:32] = unsigned'(entry.price);
    return window;
  endfunction

  function automatic staging_t entry_to_staging(input logic [4:0] table_id,
                                                input entry_bits_t bits);
    case (table_id)
      IdOrderTemplate, IdReportTemplate:
      return template_to_staging(template_t'(bits[TEMPLATE_WIDTH-1:0]));
      IdSessionConfig: return session_to_staging(session_config_t'(bits[SESSION_CONFIG_WIDTH-1:0]));
      IdCancelImage: return cancel_to_staging(cancel_image_t'(bits[CANCEL_IMAGE_WIDTH-1:0]));
      IdInstrumentConfig:
      return instrument_to_staging(instrument_config_t'(bits[INSTRUMENT_CONFIG_WIDTH-1:0]));
      IdAccountConfig: return account_to_staging(account_config_t'(bits[ACCOUNT_CONFIG_WIDTH-1:0]));
      IdReferencePrice:
      return reference_to_staging(reference_price_t'(bits[REFERENCE_PRICE_WIDTH-1:0]));
      default: return '0;
    endcase
  endfunction

  // command checks
  logic [CountWidth-1:0] command_entries;

  always_comb begin
    case (command_table)
      IdOrderTemplate, IdReportTemplate: command_entries = TemplateEntries;
      IdSessionConfig: command_entries = SessionEntries;
      IdCancelImage: command_entries = CancelEntries;
      IdInstrumentConfig, IdReferencePrice: command_entries = InstrumentEntries;
      IdAccountConfig: command_entries = AccountEntries;
      default: command_entries = '0;
    endcase
  end

  logic [TABLE_INDEX_WIDTH-1:0] table_index_q;
  access_state_e state;

  assign busy = state != ACCESS_IDLE;
  assign command_error = busy || !init_done || CountWidth'(table_index_q) >= command_entries;

  // access in flight
  logic access_write;
  logic access_active;
  logic [4:0] access_table;
  logic [TABLE_INDEX_WIDTH-1:0] access_index;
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

  assign access_banked = access_table <= IdAccountConfig;
  assign access_flop = access_table <= IdCancelImage;
  assign held = access_write && access_banked && shadow_hold;
  assign execute = state == ACCESS_START && !held;
  assign inject_hit = inject_arm && inject_table == access_table;
  assign inject_taken = execute && access_write && inject_hit;
  assign target_bank = access_active && !access_write ? active_bank : !active_bank;
  assign flop_write = execute && access_flop && access_write;
  assign flop_read = execute && access_flop && !access_write;
  assign request_done = state == ACCESS_REQUEST && lookup_table.ack;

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
      access_table  <= IdOrderTemplate;
      access_index  <= '0;
    end else begin
      case (state)
        ACCESS_IDLE: begin
          if (command_valid) begin
            state         <= ACCESS_START;
            access_write  <= command_write;
            access_active <= command_active;
            access_table  <= command_table;
            access_index  <= table_index_q;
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
          if (lookup_table.ack) begin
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

  assign lookup_table.request    = request_q;
  assign lookup_table.write      = access_write;
  assign lookup_table.inject     = request_inject;
  assign lookup_table.bank       = request_bank;
  assign lookup_table.table_id   = table_e'(access_table);
  assign lookup_table.index      = access_index;
  assign lookup_table.write_data = STAGING_WIDTH'(write_entry);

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
    end else if (flop_write && access_table == IdOrderTemplate) begin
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
    end else if (flop_write && access_table == IdReportTemplate) begin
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
    end else if (flop_write && access_table == IdSessionConfig) begin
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
    end else if (flop_write && access_table == IdCancelImage) begin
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
      IdOrderTemplate: begin
        flop_bits   = EntryWidth'(order_template_entry[target_bank][template_slot]);
        flop_parity = order_template_parity[target_bank][template_slot];
      end
      IdReportTemplate: begin
        flop_bits   = EntryWidth'(report_template_entry[target_bank][template_slot]);
        flop_parity = report_template_parity[target_bank][template_slot];
      end
      IdSessionConfig: begin
        flop_bits   = EntryWidth'(session_entry[target_bank][session_slot]);
        flop_parity = session_parity[target_bank][session_slot];
      end
      IdCancelImage: begin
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
      read_entry       <= flop_read ? flop_bits : lookup_table.read_data[EntryWidth-1:0];
      read_flop        <= flop_read;
      read_parity      <= flop_parity;
      read_owner_error <= lookup_table.parity_error;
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
      staging_q      <= entry_to_staging(access_table, read_entry);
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
