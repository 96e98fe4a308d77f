module ptg_lookup
  import ptg_pkg::*;
#(
    parameter int NUM_ACCOUNTS    = DEFAULT_ACCOUNTS,
    parameter int NUM_INSTRUMENTS = DEFAULT_INSTRUMENTS
) (
    input  logic                                                    clk,
    input  logic                                                    rst_n,
           ptg_record_if.sink                                       record,
           ptg_config_if.source                                     config_out,
    input  logic                                                    s_ref_valid,
    output logic                                                    s_ref_ready,
    input  logic                          [INSTRUMENT_ID_WIDTH-1:0] s_ref_instrument,
    input  logic                          [        PRICE_WIDTH-1:0] s_ref_price,
           ptg_status_if.unit                                       status,
           ptg_ctrl_if.unit                                         ctrl,
           ptg_table_if.owner                                       table_access,
           ptg_account_read_if.table_side                           account_read
);

  localparam int AccountIndexWidth = $clog2(NUM_ACCOUNTS);
  localparam int InstrumentIndexWidth = $clog2(NUM_INSTRUMENTS);
  localparam int InstrumentDepth = 2 * NUM_INSTRUMENTS;
  localparam int AccountDepth = 2 * NUM_ACCOUNTS;
  localparam int ReferenceDepth = NUM_INSTRUMENTS;
  localparam int InstrumentAddressWidth = InstrumentIndexWidth + 1;
  localparam int AccountAddressWidth = AccountIndexWidth + 1;
  localparam int ReferenceAddressWidth = InstrumentIndexWidth;
  localparam int HostAddressWidth = InstrumentAddressWidth > AccountAddressWidth
      ? InstrumentAddressWidth : AccountAddressWidth;
  localparam int InstrumentWordWidth = INSTRUMENT_CONFIG_WIDTH + 1;
  localparam int AccountWordWidth = ACCOUNT_CONFIG_WIDTH + 1;
  localparam int ReferenceWordWidth = REFERENCE_PRICE_WIDTH + 1;
  localparam int HostWordWidth = AccountWordWidth;
  localparam int SweepDepth = InstrumentDepth > AccountDepth ? InstrumentDepth : AccountDepth;
  localparam int SweepWidth = $clog2(SweepDepth);
  localparam logic [SweepWidth:0] InstrumentSweepEnd = (SweepWidth + 1)'(InstrumentDepth);
  localparam logic [SweepWidth:0] AccountSweepEnd = (SweepWidth + 1)'(AccountDepth);
  localparam logic [SweepWidth:0] ReferenceSweepEnd = (SweepWidth + 1)'(ReferenceDepth);
  localparam logic [SweepWidth-1:0] SweepLast = SweepWidth'(SweepDepth - 1);
  localparam int RamLatency = 3;

  if (NUM_ACCOUNTS < 2 || NUM_ACCOUNTS > 2 ** ACCOUNT_ID_WIDTH
      || NUM_ACCOUNTS != 2 ** AccountIndexWidth) begin : g_bad_accounts
    $error("NUM_ACCOUNTS must be a power of two from 2 to 2^ACCOUNT_ID_WIDTH");
  end

  if (NUM_INSTRUMENTS < 2 || NUM_INSTRUMENTS > 2 ** INSTRUMENT_ID_WIDTH
      || NUM_INSTRUMENTS != 2 ** InstrumentIndexWidth) begin : g_bad_instruments
    $error("NUM_INSTRUMENTS must be a power of two from 2 to 2^INSTRUMENT_ID_WIDTH");
  end

  // init sweep
  logic                  sweep_active;
  logic [SweepWidth-1:0] sweep_address;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sweep_active   <= 1'b0;
      sweep_address  <= '0;
      ctrl.init_done <= 1'b0;
    end else if (ctrl.init_start) begin
      sweep_active   <= 1'b1;
      sweep_address  <= '0;
      ctrl.init_done <= 1'b0;
    end else if (sweep_active) begin
      sweep_address <= sweep_address + 1'b1;
      if (sweep_address == SweepLast) begin
        sweep_active   <= 1'b0;
        ctrl.init_done <= 1'b1;
      end
    end
  end

  // Order reads enter the RAMs in c14 straight from the record. The RAM input stage holds them
  // for a cycle, so that they reach the macros in c15.
  logic                              order_issue;
  logic                              order_read;
  logic [InstrumentAddressWidth-1:0] order_instrument_address;
  logic [   AccountAddressWidth-1:0] order_account_address;
  logic [ ReferenceAddressWidth-1:0] order_reference_address;

  assign order_issue = record.key_valid && record.matched
      && (record.kind == 3'(ORDER_NEW) || record.kind == 3'(ORDER_REPLACE));
  assign order_instrument_address = {record.bank, record.instrument[InstrumentIndexWidth-1:0]};
  assign order_account_address = {record.bank, record.account[AccountIndexWidth-1:0]};
  assign order_reference_address = record.instrument[InstrumentIndexWidth-1:0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      order_read <= 1'b0;
    end else begin
      order_read <= order_issue;
    end
  end

  // host access, one RAM cycle in the first cycle left free by the order reads and the stream
  logic                          host_start;
  logic                          host_busy;
  logic                          host_pending;
  logic                          host_issue;
  logic                          host_reference_next;
  logic   [                 2:0] host_stage;
  logic                          host_write;
  table_e                        host_table;
  logic   [HostAddressWidth-1:0] host_address;
  logic   [   HostWordWidth-1:0] host_word;
  logic   [   HostWordWidth-1:0] host_word_next;
  logic   [HostAddressWidth-1:0] host_address_next;

  assign host_start = table_access.request && !host_busy && !sweep_active && !ctrl.init_start;

  // The word and its parity are formed a cycle ahead, so that only the claim mux sits in front
  // of the RAM input stage.
  instrument_config_t instrument_host_entry;
  account_config_t    account_host_entry;
  reference_price_t   reference_host_entry;

  assign instrument_host_entry = table_access.write_data[INSTRUMENT_CONFIG_WIDTH-1:0];
  assign account_host_entry = table_access.write_data[ACCOUNT_CONFIG_WIDTH-1:0];
  assign reference_host_entry = table_access.write_data[REFERENCE_PRICE_WIDTH-1:0];

  always_comb begin
    host_word_next = '0;
    host_address_next = '0;
    if (table_access.table_id == TABLE_INSTRUMENT_CONFIG) begin
      host_word_next[InstrumentWordWidth-1:0] = {
        (^instrument_host_entry) ^ table_access.inject, instrument_host_entry
      };
      host_address_next[InstrumentAddressWidth-1:0] = {
        table_access.bank, table_access.index[InstrumentIndexWidth-1:0]
      };
    end else if (table_access.table_id == TABLE_ACCOUNT_CONFIG) begin
      host_word_next[AccountWordWidth-1:0] = {
        (^account_host_entry) ^ table_access.inject, account_host_entry
      };
      host_address_next[AccountAddressWidth-1:0] = {
        table_access.bank, table_access.index[AccountIndexWidth-1:0]
      };
    end else if (table_access.table_id == TABLE_REFERENCE_PRICE) begin
      host_word_next[ReferenceWordWidth-1:0] = {
        (^reference_host_entry) ^ table_access.inject, reference_host_entry
      };
      host_address_next[ReferenceAddressWidth-1:0] = table_access.index[InstrumentIndexWidth-1:0];
    end
  end

  // Report reads of the account config wait at most one cycle for an order read, because order
  // reads are at least six cycles apart.
  logic                           report_pending;
  logic                           report_issue;
  logic [AccountAddressWidth-1:0] report_address;
  logic [         RamLatency-1:0] report_stage;

  assign report_issue = report_pending && !order_issue && !sweep_active;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      report_pending <= 1'b0;
      report_stage   <= '0;
    end else begin
      if (account_read.request) begin
        report_pending <= 1'b1;
      end else if (report_issue) begin
        report_pending <= 1'b0;
      end
      report_stage <= {report_stage[RamLatency-2:0], report_issue};
    end
  end

  always_ff @(posedge clk) begin
    if (account_read.request) begin
      report_address <= {account_read.bank, account_read.account[AccountIndexWidth-1:0]};
    end
  end

  logic ref_deferred;

  assign host_issue = host_pending && !order_issue && !ref_deferred && !sweep_active
      && !(report_issue && host_table == TABLE_ACCOUNT_CONFIG);

  // the stream stays closed while a host access of its table waits for the RAM
  assign host_reference_next =
      (host_start && table_access.table_id == TABLE_REFERENCE_PRICE)
      || (host_pending && !host_issue && host_table == TABLE_REFERENCE_PRICE);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      host_busy <= 1'b0;
      host_pending <= 1'b0;
      host_stage <= '0;
    end else begin
      host_stage <= {host_stage[1:0], host_issue};
      if (host_start) begin
        host_pending <= 1'b1;
      end else if (host_issue) begin
        host_pending <= 1'b0;
      end
      if (host_start) begin
        host_busy <= 1'b1;
      end else if (table_access.ack) begin
        host_busy <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (host_start) begin
      host_write <= table_access.write;
      host_table <= table_access.table_id;
      host_address <= host_address_next;
      host_word <= host_word_next;
    end
  end

  // reference-price stream, ready decided a cycle ahead, so it takes the next value of ports_ready
  logic ref_ready_next;
  logic ref_ready_q;
  logic ref_write;

  assign ref_ready_next = status.ports_ready_next && !sweep_active && !ctrl.init_start
      && !order_issue && !host_reference_next;

  // An update for an instrument beyond the table is taken and dropped rather than aliased.
  assign ref_write = s_ref_valid && s_ref_ready && int'(s_ref_instrument) < NUM_INSTRUMENTS;

  // rst_n closes the port in the first reset cycle, before the register has cleared
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ref_ready_q <= 1'b0;
    end else begin
      ref_ready_q <= ref_ready_next;
    end
  end

  assign s_ref_ready = ref_ready_q && rst_n;

  reference_price_t                             ref_entry;
  logic             [   ReferenceWordWidth-1:0] ref_word;
  logic                                         ref_direct;
  logic                                         ref_collision;
  logic             [ReferenceAddressWidth-1:0] ref_deferred_address;
  logic             [   ReferenceWordWidth-1:0] ref_deferred_word;
  logic             [                      2:0] ref_forward_stage;

  assign ref_entry.valid = 1'b1;
  assign ref_entry.price = $signed(s_ref_price);
  assign ref_word = {^ref_entry, ref_entry};

  // An update taken in c14 meets the order read at the RAM input. It is written a cycle late,
  // in c15 when the port is closed, and passed to the order's entry in c17, because an update
  // taken in c14 must be seen by that order.
  assign ref_direct = ref_write && !order_issue;
  assign ref_collision = ref_write && order_issue;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ref_deferred <= 1'b0;
      ref_forward_stage <= '0;
    end else begin
      ref_deferred <= ref_collision;
      ref_forward_stage <= {
        ref_forward_stage[1:0],
        ref_collision && s_ref_instrument[ReferenceAddressWidth-1:0] == order_reference_address
      };
    end
  end

  always_ff @(posedge clk) begin
    if (ref_collision) begin
      ref_deferred_address <= s_ref_instrument[ReferenceAddressWidth-1:0];
      ref_deferred_word <= ref_word;
    end
  end

  // RAM claims in priority order: sweep, order, report (account config only), host, deferred
  // stream, stream
  logic [2:0] instrument_claim;
  logic [3:0] account_claim;
  logic [4:0] reference_claim;

  assign instrument_claim = {
    host_issue && host_table == TABLE_INSTRUMENT_CONFIG, order_issue, sweep_active
  };
  assign account_claim = {
    host_issue && host_table == TABLE_ACCOUNT_CONFIG, report_issue, order_issue, sweep_active
  };
  assign reference_claim = {
    ref_direct,
    ref_deferred,
    host_issue && host_table == TABLE_REFERENCE_PRICE,
    order_issue,
    sweep_active
  };

  // instrument config RAM
  logic                              instrument_en;
  logic                              instrument_we;
  logic [InstrumentAddressWidth-1:0] instrument_addr;
  logic [   InstrumentWordWidth-1:0] instrument_wdata;
  logic [   InstrumentWordWidth-1:0] instrument_rdata;

  always_comb begin
    instrument_en = 1'b0;
    instrument_we = 1'b0;
    instrument_addr = order_instrument_address;
    instrument_wdata = '0;
    if (instrument_claim[0]) begin
      instrument_en   = {1'b0, sweep_address} < InstrumentSweepEnd;
      instrument_we   = 1'b1;
      instrument_addr = sweep_address[InstrumentAddressWidth-1:0];
    end else if (instrument_claim[1]) begin
      instrument_en = 1'b1;
    end else if (instrument_claim[2]) begin
      instrument_en = 1'b1;
      instrument_we = host_write;
      instrument_addr = host_address[InstrumentAddressWidth-1:0];
      instrument_wdata = host_word[InstrumentWordWidth-1:0];
    end
  end

  ptg_ram_sp #(
      .DEPTH  (InstrumentDepth),
      .WIDTH  (InstrumentWordWidth),
      .LATENCY(RamLatency)
  ) u_instrument_ram (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (instrument_en),
      .we   (instrument_we),
      .addr (instrument_addr),
      .wdata(instrument_wdata),
      .rdata(instrument_rdata)
  );

  // account config RAM
  logic                           account_en;
  logic                           account_we;
  logic [AccountAddressWidth-1:0] account_addr;
  logic [   AccountWordWidth-1:0] account_wdata;
  logic [   AccountWordWidth-1:0] account_rdata;

  always_comb begin
    account_en = 1'b0;
    account_we = 1'b0;
    account_addr = order_account_address;
    account_wdata = '0;
    if (account_claim[0]) begin
      account_en   = {1'b0, sweep_address} < AccountSweepEnd;
      account_we   = 1'b1;
      account_addr = sweep_address[AccountAddressWidth-1:0];
    end else if (account_claim[1]) begin
      account_en = 1'b1;
    end else if (account_claim[2]) begin
      account_en   = 1'b1;
      account_addr = report_address;
    end else if (account_claim[3]) begin
      account_en = 1'b1;
      account_we = host_write;
      account_addr = host_address[AccountAddressWidth-1:0];
      account_wdata = host_word[AccountWordWidth-1:0];
    end
  end

  ptg_ram_sp #(
      .DEPTH  (AccountDepth),
      .WIDTH  (AccountWordWidth),
      .LATENCY(RamLatency)
  ) u_account_ram (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (account_en),
      .we   (account_we),
      .addr (account_addr),
      .wdata(account_wdata),
      .rdata(account_rdata)
  );

  // reference price RAM
  logic                             reference_en;
  logic                             reference_we;
  logic [ReferenceAddressWidth-1:0] reference_addr;
  logic [   ReferenceWordWidth-1:0] reference_wdata;
  logic [   ReferenceWordWidth-1:0] reference_rdata;

  always_comb begin
    reference_en = 1'b0;
    reference_we = 1'b0;
    reference_addr = order_reference_address;
    reference_wdata = '0;
    if (reference_claim[0]) begin
      reference_en   = {1'b0, sweep_address} < ReferenceSweepEnd;
      reference_we   = 1'b1;
      reference_addr = sweep_address[ReferenceAddressWidth-1:0];
    end else if (reference_claim[1]) begin
      reference_en = 1'b1;
    end else if (reference_claim[2]) begin
      reference_en = 1'b1;
      reference_we = host_write;
      reference_addr = host_address[ReferenceAddressWidth-1:0];
      reference_wdata = host_word[ReferenceWordWidth-1:0];
    end else if (reference_claim[3]) begin
      reference_en = 1'b1;
      reference_we = 1'b1;
      reference_addr = ref_deferred_address;
      reference_wdata = ref_deferred_word;
    end else if (reference_claim[4]) begin
      reference_en = 1'b1;
      reference_we = 1'b1;
      reference_addr = s_ref_instrument[ReferenceAddressWidth-1:0];
      reference_wdata = ref_word;
    end
  end

  ptg_ram_sp #(
      .DEPTH  (ReferenceDepth),
      .WIDTH  (ReferenceWordWidth),
      .LATENCY(RamLatency)
  ) u_reference_ram (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (reference_en),
      .we   (reference_we),
      .addr (reference_addr),
      .wdata(reference_wdata),
      .rdata(reference_rdata)
  );

  // read data, in c17 for an order and three cycles after the RAM cycle for the host
  logic [ReferenceWordWidth-1:0] reference_word;

  assign reference_word = ref_forward_stage[2] ? ref_deferred_word : reference_rdata;

  // entries and parity checks
  instrument_config_t instrument_entry;
  account_config_t    account_entry;
  reference_price_t   reference_entry;
  logic               instrument_parity_error;
  logic               account_parity_error;
  logic               reference_parity_error;

  assign instrument_entry = instrument_rdata[InstrumentWordWidth-2:0];
  assign account_entry = account_rdata[AccountWordWidth-2:0];
  assign reference_entry = reference_word[ReferenceWordWidth-2:0];
  assign instrument_parity_error = ^instrument_rdata;
  assign account_parity_error = ^account_rdata;
  assign reference_parity_error = ^reference_word;

  // config out in c18
  logic [2:0] config_stage;
  logic [1:0] order_stage;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      config_stage <= '0;
      order_stage <= '0;
      config_out.valid <= 1'b0;
    end else begin
      config_stage <= {config_stage[1:0], record.key_valid};
      order_stage <= {order_stage[0], order_read};
      config_out.valid <= config_stage[2];
    end
  end

  always_ff @(posedge clk) begin
    if (config_stage[2]) begin
      if (order_stage[1]) begin
        config_out.instrument <= instrument_entry;
        config_out.instrument_parity_error <= instrument_parity_error;
        config_out.account <= account_entry;
        config_out.account_parity_error <= account_parity_error;
        config_out.reference_price <= reference_entry;
        config_out.reference_parity_error <= reference_parity_error;
      end else begin
        config_out.instrument <= '0;
        config_out.instrument_parity_error <= 1'b0;
        config_out.account <= '0;
        config_out.account_parity_error <= 1'b0;
        config_out.reference_price <= '0;
        config_out.reference_parity_error <= 1'b0;
      end
    end
  end

  // report read answer, a cycle after its data leaves the RAM
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      account_read.response <= 1'b0;
    end else begin
      account_read.response <= report_stage[RamLatency-1];
    end
  end

  always_ff @(posedge clk) begin
    if (report_stage[RamLatency-1]) begin
      account_read.ratio_enable   <= account_entry.ratio_enable;
      account_read.window_shift   <= account_entry.window_shift;
      account_read.base_allowance <= account_entry.base_allowance;
      account_read.fill_ratio     <= account_entry.fill_ratio;
      account_read.parity_error   <= account_parity_error;
    end
  end

  // host ack, four cycles after the access enters the RAM
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      table_access.ack <= 1'b0;
    end else begin
      table_access.ack <= host_stage[2];
    end
  end

  always_ff @(posedge clk) begin
    if (host_stage[2]) begin
      table_access.read_data <= '0;
      table_access.parity_error <= 1'b0;
      if (!host_write && host_table == TABLE_INSTRUMENT_CONFIG) begin
        table_access.read_data <= STAGING_WIDTH'(instrument_entry);
        table_access.parity_error <= instrument_parity_error;
      end else if (!host_write && host_table == TABLE_ACCOUNT_CONFIG) begin
        table_access.read_data <= STAGING_WIDTH'(account_entry);
        table_access.parity_error <= account_parity_error;
      end else if (!host_write && host_table == TABLE_REFERENCE_PRICE) begin
        table_access.read_data <= STAGING_WIDTH'(reference_entry);
        table_access.parity_error <= reference_parity_error;
      end
    end
  end

endmodule
