module tb_ptg_lookup
  import ptg_pkg::*;
#(
    parameter int NumAccounts = 16,
    parameter int NumInstruments = 32
);

  localparam int RandomCycles = 60_000;
  localparam int FailPrintLimit = 20;
  localparam int unsigned DefaultSeed = 32'd31_337;
  localparam int SweepLimit = 2 * NumInstruments + 64;

  logic clk;
  logic rst_n;
  logic s_ref_valid;
  logic s_ref_ready;
  logic [INSTRUMENT_ID_WIDTH-1:0] s_ref_instrument;
  logic [PRICE_WIDTH-1:0] s_ref_price;

  ptg_record_if record ();
  ptg_config_if config_bus ();
  ptg_status_if status ();
  ptg_ctrl_if ctrl ();
  ptg_table_if table_access ();
  ptg_account_read_if account_read ();

  assign account_read.request = 1'b0;
  assign account_read.bank = 1'b0;
  assign account_read.account = '0;

  ptg_lookup #(
      .NUM_ACCOUNTS   (NumAccounts),
      .NUM_INSTRUMENTS(NumInstruments)
  ) u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .record          (record),
      .config_out      (config_bus),
      .s_ref_valid     (s_ref_valid),
      .s_ref_ready     (s_ref_ready),
      .s_ref_instrument(s_ref_instrument),
      .s_ref_price     (s_ref_price),
      .status          (status),
      .ctrl            (ctrl),
      .table_access    (table_access),
      .account_read    (account_read)
  );

  initial clk = 1'b0;
  always #1.28 clk = ~clk;

  // model entries, zero-extended, with a flag for stored bad parity
  logic [STAGING_WIDTH-1:0] instrument_model[2][NumInstruments];
  logic instrument_bad[2][NumInstruments];
  logic [STAGING_WIDTH-1:0] account_model[2][NumAccounts];
  logic account_bad[2][NumAccounts];
  logic [STAGING_WIDTH-1:0] reference_model[NumInstruments];
  logic reference_bad[NumInstruments];

  typedef struct {
    longint unsigned          key_cycle;
    logic                     read;
    logic                     bank;
    int                       account;
    int                       instrument;
    logic [STAGING_WIDTH-1:0] instrument_entry;
    logic                     instrument_bad;
    logic [STAGING_WIDTH-1:0] account_entry;
    logic                     account_bad;
    logic [STAGING_WIDTH-1:0] reference_entry;
    logic                     reference_bad;
  } order_t;

  order_t orders[$];

  typedef enum int {
    BinOrderRead,
    BinOrderSkipped,
    BinHostRead,
    BinHostWrite,
    BinHostInject,
    BinHostParityRead,
    BinOrderParity,
    BinUpdateAtKey,
    BinUpdateAtRead,
    BinUpdateAfterRead,
    BinHostAtRead,
    BinHostAfterCollision,
    BinHostReference,
    BinUpdateDropped,
    BinCount
  } bin_e;

  int unsigned bin_hits[BinCount];
  int unsigned failed;
  longint unsigned cycle;
  longint unsigned last_key;
  longint unsigned update_cycle[NumInstruments];

  function automatic logic chance(input int unsigned percent);
    return $urandom_range(99, 0) < percent;
  endfunction

  // entries travel zero-extended on the table interface, and bits beyond an entry are ignored
  function automatic logic [STAGING_WIDTH-1:0] keep_fields(input table_e table_id,
                                                           input logic [STAGING_WIDTH-1:0] data);
    int width;
    width = table_id == TABLE_INSTRUMENT_CONFIG ? INSTRUMENT_CONFIG_WIDTH
        : (table_id == TABLE_ACCOUNT_CONFIG ? ACCOUNT_CONFIG_WIDTH : REFERENCE_PRICE_WIDTH);
    return data & ((STAGING_WIDTH'(1) << width) - STAGING_WIDTH'(1));
  endfunction

  function automatic logic [STAGING_WIDTH-1:0] random_window();
    logic [STAGING_WIDTH-1:0] window;
    for (int index = 0; index < STAGING_WORDS; index++) window[32*index+:32] = $urandom;
    return window;
  endfunction

  task automatic fail_message(input string text);
    failed++;
    if (failed <= FailPrintLimit) $display("FAIL cycle %0d: %s", cycle, text);
  endtask

  // host side: one access at a time, request dropped after the ack
  logic host_active;
  logic host_write;
  table_e host_table;
  logic host_bank;
  int host_index;
  logic host_inject;
  logic [STAGING_WIDTH-1:0] host_data;
  logic host_done_ram;
  logic [STAGING_WIDTH-1:0] host_expected;
  logic host_expected_bad;
  longint unsigned host_request_cycle;

  task automatic host_begin();
    int unsigned pick;
    pick = $urandom_range(2, 0);
    host_table = pick == 0 ? TABLE_INSTRUMENT_CONFIG
        : (pick == 1 ? TABLE_ACCOUNT_CONFIG : TABLE_REFERENCE_PRICE);
    host_write = chance(60);
    host_bank = 1'($urandom);
    host_index = host_table == TABLE_ACCOUNT_CONFIG ? int'($urandom_range(NumAccounts - 1, 0)) :
        int'($urandom_range(NumInstruments - 1, 0));
    host_inject = host_write && chance(15);
    host_data = random_window();
    host_active = 1'b1;
    host_done_ram = 1'b0;
    host_request_cycle = cycle;
  endtask

  // The RAM cycle of a host access is taken from the unit, because the ack alone does not say
  // where it fell among the order reads and stream updates.
  task automatic host_ram_cycle();
    if (host_done_ram) fail_message("second RAM cycle for one host access");
    host_done_ram = 1'b1;
    if (host_write) begin
      case (host_table)
        TABLE_INSTRUMENT_CONFIG: begin
          instrument_model[host_bank][host_index] = keep_fields(host_table, host_data);
          instrument_bad[host_bank][host_index]   = host_inject;
        end
        TABLE_ACCOUNT_CONFIG: begin
          account_model[host_bank][host_index] = keep_fields(host_table, host_data);
          account_bad[host_bank][host_index]   = host_inject;
        end
        default: begin
          reference_model[host_index] = keep_fields(host_table, host_data);
          reference_bad[host_index] = host_inject;
          update_cycle[host_index] = cycle;
        end
      endcase
    end else begin
      case (host_table)
        TABLE_INSTRUMENT_CONFIG: begin
          host_expected = instrument_model[host_bank][host_index];
          host_expected_bad = instrument_bad[host_bank][host_index];
        end
        TABLE_ACCOUNT_CONFIG: begin
          host_expected = account_model[host_bank][host_index];
          host_expected_bad = account_bad[host_bank][host_index];
        end
        default: begin
          host_expected = reference_model[host_index];
          host_expected_bad = reference_bad[host_index];
        end
      endcase
    end
  endtask

  task automatic host_finish();
    if (!host_done_ram) fail_message("host ack before its RAM cycle");
    if (host_write) begin
      bin_hits[BinHostWrite]++;
      if (host_inject) bin_hits[BinHostInject]++;
      if (host_table == TABLE_REFERENCE_PRICE) bin_hits[BinHostReference]++;
      if (table_access.read_data !== '0 || table_access.parity_error !== 1'b0) begin
        fail_message("host write ack carries data");
      end
    end else begin
      bin_hits[BinHostRead]++;
      if (host_expected_bad) bin_hits[BinHostParityRead]++;
      if (table_access.read_data !== host_expected
          || table_access.parity_error !== host_expected_bad) begin
        fail_message($sformatf(
                     "host read table %0d bank %0d index %0d: parity %b, expected %b, data %s",
                     host_table,
                     host_bank,
                     host_index,
                     table_access.parity_error,
                     host_expected_bad,
                     table_access.read_data === host_expected ? "equal" : "differs"
                     ));
      end
    end
    host_active = 1'b0;
  endtask

  // order entries snapshot at the end of c14
  task automatic order_begin();
    order_t order;
    logic matched;
    logic [2:0] kind;
    logic [15:0] account;
    logic [15:0] instrument;

    matched = !chance(10);
    kind = chance(20) ? 3'(ORDER_CANCEL) : (chance(50) ? 3'(ORDER_NEW) : 3'(ORDER_REPLACE));
    account = 16'($urandom);
    instrument = 16'($urandom);

    record.key_valid = 1'b1;
    record.matched = matched;
    record.kind = kind;
    record.bank = 1'($urandom);
    record.account = account;
    record.instrument = instrument;

    order.key_cycle = cycle;
    order.read = matched && kind != 3'(ORDER_CANCEL);
    order.bank = record.bank;
    order.account = int'(account) % NumAccounts;
    order.instrument = int'(instrument) % NumInstruments;
    orders.push_back(order);
    last_key = cycle;

    // a host access that would take the RAM in the cycle of the order read
    if (order.read && host_active && host_request_cycle + 1 == cycle) bin_hits[BinHostAtRead]++;
  endtask

  task automatic order_snapshot();
    order_t order;
    order = orders[orders.size()-1];
    order.instrument_entry = instrument_model[order.bank][order.instrument];
    order.instrument_bad = instrument_bad[order.bank][order.instrument];
    order.account_entry = account_model[order.bank][order.account];
    order.account_bad = account_bad[order.bank][order.account];
    order.reference_entry = reference_model[order.instrument];
    order.reference_bad = reference_bad[order.instrument];
    if (update_cycle[order.instrument] == cycle) bin_hits[BinUpdateAtKey]++;
    orders[orders.size()-1] = order;
  endtask

  task automatic order_check(input order_t order);
    instrument_config_t expected_instrument;
    account_config_t expected_account;
    reference_price_t expected_reference;

    if (!order.read) begin
      bin_hits[BinOrderSkipped]++;
      if (config_bus.instrument !== '0 || config_bus.account !== '0
          || config_bus.reference_price !== '0 || config_bus.instrument_parity_error !== 1'b0
          || config_bus.account_parity_error !== 1'b0
          || config_bus.reference_parity_error !== 1'b0) begin
        fail_message("config entries not zero for an order without a read");
      end
      return;
    end
    bin_hits[BinOrderRead]++;
    if (order.instrument_bad || order.account_bad || order.reference_bad) begin
      bin_hits[BinOrderParity]++;
    end
    expected_instrument = order.instrument_entry[INSTRUMENT_CONFIG_WIDTH-1:0];
    expected_account = order.account_entry[ACCOUNT_CONFIG_WIDTH-1:0];
    expected_reference = order.reference_entry[REFERENCE_PRICE_WIDTH-1:0];
    if (config_bus.instrument !== expected_instrument
        || config_bus.instrument_parity_error !== order.instrument_bad) begin
      fail_message($sformatf("instrument %0d bank %0d differs", order.instrument, order.bank));
    end
    if (config_bus.account !== expected_account
        || config_bus.account_parity_error !== order.account_bad) begin
      fail_message($sformatf("account %0d bank %0d differs", order.account, order.bank));
    end
    if (config_bus.reference_price !== expected_reference
        || config_bus.reference_parity_error !== order.reference_bad) begin
      fail_message($sformatf(
                   "reference %0d differs: price %h valid %b, expected %h %b",
                   order.instrument,
                   config_bus.reference_price.price,
                   config_bus.reference_price.valid,
                   expected_reference.price,
                   expected_reference.valid
                   ));
    end
  endtask

  // reference update accepted at the edge ending this cycle
  task automatic reference_accept();
    int index;
    if (int'(s_ref_instrument) >= NumInstruments) begin
      bin_hits[BinUpdateDropped]++;
      return;
    end
    index = int'(s_ref_instrument);
    reference_model[index] = STAGING_WIDTH'({s_ref_price, 1'b1});
    reference_bad[index] = 1'b0;
    update_cycle[index] = cycle;
    foreach (orders[position]) begin
      if (orders[position].read && orders[position].key_cycle == cycle) begin
        if (orders[position].instrument == index) bin_hits[BinUpdateAtRead]++;
        if (host_active && host_request_cycle == cycle) bin_hits[BinHostAfterCollision]++;
      end
      if (orders[position].read && orders[position].key_cycle + 1 == cycle - 1
          && orders[position].instrument == index) begin
        bin_hits[BinUpdateAfterRead]++;
      end
    end
  endtask

  initial begin
    int unsigned seed;
    int sweep_cycles;
    longint unsigned order_read_cycle;
    int unsigned alias_step;

    seed = DefaultSeed;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    $display("lookup: seed %0d", seed);

    for (int bank = 0; bank < 2; bank++) begin
      for (int index = 0; index < NumInstruments; index++) begin
        instrument_model[bank][index] = '0;
        instrument_bad[bank][index]   = 1'b0;
      end
      for (int index = 0; index < NumAccounts; index++) begin
        account_model[bank][index] = '0;
        account_bad[bank][index]   = 1'b0;
      end
    end
    for (int index = 0; index < NumInstruments; index++) begin
      reference_model[index] = '0;
      reference_bad[index] = 1'b0;
      update_cycle[index] = 0;
    end
    host_active = 1'b0;
    host_done_ram = 1'b0;
    last_key = 0;
    order_read_cycle = 0;

    // reset and init sweep
    rst_n = 1'b0;
    cycle = 0;
    record.key_valid = 1'b0;
    record.matched = 1'b0;
    record.kind = '0;
    record.bank = 1'b0;
    record.account = '0;
    record.instrument = '0;
    status.ports_ready = 1'b0;
    status.ports_ready_next = 1'b0;
    status.active_bank = 1'b0;
    ctrl.init_start = 1'b0;
    table_access.request = 1'b0;
    table_access.write = 1'b0;
    table_access.inject = 1'b0;
    table_access.bank = 1'b0;
    table_access.table_id = TABLE_INSTRUMENT_CONFIG;
    table_access.index = '0;
    table_access.write_data = '0;
    s_ref_valid = 1'b0;
    s_ref_instrument = '0;
    s_ref_price = '0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    ctrl.init_start = 1'b1;
    @(negedge clk);
    ctrl.init_start = 1'b0;
    sweep_cycles = 1;
    while (ctrl.init_done !== 1'b1 && sweep_cycles <= SweepLimit) begin
      if (s_ref_ready !== 1'b0) fail_message("s_ref_ready high during the sweep");
      @(negedge clk);
      sweep_cycles++;
    end
    if (ctrl.init_done !== 1'b1) begin
      fail_message($sformatf("init sweep not done after %0d cycles", sweep_cycles));
    end
    $display("lookup: init sweep done after %0d cycles", sweep_cycles);

    // random traffic
    while (cycle < 64'(RandomCycles)) begin
      @(negedge clk);
      cycle++;

      // outputs of this cycle
      if (host_active && table_access.ack) host_finish();
      else if (table_access.ack) fail_message("ack without a request");

      foreach (orders[position]) begin
        if (orders[position].key_cycle + 4 == cycle) begin
          if (config_bus.valid !== 1'b1) fail_message("config_out.valid missing");
          order_check(orders[position]);
        end
      end
      while (orders.size() != 0 && orders[0].key_cycle + 4 < cycle) void'(orders.pop_front());
      if (config_bus.valid === 1'b1 && (orders.size() == 0 || orders[0].key_cycle + 4 != cycle))
      begin
        fail_message("config_out.valid without an order");
      end

      if (status.ports_ready && s_ref_ready !== 1'b1) begin
        if (order_read_cycle != cycle && !(host_active && host_table == TABLE_REFERENCE_PRICE))
        begin
          fail_message("s_ref_ready low without an order read or host access");
        end
      end
      if (order_read_cycle == cycle && s_ref_ready !== 1'b0) begin
        fail_message("s_ref_ready high in an order read cycle");
      end

      // inputs of this cycle, ports_ready a register of init_done as in control
      status.ports_ready = status.ports_ready_next;
      status.ports_ready_next = status.ports_ready || ctrl.init_done;

      // the request falls in the cycle after the ack, as from a register
      if (!host_active && !table_access.request && chance(10)) host_begin();
      table_access.request = host_active || table_access.ack;
      table_access.write = host_write;
      table_access.inject = host_inject;
      table_access.bank = host_bank;
      table_access.table_id = host_table;
      table_access.index = 20'(host_index);
      table_access.write_data = host_data;

      record.key_valid = 1'b0;
      record.matched = 1'($urandom);
      record.kind = 3'($urandom);
      record.bank = 1'($urandom);
      record.account = 16'($urandom);
      record.instrument = 16'($urandom);
      if (status.ports_ready && cycle >= last_key + 64'(MSG_SPACING) && chance(40)) begin
        order_begin();
        if (orders[$].read) order_read_cycle = cycle + 1;
      end

      s_ref_valid = chance(50);
      s_ref_instrument = chance(95) ? 16'($urandom_range(NumInstruments - 1, 0)) : 16'($urandom);
      s_ref_price = {$urandom, $urandom};
      if (chance(30) && orders.size() != 0) begin
        alias_step = $urandom_range(3, 0);
        s_ref_instrument = 16'(orders[$].instrument + NumInstruments * int'(alias_step));
      end

      // state seen by the edge ending this cycle
      #0.5;
      if (u_dut.host_issue) host_ram_cycle();
      if (s_ref_valid && s_ref_ready) reference_accept();
      if (record.key_valid) order_snapshot();
    end

    // drain
    s_ref_valid = 1'b0;
    record.key_valid = 1'b0;
    repeat (80) begin
      @(negedge clk);
      cycle++;
      if (host_active && table_access.ack) host_finish();
      table_access.request = host_active || table_access.ack;
      #0.5;
      if (u_dut.host_issue) host_ram_cycle();
    end
    if (host_active) fail_message("host access never acknowledged");

    for (bin_e bin = bin_e'(0); bin < BinCount; bin = bin.next()) begin
      if (bin_hits[bin] == 0) begin
        failed++;
        $display("FAIL stimulus %s never issued", bin.name());
      end else begin
        $display("PASS stimulus %s issued %0d times", bin.name(), bin_hits[bin]);
      end
    end

    $display("lookup: %0d cycles, %0d failures", cycle, failed);
    if (failed != 0) begin
      $display("TEST FAILED");
      $fatal(1);
    end
    $display("TEST PASSED");
    $finish(0);
  end

endmodule
