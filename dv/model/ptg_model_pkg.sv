package ptg_model_pkg;
  import ptg_pkg::*;
  import ptg_book_model_pkg::*;
  import ptg_throttle_model_pkg::*;

  // timing rules of the gate, counted in port cycles
  localparam int HoldLatency = 32;
  localparam int FirstBeatSpacing = 6;
  localparam int RefVisibleAfter = 14;
  localparam int RefReadCycle = 15;
  localparam int BankSwitchDelay = 4;
  localparam int TableAccessLimit = 64;
  localparam int ShadowHoldCycles = 24;
  localparam int MaxBeats = 24;
  localparam int WindowBytes = 64;

  localparam longint LongintMin = 64'sh8000_0000_0000_0000;
  localparam longint LongintMax = 64'sh7fff_ffff_ffff_ffff;
  localparam bit [63:0] Max63 = 64'h7fff_ffff_ffff_ffff;
  localparam bit [63:0] QuantityMax = 64'hffff_ffff;

  // table numbers
  localparam int TableOrderTemplate = 0;
  localparam int TableReportTemplate = 1;
  localparam int TableSessionConfig = 2;
  localparam int TableCancelImage = 3;
  localparam int TableInstrumentConfig = 4;
  localparam int TableAccountConfig = 5;
  localparam int TableReferencePrice = 6;
  localparam int TableFirstState = 7;
  localparam int TableAccountExposure = 7;
  localparam int TablePosition = 8;
  localparam int TableOrderStore = 9;
  localparam int TableAccountThrottle = 10;
  localparam int TableSessionThrottle = 11;
  localparam int TableBookIndex = 12;
  localparam int TableScopeList = 13;
  localparam int NumTables = 14;

  // register map
  localparam bit [11:0] RegId = 12'h000;
  localparam bit [11:0] RegVersion = 12'h004;
  localparam bit [11:0] RegFeatures = 12'h008;
  localparam bit [11:0] RegControl = 12'h010;
  localparam bit [11:0] RegStatus = 12'h014;
  localparam bit [11:0] RegCommit = 12'h018;
  localparam bit [11:0] RegIrqStatus = 12'h020;
  localparam bit [11:0] RegIrqMask = 12'h024;
  localparam bit [11:0] RegParityCount = 12'h030;
  localparam bit [11:0] RegParityLog = 12'h034;
  localparam bit [11:0] RegParityInject = 12'h038;
  localparam bit [11:0] RegTableControl = 12'h040;
  localparam bit [11:0] RegTableIndex = 12'h044;
  localparam bit [11:0] RegData0 = 12'h080;
  localparam bit [11:0] RegVerdictCount = 12'h100;
  localparam bit [11:0] RegCancelsGenerated = 12'h180;
  localparam bit [11:0] RegReportsInvalid = 12'h184;
  localparam bit [11:0] RegReportsUnknown = 12'h188;
  localparam bit [11:0] RegReportsByKind = 12'h1a0;
  localparam bit [11:0] RegKillControl = 12'h200;
  localparam bit [11:0] RegKillStatus = 12'h204;
  localparam bit [11:0] RegSessionKillLow = 12'h208;
  localparam bit [11:0] RegSessionKillHigh = 12'h20c;
  localparam bit [11:0] RegAccountKillIndex = 12'h210;
  localparam bit [11:0] RegAccountKillState = 12'h214;

  localparam bit [31:0] IdValue = 32'h5054_4731;
  localparam bit [31:0] VersionValue = 32'h0001_0000;

  localparam bit [1:0] RespOkay = 2'b00;
  localparam bit [1:0] RespSlverr = 2'b10;

  localparam int StatusInitDone = 0;
  localparam int StatusActiveBank = 1;
  localparam int StatusTableBusy = 2;
  localparam int StatusShadowHold = 3;
  localparam int StatusTableParity = 4;

  // state commit schedule
  localparam int CommitOffset = 25;
  localparam int ReportReady = 24;
  localparam int HostReady = 4;
  localparam int CommitGap = 2;
  localparam int ReportSpacing = 6;
  localparam int ReportKillDelay = 2;
  localparam int KillDelay = 4;
  localparam int RaceWindow = 32;

  typedef bit [639:0] image_t;

  typedef struct {
    longint cycle;
    image_t image;
    bit     bad;
  } version_t;

  typedef struct {
    longint effective;
    int     scope;
    int     id;
    bit     set;
    bit     raised;
  } kill_event_t;

  // host write to a state table, a commit of its own
  typedef struct {
    longint accept;
    int     table_id;
    int     index;
    image_t image;
    bit     bad;
  } host_state_write_t;

  class ptg_random;
    local bit [63:0] state;

    function new(bit [63:0] seed);
      state = seed ^ 64'h9e37_79b9_7f4a_7c15;
      if (state == 0) state = 64'h1;
      repeat (8) void'(next());
    endfunction

    function bit [63:0] next();
      state ^= state >> 12;
      state ^= state << 25;
      state ^= state >> 27;
      return state * 64'h2545_f491_4f6c_dd1d;
    endfunction

    function int below(int bound);
      if (bound <= 0) return 0;
      return int'(next() % 64'(bound));
    endfunction

    function int range(int low, int high);
      return low + below(high - low + 1);
    endfunction

    function bit chance(int percent);
      return below(100) < percent;
    endfunction
  endclass

  // order-side message or report as seen on its ingress port
  class ptg_message;
    int id;
    bit report;
    int session;
    longint c0;
    longint last_cycle;
    bit [63:0] time_ns;
    bit [63:0] beat_data[$];
    bit [7:0] beat_keep[$];
    longint beat_cycle[$];
    byte unsigned bytes[$];
    bit complete;
    bit fault;
    string fault_text;

    function int byte_count();
      return bytes.size();
    endfunction

    function bit [7:0] window_byte(int position);
      if (position >= WindowBytes || position >= bytes.size()) return 8'h00;
      return bytes[position];
    endfunction
  endclass

  class ptg_verdict;
    int message;
    bit report;
    int session;
    longint c0;
    bit [63:0] time_ns;
    int bank;
    reason_e reason;
    bit [31:0] fails;
    bit framing;
    bit matched;
    int template_index;
    int kind;
    int byte_count;
    bit present[8];
    bit [63:0] value[8];
    bit truncated[8];
    bit [63:0] price_ticks;
    bit price_saturated;
    int side;
    bit ref_read;
    bit parity_event;
    int parity_table;
    int parity_index;
    bit report_valid;
    longint ready;
    longint commit;
    bit unknown;
    bit racy;
    bit [63:0] notice[3];
    bit [63:0] audit[5];

    function new();
      parity_table = -1;
      side = -1;
    endfunction

    function string describe();
      string match = matched ? "matched" : "unmatched";
      return $sformatf("message %0d session %0d c0 %0d reason %0d (%s) template %0d %s kind %0d bytes %0d",
                       message, session, c0, reason, reason.name(), template_index, match, kind,
                       byte_count);
    endfunction
  endclass

  // entry decoders, staging bit n is bit n mod 32 of DATA(n div 32)
  function automatic template_t decode_template(image_t image);
    template_t t;
    t.valid = image[0];
    t.kind = image[3:1];
    t.layout = image[5:4];
    t.type_offset = image[11:6];
    t.type_width_m1 = image[13:12];
    t.type_big_endian = image[14];
    t.min_length = image[23:16];
    t.max_length = image[31:24];
    t.type_value = image[63:32];
    t.price_scale = image[95:64];
    t.side_buy = image[103:96];
    t.side_sell = image[111:104];
    t.side_short = image[119:112];
    for (int f = 0; f < NUM_FIELDS; f++) begin
      bit [10:0] descriptor = image[128+32*(f/2)+16*(f%2)+:11];
      t.fields[f].present = descriptor[0];
      t.fields[f].offset = descriptor[6:1];
      t.fields[f].width_m1 = descriptor[9:7];
      t.fields[f].big_endian = descriptor[10];
    end
    return t;
  endfunction

  function automatic image_t encode_template(template_t t);
    image_t image = '0;
    image[0] = t.valid;
    image[3:1] = t.kind;
    image[5:4] = t.layout;
    image[11:6] = t.type_offset;
    image[13:12] = t.type_width_m1;
    image[14] = t.type_big_endian;
    image[23:16] = t.min_length;
    image[31:24] = t.max_length;
    image[63:32] = t.type_value;
    image[95:64] = t.price_scale;
    image[103:96] = t.side_buy;
    image[111:104] = t.side_sell;
    image[119:112] = t.side_short;
    for (int f = 0; f < NUM_FIELDS; f++)
      image[128+32*(f/2)+16*(f%2)+:11] = {t.fields[f].big_endian, t.fields[f].width_m1,
                                           t.fields[f].offset, t.fields[f].present};
    return image;
  endfunction

  function automatic session_config_t decode_session(image_t image);
    session_config_t s;
    s.enable = image[0];
    s.layout = image[2:1];
    s.gcra_interval = image[63:32];
    s.gcra_tolerance = image[95:64];
    return s;
  endfunction

  function automatic instrument_config_t decode_instrument(image_t image);
    instrument_config_t c;
    c.enable = image[0];
    c.restricted = image[1];
    c.collar_bps = image[31:16];
    c.max_quantity = image[63:32];
    return c;
  endfunction

  function automatic account_config_t decode_account(image_t image);
    account_config_t c;
    c.enable = image[0];
    c.ratio_enable = image[1];
    c.window_shift = image[13:8];
    c.max_notional = image[95:32];
    c.open_quantity_limit_buy = image[127:96];
    c.open_quantity_limit_sell = image[159:128];
    c.open_notional_limit_buy = image[223:160];
    c.open_notional_limit_sell = image[287:224];
    c.gcra_interval = image[319:288];
    c.gcra_tolerance = image[351:320];
    c.base_allowance = image[367:352];
    c.fill_ratio = image[383:368];
    return c;
  endfunction

  function automatic reference_price_t decode_reference(image_t image);
    reference_price_t r;
    r.valid = image[0];
    r.price = image[95:32];
    return r;
  endfunction

  function automatic bit [127:0] magnitude(logic signed [127:0] value);
    return value < 0 ? -value : value;
  endfunction

  // config tables with every write kept, so that each message sees exactly the bank contents
  // of its own c0
  class ptg_tables;
    int num_accounts;
    int num_instruments;
    longint commits[$];
    local version_t history[longint][$];

    function new(int num_accounts, int num_instruments);
      this.num_accounts = num_accounts;
      this.num_instruments = num_instruments;
    endfunction

    static function longint key(int table_id, int bank, int index);
      return (longint'(table_id) << 40) | (longint'(bank) << 32) | longint'(index);
    endfunction

    static function bit banked(int table_id);
      return table_id <= TableAccountConfig;
    endfunction

    function int entries(int table_id);
      case (table_id)
        TableOrderTemplate, TableReportTemplate: return NUM_TEMPLATES;
        TableSessionConfig: return NUM_SESSIONS;
        TableCancelImage: return NUM_LAYOUTS;
        TableInstrumentConfig, TableReferencePrice: return num_instruments;
        TableAccountConfig: return num_accounts;
        default: return 0;
      endcase
    endfunction

    static function int words(int table_id);
      case (table_id)
        TableOrderTemplate, TableReportTemplate: return 8;
        TableSessionConfig, TableReferencePrice: return 3;
        TableCancelImage: return 17;
        TableInstrumentConfig: return 2;
        TableAccountConfig: return 12;
        default: return 0;
      endcase
    endfunction

    static function image_t mask(int table_id);
      image_t m = '0;
      case (table_id)
        TableOrderTemplate, TableReportTemplate: begin
          m[31:0] = 32'hffff_7fff;
          m[95:32] = '1;
          m[127:96] = 32'h00ff_ffff;
          for (int w = 4; w < 8; w++) m[32*w+:32] = 32'h07ff_07ff;
        end
        TableSessionConfig: begin
          m[31:0] = 32'h0000_0007;
          m[95:32] = '1;
        end
        TableCancelImage: begin
          m[511:0] = '1;
          m[543:512] = 32'h0000_0fff;
        end
        TableInstrumentConfig: begin
          m[31:0] = 32'hffff_0003;
          m[63:32] = '1;
        end
        TableAccountConfig: begin
          m[31:0] = 32'h0000_3f03;
          m[383:32] = '1;
        end
        TableReferencePrice: begin
          m[31:0] = 32'h0000_0001;
          m[95:32] = '1;
        end
        default: ;
      endcase
      return m;
    endfunction

    function void clear();
      history.delete();
      commits.delete();
    endfunction

    // versions stay sorted by cycle, a later call wins a tie
    function void record(int table_id, int bank, int index, longint cycle, image_t image, bit bad);
      longint k = key(table_id, bank, index);
      version_t v;
      int at;
      v.cycle = cycle;
      v.image = image & mask(table_id);
      v.bad = bad;
      if (!history.exists(k)) history[k] = {};
      at = history[k].size();
      while (at > 0 && history[k][at-1].cycle > cycle) at--;
      history[k].insert(at, v);
    endfunction

    // last version written in a cycle below the limit
    function version_t find(int table_id, int bank, int index, longint limit);
      version_t v;
      longint k = key(table_id, bank, index);
      v.cycle = LongintMin;
      v.image = '0;
      v.bad = 1'b0;
      if (!history.exists(k)) return v;
      for (int i = history[k].size() - 1; i >= 0; i--)
        if (history[k][i].cycle < limit) return history[k][i];
      return v;
    endfunction

    // the bank a message reads and the commit that made it active
    function void message_bank(longint c0, output int bank, output longint since);
      int count = 0;
      since = LongintMin;
      foreach (commits[i])
        if (commits[i] + BankSwitchDelay <= c0) begin
          count++;
          since = commits[i];
        end
      bank = count % 2;
    endfunction

    function int host_bank(longint cycle, bit active);
      int count = 0;
      foreach (commits[i]) if (commits[i] < cycle) count++;
      return active ? count % 2 : 1 - count % 2;
    endfunction

    function version_t host_entry(int table_id, int index, longint cycle, bit active);
      int bank = banked(table_id) ? host_bank(cycle, active) : 0;
      return find(table_id, bank, index, LongintMax);
    endfunction

    function version_t message_entry(int table_id, int index, longint c0);
      int bank;
      longint since;
      if (table_id == TableReferencePrice)
        return find(table_id, 0, index, c0 + RefVisibleAfter + 1);
      message_bank(c0, bank, since);
      return find(table_id, bank, index, since);
    endfunction
  endclass

  class ptg_model;
    int num_accounts;
    int num_instruments;
    int num_orders;
    bit mass_cancel_en;
    bit audit_en;
    bit ratio_en;
    int num_position_buckets;
    int num_book_buckets;
    ptg_tables tables;
    ptg_book_model book;
    ptg_throttle_model throttle;
    ptg_report_hold_model report_hold;

    // kill bits as a message with a given c0 samples them
    kill_event_t kill_events[$];

    // state commits waiting for the scoreboard to place them
    host_state_write_t host_state_writes[$];
    longint last_state_commit;
    longint state_read_cycle;
    bit staging_uncertain;
    bit state_staging;
    bit [31:0] staging_care[STAGING_WORDS];
    int racy_reports;
    string racy_first;

    // with racy_either set, a report under the race rule waits in racy_open until the test has
    // read which of the two allowed outcomes the gate chose
    bit racy_either;
    ptg_verdict racy_open[$];
    bit last_command_banked_write;

    // A banked write that meets the hold waits until its release cycle, the first cycle after
    // its command with SHADOW_HOLD clear. There it takes the shadow bank and any armed injection
    // of its table, so a COMMIT before that cycle moves it and one from that cycle on does not.
    bit held_write_valid;
    int held_write_table;
    int held_write_index;
    image_t held_write_image;
    longint held_write_command;
    longint held_write_landed;

    // host-visible registers
    bit [31:0] staging[STAGING_WORDS];
    bit [19:0] table_index;
    bit [2:0] irq_status;
    bit [2:0] irq_mask;
    bit [4:0] inject_table;
    bit inject_armed;
    bit [15:0] account_kill_index;
    bit last_read_bad;

    // host access tracking, used to tell which reads can be predicted
    longint last_table_command;
    longint last_table_read;
    longint last_commit;
    longint idle_seen;
    int init_state;

    // counters
    bit [31:0] verdict_count[NUM_REASONS];
    bit [31:0] reports_invalid;
    bit [31:0] reports_unknown;
    bit [31:0] reports_by_kind[7];
    bit [31:0] parity_count;
    bit parity_log_valid;
    bit [4:0] parity_log_table;
    bit [19:0] parity_log_index;

    // order-store slots whose entry a test has given bad parity
    bit store_bad[int];

    int messages;

    function new(int num_accounts, int num_instruments, int num_orders, bit mass_cancel_en,
                 bit audit_en, bit ratio_en, int num_position_buckets = 2048,
                 int num_book_buckets = 8192);
      this.num_accounts = num_accounts;
      this.num_instruments = num_instruments;
      this.num_orders = num_orders;
      this.mass_cancel_en = mass_cancel_en;
      this.audit_en = audit_en;
      this.ratio_en = ratio_en;
      this.num_position_buckets = num_position_buckets;
      this.num_book_buckets = num_book_buckets;
      tables = new(num_accounts, num_instruments);
      book = new(num_orders, num_accounts, num_position_buckets, num_book_buckets);
      throttle = new(num_accounts, ratio_en);
      report_hold = new(ReportReady, ReportSpacing);
      reset();
    endfunction

    function void reset();
      tables.clear();
      book.reset();
      throttle.reset();
      report_hold.reset();
      kill_events.delete();
      host_state_writes.delete();
      last_state_commit = LongintMin;
      state_read_cycle = LongintMin;
      staging_uncertain = 1'b0;
      state_staging = 1'b0;
      foreach (staging_care[i]) staging_care[i] = '1;
      racy_reports = 0;
      racy_open.delete();
      last_command_banked_write = 1'b0;
      held_write_valid = 1'b0;
      held_write_landed = LongintMin;
      foreach (staging[i]) staging[i] = '0;
      table_index = '0;
      irq_status = '0;
      irq_mask = '0;
      inject_table = '0;
      inject_armed = 1'b0;
      account_kill_index = '0;
      last_read_bad = 1'b0;
      last_table_command = LongintMin;
      last_table_read = LongintMin;
      last_commit = LongintMin;
      idle_seen = LongintMin;
      init_state = 0;
      clear_counters();
      parity_log_valid = 1'b0;
      parity_log_table = '0;
      parity_log_index = '0;
    endfunction

    function void clear_counters();
      foreach (verdict_count[i]) verdict_count[i] = '0;
      foreach (reports_by_kind[i]) reports_by_kind[i] = '0;
      reports_invalid = '0;
      reports_unknown = '0;
      parity_count = '0;
    endfunction

    static function int log2(int value);
      int n = 0;
      while ((1 << n) < value) n++;
      return n;
    endfunction

    function bit [31:0] features();
      bit [31:0] f = '0;
      f[0] = mass_cancel_en;
      f[1] = audit_en;
      f[2] = ratio_en;
      f[12:8] = 5'(log2(num_accounts));
      f[20:16] = 5'(log2(num_instruments));
      f[28:24] = 5'(log2(num_orders));
      return f;
    endfunction

    function bit [31:0] parity_log();
      return {parity_log_valid, 2'b00, parity_log_table, 4'h0, parity_log_index};
    endfunction

    function void parity_event(int table_id, int index);
      parity_count++;
      if (!parity_log_valid) begin
        parity_log_valid = 1'b1;
        parity_log_table = 5'(table_id);
        parity_log_index = 20'(index);
        irq_status[0] = 1'b1;
      end
    endfunction

    // the next host write to an armed table stores inverted parity
    function bit take_inject(int table_id);
      if (inject_armed && inject_table == 5'(table_id)) begin
        inject_armed = 1'b0;
        return 1'b1;
      end
      return 1'b0;
    endfunction

    // updates beyond the table are accepted and dropped, and never carry injected parity
    function void stream_reference(longint cycle, int instrument, bit [63:0] price);
      image_t image = '0;
      if (instrument >= num_instruments) return;
      image[0] = 1'b1;
      image[95:32] = price;
      tables.record(TableReferencePrice, 0, instrument, cycle, image, 1'b0);
    endfunction

    function image_t staged_image();
      image_t image;
      foreach (staging[i]) image[32*i+:32] = staging[i];
      return image;
    endfunction

    // -1 when the response cannot be told from the port history
    function int expected_write_response(longint cycle, bit [11:0] address, bit [31:0] data,
                                         bit [3:0] strobe);
      if (strobe != 4'hf) return RespSlverr;
      if (address >= RegData0 && address < RegData0 + 4 * STAGING_WORDS) return RespOkay;
      case (address)
        RegControl, RegCommit, RegIrqStatus, RegIrqMask, RegParityLog, RegParityInject,
        RegTableIndex, RegKillControl, RegAccountKillIndex:
        return RespOkay;
        RegTableControl: begin
          int table_id = int'(data[12:8]);
          if (table_id >= NumTables) return RespSlverr;
          if (int'(table_index) >= table_entries(table_id)) return RespSlverr;
          if (data[0] && !host_writable(table_id)) return RespSlverr;
          if (init_state == 0) return RespSlverr;
          if (init_state == 1) return -1;
          if (held_write_valid) return RespSlverr;
          if (held_write_landed != LongintMin && cycle - held_write_landed <= TableAccessLimit &&
              idle_seen < held_write_landed)
            return -1;
          if (cycle - last_table_command <= TableAccessLimit + ShadowHoldCycles &&
              idle_seen < last_table_command)
            return -1;
          return RespOkay;
        end
        default: return RespSlverr;
      endcase
    endfunction

    function int table_entries(int table_id);
      case (table_id)
        TableAccountExposure, TableAccountThrottle: return num_accounts;
        TablePosition: return Ways * num_position_buckets;
        TableOrderStore: return num_orders;
        TableSessionThrottle: return NUM_SESSIONS;
        TableBookIndex: return 2 * Ways * num_book_buckets;
        TableScopeList: return num_orders + NUM_SESSIONS + num_accounts;
        default: return tables.entries(table_id);
      endcase
    endfunction

    static function bit host_writable(int table_id);
      return table_id <= TablePosition || table_id == TableAccountThrottle ||
          table_id == TableSessionThrottle;
    endfunction

    static function bit state_table(int table_id);
      return table_id >= TableFirstState && table_id < NumTables;
    endfunction

    // kill state a message with its first beat in c0 uses
    function bit kill_bit(int scope, int id, longint c0);
      bit value = 1'b0;
      foreach (kill_events[i])
        if (kill_events[i].effective <= c0 && kill_events[i].scope == scope &&
            (scope == KILL_GLOBAL || kill_events[i].id == id))
          value = kill_events[i].set;
      return value;
    endfunction

    function bit kill_latest(int scope, int id);
      return kill_bit(scope, id, LongintMax);
    endfunction

    // events stay sorted by the first c0 they apply to, and on a tie a kill raised by a report
    // comes after a write
    function void kill_change(longint effective, int scope, int id, bit set, bit raised = 1'b0);
      kill_event_t e = '{effective, scope, id, set, raised};
      int at = kill_events.size();
      if (scope == KILL_SESSION && id >= NUM_SESSIONS) return;
      if (scope == KILL_ACCOUNT && id >= num_accounts) return;
      if (scope > KILL_ACCOUNT) return;
      if (kill_latest(scope, id) != set) irq_status[1] = 1'b1;
      while (at > 0 && (kill_events[at-1].effective > effective ||
                        (kill_events[at-1].effective == effective && kill_events[at-1].raised && !raised)))
        at--;
      kill_events.insert(at, e);
    endfunction

    function bit killed(longint c0, int session, bit account_known, int account);
      if (kill_bit(KILL_GLOBAL, 0, c0) || kill_bit(KILL_SESSION, session, c0)) return 1'b1;
      return account_known && kill_bit(KILL_ACCOUNT, account, c0);
    endfunction

    function string host_write(longint cycle, bit [11:0] address, bit [31:0] data,
                               bit [3:0] strobe, bit [1:0] response);
      int expected;
      string error = "";
      address[1:0] = 2'b00;
      land_held_write(cycle);
      expected = expected_write_response(cycle, address, data, strobe);
      if (expected >= 0 && response != 2'(expected))
        error = $sformatf("write 0x%03h data 0x%08h strobe %b in cycle %0d: response %0d, expected %0d",
                          address, data, strobe, cycle, response, expected);
      if (response != RespOkay) return error;

      if (address >= RegData0 && address < RegData0 + 4 * STAGING_WORDS) begin
        staging[(address-RegData0)/4] = data;
        return error;
      end
      case (address)
        RegControl: if (data[0]) clear_counters();
        RegCommit:
        if (data[0]) begin
          tables.commits.push_back(cycle);
          last_commit = cycle;
        end
        RegIrqStatus: irq_status &= ~data[2:0];
        RegIrqMask: irq_mask = data[2:0];
        RegParityLog: begin
          parity_log_valid = 1'b0;
          parity_log_table = '0;
          parity_log_index = '0;
        end
        RegParityInject: begin
          inject_table = data[4:0];
          inject_armed = data[8];
        end
        RegTableIndex: table_index = data[19:0];
        RegAccountKillIndex: account_kill_index = data[15:0];
        RegKillControl: kill_change(cycle + KillDelay, int'(data[2:1]), int'(data[31:16]), data[0]);
        RegTableControl: table_command(cycle, data);
        default: ;
      endcase
      return error;
    endfunction

    // a banked write in this cycle waits, for the order-side hold of the last commit before it or
    // for a report that sampled an older bank. A COMMIT in the same cycle does not count, so a
    // second COMMIT of a hold leaves its own cycle held by the first.
    function bit write_held(longint cycle);
      for (int i = tables.commits.size() - 1; i >= 0; i--) begin
        if (tables.commits[i] >= cycle) continue;
        if (cycle - tables.commits[i] <= ShadowHoldCycles) return 1'b1;
        break;
      end
      return report_hold.shadow_hold(cycle, tables.commits, BankSwitchDelay, 1'b0) == 1;
    endfunction

    // First cycle after the command in which a STATUS read shows SHADOW_HOLD clear, by the
    // COMMITs and reports seen so far. It is exact once it is at or before the cycle of the host
    // access being handled, because every COMMIT before it is known by then.
    function longint hold_release(longint command);
      longint release_cycle = command + 1;
      bit moved;
      do begin
        moved = 1'b0;
        foreach (tables.commits[i]) begin
          longint w = tables.commits[i];
          longint last = w + ShadowHoldCycles;
          longint report_last;
          if (w >= release_cycle) continue;
          if (report_hold.held_through(w + BankSwitchDelay, report_last) && report_last > last)
            last = report_last;
          if (last < release_cycle) continue;
          if (last == LongintMax) return LongintMax;
          release_cycle = last + 1;
          moved = 1'b1;
        end
      end while (moved);
      return release_cycle;
    endfunction

    // Call before the host access of this cycle is applied. The inject state is then the one
    // the release cycle saw, because any access from that cycle on would have landed the write.
    // The version is dated a cycle before the release, so that a COMMIT in the release cycle
    // makes it active.
    function void land_held_write(longint cycle);
      longint release_cycle;
      if (!held_write_valid) return;
      release_cycle = hold_release(held_write_command);
      if (release_cycle > cycle) return;
      tables.record(held_write_table, tables.host_bank(release_cycle, 1'b0), held_write_index,
                    release_cycle - 1, held_write_image, take_inject(held_write_table));
      held_write_valid = 1'b0;
      held_write_landed = release_cycle;
    endfunction

    function void table_command(longint cycle, bit [31:0] data);
      int table_id = int'(data[12:8]);
      int index = int'(table_index);
      last_table_command = cycle;
      last_command_banked_write = data[0] && ptg_tables::banked(table_id);
      foreach (staging_care[i]) staging_care[i] = '1;
      staging_uncertain = 1'b0;
      state_staging = 1'b0;
      if (data[0] && state_table(table_id)) begin
        host_state_write_t w;
        w.accept = cycle;
        w.table_id = table_id;
        w.index = index;
        w.image = staged_image();
        w.bad = take_inject(table_id);
        host_state_writes.push_back(w);
      end else if (last_command_banked_write &&
                   (write_held(cycle) || hold_release(cycle) > cycle + 1)) begin
        held_write_valid = 1'b1;
        held_write_table = table_id;
        held_write_index = index;
        held_write_image = staged_image();
        held_write_command = cycle;
      end else if (data[0]) begin
        int bank = ptg_tables::banked(table_id) ? tables.host_bank(cycle, 1'b0) : 0;
        tables.record(table_id, bank, index, cycle, staged_image(), take_inject(table_id));
      end else if (state_table(table_id)) begin
        image_t care;
        bit bad;
        image_t image = state_image(table_id, index, care, bad);
        last_table_read = cycle;
        last_read_bad = bad;
        state_read_cycle = cycle;
        state_staging = 1'b1;
        staging_uncertain = last_state_commit >= cycle;
        foreach (staging[i]) begin
          staging[i] = image[32*i+:32];
          staging_care[i] = care[32*i+:32];
        end
        if (bad) parity_event(table_id, index);
      end else begin
        version_t v = tables.host_entry(table_id, index, cycle, data[1]);
        image_t image = v.image;
        last_table_read = cycle;
        last_read_bad = v.bad;
        foreach (staging[i]) staging[i] = image[32*i+:32];
        if (v.bad) parity_event(table_id, index);
      end
    endfunction

    // returns an error text when a predictable read differs
    function string host_read(longint cycle, bit [11:0] address, bit [31:0] data,
                              bit [1:0] response);
      bit [31:0] expected;
      bit [1:0] expected_response = RespOkay;
      bit [31:0] care = '1;
      address[1:0] = 2'b00;
      land_held_write(cycle);
      if (address == RegStatus) begin
        bit table_known = idle_seen >= last_table_command ||
            cycle - last_table_command > TableAccessLimit + ShadowHoldCycles;
        if (!data[StatusTableBusy] && response == RespOkay && cycle > idle_seen)
          idle_seen = cycle;
        if (held_write_valid && !data[StatusTableBusy] && response == RespOkay &&
            cycle > last_table_command)
          return $sformatf("STATUS read in cycle %0d shows TABLE_BUSY clear while a banked write waits for the hold",
                           cycle);
        if (data[StatusInitDone] && init_state < 2) init_state = 2;
        care = '0;
        expected = '0;
        if (init_state == 2) care[StatusInitDone] = 1'b1;
        expected[StatusInitDone] = 1'b1;
        if (cycle - last_commit > ShadowHoldCycles + BankSwitchDelay) begin
          // a report that started before a bank switch holds banked writes until its ready cycle
          int hold = report_hold.shadow_hold(cycle, tables.commits, BankSwitchDelay);
          care[StatusActiveBank] = 1'b1;
          care[StatusShadowHold] = hold >= 0;
          expected[StatusShadowHold] = hold == 1;
          expected[StatusActiveBank] = 1'(tables.host_bank(cycle, 1'b1));
        end else begin
          // the bank of a message starting in the accept or the response cycle, when both agree
          int bank_accept;
          int bank_response;
          longint since;
          tables.message_bank(cycle, bank_accept, since);
          tables.message_bank(cycle + 1, bank_response, since);
          if (bank_accept == bank_response) begin
            care[StatusActiveBank] = 1'b1;
            expected[StatusActiveBank] = 1'(bank_accept);
          end
        end
        if (table_known && cycle - last_commit > ShadowHoldCycles + BankSwitchDelay) begin
          care[StatusTableParity] = 1'b1;
          expected[StatusTableParity] = last_read_bad;
        end
        care[31:5] = '1;
      end else if (address >= RegData0 && address < RegData0 + 4 * STAGING_WORDS) begin
        int word = (address - RegData0) / 4;
        if ((idle_seen < last_table_read && cycle - last_table_read <= TableAccessLimit +
             ShadowHoldCycles) || staging_uncertain || state_staging) begin
          if (response == RespOkay) staging[word] = data;
          return "";
        end
        expected = staging[word];
        care = staging_care[word];
        if (response == RespOkay) staging[word] = data;
      end else if (address >= RegVerdictCount && address < RegKillControl) begin
        if (address < RegVerdictCount + 4 * NUM_REASONS || address == RegCancelsGenerated ||
            address == RegReportsInvalid || address == RegReportsUnknown ||
            (address >= RegReportsByKind && address < RegReportsByKind + 4 * NUM_REPORT_KINDS))
          return "";
        expected = '0;
      end else begin
        case (address)
          RegId: expected = IdValue;
          RegVersion: expected = VersionValue;
          RegFeatures: expected = features();
          RegControl, RegCommit: expected = '0;
          RegIrqMask: expected = {29'b0, irq_mask};
          RegTableIndex: expected = {12'b0, table_index};
          RegAccountKillIndex: expected = {16'b0, account_kill_index};
          RegSessionKillLow, RegSessionKillHigh: begin
            for (int b = 0; b < 32; b++)
              expected[b] = kill_bit(KILL_SESSION, b + (address == RegSessionKillHigh ? 32 : 0), cycle);
            if (kill_unsettled(cycle)) return "";
          end
          RegAccountKillState: begin
            expected = {31'b0, kill_bit(KILL_ACCOUNT, int'(account_kill_index), cycle)};
            if (kill_unsettled(cycle)) return "";
          end
          RegKillStatus: begin
            expected = {31'b0, kill_bit(KILL_GLOBAL, 0, cycle)};
            // the pass bits follow the walker, whose cycles the ports do not show
            if (mass_cancel_en) care[2:1] = 2'b00;
            if (kill_unsettled(cycle)) return "";
          end
          RegTableControl, RegKillControl: expected = '0;
          RegIrqStatus, RegParityCount, RegParityLog, RegParityInject:
          return "";
          default: begin
            expected = '0;
            expected_response = RespSlverr;
          end
        endcase
      end
      if (response != expected_response || ((data ^ expected) & care) != 0)
        return $sformatf("read 0x%03h in cycle %0d: data 0x%08h response %0d, expected 0x%08h (mask 0x%08h) response %0d",
                         address, cycle, data, response, expected, care, expected_response);
      return "";
    endfunction

    static function bit [31:0] link_word(book_link_t l);
      return {15'b0, l.valid, 16'(l.slot)};
    endfunction

    static function bit [31:0] link_care(book_link_t l);
      return l.valid ? 32'hffff_ffff : 32'hfffe_0000;
    endfunction

    // state entries in the staging layout, with the bits whose value the specification leaves open
    function image_t state_image(int table_id, int index, output image_t care, output bit bad);
      image_t image = '0;
      care = '1;
      bad = 1'b0;
      case (table_id)
        TableAccountExposure: begin
          book_exposure_t e = book.exposure[index];
          image[47:0] = e.quantity[0];
          image[111:64] = e.quantity[1];
          image[191:128] = e.notional[0];
          image[255:192] = e.notional[1];
          bad = e.bad;
        end
        TablePosition: begin
          book_pair_t p = book.position[index];
          image[0] = p.valid;
          image[31:16] = p.account;
          image[47:32] = p.instrument;
          image[63:48] = p.live_count;
          image[127:64] = p.net;
          image[175:128] = p.open_sell;
          bad = p.bad;
        end
        TableOrderStore: begin
          book_order_t o = book.store[index];
          image[0] = o.live;
          image[1] = o.ended;
          image[3:2] = 2'(o.side);
          image[4] = o.pending;
          image[13:8] = 6'(o.session);
          image[31:16] = 16'(o.account);
          image[47:32] = 16'(o.instrument);
          image[127:64] = o.clordid;
          image[159:128] = o.open_quantity;
          image[223:160] = o.price;
          image[287:224] = o.open_notional;
          image[319:288] = o.pending_quantity;
          image[383:320] = o.pending_price;
          image[447:384] = o.pending_notional;
          if (!o.live && !o.ended) care[447:2] = '0;
          if (o.ended) care[447:128] = '0;
          if (!o.pending) care[447:288] = '0;
        end
        TableAccountThrottle, TableSessionThrottle: image = throttle.image(table_id, index, bad);
        TableBookIndex: begin
          book_way_model_t w = book.index[index];
          image[0] = w.valid;
          image[13:8] = 6'(w.session);
          image[31:16] = 16'(w.slot);
          image[95:32] = w.clordid;
          if (!w.valid) care[95:1] = '0;
        end
        TableScopeList: begin
          if (index < num_orders) begin
            image[31:0] = link_word(book.session_next[index]);
            image[63:32] = link_word(book.session_prev[index]);
            image[95:64] = link_word(book.account_next[index]);
            image[127:96] = link_word(book.account_prev[index]);
            care[31:0] = link_care(book.session_next[index]);
            care[63:32] = link_care(book.session_prev[index]);
            care[95:64] = link_care(book.account_next[index]);
            care[127:96] = link_care(book.account_prev[index]);
            if (!book.store[index].live) care[127:0] = '0;
          end else if (index < num_orders + NUM_SESSIONS) begin
            image[31:0] = link_word(book.session_head[index-num_orders]);
            care[31:0] = link_care(book.session_head[index-num_orders]);
          end else begin
            image[31:0] = link_word(book.account_head[index-num_orders-NUM_SESSIONS]);
            care[31:0] = link_care(book.account_head[index-num_orders-NUM_SESSIONS]);
          end
        end
        default: care = '0;
      endcase
      return image;
    endfunction

    // a host write to the exposure or position table, in its commit cycle
    function void host_state_commit(host_state_write_t w, longint cycle);
      note_state_commit(cycle);
      if (w.table_id == TableAccountExposure) begin
        book.exposure[w.index].quantity[0] = w.image[47:0];
        book.exposure[w.index].quantity[1] = w.image[111:64];
        book.exposure[w.index].notional[0] = w.image[191:128];
        book.exposure[w.index].notional[1] = w.image[255:192];
        book.exposure[w.index].bad = w.bad;
      end else if (w.table_id == TablePosition) begin
        book.position[w.index].valid = w.image[0];
        book.position[w.index].account = w.image[31:16];
        book.position[w.index].instrument = w.image[47:32];
        book.position[w.index].live_count = w.image[63:48];
        book.position[w.index].net = w.image[127:64];
        book.position[w.index].open_sell = w.image[175:128];
        book.position[w.index].bad = w.bad;
      end else begin
        throttle.host_write(w.table_id, w.index, w.image, w.bad);
      end
    endfunction

    // a host read of a state table may or may not see commits while it is busy
    function void note_state_commit(longint cycle);
      last_state_commit = cycle;
      if (cycle >= state_read_cycle && cycle <= state_read_cycle + TableAccessLimit)
        staging_uncertain = 1'b1;
    endfunction

    // a read within a cycle of a kill taking effect may show either side
    function bit kill_unsettled(longint cycle);
      foreach (kill_events[i])
        if (cycle >= kill_events[i].effective - 1 && cycle <= kill_events[i].effective + 1)
          return 1'b1;
      return 1'b0;
    endfunction

    // field extraction from the 64-byte window
    static function bit [63:0] read_field(ptg_message m, int offset, int length, bit big_endian);
      bit [63:0] value = '0;
      for (int i = 0; i < length; i++) begin
        bit [63:0] b = 64'(m.window_byte(offset + i));
        if (big_endian) value = (value << 8) | b;
        else value |= b << (8 * i);
      end
      return value;
    endfunction

    function void note_use(ptg_verdict v, int table_id, int index, bit bad);
      if (!bad) return;
      v.parity_event = 1'b1;
      if (v.parity_table < 0 || table_id < v.parity_table) begin
        v.parity_table = table_id;
        v.parity_index = index;
      end
    endfunction

    // lowest-numbered valid template of the direction whose layout and type field match
    function void match_template(ptg_message m, ptg_verdict v, int layout, output template_t t);
      int table_id = m.report ? TableReportTemplate : TableOrderTemplate;
      int max_kind = m.report ? 6 : 2;
      int limit = m.byte_count() < WindowBytes ? m.byte_count() : WindowBytes;
      t = '0;
      for (int i = 0; i < NUM_TEMPLATES; i++) begin
        version_t entry = tables.message_entry(table_id, i, m.c0);
        template_t candidate = decode_template(entry.image);
        int type_length = int'(candidate.type_width_m1) + 1;
        if (!candidate.valid || int'(candidate.kind) > max_kind) continue;
        if (int'(candidate.layout) != layout) continue;
        if (int'(candidate.type_offset) + type_length > limit) continue;
        if (read_field(m, int'(candidate.type_offset), type_length, candidate.type_big_endian) !=
            64'(candidate.type_value))
          continue;
        t = candidate;
        v.matched = 1'b1;
        v.template_index = i;
        v.kind = int'(candidate.kind);
        note_use(v, table_id, i, entry.bad);
        return;
      end
    endfunction

    function void extract(ptg_message m, ptg_verdict v, template_t t);
      int limit = m.byte_count() < WindowBytes ? m.byte_count() : WindowBytes;
      for (int f = 0; f < NUM_FIELDS; f++) begin
        int length = int'(t.fields[f].width_m1) + 1;
        v.present[f] = t.fields[f].present;
        if (!v.present[f]) continue;
        v.value[f] = read_field(m, int'(t.fields[f].offset), length, t.fields[f].big_endian);
        if (f == FIELD_PRICE && length < 8 && v.value[f][8*length-1])
          v.value[f] |= ~((64'h1 << (8 * length)) - 1);
        v.truncated[f] = int'(t.fields[f].offset) + length > limit;
      end
      if (v.present[FIELD_PRICE]) begin
        logic signed [127:0] product = signed'({{64{v.value[FIELD_PRICE][63]}}, v.value[FIELD_PRICE]}) *
            signed'({96'b0, t.price_scale});
        logic signed [127:0] limit_high = signed'({64'b0, Max63});
        if (product > limit_high) begin
          v.price_ticks = Max63;
          v.price_saturated = 1'b1;
        end else if (product < -limit_high) begin
          v.price_ticks = -Max63;
          v.price_saturated = 1'b1;
        end else begin
          v.price_ticks = product[63:0];
        end
      end
      if (v.present[FIELD_SIDE]) begin
        if (v.value[FIELD_SIDE] == 64'(t.side_buy)) v.side = SIDE_BUY;
        else if (v.value[FIELD_SIDE] == 64'(t.side_sell)) v.side = SIDE_SELL;
        else if (v.value[FIELD_SIDE] == 64'(t.side_short)) v.side = SIDE_SHORT;
      end
    endfunction

    function bit [31:0] length_fails(ptg_message m, ptg_verdict v, template_t t);
      bit [31:0] fails = '0;
      for (int f = 0; f < NUM_FIELDS; f++) if (v.present[f] && v.truncated[f]) fails[REASON_TRUNCATED] = 1'b1;
      if (m.byte_count() < int'(t.min_length) || m.byte_count() > int'(t.max_length))
        fails[REASON_LENGTH] = 1'b1;
      if (v.present[FIELD_LENGTH] && v.value[FIELD_LENGTH] != 64'(m.byte_count()))
        fails[REASON_LENGTH] = 1'b1;
      return fails;
    endfunction

    static function bit notional_exceeds(bit [63:0] quantity, bit [63:0] price, bit [63:0] limit);
      bit [127:0] notional = 128'(quantity) * magnitude(signed'({{64{price[63]}}, price}));
      if (notional > 128'(Max63)) notional = 128'(Max63);
      return notional > 128'(limit);
    endfunction

    static function bit collar_fails(bit [63:0] price, reference_price_t quote,
                                     bit [15:0] collar_bps);
      logic signed [127:0] p = signed'({{64{price[63]}}, price});
      logic signed [127:0] r = signed'({{64{quote.price[63]}}, quote.price});
      if (!quote.valid) return 1'b1;
      return magnitude(p - r) * 128'd10000 > 128'(collar_bps) * magnitude(r);
    endfunction

    function bit [31:0] order_fails(ptg_message m, ptg_verdict v, template_t t);
      bit [31:0] fails = '0;
      bit new_or_replace = v.kind == ORDER_NEW || v.kind == ORDER_REPLACE;
      bit account_ok;
      bit instrument_ok;
      version_t account_entry;
      version_t instrument_entry;
      version_t reference_entry;
      account_config_t account;
      instrument_config_t instrument;
      reference_price_t quote;

      if (!new_or_replace) begin
        if (!v.present[FIELD_CLORDID]) fails[REASON_FIELD] = 1'b1;
        return fails | book_fails(v, 1'b0, 1'b0, account);
      end

      v.ref_read = 1'b1;
      account_ok = v.present[FIELD_ACCOUNT] && v.value[FIELD_ACCOUNT] < 64'(num_accounts);
      instrument_ok = v.present[FIELD_INSTRUMENT] && v.value[FIELD_INSTRUMENT] < 64'(num_instruments);
      if (killed(m.c0, m.session, account_ok, int'(v.value[FIELD_ACCOUNT])))
        fails[REASON_KILLED] = 1'b1;
      if (account_ok) begin
        account_entry = tables.message_entry(TableAccountConfig, int'(v.value[FIELD_ACCOUNT]), m.c0);
        account = decode_account(account_entry.image);
        note_use(v, TableAccountConfig, int'(v.value[FIELD_ACCOUNT]), account_entry.bad);
      end
      if (instrument_ok) begin
        instrument_entry = tables.message_entry(TableInstrumentConfig,
                                                int'(v.value[FIELD_INSTRUMENT]), m.c0);
        reference_entry = tables.message_entry(TableReferencePrice,
                                               int'(v.value[FIELD_INSTRUMENT]), m.c0);
        instrument = decode_instrument(instrument_entry.image);
        quote = decode_reference(reference_entry.image);
        note_use(v, TableInstrumentConfig, int'(v.value[FIELD_INSTRUMENT]), instrument_entry.bad);
        note_use(v, TableReferencePrice, int'(v.value[FIELD_INSTRUMENT]), reference_entry.bad);
      end
      fails |= book_fails(v, account_ok, instrument_ok, account);

      if (!(v.present[FIELD_ACCOUNT] && v.present[FIELD_INSTRUMENT] && v.present[FIELD_CLORDID] &&
            v.present[FIELD_SIDE] && v.present[FIELD_QUANTITY] && v.present[FIELD_PRICE]) ||
          !account_ok || !instrument_ok || v.side < 0 || v.value[FIELD_QUANTITY] == 0 ||
          v.value[FIELD_QUANTITY] > QuantityMax || v.price_saturated) begin
        fails[REASON_FIELD] = 1'b1;
        return fails;
      end

      if (!account.enable) fails[REASON_ACCOUNT] = 1'b1;
      if (!instrument.enable) fails[REASON_INSTRUMENT] = 1'b1;
      if (instrument.restricted) fails[REASON_RESTRICTED] = 1'b1;
      if (v.value[FIELD_QUANTITY] > 64'(instrument.max_quantity)) fails[REASON_MAX_QUANTITY] = 1'b1;
      if (notional_exceeds(v.value[FIELD_QUANTITY], v.price_ticks, account.max_notional))
        fails[REASON_MAX_NOTIONAL] = 1'b1;
      if (collar_fails(v.price_ticks, quote, instrument.collar_bps))
        fails[REASON_COLLAR] = 1'b1;
      if (v.side == SIDE_SHORT && (!v.present[FIELD_LOCATE] || v.value[FIELD_LOCATE] == 0))
        fails[REASON_SHORT_LOCATE] = 1'b1;
      return fails;
    endfunction

    // book, position and exposure checks, codes 16 to 23, with the state entries they read
    function bit [31:0] book_fails(ptg_verdict v, bit account_ok, bit instrument_ok,
                                   account_config_t config_entry);
      bit [31:0] fails = '0;
      int slot = -1;
      bit live = 1'b0;
      bit fields_ok;
      int account;
      int instrument;
      int pair;
      int bad_way;
      bit [63:0] quantity;
      bit [63:0] notional;
      bit [63:0] increase_quantity;
      bit [63:0] increase_notional;
      int group;
      if (!v.present[FIELD_CLORDID]) return fails;
      slot = book.find_slot(v.session, v.value[FIELD_CLORDID]);
      if (slot >= 0) live = book.store[slot].live;

      case (v.kind)
        ORDER_NEW: if (slot >= 0) fails[REASON_DUPLICATE] = 1'b1;
        default: if (!live) fails[REASON_UNKNOWN_ORDER] = 1'b1;
      endcase
      if (v.kind == ORDER_CANCEL) return fails;

      if (account_ok && instrument_ok) begin
        account = int'(v.value[FIELD_ACCOUNT]);
        instrument = int'(v.value[FIELD_INSTRUMENT]);
        note_use(v, TableAccountExposure, account, book.exposure[account].bad);
        if (book.position_bucket_bad(account, instrument, bad_way))
          note_use(v, TablePosition, bad_way, 1'b1);
      end
      fields_ok = account_ok && instrument_ok && v.side >= 0 && v.present[FIELD_QUANTITY] &&
          v.present[FIELD_PRICE] && v.value[FIELD_QUANTITY] != 0 &&
          v.value[FIELD_QUANTITY] <= QuantityMax;

      if (v.kind == ORDER_REPLACE && live) begin
        book_order_t o = book.store[slot];
        if (o.pending) fails[REASON_REPLACE_PENDING] = 1'b1;
        if (!fields_ok || o.account != account || o.instrument != instrument || o.side != v.side)
          fails[REASON_REPLACE_MISMATCH] = 1'b1;
      end
      if (v.kind == ORDER_NEW && !book.insert_possible(v.session, v.value[FIELD_CLORDID]))
        fails[REASON_BOOK_FULL] = 1'b1;
      if (!fields_ok) return fails;

      pair = book.pair_index(account, instrument);
      if (v.kind == ORDER_NEW && pair < 0 && book.free_pair_way(account, instrument) < 0)
        fails[REASON_POSITION_FULL] = 1'b1;

      // increase of the reservation
      quantity = v.value[FIELD_QUANTITY];
      notional = notional_of(quantity, v.price_ticks);
      increase_quantity = quantity;
      increase_notional = notional;
      if (v.kind == ORDER_REPLACE) begin
        if (!live) return fails;
        increase_quantity = quantity > 64'(book.store[slot].open_quantity) ?
            quantity - 64'(book.store[slot].open_quantity) : 64'h0;
        increase_notional = notional > book.store[slot].open_notional ?
            notional - book.store[slot].open_notional : 64'h0;
      end

      if (v.side == SIDE_SELL && increase_quantity > 0) begin
        logic signed [127:0] room = 128'sd0;
        if (pair >= 0)
          room = signed'({{64{book.position[pair].net[63]}}, book.position[pair].net}) -
              signed'(128'(book.position[pair].open_sell));
        if (signed'(128'(increase_quantity)) > room) fails[REASON_SHORT_SELL] = 1'b1;
      end

      group = v.side == SIDE_BUY ? 0 : 1;
      if (increase_quantity > 0 &&
          128'(book.exposure[account].quantity[group]) + 128'(increase_quantity) >
          128'(group == 0 ? config_entry.open_quantity_limit_buy : config_entry.open_quantity_limit_sell))
        fails[REASON_EXPOSURE] = 1'b1;
      if (increase_notional > 0 &&
          128'(book.exposure[account].notional[group]) + 128'(increase_notional) >
          128'(group == 0 ? config_entry.open_notional_limit_buy : config_entry.open_notional_limit_sell))
        fails[REASON_EXPOSURE] = 1'b1;
      return fails;
    endfunction

    static function reason_e lowest(bit [31:0] fails);
      for (int r = 1; r < NUM_REASONS; r++) if (fails[r]) return reason_e'(r);
      return REASON_NONE;
    endfunction

    function void start_verdict(ptg_message m, ptg_verdict v);
      v.message = m.id;
      v.report = m.report;
      v.session = m.session;
      v.c0 = m.c0;
      v.time_ns = m.time_ns;
      v.framing = m.fault;
      v.byte_count = m.fault ? 0 : m.byte_count();
    endfunction

    function ptg_verdict evaluate_order(ptg_message m);
      ptg_verdict v = new();
      version_t session_entry;
      session_config_t session;
      template_t t;
      bit [31:0] fails = '0;
      longint since;

      start_verdict(m, v);
      v.commit = m.c0 + CommitOffset;
      tables.message_bank(m.c0, v.bank, since);
      session_entry = tables.message_entry(TableSessionConfig, m.session, m.c0);
      session = decode_session(session_entry.image);
      note_use(v, TableSessionConfig, m.session, session_entry.bad);

      if (m.fault) begin
        fails[REASON_FRAMING] = 1'b1;
      end else begin
        match_template(m, v, int'(session.layout), t);
        if (v.matched) begin
          extract(m, v, t);
          fails |= length_fails(m, v, t);
          fails |= order_fails(m, v, t);
          fails |= throttle_fails(m, v);
        end else begin
          fails[REASON_TEMPLATE] = 1'b1;
        end
      end
      if (!session.enable) fails[REASON_SESSION] = 1'b1;
      if (v.parity_event) fails[REASON_PARITY] = 1'b1;
      v.fails = fails;
      v.reason = lowest(fails);

      verdict_count[v.reason]++;
      if (v.parity_event) parity_event(v.parity_table, v.parity_index);
      if (v.reason == REASON_NONE) order_commit(v);
      build_records(v);
      messages++;
      return v;
    endfunction

    // state changes of a released order, in its commit cycle
    function void order_commit(ptg_verdict v);
      int slot;
      if (v.kind != ORDER_NEW && v.kind != ORDER_REPLACE) return;
      note_state_commit(v.commit);
      throttle.released(v.c0);
      if (v.kind == ORDER_NEW) begin
        book.insert(v.session, v.value[FIELD_CLORDID], int'(v.value[FIELD_ACCOUNT]),
                    int'(v.value[FIELD_INSTRUMENT]), v.side, 32'(v.value[FIELD_QUANTITY]),
                    v.price_ticks, v.commit);
      end else begin
        slot = book.find_slot(v.session, v.value[FIELD_CLORDID]);
        book.replace(slot, 32'(v.value[FIELD_QUANTITY]), v.price_ticks, v.commit);
      end
    endfunction

    // extraction and the invalid count, at the report's last beat
    function ptg_verdict evaluate_report(ptg_message m);
      ptg_verdict v = new();
      version_t session_entry;
      session_config_t session;
      template_t t;
      bit [31:0] fails = '0;
      longint since;

      start_verdict(m, v);
      tables.message_bank(m.c0, v.bank, since);
      session_entry = tables.message_entry(TableSessionConfig, m.session, m.c0);
      session = decode_session(session_entry.image);
      note_use(v, TableSessionConfig, m.session, session_entry.bad);

      if (m.fault) begin
        fails[REASON_FRAMING] = 1'b1;
      end else begin
        match_template(m, v, int'(session.layout), t);
        if (v.matched) begin
          extract(m, v, t);
          fails |= length_fails(m, v, t);
          if (!v.present[FIELD_CLORDID]) fails[REASON_FIELD] = 1'b1;
          if (v.kind == REPORT_FILL &&
              (!v.present[FIELD_QUANTITY] || v.value[FIELD_QUANTITY] == 0 ||
               v.value[FIELD_QUANTITY] > QuantityMax))
            fails[REASON_FIELD] = 1'b1;
        end else begin
          fails[REASON_TEMPLATE] = 1'b1;
        end
      end
      if (v.parity_event) fails[REASON_PARITY] = 1'b1;
      v.fails = fails;
      v.reason = lowest(fails);
      v.report_valid = v.reason == REASON_NONE;

      if (!v.report_valid) reports_invalid++;
      if (v.parity_event) parity_event(v.parity_table, v.parity_index);
      return v;
    endfunction

    // a report in its commit cycle
    function void report_commit(ptg_verdict v, longint cycle);
      int slot;
      book_order_t o;
      bit bad_exposure;
      bit bad_position;
      int bad_way;
      int fill_table;
      v.commit = cycle;
      note_state_commit(cycle);
      if (!v.report_valid) return;
      slot = book.find_slot(v.session, v.value[FIELD_CLORDID]);
      if (slot >= 0) o = book.store[slot];

      // the order's account cannot be trusted, so the global kill is raised
      if (slot >= 0 && store_bad.exists(slot)) begin
        reports_by_kind[v.kind]++;
        reports_invalid++;
        parity_event(TableOrderStore, slot);
        kill_change(cycle + ReportKillDelay + KillDelay, KILL_GLOBAL, 0, 1'b1, 1'b1);
        return;
      end
      if (slot < 0 || (o.ended && v.kind != REPORT_REPLACE_ACK && v.kind != REPORT_REPLACE_REJ)) begin
        v.unknown = 1'b1;
        reports_unknown++;
        reports_by_kind[v.kind]++;
        return;
      end

      // entries a report uses once it applies to its order, the lowest table logged
      bad_exposure = book.exposure[o.account].bad;
      bad_position = book.position_bucket_bad(o.account, o.instrument, bad_way);
      fill_table = fill_bad_table(v, o.account);
      if (bad_exposure || bad_position || fill_table >= 0) begin
        reports_by_kind[v.kind]++;
        reports_invalid++;
        if (fill_table == TableAccountConfig) parity_event(TableAccountConfig, o.account);
        else if (bad_exposure || bad_position)
          parity_event(bad_exposure ? TableAccountExposure : TablePosition,
                       bad_exposure ? o.account : bad_way);
        else parity_event(TableAccountThrottle, o.account);
        kill_change(cycle + ReportKillDelay + KillDelay, KILL_ACCOUNT, o.account, 1'b1, 1'b1);
        return;
      end
      reports_by_kind[v.kind]++;

      // the cases no exchange can produce, where the gate may also count the report as unknown
      if (cycle - o.inserted < RaceWindow || (v.kind == REPORT_FILL && o.fast_ack)) begin
        v.racy = 1'b1;
        if (racy_reports == 0)
          racy_first = $sformatf("report kind %0d session %0d clordid %016h committed in cycle %0d, order inserted in %0d",
                                 v.kind, v.session, v.value[FIELD_CLORDID], cycle, o.inserted);
        racy_reports++;
        if (racy_either) begin
          racy_open.push_back(v);
          return;
        end
      end
      apply_report(v, slot, cycle);
    endfunction

    function void apply_report(ptg_verdict v, int slot, longint cycle);
      book_order_t o = book.store[slot];
      if (v.kind == REPORT_REPLACE_ACK && o.pending && !o.ended && cycle - o.replaced < RaceWindow)
        book.store[slot].fast_ack = 1'b1;
      book.report(slot, v.kind, v.value[FIELD_QUANTITY]);
      if (v.kind == REPORT_FILL) fill_credit(v, o.account);
    endfunction

    // the outcome the gate chose for the oldest open racy report, applied late because nothing
    // else has touched its order, account or pair since its commit
    function void settle_racy(bit applied);
      ptg_verdict v = racy_open.pop_front();
      if (applied) begin
        apply_report(v, book.find_slot(v.session, v.value[FIELD_CLORDID]), v.commit);
      end else begin
        v.unknown = 1'b1;
        reports_unknown++;
      end
    endfunction

    // codes 24 to 26, with the session and account configs of the message's bank
    function bit [31:0] throttle_fails(ptg_message m, ptg_verdict v);
      bit account_ok = v.present[FIELD_ACCOUNT] && v.value[FIELD_ACCOUNT] < 64'(num_accounts);
      int account = account_ok ? int'(v.value[FIELD_ACCOUNT]) : 0;
      session_config_t session;
      account_config_t account_config = '0;
      if (v.kind != ORDER_NEW && v.kind != ORDER_REPLACE) return '0;
      session = decode_session(tables.message_entry(TableSessionConfig, m.session, m.c0).image);
      note_use(v, TableSessionThrottle, m.session, throttle.session_bad(m.session));
      if (account_ok) begin
        account_config = decode_account(
            tables.message_entry(TableAccountConfig, account, m.c0).image);
        note_use(v, TableAccountThrottle, account, throttle.account_bad(account));
      end
      return throttle.check(m.c0, m.session, session, account_ok, account, account_config,
                            m.time_ns);
    endfunction

    // an applied fill with RATIO_EN reads the account config of its first beat's bank and the
    // account throttle entry, -1 when neither is bad
    function int fill_bad_table(ptg_verdict v, int account);
      if (!ratio_en || v.kind != REPORT_FILL) return -1;
      if (tables.message_entry(TableAccountConfig, account, v.c0).bad) return TableAccountConfig;
      if (throttle.account_bad(account)) return TableAccountThrottle;
      return -1;
    endfunction

    function void fill_credit(ptg_verdict v, int account);
      version_t entry = tables.message_entry(TableAccountConfig, account, v.c0);
      throttle.fill(account, decode_account(entry.image), v.time_ns);
    endfunction

    function void build_records(ptg_verdict v);
      bit [63:0] head = '0;
      bit [63:0] clordid = '0;
      bit [63:0] amounts = '0;
      bit [63:0] price = '0;
      head[7:0] = 8'(v.reason);
      head[13:8] = 6'(v.session);
      if (!v.framing) begin
        head[19:16] = 4'(v.template_index);
        head[20] = v.matched;
        head[23:21] = 3'(v.kind);
        head[31:24] = 8'(v.byte_count);
      end
      if (v.matched) begin
        if (v.present[FIELD_CLORDID]) clordid = v.value[FIELD_CLORDID];
        if (v.present[FIELD_QUANTITY]) amounts[31:0] = v.value[FIELD_QUANTITY][31:0];
        if (v.present[FIELD_INSTRUMENT]) amounts[47:32] = v.value[FIELD_INSTRUMENT][15:0];
        if (v.present[FIELD_ACCOUNT]) amounts[63:48] = v.value[FIELD_ACCOUNT][15:0];
        if (v.present[FIELD_PRICE]) price = v.price_ticks;
      end
      v.notice[0] = head;
      v.notice[1] = clordid;
      v.notice[2] = v.time_ns;
      v.audit[0] = head;
      v.audit[1] = clordid;
      v.audit[2] = amounts;
      v.audit[3] = price;
      v.audit[4] = v.time_ns;
    endfunction
  endclass

endpackage
