package ptg_table_layout_pkg;
  import ptg_pkg::*;

  // widest entry of any table, the width of an entry between the owners and the staging window
  function automatic int widest_entry();
    int width;
    width = TEMPLATE_WIDTH;
    if (SESSION_CONFIG_WIDTH > width) width = SESSION_CONFIG_WIDTH;
    if (CANCEL_IMAGE_WIDTH > width) width = CANCEL_IMAGE_WIDTH;
    if (INSTRUMENT_CONFIG_WIDTH > width) width = INSTRUMENT_CONFIG_WIDTH;
    if (ACCOUNT_CONFIG_WIDTH > width) width = ACCOUNT_CONFIG_WIDTH;
    if (REFERENCE_PRICE_WIDTH > width) width = REFERENCE_PRICE_WIDTH;
    if (ACCOUNT_EXPOSURE_WIDTH > width) width = ACCOUNT_EXPOSURE_WIDTH;
    if (POSITION_ENTRY_WIDTH > width) width = POSITION_ENTRY_WIDTH;
    if (ORDER_ENTRY_WIDTH > width) width = ORDER_ENTRY_WIDTH;
    if (BOOK_WAY_WIDTH > width) width = BOOK_WAY_WIDTH;
    if ($bits(scope_links_t) > width) width = $bits(scope_links_t);
    if (ACCOUNT_THROTTLE_WIDTH > width) width = ACCOUNT_THROTTLE_WIDTH;
    if (SESSION_THROTTLE_WIDTH > width) width = SESSION_THROTTLE_WIDTH;
    return width;
  endfunction

  localparam int TABLE_ENTRY_WIDTH = widest_entry();

  // table ids as plain numbers, so that an id written by the host can be compared with them
  localparam logic [4:0] ID_ORDER_TEMPLATE = TABLE_ORDER_TEMPLATE;
  localparam logic [4:0] ID_REPORT_TEMPLATE = TABLE_REPORT_TEMPLATE;
  localparam logic [4:0] ID_SESSION_CONFIG = TABLE_SESSION_CONFIG;
  localparam logic [4:0] ID_CANCEL_IMAGE = TABLE_CANCEL_IMAGE;
  localparam logic [4:0] ID_INSTRUMENT_CONFIG = TABLE_INSTRUMENT_CONFIG;
  localparam logic [4:0] ID_ACCOUNT_CONFIG = TABLE_ACCOUNT_CONFIG;
  localparam logic [4:0] ID_REFERENCE_PRICE = TABLE_REFERENCE_PRICE;
  localparam logic [4:0] ID_ACCOUNT_EXPOSURE = TABLE_ACCOUNT_EXPOSURE;
  localparam logic [4:0] ID_POSITION = TABLE_POSITION;
  localparam logic [4:0] ID_ORDER_STORE = TABLE_ORDER_STORE;
  localparam logic [4:0] ID_ACCOUNT_THROTTLE = TABLE_ACCOUNT_THROTTLE;
  localparam logic [4:0] ID_SESSION_THROTTLE = TABLE_SESSION_THROTTLE;
  localparam logic [4:0] ID_BOOK_INDEX = TABLE_BOOK_INDEX;
  localparam logic [4:0] ID_SCOPE_LIST = TABLE_SCOPE_LIST;

  // Flop tables are read and written through registered one-hot row selects, one copy per
  // SELECT_FANOUT bits of an entry, so that no select drives more than SELECT_FANOUT loads.
  localparam int SELECT_FANOUT = 64;
  localparam int SELECT_CHUNKS = (TABLE_ENTRY_WIDTH + SELECT_FANOUT - 1) / SELECT_FANOUT;

  typedef logic [SELECT_CHUNKS*SELECT_FANOUT-1:0] select_mask_t;

  // row mask, every bit of chunk c taken from the select copy of chunk c
  function automatic select_mask_t select_mask(input logic [SELECT_CHUNKS-1:0] column);
    select_mask_t mask;
    for (int chunk = 0; chunk < SELECT_CHUNKS; chunk++) begin
      mask[chunk*SELECT_FANOUT+:SELECT_FANOUT] = {SELECT_FANOUT{column[chunk]}};
    end
    return mask;
  endfunction

  typedef logic [STAGING_WIDTH-1:0] staging_t;
  typedef logic [TABLE_ENTRY_WIDTH-1:0] entry_bits_t;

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

  function automatic account_exposure_t exposure_from_staging(input staging_t window);
    account_exposure_t entry;
    entry.open_quantity_buy  = window[47:0];
    entry.open_quantity_sell = window[111:64];
    entry.open_notional_buy  = window[191:128];
    entry.open_notional_sell = window[255:192];
    return entry;
  endfunction

  function automatic position_t position_from_staging(input staging_t window);
    position_t entry;
    entry.valid              = window[0];
    entry.account            = window[31:16];
    entry.instrument         = window[47:32];
    entry.live_count         = window[63:48];
    entry.net_position       = signed'(window[127:64]);
    entry.open_sell_quantity = window[175:128];
    return entry;
  endfunction

  // the ratio fields are cleared for a gate built without the ratio window
  function automatic account_throttle_t account_throttle_from_staging(input staging_t window,
                                                                      input logic ratio_en);
    account_throttle_t entry;
    entry.gcra_tat      = window[63:0];
    entry.ratio_window  = ratio_en ? window[127:64] : '0;
    entry.ratio_credits = ratio_en ? window[159:128] : '0;
    entry.ratio_valid   = ratio_en && window[160];
    return entry;
  endfunction

  function automatic logic [SESSION_THROTTLE_WIDTH-1:0] session_throttle_from_staging(
      input staging_t window);
    return window[SESSION_THROTTLE_WIDTH-1:0];
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  function automatic entry_bits_t entry_from_staging(input logic [4:0] table_id,
                                                     input staging_t window, input logic ratio_en);
    case (table_id)
      ID_ORDER_TEMPLATE, ID_REPORT_TEMPLATE:
      return TABLE_ENTRY_WIDTH'(template_from_staging(window));
      ID_SESSION_CONFIG: return TABLE_ENTRY_WIDTH'(session_from_staging(window));
      ID_CANCEL_IMAGE: return TABLE_ENTRY_WIDTH'(cancel_from_staging(window));
      ID_INSTRUMENT_CONFIG: return TABLE_ENTRY_WIDTH'(instrument_from_staging(window));
      ID_ACCOUNT_CONFIG: return TABLE_ENTRY_WIDTH'(account_from_staging(window));
      ID_REFERENCE_PRICE: return TABLE_ENTRY_WIDTH'(reference_from_staging(window));
      ID_ACCOUNT_EXPOSURE: return TABLE_ENTRY_WIDTH'(exposure_from_staging(window));
      ID_POSITION: return TABLE_ENTRY_WIDTH'(position_from_staging(window));
      ID_ACCOUNT_THROTTLE:
      return TABLE_ENTRY_WIDTH'(account_throttle_from_staging(window, ratio_en));
      ID_SESSION_THROTTLE: return TABLE_ENTRY_WIDTH'(session_throttle_from_staging(window));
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

  function automatic staging_t exposure_to_staging(input account_exposure_t entry);
    staging_t window;
    window          = '0;
    window[47:0]    = entry.open_quantity_buy;
    window[111:64]  = entry.open_quantity_sell;
    window[191:128] = entry.open_notional_buy;
    window[255:192] = entry.open_notional_sell;
    return window;
  endfunction

  function automatic staging_t position_to_staging(input position_t entry);
    staging_t window;
    window          = '0;
    window[0]       = entry.valid;
    window[31:16]   = entry.account;
    window[47:32]   = entry.instrument;
    window[63:48]   = entry.live_count;
    window[127:64]  = unsigned'(entry.net_position);
    window[175:128] = entry.open_sell_quantity;
    return window;
  endfunction

  function automatic staging_t order_to_staging(input order_entry_t entry);
    staging_t window;
    window          = '0;
    window[0]       = entry.live;
    window[1]       = entry.ended;
    window[3:2]     = entry.side;
    window[4]       = entry.pending_valid;
    window[13:8]    = entry.session;
    window[31:16]   = entry.account;
    window[47:32]   = entry.instrument;
    window[127:64]  = entry.clordid;
    window[159:128] = entry.open_quantity;
    window[223:160] = unsigned'(entry.price);
    window[287:224] = entry.open_notional;
    window[319:288] = entry.pending_quantity;
    window[383:320] = unsigned'(entry.pending_price);
    window[447:384] = entry.pending_notional;
    return window;
  endfunction

  function automatic staging_t way_to_staging(input book_way_t entry);
    staging_t window;
    window        = '0;
    window[0]     = entry.valid;
    window[13:8]  = entry.session;
    window[31:16] = entry.slot;
    window[95:32] = entry.clordid;
    return window;
  endfunction

  function automatic staging_t link_to_staging(input link_t entry);
    staging_t window;
    window = '0;
    window[LINK_WIDTH-1:0] = entry;
    return window;
  endfunction

  function automatic staging_t links_to_staging(input scope_links_t entry);
    staging_t window;
    window = '0;
    window[LINK_WIDTH-1:0] = entry.session_next;
    window[32+:LINK_WIDTH] = entry.session_prev;
    window[64+:LINK_WIDTH] = entry.account_next;
    window[96+:LINK_WIDTH] = entry.account_prev;
    return window;
  endfunction

  function automatic staging_t account_throttle_to_staging(input account_throttle_t entry);
    staging_t window;
    window          = '0;
    window[63:0]    = entry.gcra_tat;
    window[127:64]  = entry.ratio_window;
    window[159:128] = entry.ratio_credits;
    window[160]     = entry.ratio_valid;
    return window;
  endfunction

  function automatic staging_t session_throttle_to_staging(
      input logic [SESSION_THROTTLE_WIDTH-1:0] tat);
    staging_t window;
    window = '0;
    window[SESSION_THROTTLE_WIDTH-1:0] = tat;
    return window;
  endfunction

  function automatic staging_t entry_to_staging(input logic [4:0] table_id, input logic head,
                                                input entry_bits_t bits);
    case (table_id)
      ID_ORDER_TEMPLATE, ID_REPORT_TEMPLATE:
      return template_to_staging(template_t'(bits[TEMPLATE_WIDTH-1:0]));
      ID_SESSION_CONFIG:
      return session_to_staging(session_config_t'(bits[SESSION_CONFIG_WIDTH-1:0]));
      ID_CANCEL_IMAGE: return cancel_to_staging(cancel_image_t'(bits[CANCEL_IMAGE_WIDTH-1:0]));
      ID_INSTRUMENT_CONFIG:
      return instrument_to_staging(instrument_config_t'(bits[INSTRUMENT_CONFIG_WIDTH-1:0]));
      ID_ACCOUNT_CONFIG:
      return account_to_staging(account_config_t'(bits[ACCOUNT_CONFIG_WIDTH-1:0]));
      ID_REFERENCE_PRICE:
      return reference_to_staging(reference_price_t'(bits[REFERENCE_PRICE_WIDTH-1:0]));
      ID_ACCOUNT_EXPOSURE:
      return exposure_to_staging(account_exposure_t'(bits[ACCOUNT_EXPOSURE_WIDTH-1:0]));
      ID_POSITION: return position_to_staging(position_t'(bits[POSITION_ENTRY_WIDTH-1:0]));
      ID_ORDER_STORE: return order_to_staging(order_entry_t'(bits[ORDER_ENTRY_WIDTH-1:0]));
      ID_ACCOUNT_THROTTLE:
      return account_throttle_to_staging(account_throttle_t'(bits[ACCOUNT_THROTTLE_WIDTH-1:0]));
      ID_SESSION_THROTTLE: return session_throttle_to_staging(bits[SESSION_THROTTLE_WIDTH-1:0]);
      ID_BOOK_INDEX: return way_to_staging(book_way_t'(bits[BOOK_WAY_WIDTH-1:0]));
      ID_SCOPE_LIST:
      return head ? link_to_staging(
          link_t'(bits[LINK_WIDTH-1:0])
      ) : links_to_staging(
          scope_links_t'(bits[$bits(scope_links_t)-1:0])
      );
      default: return '0;
    endcase
  endfunction

endpackage
