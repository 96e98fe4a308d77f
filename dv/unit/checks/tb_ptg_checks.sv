module tb_ptg_checks;
  import ptg_pkg::*;

  localparam int RandomMessages = 40_000;
  localparam int FailPrintLimit = 20;
  localparam int unsigned DefaultSeed = 32'd24_601;
  localparam longint unsigned FirstStart = 20;
  localparam longint unsigned Spacing = 64'(MSG_SPACING);

  localparam logic signed [63:0] PriceMax = 64'sh7fff_ffff_ffff_ffff;
  localparam logic signed [63:0] PriceMin = 64'sh8000_0000_0000_0000;
  localparam logic [63:0] NotionalMax = 64'h7fff_ffff_ffff_ffff;
  localparam logic [15:0] BpsMax = 16'hffff;

  // offsets from c0
  localparam longint unsigned KeyOffset = 64'(C_KEYS);
  localparam longint unsigned ConfigOffset = 64'(C_CONFIG);
  localparam longint unsigned PriceOffset = 64'(C_PRICE);
  localparam longint unsigned DoneOffset = 64'(C_STATIC);
  localparam longint unsigned CheckOffset = 64'(C_COMMIT);

  logic clk;
  logic rst_n;

  ptg_record_if record ();
  ptg_config_if config_bus ();
  ptg_frame_if frame ();
  ptg_kill_if kill ();
  ptg_parity_if parity ();
  ptg_check_if check ();

  ptg_checks u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .record   (record),
      .config_in(config_bus),
      .frame    (frame),
      .kill     (kill),
      .parity   (parity),
      .check    (check)
  );

  // The bench plays the kill unit: the account kill answers the account the checks ask for, and
  // only the account of the message in its key cycle has a defined bit.
  logic [ACCOUNT_ID_WIDTH-1:0] kill_target;
  logic kill_target_bit;
  logic kill_noise_bit;

  assign kill.account_kill = kill.account == kill_target ? kill_target_bit : kill_noise_bit;

  initial clk = 1'b0;
  always #1.28 clk = ~clk;

  typedef struct {
    longint unsigned               start;
    logic [SESSION_WIDTH-1:0]      session;
    logic [TIME_WIDTH-1:0]         timestamp;
    logic                          bank;
    logic                          matched;
    logic [3:0]                    template_index;
    logic [2:0]                    kind;
    logic                          template_parity_error;
    logic                          session_parity_error;
    logic                          session_enable;
    logic [1:0]                    layout;
    logic                          truncated;
    logic [7:0]                    min_length;
    logic [7:0]                    max_length;
    logic                          length_present;
    logic [8:0]                    length_value;
    logic [7:0]                    present;
    logic [15:0]                   account;
    logic                          account_in_range;
    logic [15:0]                   instrument;
    logic                          instrument_in_range;
    logic [63:0]                   clordid;
    side_e                         side;
    logic                          side_valid;
    logic [31:0]                   quantity;
    logic                          quantity_valid;
    logic                          locate;
    logic signed [PRICE_WIDTH-1:0] price;
    logic                          price_saturated;
    instrument_config_t            instrument_config;
    logic                          instrument_parity_error;
    account_config_t               account_config;
    logic                          account_parity_error;
    reference_price_t              reference;
    logic                          reference_parity_error;
    logic [7:0]                    byte_count;
    logic                          fault;
    logic                          global_kill;
    logic [NUM_SESSIONS-1:0]       session_kill;
    logic                          account_kill;
  } message_t;

  typedef struct {
    reason_vector_t               fail;
    logic [SESSION_WIDTH-1:0]     session;
    logic [TIME_WIDTH-1:0]        timestamp;
    logic                         matched;
    logic [3:0]                   template_index;
    logic [2:0]                   kind;
    logic [7:0]                   byte_count;
    logic [63:0]                  clordid;
    logic [15:0]                  account;
    logic [15:0]                  instrument;
    side_e                        side;
    logic [31:0]                  quantity;
    logic signed [63:0]           price;
    logic [63:0]                  notional;
    logic                         parity_event;
    table_e                       parity_table;
    logic [TABLE_INDEX_WIDTH-1:0] parity_index;
  } result_t;

  // stimulus classes that must each be issued at least once
  typedef enum int {
    BinCollarEqual,
    BinCollarOneAbove,
    BinCollarOneBelow,
    BinCollarPass,
    BinCollarFail,
    BinReferenceInvalid,
    BinReferenceMax,
    BinReferenceNegativeMax,
    BinReferenceMin,
    BinReferenceZero,
    BinBpsZero,
    BinBpsMax,
    BinPriceZero,
    BinPriceNegative,
    BinPriceMax,
    BinPriceNegativeMax,
    BinNotionalEqual,
    BinNotionalOneAbove,
    BinNotionalSaturated,
    BinNotionalLimitHuge,
    BinParityTemplate,
    BinParitySession,
    BinParityInstrument,
    BinParityAccount,
    BinParityReference,
    BinCancel,
    BinUnmatched,
    BinFault,
    BinBackToBack,
    BinKilledGlobal,
    BinKilledSession,
    BinKilledAccount,
    BinKillAccountIgnored,
    BinCount
  } bin_e;

  int unsigned bin_hits[BinCount];
  int unsigned reason_hits[NUM_REASONS];
  int unsigned reason_first[NUM_REASONS];

  message_t messages[$];
  int message_at_key[longint unsigned];
  int message_at_config[longint unsigned];
  int message_at_price[longint unsigned];
  int message_at_done[longint unsigned];
  int message_at_check[longint unsigned];

  int unsigned failed;
  int unsigned compared;
  int unsigned model_failed;
  longint unsigned cycle;

  function automatic logic [63:0] random_bits(input int unsigned width);
    logic [63:0] value;
    value = {$urandom, $urandom};
    if (width < 64) value &= (64'd1 << width) - 64'd1;
    return value;
  endfunction

  function automatic logic chance(input int unsigned percent);
    return $urandom_range(99, 0) < percent;
  endfunction

  // reference model, wide arithmetic throughout
  function automatic logic [63:0] model_notional(input logic signed [63:0] price,
                                                 input logic [31:0] quantity);
    logic [127:0] magnitude;
    logic [127:0] full;
    magnitude = price < 0 ? 128'(-(129'(price))) : 128'(price);
    full = magnitude * 128'(quantity);
    return full > 128'(NotionalMax) ? NotionalMax : full[63:0];
  endfunction

  function automatic logic model_collar_exceeded(
      input logic signed [63:0] price, input logic signed [63:0] reference, input logic [15:0] bps);
    logic signed [159:0] distance;
    logic signed [159:0] scale;
    distance = 160'(price) - 160'(reference);
    if (distance < 0) distance = -distance;
    scale = 160'(reference);
    if (scale < 0) scale = -scale;
    return distance * 160'sd10000 > scale * $signed(160'(bps));
  endfunction

  function automatic result_t model(input message_t message);
    result_t result;
    logic order;
    logic cancel;
    logic account_used;
    logic instrument_used;
    logic required;
    logic template_bad;
    logic session_bad;
    logic instrument_bad;
    logic account_bad;
    logic reference_bad;
    logic signed [63:0] price;
    logic [31:0] quantity;

    order = message.matched && (message.kind == 3'd0 || message.kind == 3'd2);
    cancel = message.matched && message.kind == 3'd1;
    account_used = order && message.present[0] && message.account_in_range;
    instrument_used = order && message.present[1] && message.instrument_in_range;
    required = &message.present[5:0];
    price = message.matched && message.present[5] ? message.price : 64'sd0;
    quantity = message.matched && message.present[4] ? message.quantity : 32'd0;

    template_bad = message.matched && message.template_parity_error;
    session_bad = message.session_parity_error;
    instrument_bad = instrument_used && message.instrument_parity_error;
    account_bad = account_used && message.account_parity_error;
    reference_bad = instrument_used && message.reference_parity_error;

    result.fail = '0;
    result.fail[1] = message.fault;
    result.fail[2] = message.matched && message.truncated;
    result.fail[3] = message.matched && (message.byte_count < message.min_length
        || message.byte_count > message.max_length
        || (message.length_present && message.length_value != 9'(message.byte_count)));
    result.fail[4] = !message.matched;
    result.fail[5] = !message.session_enable;
    result.fail[7] = template_bad || session_bad || instrument_bad || account_bad || reference_bad;
    result.fail[8] = (cancel && !message.present[2]) || (order && (!required
        || !message.account_in_range || !message.instrument_in_range || !message.side_valid
        || !message.quantity_valid || message.price_saturated));
    result.fail[9] = account_used && !message.account_config.enable;
    result.fail[10] = instrument_used && !message.instrument_config.enable;
    result.fail[11] = instrument_used && message.instrument_config.restricted;
    result.fail[12] = instrument_used && quantity > message.instrument_config.max_quantity;
    result.notional = model_notional(price, quantity);
    result.fail[13] = account_used && result.notional > message.account_config.max_notional;
    result.fail[14] = instrument_used &&
        (!message.reference.valid || model_collar_exceeded(price, message.reference.price,
                                                           message.instrument_config.collar_bps));
    result.fail[15] = order && message.side_valid && message.side == SIDE_SHORT && !message.locate;
    result.fail[6] = order && (message.global_kill || message.session_kill[message.session]
        || (message.present[0] && message.account_in_range && message.account_kill));

    result.session = message.session;
    result.timestamp = message.timestamp;
    result.matched = message.matched && !message.fault;
    result.template_index = result.matched ? message.template_index : 4'd0;
    result.kind = result.matched ? message.kind : 3'd0;
    result.byte_count = message.fault ? 8'd0 : message.byte_count;
    result.clordid = result.matched && message.present[2] ? message.clordid : 64'd0;
    result.account = message.matched && message.present[0] ? message.account : 16'd0;
    result.instrument = message.matched && message.present[1] ? message.instrument : 16'd0;
    result.side = message.matched && message.present[3] ? message.side : SIDE_BUY;
    result.quantity = quantity;
    result.price = price;

    result.parity_event = result.fail[7];
    result.parity_table = TABLE_REFERENCE_PRICE;
    result.parity_index = 20'(message.instrument);
    if (template_bad) begin
      result.parity_table = TABLE_ORDER_TEMPLATE;
      result.parity_index = 20'(message.template_index);
    end else if (session_bad) begin
      result.parity_table = TABLE_SESSION_CONFIG;
      result.parity_index = 20'(message.session);
    end else if (instrument_bad) begin
      result.parity_table = TABLE_INSTRUMENT_CONFIG;
      result.parity_index = 20'(message.instrument);
    end else if (account_bad) begin
      result.parity_table = TABLE_ACCOUNT_CONFIG;
      result.parity_index = 20'(message.account);
    end

    // a framing fault uses only the session entry
    if (message.fault) begin
      result.parity_event = session_bad;
      result.parity_table = TABLE_SESSION_CONFIG;
      result.parity_index = 20'(message.session);
    end
    return result;
  endfunction

  // stimulus
  function automatic message_t clean_order();
    message_t message;
    message.start = 0;
    message.session = 6'($urandom);
    message.timestamp = {$urandom, $urandom};
    message.bank = 1'($urandom);
    message.matched = 1'b1;
    message.template_index = 4'($urandom);
    message.kind = $urandom_range(1, 0) != 0 ? 3'd0 : 3'd2;
    message.template_parity_error = 1'b0;
    message.session_parity_error = 1'b0;
    message.session_enable = 1'b1;
    message.layout = 2'($urandom);
    message.truncated = 1'b0;
    message.byte_count = 8'($urandom_range(64, 24));
    message.min_length = 8'd1;
    message.max_length = 8'd192;
    message.length_present = 1'b0;
    message.length_value = 9'(message.byte_count);
    message.present = 8'h3f;
    message.account = 16'($urandom);
    message.account_in_range = 1'b1;
    message.instrument = 16'($urandom);
    message.instrument_in_range = 1'b1;
    message.clordid = {$urandom, $urandom};
    message.side = SIDE_BUY;
    message.side_valid = 1'b1;
    message.quantity = 32'd1;
    message.quantity_valid = 1'b1;
    message.locate = 1'b0;
    message.price = 64'sd0;
    message.price_saturated = 1'b0;
    message.instrument_config = '0;
    message.instrument_config.enable = 1'b1;
    message.instrument_config.max_quantity = 32'hffff_ffff;
    message.instrument_config.collar_bps = BpsMax;
    message.instrument_parity_error = 1'b0;
    message.account_config = '0;
    message.account_config.enable = 1'b1;
    message.account_config.max_notional = 64'hffff_ffff_ffff_ffff;
    message.account_parity_error = 1'b0;
    message.reference.valid = 1'b1;
    message.reference.price = 64'sd0;
    message.reference_parity_error = 1'b0;
    message.fault = 1'b0;
    message.global_kill = 1'b0;
    message.session_kill = '0;
    message.account_kill = 1'b0;
    return message;
  endfunction

  logic signed [63:0] corner_price[] = '{
      64'sd0,
      64'sd1,
      -64'sd1,
      64'sd10000,
      -64'sd10000,
      PriceMax,
      -PriceMax,
      PriceMax - 64'sd1,
      -PriceMax + 64'sd1,
      64'sh0000_0000_ffff_ffff,
      -64'sh0000_0001_0000_0000,
      64'sh0000_8000_0000_0000,
      64'sd14_197_294_936_951
  };

  logic [31:0] corner_quantity[] = '{
      32'd0,
      32'd1,
      32'd2,
      32'd10000,
      32'hffff,
      32'h1_0000,
      32'h7fff_ffff,
      32'hffff_ffff,
      32'd649_657
  };

  logic [15:0] corner_bps[] = '{16'd0, 16'd1, 16'd100, 16'd10000, 16'd19999, 16'd20000, BpsMax};

  function automatic logic signed [63:0] random_price();
    logic [63:0] value;
    int unsigned mode;
    mode = $urandom_range(99, 0);
    if (mode < 30) return corner_price[$urandom_range(corner_price.size()-1, 0)];
    value = random_bits($urandom_range(63, 0));
    return $urandom_range(1, 0) != 0 ? -$signed(value) : $signed(value);
  endfunction

  function automatic logic signed [63:0] random_reference(input logic signed [63:0] price);
    int unsigned mode;
    mode = $urandom_range(99, 0);
    if (mode < 5) return PriceMin;
    if (mode < 30) return corner_price[$urandom_range(corner_price.size()-1, 0)];
    if (mode < 60) begin
      logic signed [64:0] near;
      near = 65'(price) + 65'(int'($urandom_range(2000, 0)) - 1000);
      if (near > 65'(PriceMax) || near < -65'(PriceMax)) return price;
      return near[63:0];
    end
    return random_price();
  endfunction

  function automatic logic [15:0] random_bps();
    if (chance(40)) return corner_bps[$urandom_range(corner_bps.size()-1, 0)];
    return 16'($urandom);
  endfunction

  function automatic logic [31:0] random_quantity();
    if (chance(40)) return corner_quantity[$urandom_range(corner_quantity.size()-1, 0)];
    return 32'(random_bits($urandom_range(32, 0)));
  endfunction

  // price at or one past the collar edge of a random reference
  function automatic void collar_boundary(inout message_t message);
    logic signed [159:0] scale;
    logic signed [159:0] edge_distance;
    logic signed [159:0] target;
    logic [15:0] bps;
    logic signed [63:0] reference;
    for (int attempt = 0; attempt < 8; attempt++) begin
      bps = random_bps();
      if (chance(50)) begin
        reference = $signed(64'd10000 * random_bits($urandom_range(49, 0)));
        if (chance(50)) reference = -reference;
      end else begin
        reference = random_reference(64'sd0);
      end
      scale = 160'(reference);
      if (scale < 0) scale = -scale;
      edge_distance = scale * $signed(160'(bps)) / 160'sd10000;
      edge_distance = edge_distance + 160'($urandom_range(1, 0));
      target = chance(50) ? 160'(reference) + edge_distance : 160'(reference) - edge_distance;
      if (target <= 160'(PriceMax) && target >= -160'(PriceMax)) begin
        message.price = target[63:0];
        message.reference.price = reference;
        message.instrument_config.collar_bps = bps;
        return;
      end
    end
  endfunction

  // limit at or next to the notional
  function automatic void notional_boundary(inout message_t message);
    logic [63:0] notional;
    int unsigned pick;
    notional = model_notional(message.price, message.quantity);
    pick = $urandom_range(2, 0);
    case (pick)
      0: message.account_config.max_notional = notional;
      1: message.account_config.max_notional = notional - 64'd1;
      default: message.account_config.max_notional = notional + 64'd1;
    endcase
  endfunction

  function automatic message_t random_message();
    message_t message;
    int unsigned pick;
    message = clean_order();

    // template and kind
    if (chance(6)) begin
      message.matched = 1'b0;
      message.present = '0;
    end else begin
      message.kind = chance(15) ? 3'd1 : (chance(50) ? 3'd0 : 3'd2);
      if (chance(10)) message.present = 8'($urandom);
      else message.present = {2'($urandom), 6'h3f};
    end
    message.template_parity_error = chance(3);
    message.session_parity_error = chance(3);
    message.session_enable = !chance(4);
    message.truncated = chance(3);

    // lengths
    message.byte_count = 8'($urandom_range(192, 1));
    message.min_length = chance(90) ? 8'($urandom_range(message.byte_count, 0)) : 8'($urandom);
    message.max_length = chance(90) ? 8'($urandom_range(255, message.byte_count)) : 8'($urandom);
    message.length_present = message.present[6];
    message.length_value = chance(90) ? 9'(message.byte_count) : 9'($urandom);
    message.fault = chance(3);
    if (message.fault && chance(80)) message.byte_count = 8'd0;

    // fields
    message.account_in_range = !chance(4);
    message.instrument_in_range = !chance(4);
    message.side = side_e'($urandom_range(2, 0));
    message.side_valid = !chance(4);
    message.locate = chance(50);
    message.quantity = random_quantity();
    message.quantity_valid = message.present[4] && message.quantity != 0 && !chance(2);
    message.price = random_price();
    message.price_saturated = chance(3);

    // config entries
    message.instrument_config.enable = !chance(4);
    message.instrument_config.restricted = chance(4);
    message.instrument_config.max_quantity = chance(50) ?
        message.quantity + 32'($urandom_range(2, 0)) - 32'd1 : $urandom;
    message.instrument_config.collar_bps = random_bps();
    message.instrument_parity_error = chance(3);
    message.account_config = ACCOUNT_CONFIG_WIDTH'({
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom
    });
    message.account_config.enable = !chance(4);
    message.account_parity_error = chance(3);
    message.reference.valid = !chance(4);
    message.reference.price = random_reference(message.price);
    message.reference_parity_error = chance(3);

    // kill state, with the other sessions' bits as noise
    message.global_kill = chance(2);
    message.session_kill = {$urandom, $urandom};
    message.session_kill[message.session] = chance(3);
    message.account_kill = chance(4);

    if (chance(25)) collar_boundary(message);
    pick = $urandom_range(9, 0);
    case (pick)
      0, 1, 2: notional_boundary(message);
      3: message.account_config.max_notional = 64'hffff_ffff_ffff_ffff;
      4: message.account_config.max_notional = {1'b1, 63'(random_bits(63))};
      5: message.account_config.max_notional = NotionalMax;
      6: message.account_config.max_notional = 64'd0;
      default: message.account_config.max_notional = random_bits($urandom_range(64, 0));
    endcase
    return message;
  endfunction

  // directed collar and notional cases with hand-derived results
  typedef struct {
    logic signed [63:0] price;
    logic signed [63:0] reference;
    logic               reference_valid;
    logic [15:0]        bps;
    logic               fail;
  } collar_case_t;

  typedef struct {
    logic signed [63:0] price;
    logic [31:0]        quantity;
    logic [63:0]        max_notional;
    logic [63:0]        notional;
    logic               fail;
  } notional_case_t;

  collar_case_t collar_cases[] = '{
      '{64'sd0, 64'sd0, 1'b1, 16'd0, 1'b0},
      '{64'sd1, 64'sd0, 1'b1, BpsMax, 1'b1},
      '{-64'sd5, -64'sd5, 1'b1, 16'd0, 1'b0},
      '{-64'sd4, -64'sd5, 1'b1, 16'd0, 1'b1},
      '{64'sd0, 64'sd0, 1'b0, BpsMax, 1'b1},
      '{64'sd10100, 64'sd10000, 1'b1, 16'd100, 1'b0},
      '{64'sd10101, 64'sd10000, 1'b1, 16'd100, 1'b1},
      '{64'sd9900, 64'sd10000, 1'b1, 16'd100, 1'b0},
      '{64'sd9899, 64'sd10000, 1'b1, 16'd100, 1'b1},
      '{-64'sd9900, -64'sd10000, 1'b1, 16'd100, 1'b0},
      '{-64'sd10101, -64'sd10000, 1'b1, 16'd100, 1'b1},
      '{PriceMax, PriceMax, 1'b1, 16'd0, 1'b0},
      '{PriceMax - 64'sd1, PriceMax, 1'b1, 16'd0, 1'b1},
      '{PriceMax - 64'sd1, PriceMax, 1'b1, 16'd1, 1'b0},
      '{PriceMax, -PriceMax, 1'b1, 16'd20000, 1'b0},
      '{PriceMax, -PriceMax, 1'b1, 16'd19999, 1'b1},
      '{-PriceMax, PriceMax, 1'b1, 16'd20000, 1'b0},
      '{-PriceMax, PriceMax, 1'b1, 16'd19999, 1'b1},
      '{PriceMax, -PriceMax, 1'b1, BpsMax, 1'b0},
      '{PriceMax, PriceMin, 1'b1, 16'd20000, 1'b0},
      '{PriceMax, PriceMin, 1'b1, 16'd19999, 1'b1},
      '{-PriceMax, PriceMin, 1'b1, 16'd0, 1'b1},
      '{-PriceMax, PriceMin, 1'b1, 16'd1, 1'b0},
      '{64'sd0, PriceMax, 1'b1, 16'd10000, 1'b0},
      '{64'sd0, PriceMax, 1'b1, 16'd9999, 1'b1},
      '{64'sd0, -PriceMax, 1'b1, 16'd10000, 1'b0},
      '{-64'sd1, -PriceMax, 1'b1, 16'd9999, 1'b1},
      '{PriceMax, PriceMax, 1'b0, BpsMax, 1'b1}
  };

  notional_case_t notional_cases[] = '{
      '{64'sd0, 32'd5, 64'd0, 64'd0, 1'b0},
      '{64'sd1, 32'd0, 64'd0, 64'd0, 1'b0},
      '{-64'sd3, 32'd5, 64'd15, 64'd15, 1'b0},
      '{-64'sd3, 32'd5, 64'd14, 64'd15, 1'b1},
      '{64'sd3, 32'd5, 64'd14, 64'd15, 1'b1},
      '{PriceMax, 32'd1, NotionalMax, NotionalMax, 1'b0},
      '{PriceMax, 32'd1, NotionalMax - 64'd1, NotionalMax, 1'b1},
      '{-PriceMax, 32'd1, NotionalMax - 64'd1, NotionalMax, 1'b1},
      '{-PriceMax, 32'hffff_ffff, NotionalMax, NotionalMax, 1'b0},
      '{-PriceMax, 32'hffff_ffff, NotionalMax - 64'd1, NotionalMax, 1'b1},
      '{PriceMax, 32'hffff_ffff, 64'h8000_0000_0000_0000, NotionalMax, 1'b0},
      '{-PriceMax, 32'd2, 64'hffff_ffff_ffff_ffff, NotionalMax, 1'b0},
      '{-PriceMax, 32'd2, 64'd0, NotionalMax, 1'b1},
      '{64'sd14_197_294_936_951, 32'd649_657, NotionalMax, NotionalMax, 1'b0},
      '{64'sd14_197_294_936_951, 32'd649_657, NotionalMax - 64'd1, NotionalMax, 1'b1},
      '{-64'sd14_197_294_936_951, 32'd649_657, NotionalMax - 64'd1, NotionalMax, 1'b1},
      '{64'sd14_197_294_936_952, 32'd649_657, NotionalMax, NotionalMax, 1'b0},
      '{
          64'sh0000_0000_ffff_ffff,
          32'h7fff_ffff,
          64'h7fff_fffe_8000_0001,
          64'h7fff_fffe_8000_0001,
          1'b0
      },
      '{
          64'sh0000_0000_ffff_ffff,
          32'h7fff_ffff,
          64'h7fff_fffe_8000_0000,
          64'h7fff_fffe_8000_0001,
          1'b1
      },
      '{
          -64'sh0000_0000_ffff_ffff,
          32'h7fff_ffff,
          64'h7fff_fffe_8000_0000,
          64'h7fff_fffe_8000_0001,
          1'b1
      },
      '{64'sh0000_0000_ffff_ffff, 32'hffff_ffff, 64'h7fff_ffff_ffff_fffe, NotionalMax, 1'b1}
  };

  task automatic fail_message(input string text);
    failed++;
    if (failed <= FailPrintLimit) $display("FAIL cycle %0d: %s", cycle, text);
  endtask

  task automatic add_message(input message_t message, input longint unsigned start);
    int id;
    message.start = start;
    id = messages.size();
    messages.push_back(message);
    message_at_key[start+KeyOffset] = id;
    message_at_config[start+ConfigOffset] = id;
    message_at_price[start+PriceOffset] = id;
    message_at_done[start+DoneOffset] = id;
    message_at_check[start+CheckOffset] = id;
  endtask

  task automatic count_bins(input message_t message, input result_t result);
    logic order;
    logic signed [159:0] distance;
    logic signed [159:0] scale;
    logic signed [159:0] left;
    logic signed [159:0] right;
    logic [127:0] full;
    order = message.matched && message.kind != 3'd1 && message.present[1]
        && message.instrument_in_range;
    if (message.matched && message.kind == 3'd1) bin_hits[BinCancel]++;
    if (!message.matched) bin_hits[BinUnmatched]++;
    if (message.fault) bin_hits[BinFault]++;
    if (result.fail[6]) begin
      if (message.global_kill) bin_hits[BinKilledGlobal]++;
      if (message.session_kill[message.session]) bin_hits[BinKilledSession]++;
      if (message.present[0] && message.account_in_range && message.account_kill) begin
        bin_hits[BinKilledAccount]++;
      end
    end
    if (message.matched && message.account_kill && !result.fail[6]) begin
      bin_hits[BinKillAccountIgnored]++;
    end
    for (int reason = 1; reason < NUM_REASONS; reason++) begin
      if (result.fail[reason]) reason_hits[reason]++;
    end
    for (int reason = 1; reason < NUM_REASONS; reason++) begin
      if (result.fail[reason]) begin
        reason_first[reason]++;
        break;
      end
    end
    if (result.parity_event) begin
      case (result.parity_table)
        TABLE_ORDER_TEMPLATE: bin_hits[BinParityTemplate]++;
        TABLE_SESSION_CONFIG: bin_hits[BinParitySession]++;
        TABLE_INSTRUMENT_CONFIG: bin_hits[BinParityInstrument]++;
        TABLE_ACCOUNT_CONFIG: bin_hits[BinParityAccount]++;
        default: bin_hits[BinParityReference]++;
      endcase
    end
    if (order && message.present[5] && message.reference.valid) begin
      distance = 160'(message.price) - 160'(message.reference.price);
      if (distance < 0) distance = -distance;
      scale = 160'(message.reference.price);
      if (scale < 0) scale = -scale;
      left  = distance * 160'sd10000;
      right = scale * $signed(160'(message.instrument_config.collar_bps));
      if (left == right) bin_hits[BinCollarEqual]++;
      if (left > right && left - right <= 160'sd10000) bin_hits[BinCollarOneAbove]++;
      if (left < right && right - left <= 160'sd10000) bin_hits[BinCollarOneBelow]++;
      if (left > right) bin_hits[BinCollarFail]++;
      else bin_hits[BinCollarPass]++;
      if (message.reference.price == PriceMax) bin_hits[BinReferenceMax]++;
      if (message.reference.price == -PriceMax) bin_hits[BinReferenceNegativeMax]++;
      if (message.reference.price == PriceMin) bin_hits[BinReferenceMin]++;
      if (message.reference.price == 64'sd0) bin_hits[BinReferenceZero]++;
      if (message.instrument_config.collar_bps == 16'd0) bin_hits[BinBpsZero]++;
      if (message.instrument_config.collar_bps == BpsMax) bin_hits[BinBpsMax]++;
      if (message.price == 64'sd0) bin_hits[BinPriceZero]++;
      if (message.price < 0) bin_hits[BinPriceNegative]++;
      if (message.price == PriceMax) bin_hits[BinPriceMax]++;
      if (message.price == -PriceMax) bin_hits[BinPriceNegativeMax]++;
    end
    if (order && !message.reference.valid) bin_hits[BinReferenceInvalid]++;
    if (message.matched && message.kind != 3'd1 && message.present[0] && message.present[4]
        && message.present[5] && message.account_in_range) begin
      if (result.notional == message.account_config.max_notional) bin_hits[BinNotionalEqual]++;
      if (result.notional == message.account_config.max_notional + 64'd1) begin
        bin_hits[BinNotionalOneAbove]++;
      end
      full = (message.price < 0 ? 128'(-(129'(message.price))) : 128'(message.price))
          * 128'(message.quantity);
      if (full > 128'(NotionalMax)) bin_hits[BinNotionalSaturated]++;
      if (message.account_config.max_notional[63]) bin_hits[BinNotionalLimitHuge]++;
    end
  endtask

  // inputs for one cycle, noise outside the strobes
  task automatic drive(input longint unsigned now);
    message_t message;

    record.key_valid = 1'b0;
    record.session = 6'($urandom);
    record.timestamp = {$urandom, $urandom};
    record.bank = 1'($urandom);
    record.matched = 1'($urandom);
    record.template_index = 4'($urandom);
    record.kind = 3'($urandom);
    record.template_parity_error = 1'($urandom);
    record.session_parity_error = 1'($urandom);
    record.session_enable = 1'($urandom);
    record.layout = 2'($urandom);
    record.truncated = 1'($urandom);
    record.min_length = 8'($urandom);
    record.max_length = 8'($urandom);
    record.length_present = 1'($urandom);
    record.length_value = 9'($urandom);
    record.present = 8'($urandom);
    record.account = 16'($urandom);
    record.account_in_range = 1'($urandom);
    record.instrument = 16'($urandom);
    record.instrument_in_range = 1'($urandom);
    record.clordid = {$urandom, $urandom};
    record.side = side_e'($urandom_range(2, 0));
    record.side_valid = 1'($urandom);
    record.quantity = $urandom;
    record.quantity_valid = 1'($urandom);
    record.locate = 1'($urandom);
    record.price_valid = 1'b0;
    record.price = {$urandom, $urandom};
    record.price_saturated = 1'($urandom);
    record.report_invalid = 1'($urandom);

    config_bus.valid = 1'b0;
    config_bus.instrument = INSTRUMENT_CONFIG_WIDTH'({$urandom, $urandom});
    config_bus.instrument_parity_error = 1'($urandom);
    config_bus.account = ACCOUNT_CONFIG_WIDTH'({
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom
    });
    config_bus.account_parity_error = 1'($urandom);
    config_bus.reference_price = REFERENCE_PRICE_WIDTH'({$urandom, $urandom, $urandom});
    config_bus.reference_parity_error = 1'($urandom);

    frame.start = 1'b0;
    frame.start_session = 6'($urandom);
    frame.start_time = {$urandom, $urandom};
    frame.start_bank = 1'($urandom);
    frame.done = 1'b0;
    frame.byte_count = 8'($urandom);
    frame.fault = 1'($urandom);

    kill.global_kill = 1'($urandom);
    kill.session_kill = {$urandom, $urandom};
    kill_target = 16'($urandom);
    kill_target_bit = 1'($urandom);
    kill_noise_bit = 1'($urandom);

    if (message_at_key.exists(now)) begin
      message = messages[message_at_key[now]];
      record.key_valid = 1'b1;
      record.session = message.session;
      record.timestamp = message.timestamp;
      record.bank = message.bank;
      record.matched = message.matched;
      record.template_index = message.template_index;
      record.kind = message.kind;
      record.template_parity_error = message.template_parity_error;
      record.session_parity_error = message.session_parity_error;
      record.session_enable = message.session_enable;
      record.layout = message.layout;
      record.truncated = message.truncated;
      record.min_length = message.min_length;
      record.max_length = message.max_length;
      record.length_present = message.length_present;
      record.length_value = message.length_value;
      record.present = message.present;
      record.account = message.account;
      record.account_in_range = message.account_in_range;
      record.instrument = message.instrument;
      record.instrument_in_range = message.instrument_in_range;
      record.clordid = message.clordid;
      record.side = message.side;
      record.side_valid = message.side_valid;
      record.quantity = message.quantity;
      record.quantity_valid = message.quantity_valid;
      record.locate = message.locate;
      kill.global_kill = message.global_kill;
      kill.session_kill = message.session_kill;
      kill_target = message.account;
      kill_target_bit = message.account_kill;
    end

    if (message_at_config.exists(now)) begin
      message = messages[message_at_config[now]];
      config_bus.valid = 1'b1;
      config_bus.instrument = message.instrument_config;
      config_bus.instrument_parity_error = message.instrument_parity_error;
      config_bus.account = message.account_config;
      config_bus.account_parity_error = message.account_parity_error;
      config_bus.reference_price = message.reference;
      config_bus.reference_parity_error = message.reference_parity_error;
    end

    if (message_at_price.exists(now)) begin
      message = messages[message_at_price[now]];
      record.price_valid = 1'b1;
      record.price = message.price;
      record.price_saturated = message.price_saturated;
      record.report_invalid = 1'b0;
    end

    if (message_at_done.exists(now)) begin
      message = messages[message_at_done[now]];
      frame.done = 1'b1;
      frame.byte_count = message.byte_count;
      frame.fault = message.fault;
    end
  endtask

  // outputs seen in one cycle
  task automatic monitor(input longint unsigned now);
    message_t message;
    result_t expected;
    logic expect_valid;

    expect_valid = message_at_check.exists(now);
    if (check.valid !== expect_valid) begin
      fail_message($sformatf("check.valid %b, expected %b", check.valid, expect_valid));
    end
    if (!expect_valid) begin
      if (parity.event_valid !== 1'b0) fail_message("parity event without a message");
      return;
    end

    message  = messages[message_at_check[now]];
    expected = model(message);
    count_bins(message, expected);
    compared++;

    if (check.fail !== expected.fail) begin
      fail_message($sformatf(
                   "message %0d: fail %h, expected %h, price %0d ref %0d bps %0d quantity %0d limit %h",
                   message_at_check[now],
                   check.fail,
                   expected.fail,
                   message.price,
                   message.reference.price,
                   message.instrument_config.collar_bps,
                   message.quantity,
                   message.account_config.max_notional
                   ));
    end
    if (check.notional !== expected.notional || check.price !== expected.price
        || check.quantity !== expected.quantity) begin
      fail_message($sformatf(
                   "message %0d: notional %h price %0d quantity %0d, expected %h %0d %0d",
                   message_at_check[now],
                   check.notional,
                   check.price,
                   check.quantity,
                   expected.notional,
                   expected.price,
                   expected.quantity
                   ));
    end
    if (check.session !== expected.session || check.timestamp !== expected.timestamp
        || check.matched !== expected.matched || check.template_index !== expected.template_index
        || check.kind !== expected.kind || check.byte_count !== expected.byte_count
        || check.clordid !== expected.clordid || check.account !== expected.account
        || check.instrument !== expected.instrument || check.side !== expected.side) begin
      fail_message($sformatf("message %0d: info fields differ", message_at_check[now]));
    end
    if (parity.event_valid !== expected.parity_event) begin
      fail_message($sformatf(
                   "message %0d: parity event %b, expected %b",
                   message_at_check[now],
                   parity.event_valid,
                   expected.parity_event
                   ));
    end else if (expected.parity_event && (parity.table_id !== expected.parity_table
        || parity.index !== expected.parity_index)) begin
      fail_message($sformatf(
                   "message %0d: parity table %0d index %0d, expected %0d %0d",
                   message_at_check[now],
                   parity.table_id,
                   parity.index,
                   expected.parity_table,
                   expected.parity_index
                   ));
    end
  endtask

  initial begin
    int unsigned seed;
    longint unsigned start;
    longint unsigned last_cycle;
    message_t message;
    result_t expected;

    seed = DefaultSeed;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    $display("checks: seed %0d", seed);

    // directed collar cases, checked against the hand results first
    start = FirstStart;
    foreach (collar_cases[index]) begin
      message = clean_order();
      message.price = collar_cases[index].price;
      message.reference.price = collar_cases[index].reference;
      message.reference.valid = collar_cases[index].reference_valid;
      message.instrument_config.collar_bps = collar_cases[index].bps;
      expected = model(message);
      if (expected.fail[int'(REASON_COLLAR)] !== collar_cases[index].fail) begin
        model_failed++;
        $display("FAIL model collar case %0d: %b, hand result %b", index,
                 expected.fail[int'(REASON_COLLAR)], collar_cases[index].fail);
      end
      add_message(message, start);
      start += Spacing;
    end

    foreach (notional_cases[index]) begin
      message = clean_order();
      message.price = notional_cases[index].price;
      message.reference.price = notional_cases[index].price;
      message.quantity = notional_cases[index].quantity;
      message.quantity_valid = notional_cases[index].quantity != 0;
      message.account_config.max_notional = notional_cases[index].max_notional;
      expected = model(message);
      if (expected.notional !== notional_cases[index].notional
          || expected.fail[int'(REASON_MAX_NOTIONAL)] !== notional_cases[index].fail) begin
        model_failed++;
        $display("FAIL model notional case %0d: %h %b, hand result %h %b", index,
                 expected.notional, expected.fail[int'(REASON_MAX_NOTIONAL)],
                 notional_cases[index].notional, notional_cases[index].fail);
      end
      add_message(message, start);
      start += Spacing;
    end

    // random traffic, mostly at the full message rate
    for (int count = 0; count < RandomMessages; count++) begin
      longint unsigned spacing;
      spacing = chance(60) ? Spacing : 64'($urandom_range(MSG_SPACING + 10, MSG_SPACING));
      if (chance(1)) spacing = 64'($urandom_range(60, 20));
      if (spacing == Spacing) bin_hits[BinBackToBack]++;
      start += spacing;
      add_message(random_message(), start);
    end
    last_cycle = start + CheckOffset + 10;

    // reset, then run every cycle
    rst_n = 1'b0;
    cycle = 0;
    repeat (5) begin
      @(negedge clk);
      drive(0);
    end
    rst_n = 1'b1;
    while (cycle < last_cycle) begin
      @(negedge clk);
      cycle++;
      monitor(cycle);
      drive(cycle);
    end

    for (bin_e bin = bin_e'(0); bin < BinCount; bin = bin.next()) begin
      if (bin_hits[bin] == 0) begin
        failed++;
        $display("FAIL stimulus %s never issued", bin.name());
      end else begin
        $display("PASS stimulus %s issued %0d times", bin.name(), bin_hits[bin]);
      end
    end

    for (int reason = 1; reason <= int'(REASON_SHORT_LOCATE); reason++) begin
      if (reason_first[reason] == 0) begin
        failed++;
        $display("FAIL reason %s never decided a message", reason_e'(reason));
      end else begin
        $display("PASS reason %s failed %0d messages, decided %0d", reason_e'(reason),
                 reason_hits[reason], reason_first[reason]);
      end
    end

    if (compared != messages.size()) begin
      failed++;
      $display("FAIL %0d messages compared, %0d issued", compared, messages.size());
    end
    failed += model_failed;

    $display("checks: %0d messages, %0d failures, %0d cycles", compared, failed, cycle);
    if (failed != 0) begin
      $display("TEST FAILED");
      $fatal(1);
    end
    $display("TEST PASSED");
    $finish(0);
  end

endmodule
