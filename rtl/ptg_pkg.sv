package ptg_pkg;

  // stream geometry
  localparam int DATA_WIDTH = 64;
  localparam int KEEP_WIDTH = 8;
  localparam int BEAT_BYTES = 8;
  localparam int NUM_SESSIONS = 64;
  localparam int SESSION_WIDTH = 6;
  localparam int MAX_MSG_BYTES = 192;
  localparam int MAX_MSG_BEATS = 24;
  localparam int BEAT_INDEX_WIDTH = 5;
  localparam int BYTE_COUNT_WIDTH = 8;
  localparam int WINDOW_BYTES = 64;
  localparam int WINDOW_BEATS = 8;
  localparam int WINDOW_WIDTH = WINDOW_BYTES * 8;
  localparam int TIME_WIDTH = 64;
  localparam int PRICE_WIDTH = 64;
  localparam int QUANTITY_WIDTH = 32;
  localparam int CLORDID_WIDTH = 64;
  localparam int ACCOUNT_ID_WIDTH = 16;
  localparam int INSTRUMENT_ID_WIDTH = 16;
  localparam int NOTIONAL_WIDTH = 64;

  // default table sizes
  localparam int DEFAULT_ACCOUNTS = 4096;
  localparam int DEFAULT_INSTRUMENTS = 65536;
  localparam int DEFAULT_ORDERS = 65536;
  localparam int DEFAULT_POSITION_BUCKETS = 2048;
  localparam int POSITION_WAYS = 8;
  localparam int BOOK_WAYS = 8;
  localparam int DEFAULT_BOOK_BUCKETS = 8192;

  // order pipeline, in cycles after c0
  localparam int MSG_SPACING = 6;
  localparam int HOLD_CYCLES = 32;
  localparam int C_WINDOW = 8;
  localparam int C_KEYS = 14;
  localparam int C_CONFIG = 18;
  localparam int C_PRICE = 19;
  localparam int C_STATIC = 24;
  localparam int C_COMMIT = 25;
  localparam int C_VERDICT = 27;
  localparam int C_REF_READ = 15;
  localparam int K_REF = 14;
  localparam int MUL_SAT_LATENCY = 5;

  // commit scheduling
  localparam int COMMIT_SPACING = 2;
  localparam int T_R = 24;
  localparam int T_H = 4;
  localparam int HOST_VISIBLE_DELAY = 4;
  localparam int SHADOW_HOLD_CYCLES = 24;

  // generated cancels
  localparam int CANCEL_INTERVAL = 8;
  localparam int KILL_PASS_DELAY = 36;
  localparam int CANCEL_MAX_BEATS = WINDOW_BEATS;
  localparam int CANCEL_LAYOUT_LATENCY = 3;
  localparam int WAITING_BEATS_WIDTH = 8;
  // audit records of generated cancels that the cancel builder holds, and the audit FIFO's room
  localparam int CANCEL_RECORD_DEPTH = 4;
  localparam int CANCEL_PENDING_WIDTH = $clog2(CANCEL_RECORD_DEPTH) + 1;
  localparam int AUDIT_RECORD_DEPTH = 16;
  localparam int AUDIT_ROOM_WIDTH = $clog2(AUDIT_RECORD_DEPTH) + 1;

  // templates
  localparam int NUM_TEMPLATES = 16;
  localparam int TEMPLATE_INDEX_WIDTH = 4;
  localparam int NUM_FIELDS = 8;
  localparam int NUM_LAYOUTS = 4;
  localparam int LAYOUT_WIDTH = 2;
  localparam int MAX_FIELD_BYTES = 8;
  localparam int MAX_TYPE_BYTES = 4;

  typedef enum logic [2:0] {
    FIELD_ACCOUNT    = 3'd0,
    FIELD_INSTRUMENT = 3'd1,
    FIELD_CLORDID    = 3'd2,
    FIELD_SIDE       = 3'd3,
    FIELD_QUANTITY   = 3'd4,
    FIELD_PRICE      = 3'd5,
    FIELD_LENGTH     = 3'd6,
    FIELD_LOCATE     = 3'd7
  } field_e;

  typedef enum logic [2:0] {
    ORDER_NEW     = 3'd0,
    ORDER_CANCEL  = 3'd1,
    ORDER_REPLACE = 3'd2
  } order_kind_e;

  typedef enum logic [2:0] {
    REPORT_NEW_ACK     = 3'd0,
    REPORT_FILL        = 3'd1,
    REPORT_CANCEL      = 3'd2,
    REPORT_REJECT      = 3'd3,
    REPORT_REPLACE_ACK = 3'd4,
    REPORT_REPLACE_REJ = 3'd5,
    REPORT_CANCEL_REJ  = 3'd6
  } report_kind_e;

  localparam int NUM_REPORT_KINDS = 7;

  typedef enum logic [1:0] {
    SIDE_BUY   = 2'd0,
    SIDE_SELL  = 2'd1,
    SIDE_SHORT = 2'd2
  } side_e;

  // reason codes, lowest code wins when several checks fail
  typedef enum logic [7:0] {
    REASON_NONE             = 8'd0,
    REASON_FRAMING          = 8'd1,
    REASON_TRUNCATED        = 8'd2,
    REASON_LENGTH           = 8'd3,
    REASON_TEMPLATE         = 8'd4,
    REASON_SESSION          = 8'd5,
    REASON_KILLED           = 8'd6,
    REASON_PARITY           = 8'd7,
    REASON_FIELD            = 8'd8,
    REASON_ACCOUNT          = 8'd9,
    REASON_INSTRUMENT       = 8'd10,
    REASON_RESTRICTED       = 8'd11,
    REASON_MAX_QUANTITY     = 8'd12,
    REASON_MAX_NOTIONAL     = 8'd13,
    REASON_COLLAR           = 8'd14,
    REASON_SHORT_LOCATE     = 8'd15,
    REASON_DUPLICATE        = 8'd16,
    REASON_UNKNOWN_ORDER    = 8'd17,
    REASON_REPLACE_PENDING  = 8'd18,
    REASON_REPLACE_MISMATCH = 8'd19,
    REASON_BOOK_FULL        = 8'd20,
    REASON_POSITION_FULL    = 8'd21,
    REASON_SHORT_SELL       = 8'd22,
    REASON_EXPOSURE         = 8'd23,
    REASON_SESSION_THROTTLE = 8'd24,
    REASON_ACCOUNT_THROTTLE = 8'd25,
    REASON_RATIO            = 8'd26
  } reason_e;

  localparam int NUM_REASONS = 27;
  localparam int REASON_VECTOR_WIDTH = 32;
  typedef logic [REASON_VECTOR_WIDTH-1:0] reason_vector_t;

  // table identifiers for host access and parity reporting
  typedef enum logic [4:0] {
    TABLE_ORDER_TEMPLATE    = 5'd0,
    TABLE_REPORT_TEMPLATE   = 5'd1,
    TABLE_SESSION_CONFIG    = 5'd2,
    TABLE_CANCEL_IMAGE      = 5'd3,
    TABLE_INSTRUMENT_CONFIG = 5'd4,
    TABLE_ACCOUNT_CONFIG    = 5'd5,
    TABLE_REFERENCE_PRICE   = 5'd6,
    TABLE_ACCOUNT_EXPOSURE  = 5'd7,
    TABLE_POSITION          = 5'd8,
    TABLE_ORDER_STORE       = 5'd9,
    TABLE_ACCOUNT_THROTTLE  = 5'd10,
    TABLE_SESSION_THROTTLE  = 5'd11,
    TABLE_BOOK_INDEX        = 5'd12,
    TABLE_SCOPE_LIST        = 5'd13,
    TABLE_FREE_LIST         = 5'd14,
    TABLE_CANCEL_MARKS      = 5'd15
  } table_e;

  localparam int NUM_TABLES = 16;
  localparam int TABLE_INDEX_WIDTH = 20;
  localparam int STAGING_WORDS = 20;
  localparam int STAGING_WIDTH = STAGING_WORDS * 32;

  // template layout
  typedef struct packed {
    logic       big_endian;
    logic [2:0] width_m1;
    logic [5:0] offset;
    logic       present;
  } field_desc_t;

  localparam int FIELD_DESC_WIDTH = $bits(field_desc_t);

  typedef struct packed {
    field_desc_t [NUM_FIELDS-1:0] fields;
    logic [7:0]                   side_short;
    logic [7:0]                   side_sell;
    logic [7:0]                   side_buy;
    logic [31:0]                  price_scale;
    logic [31:0]                  type_value;
    logic [7:0]                   max_length;
    logic [7:0]                   min_length;
    logic                         type_big_endian;
    logic [1:0]                   type_width_m1;
    logic [5:0]                   type_offset;
    logic [LAYOUT_WIDTH-1:0]      layout;
    logic [2:0]                   kind;
    logic                         valid;
  } template_t;

  localparam int TEMPLATE_WIDTH = $bits(template_t);

  typedef struct packed {
    logic [31:0]             gcra_tolerance;
    logic [31:0]             gcra_interval;
    logic [LAYOUT_WIDTH-1:0] layout;
    logic                    enable;
  } session_config_t;

  localparam int SESSION_CONFIG_WIDTH = $bits(session_config_t);

  typedef struct packed {
    logic [TEMPLATE_INDEX_WIDTH-1:0] template_index;
    logic [7:0]                      length;
    logic [WINDOW_WIDTH-1:0]         image;
  } cancel_image_t;

  localparam int CANCEL_IMAGE_WIDTH = $bits(cancel_image_t);

  typedef struct packed {
    logic [QUANTITY_WIDTH-1:0] max_quantity;
    logic [15:0]               collar_bps;
    logic                      restricted;
    logic                      enable;
  } instrument_config_t;

  localparam int INSTRUMENT_CONFIG_WIDTH = $bits(instrument_config_t);

  typedef struct packed {
    logic [15:0]               fill_ratio;
    logic [15:0]               base_allowance;
    logic [31:0]               gcra_tolerance;
    logic [31:0]               gcra_interval;
    logic [NOTIONAL_WIDTH-1:0] open_notional_limit_sell;
    logic [NOTIONAL_WIDTH-1:0] open_notional_limit_buy;
    logic [QUANTITY_WIDTH-1:0] open_quantity_limit_sell;
    logic [QUANTITY_WIDTH-1:0] open_quantity_limit_buy;
    logic [NOTIONAL_WIDTH-1:0] max_notional;
    logic [5:0]                window_shift;
    logic                      ratio_enable;
    logic                      enable;
  } account_config_t;

  localparam int ACCOUNT_CONFIG_WIDTH = $bits(account_config_t);

  typedef struct packed {
    logic signed [PRICE_WIDTH-1:0] price;
    logic                          valid;
  } reference_price_t;

  localparam int REFERENCE_PRICE_WIDTH = $bits(reference_price_t);

  // state tables
  localparam int OPEN_QUANTITY_WIDTH = 48;
  localparam int SLOT_WIDTH = 16;
  localparam int POSITION_INDEX_WIDTH = 14;
  localparam int LIVE_COUNT_WIDTH = 16;

  typedef logic [SLOT_WIDTH-1:0] slot_t;

  typedef struct packed {
    logic [NOTIONAL_WIDTH-1:0]      open_notional_sell;
    logic [NOTIONAL_WIDTH-1:0]      open_notional_buy;
    logic [OPEN_QUANTITY_WIDTH-1:0] open_quantity_sell;
    logic [OPEN_QUANTITY_WIDTH-1:0] open_quantity_buy;
  } account_exposure_t;

  localparam int ACCOUNT_EXPOSURE_WIDTH = $bits(account_exposure_t);

  typedef struct packed {
    logic [LIVE_COUNT_WIDTH-1:0]    live_count;
    logic [OPEN_QUANTITY_WIDTH-1:0] open_sell_quantity;
    logic signed [63:0]             net_position;
    logic [INSTRUMENT_ID_WIDTH-1:0] instrument;
    logic [ACCOUNT_ID_WIDTH-1:0]    account;
    logic                           valid;
  } position_t;

  localparam int POSITION_ENTRY_WIDTH = $bits(position_t);

  typedef struct packed {
    logic [NOTIONAL_WIDTH-1:0]      pending_notional;
    logic signed [PRICE_WIDTH-1:0]  pending_price;
    logic [QUANTITY_WIDTH-1:0]      pending_quantity;
    logic                           pending_valid;
    logic [NOTIONAL_WIDTH-1:0]      open_notional;
    logic signed [PRICE_WIDTH-1:0]  price;
    logic [QUANTITY_WIDTH-1:0]      open_quantity;
    side_e                          side;
    logic [INSTRUMENT_ID_WIDTH-1:0] instrument;
    logic [ACCOUNT_ID_WIDTH-1:0]    account;
    logic [CLORDID_WIDTH-1:0]       clordid;
    logic [SESSION_WIDTH-1:0]       session;
    logic                           ended;
    logic                           live;
  } order_entry_t;

  localparam int ORDER_ENTRY_WIDTH = $bits(order_entry_t);

  // one way of a book index bucket
  typedef struct packed {
    slot_t                    slot;
    logic [CLORDID_WIDTH-1:0] clordid;
    logic [SESSION_WIDTH-1:0] session;
    logic                     valid;
  } book_way_t;

  localparam int BOOK_WAY_WIDTH = $bits(book_way_t);

  // scope-list link or head, empty when valid is clear
  typedef struct packed {
    logic  valid;
    slot_t slot;
  } link_t;

  localparam int LINK_WIDTH = $bits(link_t);

  typedef struct packed {
    link_t account_prev;
    link_t account_next;
    link_t session_prev;
    link_t session_next;
  } scope_links_t;

  // throttle state, the ratio window counting only while ratio_valid is set
  typedef struct packed {
    logic        ratio_valid;
    logic [63:0] ratio_window;
    logic [31:0] ratio_credits;
    logic [63:0] gcra_tat;
  } account_throttle_t;

  localparam int ACCOUNT_THROTTLE_WIDTH = $bits(account_throttle_t);
  localparam int SESSION_THROTTLE_WIDTH = TIME_WIDTH;
  localparam int RATIO_CREDIT_WIDTH = 32;

  // operations in commit order
  typedef enum logic [1:0] {
    SOURCE_ORDER  = 2'd0,
    SOURCE_REPORT = 2'd1,
    SOURCE_HOST   = 2'd2
  } source_e;

  localparam int HOST_COMMIT_AFTER_REQUEST = 2;
  localparam int REPORT_QUEUE_DEPTH = 4;

  // kill control register fields
  typedef enum logic [1:0] {
    KILL_GLOBAL  = 2'd0,
    KILL_SESSION = 2'd1,
    KILL_ACCOUNT = 2'd2
  } kill_scope_e;

  localparam int KILL_VISIBLE_DELAY = 4;
  localparam int KILL_SAMPLE_CYCLE = C_KEYS;

  // reject notice and audit formats
  localparam int NOTICE_BEATS = 3;
  localparam int AUDIT_BEATS = 5;

  typedef enum logic [1:0] {
    AUDIT_ORDER  = 2'd0,
    AUDIT_CANCEL = 2'd1
  } audit_type_e;

endpackage
