module tb_ptg_control #(
    parameter bit MassCancelEnable = 1'b1,
    parameter bit RatioEnable = 1'b1
);
  import ptg_pkg::*;

  localparam int Accounts = 16;
  localparam int Instruments = 32;
  localparam int Orders = 64;
  localparam int PositionBuckets = 4;
  localparam int BookBuckets = 8;
  localparam int Owners = 6;
  localparam int InitCycles[Owners] = '{150, 170, 130, 190, 160, 140};
  localparam int OwnerDelayMax = 12;
  localparam int PollLimit = 200;
  localparam int FailPrintLimit = 30;
  localparam int unsigned DefaultSeed = 32'd4_711;

  localparam logic [1:0] Okay = 2'b00;
  localparam logic [1:0] Slverr = 2'b10;

  // register map
  localparam logic [11:0] RegId = 12'h000;
  localparam logic [11:0] RegVersion = 12'h004;
  localparam logic [11:0] RegFeatures = 12'h008;
  localparam logic [11:0] RegControl = 12'h010;
  localparam logic [11:0] RegStatus = 12'h014;
  localparam logic [11:0] RegCommit = 12'h018;
  localparam logic [11:0] RegIrqStatus = 12'h020;
  localparam logic [11:0] RegIrqMask = 12'h024;
  localparam logic [11:0] RegParityCount = 12'h030;
  localparam logic [11:0] RegParityLog = 12'h034;
  localparam logic [11:0] RegParityInject = 12'h038;
  localparam logic [11:0] RegTableControl = 12'h040;
  localparam logic [11:0] RegTableIndex = 12'h044;
  localparam logic [11:0] RegData0 = 12'h080;
  localparam logic [11:0] RegVerdictCount0 = 12'h100;
  localparam logic [11:0] RegCancelsGenerated = 12'h180;
  localparam logic [11:0] RegReportsInvalid = 12'h184;
  localparam logic [11:0] RegReportsUnknown = 12'h188;
  localparam logic [11:0] RegReportsByKind0 = 12'h1A0;
  localparam logic [11:0] RegKillControl = 12'h200;
  localparam logic [11:0] RegKillStatus = 12'h204;
  localparam logic [11:0] RegSessionKillLow = 12'h208;
  localparam logic [11:0] RegSessionKillHigh = 12'h20C;
  localparam logic [11:0] RegAccountKillIndex = 12'h210;
  localparam logic [11:0] RegAccountKillState = 12'h214;

  localparam logic [31:0] ExpectedId = 32'h5054_4731;
  localparam logic [31:0] ExpectedVersion = 32'h0001_0000;
  // accounts 2^4, instruments 2^5, orders 2^6, audit absent
  localparam logic [31:0] ExpectedFeatures = {
    32'h0605_0400 | {29'd0, RatioEnable, 1'b0, MassCancelEnable}
  };

  localparam int StatusInitDone = 0;
  localparam int StatusActiveBank = 1;
  localparam int StatusTableBusy = 2;
  localparam int StatusShadowHold = 3;
  localparam int StatusTableParity = 4;

  typedef logic [STAGING_WORDS-1:0][31:0] words_t;

  logic clk;
  logic rst_n;
  longint unsigned cycle;

  // host port
  logic s_axil_awvalid;
  logic s_axil_awready;
  logic [11:0] s_axil_awaddr;
  logic [2:0] s_axil_awprot;
  logic s_axil_wvalid;
  logic s_axil_wready;
  logic [31:0] s_axil_wdata;
  logic [3:0] s_axil_wstrb;
  logic s_axil_bvalid;
  logic s_axil_bready;
  logic [1:0] s_axil_bresp;
  logic s_axil_arvalid;
  logic s_axil_arready;
  logic [11:0] s_axil_araddr;
  logic [2:0] s_axil_arprot;
  logic s_axil_rvalid;
  logic s_axil_rready;
  logic [31:0] s_axil_rdata;
  logic [1:0] s_axil_rresp;
  logic irq;

  ptg_status_if status ();
  ptg_template_if order_templates ();
  ptg_template_if report_templates ();
  ptg_session_if order_session ();
  ptg_session_if report_session ();
  ptg_session_if throttle_session ();
  ptg_cancel_layout_if cancel_layout ();
  ptg_ctrl_if lookup_ctrl ();
  ptg_ctrl_if book_ctrl ();
  ptg_ctrl_if exposure_ctrl ();
  ptg_ctrl_if position_ctrl ();
  ptg_ctrl_if lists_ctrl ();
  ptg_ctrl_if throttle_ctrl ();
  ptg_table_if lookup_table ();
  ptg_table_if exposure_table ();
  ptg_table_if position_table ();
  ptg_table_if book_table ();
  ptg_table_if lists_table ();
  ptg_table_if throttle_table ();
  ptg_parity_if order_parity ();
  ptg_parity_if report_parity ();
  ptg_parity_if list_parity ();
  ptg_parity_if free_parity ();
  ptg_report_event_if report_event ();
  ptg_kill_host_if kill_host ();
  ptg_kill_if kill_pipeline ();
  ptg_pass_status_if pass_status ();
  ptg_frame_if report_frame ();
  ptg_pass_status_if kill_pass_status ();
  ptg_frame_if order_frame ();
  ptg_drain_if drain ();
  ptg_walk_kill_if walk ();
  ptg_verdict_if verdict ();
  ptg_record_if report_record ();

  ptg_control #(
      .MASS_CANCEL_EN      (MassCancelEnable),
      .AUDIT_EN            (1'b0),
      .RATIO_EN            (RatioEnable),
      .NUM_ACCOUNTS        (Accounts),
      .NUM_INSTRUMENTS     (Instruments),
      .NUM_ORDERS          (Orders),
      .NUM_POSITION_BUCKETS(PositionBuckets),
      .NUM_BOOK_BUCKETS    (BookBuckets)
  ) u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_axil_awvalid  (s_axil_awvalid),
      .s_axil_awready  (s_axil_awready),
      .s_axil_awaddr   (s_axil_awaddr),
      .s_axil_awprot   (s_axil_awprot),
      .s_axil_wvalid   (s_axil_wvalid),
      .s_axil_wready   (s_axil_wready),
      .s_axil_wdata    (s_axil_wdata),
      .s_axil_wstrb    (s_axil_wstrb),
      .s_axil_bvalid   (s_axil_bvalid),
      .s_axil_bready   (s_axil_bready),
      .s_axil_bresp    (s_axil_bresp),
      .s_axil_arvalid  (s_axil_arvalid),
      .s_axil_arready  (s_axil_arready),
      .s_axil_araddr   (s_axil_araddr),
      .s_axil_arprot   (s_axil_arprot),
      .s_axil_rvalid   (s_axil_rvalid),
      .s_axil_rready   (s_axil_rready),
      .s_axil_rdata    (s_axil_rdata),
      .s_axil_rresp    (s_axil_rresp),
      .irq             (irq),
      .status          (status),
      .order_templates (order_templates),
      .report_templates(report_templates),
      .order_session   (order_session),
      .report_session  (report_session),
      .throttle_session(throttle_session),
      .cancel_layout   (cancel_layout),
      .lookup_ctrl     (lookup_ctrl),
      .book_ctrl       (book_ctrl),
      .exposure_ctrl   (exposure_ctrl),
      .position_ctrl   (position_ctrl),
      .lists_ctrl      (lists_ctrl),
      .throttle_ctrl   (throttle_ctrl),
      .lookup_table    (lookup_table),
      .exposure_table  (exposure_table),
      .position_table  (position_table),
      .book_table      (book_table),
      .lists_table     (lists_table),
      .throttle_table  (throttle_table),
      .order_parity    (order_parity),
      .report_parity   (report_parity),
      .list_parity     (list_parity),
      .free_parity     (free_parity),
      .report_event    (report_event),
      .kill            (kill_host),
      .pass_status     (pass_status),
      .verdict         (verdict),
      .report_record   (report_record),
      .report_frame    (report_frame)
  );

  // The kill unit behind the kill registers, with no messages and no walker. Its pass status
  // stays here, and the bench drives the pass status of control itself.
  ptg_kill #(
      .NUM_ACCOUNTS  (Accounts),
      .MASS_CANCEL_EN(MassCancelEnable)
  ) u_kill (
      .clk        (clk),
      .rst_n      (rst_n),
      .pipeline   (kill_pipeline),
      .host       (kill_host),
      .order_frame(order_frame),
      .drain      (drain),
      .walk       (walk),
      .pass_status(kill_pass_status)
  );

  assign order_frame.start = 1'b0;
  assign order_frame.start_session = '0;
  assign order_frame.start_time = '0;
  assign order_frame.start_bank = 1'b0;
  assign order_frame.done = 1'b0;
  assign order_frame.byte_count = '0;
  assign order_frame.fault = 1'b0;
  assign drain.message_done = 1'b0;
  assign walk.pass_take = 1'b0;
  assign walk.visit_session = '0;
  assign walk.visit_account = '0;
  assign walk.pass_active = 1'b0;
  assign walk.pass_done = 1'b0;
  assign walk.cancel_built = 1'b0;

  initial clk = 1'b0;
  always #1.28 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // results
  int unsigned passed;
  int unsigned failed;

  task automatic check(input logic condition, input string text);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      if (failed <= FailPrintLimit) $display("FAIL cycle %0d: %s", cycle, text);
    end
  endtask

  // ready generators
  int unsigned bready_percent;
  int unsigned rready_percent;
  int unsigned valid_gap_max;

  always @(posedge clk) begin
    s_axil_bready <= $urandom_range(99, 0) < bready_percent;
    s_axil_rready <= $urandom_range(99, 0) < rready_percent;
  end

  // write and read servers, so that each channel's handshake code exists once; callers queue
  // a request and wait for its response
  typedef struct {
    logic [11:0] address;
    logic [31:0] data;
    logic [3:0]  strobe;
  } request_t;

  request_t write_requests[$];
  request_t read_requests[$];
  logic [1:0] write_responses[$];
  logic [1:0] read_responses[$];
  logic [31:0] read_results[$];
  int unsigned writes_issued;
  int unsigned writes_done;
  int unsigned reads_issued;
  int unsigned reads_done;
  longint unsigned last_write_cycle;
  longint unsigned last_read_cycle;
  event write_kick;
  event read_kick;

  initial
    forever begin
      request_t request;
      int unsigned skew;
      while (write_requests.size() == 0) @(write_kick);
      request = write_requests.pop_front();
      repeat ($urandom_range(valid_gap_max, 0)) @(posedge clk);
      skew = $urandom_range(3, 0) == 0 ? $urandom_range(3, 1) : 0;
      s_axil_awaddr <= request.address;
      s_axil_awprot <= 3'($urandom);
      s_axil_wdata  <= request.data;
      s_axil_wstrb  <= request.strobe;
      if (skew != 0 && $urandom_range(1, 0) == 0) begin
        s_axil_awvalid <= 1'b1;
        repeat (skew) @(posedge clk);
        s_axil_wvalid <= 1'b1;
      end else if (skew != 0) begin
        s_axil_wvalid <= 1'b1;
        repeat (skew) @(posedge clk);
        s_axil_awvalid <= 1'b1;
      end else begin
        s_axil_awvalid <= 1'b1;
        s_axil_wvalid  <= 1'b1;
      end
      do @(posedge clk); while (!(s_axil_awready && s_axil_wready));
      last_write_cycle = cycle;
      s_axil_awvalid <= 1'b0;
      s_axil_wvalid  <= 1'b0;
      do @(posedge clk); while (!(s_axil_bvalid && s_axil_bready));
      write_responses.push_back(s_axil_bresp);
      writes_done++;
    end

  initial
    forever begin
      request_t request;
      while (read_requests.size() == 0) @(read_kick);
      request = read_requests.pop_front();
      repeat ($urandom_range(valid_gap_max, 0)) @(posedge clk);
      s_axil_arvalid <= 1'b1;
      s_axil_araddr  <= request.address;
      s_axil_arprot  <= 3'($urandom);
      do @(posedge clk); while (!s_axil_arready);
      last_read_cycle = cycle;
      s_axil_arvalid <= 1'b0;
      do @(posedge clk); while (!(s_axil_rvalid && s_axil_rready));
      read_results.push_back(s_axil_rdata);
      read_responses.push_back(s_axil_rresp);
      reads_done++;
    end

  task automatic axi_write(input logic [11:0] address, input logic [31:0] data,
                           input logic [3:0] strobe, output logic [1:0] response);
    request_t request;
    request.address = address;
    request.data = data;
    request.strobe = strobe;
    write_requests.push_back(request);
    writes_issued++;
    ->write_kick;
    while (writes_done != writes_issued) @(posedge clk);
    response = write_responses.pop_front();
  endtask

  task automatic axi_read(input logic [11:0] address, output logic [31:0] data,
                          output logic [1:0] response);
    request_t request;
    request.address = address;
    request.data = '0;
    request.strobe = '0;
    read_requests.push_back(request);
    reads_issued++;
    ->read_kick;
    while (reads_done != reads_issued) @(posedge clk);
    data = read_results.pop_front();
    response = read_responses.pop_front();
  endtask

  task automatic write_expect(input logic [11:0] address, input logic [31:0] data,
                              input logic [3:0] strobe, input logic [1:0] expected);
    logic [1:0] response;
    axi_write(address, data, strobe, response);
    check(response === expected, $sformatf(
          "write %03h = %08h strobe %h: response %0d, expected %0d",
          address,
          data,
          strobe,
          response,
          expected
          ));
  endtask

  task automatic write_ok(input logic [11:0] address, input logic [31:0] data);
    write_expect(address, data, 4'hF, Okay);
  endtask

  task automatic read_expect(input logic [11:0] address, input logic [31:0] expected,
                             input logic [1:0] expected_response);
    logic [31:0] data;
    logic [ 1:0] response;
    axi_read(address, data, response);
    check(data === expected && response === expected_response, $sformatf(
          "read %03h: %08h response %0d, expected %08h response %0d",
          address,
          data,
          response,
          expected,
          expected_response
          ));
  endtask

  task automatic read_value(input logic [11:0] address, output logic [31:0] data);
    logic [1:0] response;
    axi_read(address, data, response);
    check(response === Okay, $sformatf("read %03h: response %0d", address, response));
  endtask

  // handshake monitor
  int unsigned both_accepted;
  int unsigned bank_flips;
  logic bank_history[longint unsigned];
  logic previous_aw_accept;
  logic previous_ar_accept;
  logic previous_reset = 1'b0;

  initial
    forever begin
      @(posedge clk);
      bank_history[cycle] = status.active_bank;
      if (!rst_n) begin
        check(
            !s_axil_awready && !s_axil_wready && !s_axil_arready && !s_axil_bvalid
            && !s_axil_rvalid && !irq,
            "a ready, valid or irq output is high in reset");
        if (previous_reset) check(!status.ports_ready, "ports_ready high in reset");
        previous_aw_accept = 1'b0;
        previous_ar_accept = 1'b0;
        previous_reset = 1'b1;
      end else begin
        previous_reset = 1'b0;
        if (s_axil_awready !== s_axil_wready) check(1'b0, "awready and wready differ");
        if (s_axil_awready && !(s_axil_awvalid && s_axil_wvalid)) begin
          check(1'b0, "write accepted without both valids");
        end
        if (previous_aw_accept && !s_axil_bvalid) check(1'b0, "no bvalid after a write");
        if (previous_ar_accept && !s_axil_rvalid) check(1'b0, "no rvalid after a read");
        if (s_axil_awready && s_axil_arready) both_accepted++;
        if (cycle > 0 && bank_history.exists(
                cycle - 1
            ) && bank_history[cycle-1] !== status.active_bank)
          bank_flips++;
        previous_aw_accept = s_axil_awready;
        previous_ar_accept = s_axil_arready;
      end
    end

  // stand-in owners: lookup (tables 4 to 6), exposure (7), position (8), book (9 and 12), scope
  // lists (13) and throttles (10 and 11)
  typedef struct {
    logic                     parity;
    logic [STAGING_WIDTH-1:0] data;
  } stored_t;

  typedef struct {
    logic                         request;
    logic                         write;
    logic                         inject;
    logic                         bank;
    table_e                       table_id;
    logic [TABLE_INDEX_WIDTH-1:0] index;
    logic [STAGING_WIDTH-1:0]     write_data;
  } port_request_t;

  stored_t owner_ram[bit [31:0]];
  int unsigned owner_requests;
  int unsigned owner_injects;
  int unsigned owner_port_requests[Owners];
  logic owner_last_write;
  logic owner_last_inject;
  logic owner_last_bank;
  table_e owner_last_table;
  logic [TABLE_INDEX_WIDTH-1:0] owner_last_index;
  logic [STAGING_WIDTH-1:0] owner_last_data;
  int owner_last_port;
  int unsigned owner_delay_max;
  int unsigned owner_delay_min;
  int owner_count;
  int init_count[Owners];
  int unsigned init_pulses;

  typedef enum int {
    OWNER_IDLE,
    OWNER_WAIT,
    OWNER_ACK
  } owner_state_e;

  owner_state_e owner_state;

  function automatic logic table_banked(input int table_id);
    return table_id == int'(TABLE_INSTRUMENT_CONFIG) || table_id == int'(TABLE_ACCOUNT_CONFIG);
  endfunction

  function automatic bit [31:0] owner_key(input table_e table_id, input logic bank,
                                          input logic [TABLE_INDEX_WIDTH-1:0] index);
    return {3'd0, table_id, 3'd0, table_banked(int'(table_id)) && bank, index};
  endfunction

  function automatic int owner_of(input int table_id);
    case (table_id)
      7: return 1;
      8: return 2;
      9, 12: return 3;
      13: return 4;
      10, 11: return 5;
      default: return 0;
    endcase
  endfunction

  function automatic port_request_t port_sample(input int port);
    port_request_t sample;
    case (port)
      0:
      sample = '{
          lookup_table.request,
          lookup_table.write,
          lookup_table.inject,
          lookup_table.bank,
          lookup_table.table_id,
          lookup_table.index,
          lookup_table.write_data
      };
      1:
      sample = '{
          exposure_table.request,
          exposure_table.write,
          exposure_table.inject,
          exposure_table.bank,
          exposure_table.table_id,
          exposure_table.index,
          exposure_table.write_data
      };
      2:
      sample = '{
          position_table.request,
          position_table.write,
          position_table.inject,
          position_table.bank,
          position_table.table_id,
          position_table.index,
          position_table.write_data
      };
      3:
      sample = '{
          book_table.request,
          book_table.write,
          book_table.inject,
          book_table.bank,
          book_table.table_id,
          book_table.index,
          book_table.write_data
      };
      4:
      sample = '{
          lists_table.request,
          lists_table.write,
          lists_table.inject,
          lists_table.bank,
          lists_table.table_id,
          lists_table.index,
          lists_table.write_data
      };
      default:
      sample = '{
          throttle_table.request,
          throttle_table.write,
          throttle_table.inject,
          throttle_table.bank,
          throttle_table.table_id,
          throttle_table.index,
          throttle_table.write_data
      };
    endcase
    return sample;
  endfunction

  task automatic port_answer(input int port, input logic ack, input logic [STAGING_WIDTH-1:0] data,
                             input logic parity_error);
    case (port)
      0: begin
        lookup_table.ack <= ack;
        if (ack) lookup_table.read_data <= data;
        if (ack) lookup_table.parity_error <= parity_error;
      end
      1: begin
        exposure_table.ack <= ack;
        if (ack) exposure_table.read_data <= data;
        if (ack) exposure_table.parity_error <= parity_error;
      end
      2: begin
        position_table.ack <= ack;
        if (ack) position_table.read_data <= data;
        if (ack) position_table.parity_error <= parity_error;
      end
      3: begin
        book_table.ack <= ack;
        if (ack) book_table.read_data <= data;
        if (ack) book_table.parity_error <= parity_error;
      end
      4: begin
        lists_table.ack <= ack;
        if (ack) lists_table.read_data <= data;
        if (ack) lists_table.parity_error <= parity_error;
      end
      default: begin
        throttle_table.ack <= ack;
        if (ack) throttle_table.read_data <= data;
        if (ack) throttle_table.parity_error <= parity_error;
      end
    endcase
  endtask

  task automatic set_init_done(input int port, input logic done);
    case (port)
      0: lookup_ctrl.init_done <= done;
      1: exposure_ctrl.init_done <= done;
      2: position_ctrl.init_done <= done;
      3: book_ctrl.init_done <= done;
      4: lists_ctrl.init_done <= done;
      default: throttle_ctrl.init_done <= done;
    endcase
  endtask

  function automatic logic all_init_done();
    return lookup_ctrl.init_done && exposure_ctrl.init_done && position_ctrl.init_done
        && book_ctrl.init_done && lists_ctrl.init_done && throttle_ctrl.init_done;
  endfunction

  initial
    forever begin
      @(posedge clk);
      if (!rst_n) begin
        for (int port = 0; port < Owners; port++) begin
          port_answer(port, 1'b0, '0, 1'b0);
          set_init_done(port, 1'b0);
          init_count[port] = -1;
        end
        owner_state = OWNER_IDLE;
        owner_ram.delete();
      end else begin
        port_request_t sample;
        int active;
        int requests;

        // init sweeps, started together and finishing at different times
        for (int port = 0; port < Owners; port++) begin
          if (lookup_ctrl.init_start !== book_ctrl.init_start
              || lookup_ctrl.init_start !== exposure_ctrl.init_start
              || lookup_ctrl.init_start !== position_ctrl.init_start
              || lookup_ctrl.init_start !== lists_ctrl.init_start
              || lookup_ctrl.init_start !== throttle_ctrl.init_start) begin
            check(1'b0, "init_start differs between owners");
          end
          if (lookup_ctrl.init_start) begin
            if (port == 0) init_pulses++;
            init_count[port] = InitCycles[port];
          end else if (init_count[port] > 0) begin
            init_count[port]--;
          end else if (init_count[port] == 0) begin
            set_init_done(port, 1'b1);
          end
        end

        for (int port = 0; port < Owners; port++) port_answer(port, 1'b0, '0, 1'b0);
        requests = 0;
        active   = 0;
        for (int port = 0; port < Owners; port++) begin
          sample = port_sample(port);
          if (sample.request) begin
            requests++;
            active = port;
          end
        end
        if (requests > 1) check(1'b0, $sformatf("%0d owners requested at once", requests));
        sample = port_sample(active);
        case (owner_state)
          OWNER_IDLE: begin
            if (requests != 0) begin
              owner_requests++;
              owner_port_requests[active]++;
              owner_last_port = active;
              owner_last_write = sample.write;
              owner_last_inject = sample.inject;
              owner_last_bank = sample.bank;
              owner_last_table = sample.table_id;
              owner_last_index = sample.index;
              owner_last_data = sample.write_data;
              owner_count = int'($urandom_range(owner_delay_max, owner_delay_min));
              owner_state = OWNER_WAIT;
              check(owner_of(int'(sample.table_id)
                    ) == active && (active == 0) ==
                        (sample.table_id inside {TABLE_INSTRUMENT_CONFIG, TABLE_ACCOUNT_CONFIG,
                                                 TABLE_REFERENCE_PRICE}),
                    $sformatf("owner %0d requested for table %0d", active, sample.table_id));
              check(!sample.write || active <= 2 || active == 5, $sformatf(
                    "write request to the read-only owner %0d", active));
            end
          end
          OWNER_WAIT: begin
            if (!sample.request || active != owner_last_port
              || sample.write !== owner_last_write || sample.inject !== owner_last_inject
              || sample.bank !== owner_last_bank || sample.table_id !== owner_last_table
              || sample.index !== owner_last_index || sample.write_data !== owner_last_data)
            begin
              check(1'b0, "owner request changed before ack");
            end
            if (owner_count == 0) begin
              stored_t entry;
              bit [31:0] key;
              key = owner_key(owner_last_table, owner_last_bank, owner_last_index);
              if (owner_last_write) begin
                entry.data = owner_last_data;
                entry.parity = (^owner_last_data) ^ owner_last_inject;
                owner_ram[key] = entry;
                if (owner_last_inject) owner_injects++;
                port_answer(owner_last_port, 1'b1, STAGING_WIDTH'($urandom), 1'($urandom));
              end else begin
                if (owner_ram.exists(key)) entry = owner_ram[key];
                else begin
                  entry.data   = '0;
                  entry.parity = 1'b0;
                end
                port_answer(owner_last_port, 1'b1, entry.data, entry.parity != ^entry.data);
              end
              owner_state = OWNER_ACK;
            end else begin
              owner_count--;
            end
          end
          default: owner_state = OWNER_IDLE;
        endcase
      end
    end

  // entry layouts
  function automatic words_t layout_mask(input int table_id);
    words_t mask;
    foreach (mask[w]) mask[w] = '0;
    case (table_id)
      0, 1: begin
        mask[0] = 32'hFFFF_7FFF;
        mask[1] = '1;
        mask[2] = '1;
        mask[3] = 32'h00FF_FFFF;
        for (int w = 4; w < 8; w++) mask[w] = 32'h07FF_07FF;
      end
      2: begin
        mask[0] = 32'h0000_0007;
        mask[1] = '1;
        mask[2] = '1;
      end
      3: begin
        for (int w = 0; w < 16; w++) mask[w] = '1;
        mask[16] = 32'h0000_0FFF;
      end
      4: begin
        mask[0] = 32'hFFFF_0003;
        mask[1] = '1;
      end
      5: begin
        mask[0] = 32'h0000_3F03;
        for (int w = 1; w < 12; w++) mask[w] = '1;
      end
      6: begin
        mask[0] = 32'h0000_0001;
        mask[1] = '1;
        mask[2] = '1;
      end
      7: begin
        for (int w = 0; w < 8; w++) mask[w] = '1;
        mask[1] = 32'h0000_FFFF;
        mask[3] = 32'h0000_FFFF;
      end
      8: begin
        mask[0] = 32'hFFFF_0001;
        for (int w = 1; w < 5; w++) mask[w] = '1;
        mask[5] = 32'h0000_FFFF;
      end
      10: begin
        mask[0] = '1;
        mask[1] = '1;
        if (RatioEnable) begin
          for (int w = 2; w < 5; w++) mask[w] = '1;
          mask[5] = 32'h0000_0001;
        end
      end
      11: begin
        mask[0] = '1;
        mask[1] = '1;
      end
      default: ;
    endcase
    return mask;
  endfunction

  function automatic template_t expected_template(input words_t d);
    template_t entry;
    entry.valid           = d[0][0];
    entry.kind            = d[0][3:1];
    entry.layout          = d[0][5:4];
    entry.type_offset     = d[0][11:6];
    entry.type_width_m1   = d[0][13:12];
    entry.type_big_endian = d[0][14];
    entry.min_length      = d[0][23:16];
    entry.max_length      = d[0][31:24];
    entry.type_value      = d[1];
    entry.price_scale     = d[2];
    entry.side_buy        = d[3][7:0];
    entry.side_sell       = d[3][15:8];
    entry.side_short      = d[3][23:16];
    for (int f = 0; f < NUM_FIELDS; f++) begin
      logic [10:0] half;
      half                       = f % 2 == 0 ? d[4+f/2][10:0] : d[4+f/2][26:16];
      entry.fields[f].present    = half[0];
      entry.fields[f].offset     = half[6:1];
      entry.fields[f].width_m1   = half[9:7];
      entry.fields[f].big_endian = half[10];
    end
    return entry;
  endfunction

  function automatic session_config_t expected_session(input words_t d);
    session_config_t entry;
    entry.enable         = d[0][0];
    entry.layout         = d[0][2:1];
    entry.gcra_interval  = d[1];
    entry.gcra_tolerance = d[2];
    return entry;
  endfunction

  function automatic cancel_image_t expected_cancel(input words_t d);
    cancel_image_t entry;
    for (int k = 0; k < WINDOW_BYTES; k++) begin
      entry.image[8*k+:8] = d[k/4][8*(k%4)+:8];
    end
    entry.length         = d[16][7:0];
    entry.template_index = d[16][11:8];
    return entry;
  endfunction

  function automatic instrument_config_t expected_instrument(input words_t d);
    instrument_config_t entry;
    entry.enable       = d[0][0];
    entry.restricted   = d[0][1];
    entry.collar_bps   = d[0][31:16];
    entry.max_quantity = d[1];
    return entry;
  endfunction

  function automatic account_config_t expected_account(input words_t d);
    account_config_t entry;
    entry.enable                   = d[0][0];
    entry.ratio_enable             = d[0][1];
    entry.window_shift             = d[0][13:8];
    entry.max_notional             = {d[2], d[1]};
    entry.open_quantity_limit_buy  = d[3];
    entry.open_quantity_limit_sell = d[4];
    entry.open_notional_limit_buy  = {d[6], d[5]};
    entry.open_notional_limit_sell = {d[8], d[7]};
    entry.gcra_interval            = d[9];
    entry.gcra_tolerance           = d[10];
    entry.base_allowance           = d[11][15:0];
    entry.fill_ratio               = d[11][31:16];
    return entry;
  endfunction

  function automatic reference_price_t expected_reference(input words_t d);
    reference_price_t entry;
    entry.valid = d[0][0];
    entry.price = {d[2], d[1]};
    return entry;
  endfunction

  function automatic account_exposure_t expected_exposure(input words_t d);
    account_exposure_t entry;
    entry.open_quantity_buy  = {d[1][15:0], d[0]};
    entry.open_quantity_sell = {d[3][15:0], d[2]};
    entry.open_notional_buy  = {d[5], d[4]};
    entry.open_notional_sell = {d[7], d[6]};
    return entry;
  endfunction

  function automatic position_t expected_position(input words_t d);
    position_t entry;
    entry.valid              = d[0][0];
    entry.account            = d[0][31:16];
    entry.instrument         = d[1][15:0];
    entry.live_count         = d[1][31:16];
    entry.net_position       = {d[3], d[2]};
    entry.open_sell_quantity = {d[5][15:0], d[4]};
    return entry;
  endfunction

  function automatic account_throttle_t expected_account_throttle(input words_t d);
    account_throttle_t entry;
    entry.gcra_tat      = {d[1], d[0]};
    entry.ratio_window  = {d[3], d[2]};
    entry.ratio_credits = d[4];
    entry.ratio_valid   = d[5][0];
    return entry;
  endfunction

  function automatic logic [STAGING_WIDTH-1:0] expected_owner_data(input int table_id,
                                                                   input words_t d);
    case (table_id)
      4: return STAGING_WIDTH'(expected_instrument(d));
      5: return STAGING_WIDTH'(expected_account(d));
      7: return STAGING_WIDTH'(expected_exposure(d));
      8: return STAGING_WIDTH'(expected_position(d));
      10: return STAGING_WIDTH'(expected_account_throttle(d));
      11: return STAGING_WIDTH'({d[1], d[0]});
      default: return STAGING_WIDTH'(expected_reference(d));
    endcase
  endfunction

  // staging words of the read-only state entries
  function automatic words_t order_words(input order_entry_t entry);
    words_t d;
    foreach (d[w]) d[w] = '0;
    d[0][0] = entry.live;
    d[0][1] = entry.ended;
    d[0][3:2] = entry.side;
    d[0][4] = entry.pending_valid;
    d[0][13:8] = entry.session;
    d[0][31:16] = entry.account;
    d[1][15:0] = entry.instrument;
    {d[3], d[2]} = entry.clordid;
    d[4] = entry.open_quantity;
    {d[6], d[5]} = entry.price;
    {d[8], d[7]} = entry.open_notional;
    d[9] = entry.pending_quantity;
    {d[11], d[10]} = entry.pending_price;
    {d[13], d[12]} = entry.pending_notional;
    return d;
  endfunction

  function automatic words_t way_words(input book_way_t entry);
    words_t d;
    foreach (d[w]) d[w] = '0;
    d[0][0] = entry.valid;
    d[0][13:8] = entry.session;
    d[0][31:16] = entry.slot;
    {d[2], d[1]} = entry.clordid;
    return d;
  endfunction

  // without the ratio window only the TAT reads back
  function automatic words_t throttle_words(input account_throttle_t entry);
    words_t d;
    foreach (d[w]) d[w] = '0;
    d[0] = entry.gcra_tat[31:0];
    d[1] = entry.gcra_tat[63:32];
    if (RatioEnable) begin
      d[2] = entry.ratio_window[31:0];
      d[3] = entry.ratio_window[63:32];
      d[4] = entry.ratio_credits;
      d[5] = {31'd0, entry.ratio_valid};
    end
    return d;
  endfunction

  function automatic logic [31:0] link_word(input link_t entry);
    return {15'd0, entry.valid, entry.slot};
  endfunction

  function automatic words_t links_words(input scope_links_t entry);
    words_t d;
    foreach (d[w]) d[w] = '0;
    d[0] = link_word(entry.session_next);
    d[1] = link_word(entry.session_prev);
    d[2] = link_word(entry.account_next);
    d[3] = link_word(entry.account_prev);
    return d;
  endfunction

  function automatic int table_entries(input int table_id);
    case (table_id)
      0, 1: return NUM_TEMPLATES;
      2: return NUM_SESSIONS;
      3: return NUM_LAYOUTS;
      4, 6: return Instruments;
      5, 7: return Accounts;
      8: return 8 * PositionBuckets;
      9: return Orders;
      10: return Accounts;
      11: return NUM_SESSIONS;
      12: return 16 * BookBuckets;
      13: return Orders + NUM_SESSIONS + Accounts;
      default: return 0;
    endcase
  endfunction

  function automatic words_t random_words();
    words_t words;
    foreach (words[w]) words[w] = $urandom;
    return words;
  endfunction

  // expected table contents, masked, with the parity state of each entry
  words_t table_model[int];
  logic   parity_bad [int];

  function automatic int model_key(input int table_id, input logic bank, input int index);
    logic model_bank;
    model_bank = table_id < 6 ? bank : 1'b0;
    return table_id * 32'h20_0000 + (model_bank ? 32'h10_0000 : 0) + index;
  endfunction

  function automatic words_t model_words(input int table_id, input logic bank, input int index);
    words_t zero;
    int key;
    foreach (zero[w]) zero[w] = '0;
    key = model_key(table_id, bank, index);
    if (table_model.exists(key)) return table_model[key];
    return zero;
  endfunction

  function automatic logic model_parity_bad(input int table_id, input logic bank, input int index);
    int key;
    key = model_key(table_id, bank, index);
    if (parity_bad.exists(key)) return parity_bad[key];
    return 1'b0;
  endfunction

  task automatic model_set(input int table_id, input logic bank, input int index,
                           input words_t words, input logic bad);
    words_t mask;
    words_t masked;
    int key;
    mask = layout_mask(table_id);
    foreach (words[w]) masked[w] = words[w] & mask[w];
    key = model_key(table_id, bank, index);
    table_model[key] = masked;
    parity_bad[key] = bad;
  endtask

  // expected counters
  int unsigned expected_verdicts[NUM_REASONS];
  int unsigned expected_reports_invalid;
  int unsigned expected_reports_unknown;
  int unsigned expected_reports_by_kind[NUM_REPORT_KINDS];
  int unsigned expected_parity_count;
  int unsigned expected_cancels;

  // table access helpers
  task automatic stage_words(input words_t words);
    for (int w = 0; w < STAGING_WORDS; w++) write_ok(RegData0 + 12'(4 * w), words[w]);
  endtask

  task automatic wait_idle();
    logic [31:0] value;
    int polls;
    polls = 0;
    do begin
      read_value(RegStatus, value);
      polls++;
    end while (value[StatusTableBusy] && polls < PollLimit);
    check(!value[StatusTableBusy], "table access did not complete");
  endtask

  task automatic table_command(input int table_id, input int index, input logic write,
                               input logic active, input logic [1:0] expected);
    write_ok(RegTableIndex, 32'(index));
    write_expect(RegTableControl, {19'd0, 5'(table_id), 6'd0, active, write}, 4'hF, expected);
  endtask

  task automatic current_bank(output logic bank);
    logic [31:0] value;
    read_value(RegStatus, value);
    bank = value[StatusActiveBank];
  endtask

  task automatic inject_armed(output logic armed);
    logic [31:0] value;
    read_value(RegParityInject, value);
    armed = value[8];
  endtask

  // writes an entry to the shadow bank and updates the model
  task automatic table_write(input int table_id, input int index, input words_t words,
                             input logic inject);
    logic bank;
    logic shadow;
    words_t mask;
    int owner_before;
    current_bank(bank);
    shadow = !bank;
    mask   = layout_mask(table_id);
    stage_words(words);
    owner_before = owner_requests;
    table_command(table_id, index, 1'b1, 1'b0, Okay);
    wait_idle();
    model_set(table_id, shadow, index, words, inject);
    foreach (words[w]) words[w] &= mask[w];
    if (table_id >= 4) begin
      check(owner_requests == owner_before + 1, "table write did not reach the owner");
      check(
          owner_last_write && owner_last_table == table_e'(table_id)
            && owner_last_index == TABLE_INDEX_WIDTH'(index) && owner_last_inject == inject,
          $sformatf("owner write request fields for table %0d index %0d", table_id, index));
      if (table_banked(table_id)) begin
        check(owner_last_bank == shadow, $sformatf(
              "owner write of table %0d to bank %0d", table_id, owner_last_bank));
      end else begin
        check(owner_last_bank == 1'b0, $sformatf(
              "owner write of unbanked table %0d to bank %0d", table_id, owner_last_bank));
      end
      check(owner_last_port == owner_of(table_id), $sformatf(
            "write of table %0d went to owner %0d", table_id, owner_last_port));
      check(owner_last_data == expected_owner_data(table_id, words), $sformatf(
            "owner write data of table %0d index %0d", table_id, index));
    end
  endtask

  // reads an entry and compares the staging window and TABLE_PARITY with the model
  task automatic table_read_check(input int table_id, input int index, input logic active);
    logic bank;
    logic target;
    logic [31:0] value;
    words_t expected;
    logic bad;
    current_bank(bank);
    target = active ? bank : !bank;
    table_command(table_id, index, 1'b0, active, Okay);
    wait_idle();
    expected = model_words(table_id, target, index);
    bad = model_parity_bad(table_id, target, index);
    if (table_id >= 4) begin
      check(owner_last_port == owner_of(table_id) && !owner_last_write, $sformatf(
            "read of table %0d went to owner %0d", table_id, owner_last_port));
    end
    if (table_banked(table_id)) begin
      check(owner_last_bank == target && !owner_last_write, $sformatf(
            "owner read of table %0d from bank %0d, expected %0d", table_id, owner_last_bank, target
            ));
    end
    for (int w = 0; w < STAGING_WORDS; w++) begin
      read_value(RegData0 + 12'(4 * w), value);
      check(value === expected[w], $sformatf(
            "table %0d bank %0d index %0d DATA%0d = %08h, expected %08h",
            table_id,
            target,
            index,
            w,
            value,
            expected[w]
            ));
    end
    read_value(RegStatus, value);
    check(value[StatusTableParity] == bad, $sformatf(
          "table %0d index %0d TABLE_PARITY %0d, expected %0d",
          table_id,
          index,
          value[StatusTableParity],
          bad
          ));
    if (bad) expected_parity_count++;
  endtask

  // pipeline read ports against the model
  task automatic check_read_ports(input logic bank);
    order_templates.bank  <= bank;
    report_templates.bank <= bank;
    order_session.bank    <= bank;
    report_session.bank   <= !bank;
    throttle_session.bank <= bank;
    @(posedge clk);
    for (int i = 0; i < NUM_TEMPLATES; i++) begin
      check(order_templates.entry[i] === expected_template(model_words(0, bank, i)), $sformatf(
            "order template port bank %0d entry %0d", bank, i));
      check(order_templates.parity[i] === ((^order_templates.entry[i]) ^ model_parity_bad(0, bank, i
            )), $sformatf("order template port bank %0d parity %0d", bank, i));
      check(report_templates.entry[i] === expected_template(model_words(1, bank, i)), $sformatf(
            "report template port bank %0d entry %0d", bank, i));
      check(report_templates.parity[i] === ((^report_templates.entry[i]) ^ model_parity_bad(
            1, bank, i)), $sformatf("report template port bank %0d parity %0d", bank, i));
    end
    for (int s = 0; s < NUM_SESSIONS; s++) begin
      order_session.session    <= 6'(s);
      report_session.session   <= 6'(NUM_SESSIONS - 1 - s);
      throttle_session.session <= 6'((s * 5 + 3) % NUM_SESSIONS);
      @(posedge clk);
      check(throttle_session.entry === expected_session(
            model_words(2, bank, (s * 5 + 3) % NUM_SESSIONS)
            ) && throttle_session.parity === ((^throttle_session.entry) ^ model_parity_bad(
            2, bank, (s * 5 + 3) % NUM_SESSIONS)), $sformatf(
            "throttle session port bank %0d entry %0d", bank, (s * 5 + 3) % NUM_SESSIONS));
      check(order_session.entry === expected_session(model_words(2, bank, s)
            ) && order_session.parity === ((^order_session.entry) ^ model_parity_bad(2, bank, s)),
            $sformatf("order session port bank %0d entry %0d", bank, s));
      check(report_session.entry === expected_session(model_words(2, !bank, NUM_SESSIONS - 1 - s)
            ) && report_session.parity === ((^report_session.entry) ^ model_parity_bad(
            2, !bank, NUM_SESSIONS - 1 - s)), $sformatf(
            "report session port bank %0d entry %0d", !bank, NUM_SESSIONS - 1 - s));
    end
  endtask

  task automatic commit(output longint unsigned accept_cycle);
    write_ok(RegCommit, 32'd1);
    accept_cycle = last_write_cycle;
  endtask

  task automatic wait_hold_end();
    logic [31:0] value;
    int polls;
    polls = 0;
    do begin
      read_value(RegStatus, value);
      polls++;
    end while (value[StatusShadowHold] && polls < PollLimit);
    check(!value[StatusShadowHold], "shadow hold did not end");
  endtask

  // commit with the bank checked in cycles w + 3 and w + 4
  task automatic commit_checked();
    longint unsigned w;
    logic old_bank;
    logic [31:0] value;
    old_bank = status.active_bank;
    commit(w);
    while (cycle < w + 6) @(posedge clk);
    check(bank_history[w] === old_bank && bank_history[w+3] === old_bank, $sformatf(
          "active bank changed before w + 4 (commit in %0d)", w));
    check(bank_history[w+4] === !old_bank && bank_history[w+5] === !old_bank, $sformatf(
          "active bank not flipped in w + 4 (commit in %0d)", w));
    read_value(RegStatus, value);
    check(value[StatusActiveBank] == !old_bank, "STATUS.ACTIVE_BANK after commit");
    check(value[StatusShadowHold] == (last_read_cycle <= w + longint'(SHADOW_HOLD_CYCLES)),
          $sformatf(
          "STATUS.SHADOW_HOLD %0d read %0d cycles after commit",
          value[StatusShadowHold],
          last_read_cycle - w
          ));
  endtask

  // event sources
  // verdicts are driven by one process that assigns the strobe exactly once per cycle, because
  // this simulator can drop the second of two nonblocking assignments to a signal made in one
  // step by a looping process
  int verdict_pending[$];

  initial
    forever begin
      @(posedge clk);
      if (verdict_pending.size() != 0) begin
        verdict.valid  <= 1'b1;
        verdict.reason <= reason_e'(verdict_pending.pop_front());
      end else begin
        verdict.valid <= 1'b0;
      end
    end

  // report commits as the sequencer strobes them, at most one a cycle
  typedef enum int {
    COMMIT_APPLIED,
    COMMIT_UNKNOWN,
    COMMIT_STATE_PARITY,
    COMMIT_EXTRACTION_FAULT
  } commit_outcome_e;

  typedef struct {
    commit_outcome_e outcome;
    int              kind;
  } report_commit_t;

  report_commit_t report_commit_pending[$];

  initial
    forever begin
      @(posedge clk);
      if (report_commit_pending.size() != 0) begin
        report_commit_t report_commit;
        report_commit = report_commit_pending.pop_front();
        report_event.extracted <= report_commit.outcome != COMMIT_EXTRACTION_FAULT;
        report_event.kind <= 3'(report_commit.kind);
        report_event.unknown <= report_commit.outcome == COMMIT_UNKNOWN;
        report_event.invalid <= report_commit.outcome == COMMIT_STATE_PARITY
            || report_commit.outcome == COMMIT_EXTRACTION_FAULT;
      end else begin
        report_event.extracted <= 1'b0;
        report_event.kind <= 3'($urandom);
        report_event.unknown <= 1'b0;
        report_event.invalid <= 1'b0;
      end
    end

  // every report without an extraction fault counts by kind, and extraction faults and state
  // parity errors count as invalid
  task automatic queue_report_commit(input commit_outcome_e outcome, input int kind);
    report_commit_pending.push_back('{outcome: outcome, kind: kind});
    if (outcome != COMMIT_EXTRACTION_FAULT) expected_reports_by_kind[kind]++;
    if (outcome == COMMIT_UNKNOWN) expected_reports_unknown++;
    if (outcome == COMMIT_STATE_PARITY || outcome == COMMIT_EXTRACTION_FAULT) begin
      expected_reports_invalid++;
    end
  endtask

  task automatic drain_report_commits();
    while (report_commit_pending.size() != 0) @(posedge clk);
  endtask

  task automatic drive_verdict(input int reason);
    verdict_pending.push_back(reason);
    expected_verdicts[reason]++;
    @(posedge clk);
  endtask

  // extraction record of a report, which raises its parity event but is counted only at its commit
  task automatic drive_report(input int kind, input logic invalid, input logic template_bad,
                              input logic session_bad, input int template_index, input int session);
    report_record.key_valid             <= 1'b1;
    report_record.kind                  <= 3'(kind);
    report_record.template_index        <= 4'(template_index);
    report_record.session               <= 6'(session);
    report_record.template_parity_error <= template_bad;
    report_record.session_parity_error  <= session_bad;
    @(posedge clk);
    report_record.key_valid             <= 1'b0;
    report_record.kind                  <= 3'($urandom);
    report_record.template_index        <= 4'($urandom);
    report_record.session               <= 6'($urandom);
    report_record.template_parity_error <= 1'($urandom);
    report_record.session_parity_error  <= 1'($urandom);
    repeat (MUL_SAT_LATENCY - 1) @(posedge clk);
    report_record.price_valid    <= 1'b1;
    report_record.report_invalid <= invalid;
    @(posedge clk);
    report_record.price_valid    <= 1'b0;
    report_record.report_invalid <= 1'($urandom);
    if (template_bad || session_bad) expected_parity_count++;
  endtask

  task automatic expect_log(input logic valid, input int table_id, input int index,
                            input string text);
    logic [31:0] value;
    logic [31:0] expected;
    expected = {valid, 2'd0, 5'(table_id), 4'd0, 20'(index)};
    read_value(RegParityLog, value);
    check(value === expected, $sformatf("%s: PARITY_LOG %08h, expected %08h", text, value, expected
          ));
  endtask

  task automatic check_counters(input string text);
    logic [31:0] value;
    for (int r = 0; r < NUM_REASONS; r++) begin
      read_value(RegVerdictCount0 + 12'(4 * r), value);
      check(value == expected_verdicts[r], $sformatf(
            "%s: VERDICT_COUNT[%0d] = %0d, expected %0d", text, r, value, expected_verdicts[r]));
    end
    read_value(RegReportsInvalid, value);
    check(value == expected_reports_invalid, $sformatf(
          "%s: REPORTS_INVALID = %0d, expected %0d", text, value, expected_reports_invalid));
    for (int k = 0; k < NUM_REPORT_KINDS; k++) begin
      read_value(RegReportsByKind0 + 12'(4 * k), value);
      check(value == expected_reports_by_kind[k], $sformatf(
            "%s: REPORTS_BY_KIND[%0d] = %0d, expected %0d",
            text,
            k,
            value,
            expected_reports_by_kind[k]
            ));
    end
    read_value(RegCancelsGenerated, value);
    check(value == expected_cancels, $sformatf(
          "%s: CANCELS_GENERATED = %0d, expected %0d", text, value, expected_cancels));
    read_value(RegReportsUnknown, value);
    check(value == expected_reports_unknown, $sformatf(
          "%s: REPORTS_UNKNOWN = %0d, expected %0d", text, value, expected_reports_unknown));
    read_value(RegParityCount, value);
    check(value == expected_parity_count, $sformatf(
          "%s: PARITY_COUNT = %0d, expected %0d", text, value, expected_parity_count));
  endtask

  task automatic clear_expected_counters();
    foreach (expected_verdicts[r]) expected_verdicts[r] = 0;
    foreach (expected_reports_by_kind[k]) expected_reports_by_kind[k] = 0;
    expected_reports_invalid = 0;
    expected_reports_unknown = 0;
    expected_parity_count = 0;
    expected_cancels = 0;
  endtask

  task automatic apply_reset(input int unsigned length);
    rst_n <= 1'b0;
    repeat (length) @(posedge clk);
    rst_n <= 1'b1;
    clear_expected_counters();
    table_model.delete();
    parity_bad.delete();
  endtask

  // test sections
  task automatic test_reset_and_init();
    logic [31:0] value;
    // requests during reset are never accepted
    s_axil_awvalid <= 1'b1;
    s_axil_wvalid  <= 1'b1;
    s_axil_arvalid <= 1'b1;
    s_axil_awaddr  <= RegIrqMask;
    s_axil_wdata   <= 32'h7;
    s_axil_wstrb   <= 4'hF;
    s_axil_araddr  <= RegId;
    rst_n          <= 1'b0;
    repeat (8) @(posedge clk);
    s_axil_awvalid <= 1'b0;
    s_axil_wvalid  <= 1'b0;
    s_axil_arvalid <= 1'b0;
    rst_n          <= 1'b1;
    // the servers must not drive the channel in the same step as this process
    @(posedge clk);

    // registers work before the init sweep ends, table commands do not
    read_expect(RegId, ExpectedId, Okay);
    read_expect(RegVersion, ExpectedVersion, Okay);
    read_expect(RegFeatures, ExpectedFeatures, Okay);
    read_expect(RegIrqMask, 32'd0, Okay);
    read_value(RegStatus, value);
    check(value == 32'd0, $sformatf("STATUS after reset %08h", value));
    write_ok(RegTableIndex, 32'd1);
    write_expect(RegTableControl, 32'h0000_0000, 4'hF, Slverr);
    write_expect(RegTableControl, 32'h0000_0401, 4'hF, Slverr);
    read_value(RegStatus, value);
    check(!value[StatusTableBusy], "TABLE_BUSY after a refused command");
    check(init_pulses == 1, $sformatf("init_start pulses %0d", init_pulses));

    while (!lookup_ctrl.init_done) @(posedge clk);
    check(!status.ports_ready, "ports_ready with one owner's init done");
    while (!all_init_done()) begin
      check(!status.ports_ready, "ports_ready before every owner's init is done");
      @(posedge clk);
    end
    check(!status.ports_ready, "ports_ready in the cycle the last init_done rises");
    @(posedge clk);
    check(status.ports_ready, "ports_ready one cycle after the last init_done");
    read_value(RegStatus, value);
    check(value[StatusInitDone], "STATUS.INIT_DONE after init");
    check(init_pulses == 1, $sformatf("init_start pulses %0d", init_pulses));
  endtask

  task automatic test_register_map();
    logic [11:0] unmapped[] = '{
        12'h00C,
        12'h01C,
        12'h028,
        12'h02C,
        12'h03C,
        12'h048,
        12'h07C,
        12'h0D0,
        12'h0FC,
        12'h218,
        12'h21C,
        12'h220,
        12'h400,
        12'hFFC
    };
    logic [11:0] read_only[] = '{
        RegId,
        RegVersion,
        RegFeatures,
        RegStatus,
        RegParityCount,
        RegVerdictCount0,
        12'h168,
        12'h16C,
        RegCancelsGenerated,
        RegReportsInvalid,
        RegReportsUnknown,
        RegReportsByKind0,
        12'h1B8,
        12'h1FC,
        RegKillStatus,
        RegSessionKillLow,
        RegSessionKillHigh,
        RegAccountKillState
    };
    logic [31:0] value;

    foreach (unmapped[i]) read_expect(unmapped[i], 32'd0, Slverr);
    foreach (unmapped[i]) write_expect(unmapped[i], $urandom, 4'hF, Slverr);
    foreach (read_only[i]) write_expect(read_only[i], $urandom, 4'hF, Slverr);

    // unlisted counter offsets read zero
    for (int offset = 'h16C; offset < 'h180; offset += 4) read_expect(12'(offset), 0, Okay);
    for (int offset = 'h18C; offset < 'h1A0; offset += 4) read_expect(12'(offset), 0, Okay);
    for (int offset = 'h1BC; offset < 'h200; offset += 4) read_expect(12'(offset), 0, Okay);

    read_expect(RegId, ExpectedId, Okay);
    read_expect(RegId + 12'd2, ExpectedId, Okay);
    read_expect(RegControl, 32'd0, Okay);
    read_expect(RegCommit, 32'd0, Okay);
    read_expect(RegTableControl, 32'd0, Okay);
    read_expect(RegKillControl, 32'd0, Okay);
    read_expect(RegKillStatus, 32'd0, Okay);
    read_expect(RegSessionKillLow, 32'd0, Okay);
    read_expect(RegSessionKillHigh, 32'd0, Okay);
    read_expect(RegAccountKillState, 32'd0, Okay);
    write_ok(RegAccountKillIndex, 32'hFFFF_FFFF);
    read_expect(RegAccountKillIndex, 32'h0000_FFFF, Okay);
    write_ok(RegAccountKillIndex, 32'h0000_0000);

    // read-write registers keep their defined bits only
    write_ok(RegIrqMask, 32'hFFFF_FFFF);
    read_expect(RegIrqMask, 32'h0000_0007, Okay);
    write_ok(RegIrqMask, 32'h0000_0005);
    read_expect(RegIrqMask, 32'h0000_0005, Okay);
    write_ok(RegTableIndex, 32'hFFFF_FFFF);
    read_expect(RegTableIndex, 32'h000F_FFFF, Okay);
    write_ok(RegParityInject, 32'hFFFF_FEE0);
    read_expect(RegParityInject, 32'h0000_0000, Okay);
    write_ok(RegParityInject, 32'h0000_001F);
    read_expect(RegParityInject, 32'h0000_001F, Okay);
    write_ok(RegParityInject, 32'h0000_0000);
    write_ok(RegControl, 32'hFFFF_FFFE);
    read_expect(RegControl, 32'd0, Okay);
    write_ok(RegCommit, 32'hFFFF_FFFE);
    read_value(RegStatus, value);
    check(!value[StatusActiveBank] && !value[StatusShadowHold], "COMMIT with bit 0 clear");

    // partial strobes have no effect
    for (int strobe = 0; strobe < 15; strobe++) begin
      write_expect(RegIrqMask, 32'h0000_0002, 4'(strobe), Slverr);
      write_expect(RegData0 + 12'h004, 32'hDEAD_0000 + 32'(strobe), 4'(strobe), Slverr);
    end
    read_expect(RegIrqMask, 32'h0000_0005, Okay);
    write_ok(RegIrqMask, 32'd0);
    write_expect(RegCommit, 32'd1, 4'h7, Slverr);
    read_value(RegStatus, value);
    check(!value[StatusActiveBank] && !value[StatusShadowHold], "COMMIT with a partial strobe");

    // staging window
    for (int w = 0; w < STAGING_WORDS; w++) write_ok(RegData0 + 12'(4 * w), 32'h1111_1111 * w);
    for (int w = 0; w < STAGING_WORDS; w++) begin
      read_expect(RegData0 + 12'(4 * w), 32'h1111_1111 * w, Okay);
    end
  endtask

  task automatic test_concurrent_access();
    logic [31:0] expected_words[STAGING_WORDS];
    int unsigned both_before;
    for (int w = 0; w < STAGING_WORDS; w++) begin
      expected_words[w] = $urandom;
      write_ok(RegData0 + 12'(4 * w), expected_words[w]);
    end
    both_before = both_accepted;
    for (int round = 0; round < 4; round++) begin
      valid_gap_max  = round;
      bready_percent = round == 0 ? 100 : 40 + 20 * round;
      rready_percent = round == 0 ? 100 : 30 + 20 * round;
      fork
        begin
          for (int i = 0; i < 60; i++) begin
            int w;
            w = $urandom_range(9, 0);
            expected_words[w] = $urandom;
            write_ok(RegData0 + 12'(4 * w), expected_words[w]);
          end
        end
        begin
          for (int i = 0; i < 60; i++) begin
            int w;
            w = $urandom_range(19, 10);
            if (i % 7 == 0) read_expect(RegVersion, ExpectedVersion, Okay);
            else if (i % 11 == 0) read_expect(12'h300, 32'd0, Slverr);
            else read_expect(RegData0 + 12'(4 * w), expected_words[w], Okay);
          end
        end
      join
    end
    for (int w = 0; w < STAGING_WORDS; w++)
      read_expect(RegData0 + 12'(4 * w), expected_words[w], Okay);
    check(both_accepted > both_before, "no cycle accepted a write and a read together");
    valid_gap_max  = 2;
    bready_percent = 70;
    rready_percent = 70;
  endtask

  // a request waits while its channel has a response outstanding
  task automatic test_response_backpressure();
    int unsigned saved_gap;
    saved_gap = valid_gap_max;
    valid_gap_max = 0;
    bready_percent = 0;
    rready_percent = 100;
    repeat (2) @(posedge clk);

    // a second write is presented as soon as the first is accepted
    s_axil_awaddr  <= RegIrqMask;
    s_axil_wdata   <= 32'd3;
    s_axil_wstrb   <= 4'hF;
    s_axil_awvalid <= 1'b1;
    s_axil_wvalid  <= 1'b1;
    do @(posedge clk); while (!s_axil_awready);
    s_axil_wdata <= 32'd1;
    repeat (8) begin
      @(posedge clk);
      check(!s_axil_awready && s_axil_bvalid, "write accepted while a response waits");
    end
    bready_percent = 100;
    do @(posedge clk); while (!(s_axil_bvalid && s_axil_bready));
    @(posedge clk);
    check(s_axil_awready, "write not accepted in the cycle after the response was taken");
    s_axil_awvalid <= 1'b0;
    s_axil_wvalid  <= 1'b0;
    do @(posedge clk); while (!(s_axil_bvalid && s_axil_bready));
    read_expect(RegIrqMask, 32'd1, Okay);

    // the same for reads, with the waiting data held
    rready_percent = 0;
    repeat (2) @(posedge clk);
    s_axil_araddr  <= RegId;
    s_axil_arvalid <= 1'b1;
    do @(posedge clk); while (!s_axil_arready);
    s_axil_araddr <= RegVersion;
    repeat (8) begin
      @(posedge clk);
      check(!s_axil_arready && s_axil_rvalid && s_axil_rdata == ExpectedId && s_axil_rresp == Okay,
            "read accepted while a response waits, or its data changed");
    end
    rready_percent = 100;
    do @(posedge clk); while (!(s_axil_rvalid && s_axil_rready));
    @(posedge clk);
    check(s_axil_arready, "read not accepted in the cycle after the response was taken");
    s_axil_arvalid <= 1'b0;
    do @(posedge clk); while (!(s_axil_rvalid && s_axil_rready));
    check(s_axil_rdata == ExpectedVersion && s_axil_rresp == Okay, "second read data");

    write_ok(RegIrqMask, 32'd0);
    valid_gap_max  = saved_gap;
    bready_percent = 70;
    rready_percent = 70;
  endtask

  task automatic test_command_errors();
    logic [31:0] value;
    int entries;
    // absent and unknown tables
    int absent[] = '{14, 15, 31};
    int read_only[] = '{9, 12, 13};
    int tables[] = '{0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13};
    foreach (absent[i]) begin
      table_command(absent[i], 0, 1'b0, 1'b0, Slverr);
      table_command(absent[i], 0, 1'b1, 1'b0, Slverr);
    end
    foreach (read_only[i]) begin
      table_command(read_only[i], 0, 1'b1, 1'b0, Slverr);
      table_command(read_only[i], 0, 1'b1, 1'b1, Slverr);
    end
    read_value(RegStatus, value);
    check(!value[StatusTableBusy], "TABLE_BUSY after refused commands");

    // index range of every table
    foreach (tables[i]) begin
      int table_id;
      table_id = tables[i];
      entries  = table_entries(table_id);
      table_command(table_id, entries, 1'b0, 1'b0, Slverr);
      table_command(table_id, 'hFFFFF, 1'b0, 1'b0, Slverr);
      table_command(table_id, entries - 1, 1'b0, 1'b0, Okay);
      wait_idle();
      table_command(table_id, 0, 1'b0, 1'b1, Okay);
      wait_idle();
    end

    // a command while another is in flight
    owner_delay_min = 40;
    owner_delay_max = 40;
    table_command(5, 3, 1'b0, 1'b0, Okay);
    read_value(RegStatus, value);
    check(value[StatusTableBusy], "TABLE_BUSY during a slow access");
    table_command(0, 1, 1'b0, 1'b0, Slverr);
    table_command(4, 1, 1'b1, 1'b0, Slverr);
    wait_idle();
    owner_delay_min = 0;
    owner_delay_max = OwnerDelayMax;
    table_command(0, 1, 1'b0, 1'b0, Okay);
    wait_idle();
  endtask

  task automatic test_flop_tables();
    for (int pass = 0; pass < 2; pass++) begin
      for (int table_id = 0; table_id < 4; table_id++) begin
        for (int index = 0; index < table_entries(table_id); index++) begin
          table_write(table_id, index, random_words(), 1'b0);
        end
      end
      for (int table_id = 0; table_id < 4; table_id++) begin
        for (int index = 0; index < table_entries(table_id); index++) begin
          table_read_check(table_id, index, 1'b0);
          if (index % 5 == 0) table_read_check(table_id, index, 1'b1);
        end
      end
      check_read_ports(1'b0);
      check_read_ports(1'b1);
      commit_checked();
      wait_hold_end();
    end
    for (int table_id = 0; table_id < 4; table_id++) begin
      for (int index = 0; index < table_entries(table_id); index += 3) begin
        table_read_check(table_id, index, 1'b0);
        table_read_check(table_id, index, 1'b1);
      end
    end
  endtask

  task automatic test_owner_tables();
    int tables[] = '{4, 5, 6, 7, 8, 10, 11};
    for (int pass = 0; pass < 2; pass++) begin
      foreach (tables[t]) begin
        int table_id;
        table_id = tables[t];
        for (int i = 0; i < 12; i++) begin
          int index;
          index = i < 2 ? (i == 0 ? 0 : table_entries(table_id) - 1) :
              $urandom_range(table_entries(table_id) - 1, 0);
          table_write(table_id, index, random_words(), 1'b0);
          table_read_check(table_id, index, 1'b0);
          table_read_check(table_id, index, 1'b1);
        end
      end
      commit_checked();
      wait_hold_end();
    end
  endtask

  // banked writes wait for the shadow hold, other tables do not
  task automatic test_shadow_hold();
    longint unsigned w;
    longint unsigned start;
    longint unsigned changed;
    logic bank;
    words_t words;
    template_t previous_entry;
    logic [31:0] value;
    int owner_before;

    current_bank(bank);
    words = random_words();
    stage_words(words);
    write_ok(RegTableIndex, 32'd5);
    commit(w);
    // after the flip the old active bank is the shadow bank
    order_templates.bank <= bank;
    @(posedge clk);
    previous_entry = order_templates.entry[5];
    write_ok(RegTableControl, {19'd0, 5'd0, 6'd0, 1'b0, 1'b1});
    start = last_write_cycle;
    read_value(RegStatus, value);
    check(value[StatusTableBusy] && value[StatusShadowHold], "busy and hold after a held write");
    changed = 0;
    while (cycle < w + longint'(SHADOW_HOLD_CYCLES) + 8) begin
      @(posedge clk);
      if (changed == 0 && order_templates.entry[5] !== previous_entry) changed = cycle;
    end
    check(changed == w + longint'(SHADOW_HOLD_CYCLES) + 3, $sformatf(
          "held template write seen in cycle w + %0d (started in w + %0d)", changed - w, start - w
          ));
    model_set(0, bank, 5, words, 1'b0);
    wait_idle();
    table_read_check(0, 5, 1'b0);

    // a banked table of the owner is held too
    current_bank(bank);
    words = random_words();
    stage_words(words);
    write_ok(RegTableIndex, 32'd2);
    owner_before = owner_requests;
    commit(w);
    write_ok(RegTableControl, {19'd0, 5'd5, 6'd0, 1'b0, 1'b1});
    while (owner_requests == owner_before) @(posedge clk);
    check(
        cycle >= w + longint'(SHADOW_HOLD_CYCLES) + 2
          && cycle <= w + longint'(SHADOW_HOLD_CYCLES) + 4,
        $sformatf("held account-config write reached the owner in cycle w + %0d", cycle - w));
    model_set(5, bank, 2, words, 1'b0);
    wait_idle();
    table_read_check(5, 2, 1'b0);
    wait_hold_end();

    // the reference-price table is not banked and is written at once
    owner_delay_max = 0;
    words = random_words();
    stage_words(words);
    write_ok(RegTableIndex, 32'd9);
    owner_before = owner_requests;
    commit(w);
    write_ok(RegTableControl, {19'd0, 5'd6, 6'd0, 1'b0, 1'b1});
    while (owner_requests == owner_before) @(posedge clk);
    check(cycle < w + longint'(SHADOW_HOLD_CYCLES),
          "reference-price write held by the shadow hold");
    model_set(6, 1'b0, 9, words, 1'b0);
    wait_idle();
    owner_delay_max = OwnerDelayMax;
    table_read_check(6, 9, 1'b0);
    wait_hold_end();
  endtask

  task automatic test_parity();
    logic [31:0] value;
    logic armed;
    words_t words;
    int first_index;
    int owner_tables[] = '{4, 5, 6, 7, 8, 10, 11};

    write_ok(RegParityLog, 32'd0);
    write_ok(RegIrqStatus, 32'h7);
    write_ok(RegIrqMask, 32'd0);
    write_ok(RegControl, 32'd1);
    clear_expected_counters();
    expect_log(1'b0, 0, 0, "cleared log");

    // every flop table, injected write then read
    first_index = 0;
    for (int table_id = 0; table_id < 4; table_id++) begin
      int index;
      index = $urandom_range(table_entries(table_id) - 1, 0);
      write_ok(RegParityInject, 32'h100 | 32'(table_id));
      inject_armed(armed);
      check(armed, "PARITY_INJECT.ARM after arming");
      table_write((table_id + 1) % 4, 0, random_words(), 1'b0);
      inject_armed(armed);
      check(armed, $sformatf("ARM lost on a write to another table (armed for %0d)", table_id));
      table_write(table_id, index, random_words(), 1'b1);
      inject_armed(armed);
      check(!armed, $sformatf("ARM still set after a write to table %0d", table_id));
      check_read_ports(1'b0);
      check_read_ports(1'b1);
      table_read_check(table_id, index, 1'b0);
      if (table_id == 0) begin
        first_index = index;
        expect_log(1'b1, 0, index, "first host parity event");
        read_expect(RegIrqStatus, 32'd1, Okay);
        check(!irq, "irq with the mask clear");
        write_ok(RegIrqMask, 32'd1);
        @(posedge clk);
        check(irq, "irq with the parity bit enabled");
        write_ok(RegIrqMask, 32'd6);
        @(posedge clk);
        check(!irq, "irq with only other bits enabled");
        write_ok(RegIrqMask, 32'd1);
        write_ok(RegIrqStatus, 32'd6);
        read_expect(RegIrqStatus, 32'd1, Okay);
        write_ok(RegIrqStatus, 32'd1);
        read_expect(RegIrqStatus, 32'd0, Okay);
        @(posedge clk);
        check(!irq, "irq after IRQ_STATUS cleared");
      end else begin
        expect_log(1'b1, 0, first_index, "log keeps the first event");
      end
      // a good read clears TABLE_PARITY
      table_read_check((table_id + 1) % 4, 0, 1'b0);
      table_write(table_id, index, random_words(), 1'b0);
      table_read_check(table_id, index, 1'b0);
    end
    read_expect(RegIrqStatus, 32'd0, Okay);
    check(!irq, "irq after events that were not logged");

    // tables of the owners carry inject with the request, and a write without it repairs the entry
    foreach (owner_tables[t]) begin
      int table_id;
      int index;
      table_id = owner_tables[t];
      index = $urandom_range(table_entries(table_id) - 1, 0);
      write_ok(RegParityLog, 32'hFFFF_FFFF);
      write_ok(RegParityInject, 32'h100 | 32'(table_id));
      table_write(table_id, index, random_words(), 1'b1);
      inject_armed(armed);
      check(!armed, $sformatf("ARM still set after a write to table %0d", table_id));
      table_read_check(table_id, index, 1'b0);
      expect_log(1'b1, table_id, index, "owner table parity event");
      table_write(table_id, index, random_words(), 1'b0);
      table_read_check(table_id, index, 1'b0);
    end
    read_expect(RegIrqStatus, 32'd1, Okay);
    check(irq, "irq after an owner-table parity event");
    write_ok(RegIrqStatus, 32'd1);

    // order-side events in consecutive cycles
    write_ok(RegParityLog, 32'd0);
    order_parity.event_valid <= 1'b1;
    order_parity.table_id    <= TABLE_INSTRUMENT_CONFIG;
    order_parity.index       <= 20'd17;
    @(posedge clk);
    order_parity.table_id <= TABLE_ACCOUNT_CONFIG;
    order_parity.index    <= 20'd3;
    @(posedge clk);
    order_parity.event_valid <= 1'b0;
    expected_parity_count += 2;
    repeat (3) @(posedge clk);
    expect_log(1'b1, 4, 17, "first of two order events");
    read_value(RegParityCount, value);
    check(value == expected_parity_count, $sformatf(
          "PARITY_COUNT %0d after order events, expected %0d", value, expected_parity_count));

    // report events, template before session
    write_ok(RegParityLog, 32'd0);
    drive_report(int'(REPORT_FILL), 1'b1, 1'b1, 1'b1, 11, 40);
    repeat (3) @(posedge clk);
    expect_log(1'b1, 1, 11, "report with both parity errors");
    write_ok(RegParityLog, 32'd0);
    drive_report(int'(REPORT_CANCEL), 1'b1, 1'b0, 1'b1, 2, 63);
    repeat (3) @(posedge clk);
    expect_log(1'b1, 2, 63, "report with a session parity error");
    write_ok(RegParityLog, 32'd0);
    drive_report(int'(REPORT_NEW_ACK), 1'b0, 1'b0, 1'b0, 4, 5);
    repeat (3) @(posedge clk);
    expect_log(1'b0, 0, 0, "report without parity errors");
    read_value(RegParityCount, value);
    check(value == expected_parity_count, $sformatf(
          "PARITY_COUNT %0d after report events, expected %0d", value, expected_parity_count));

    // report state, list maintenance and free-list events, alone and together
    write_ok(RegParityLog, 32'd0);
    pulse_parity(list_parity, TABLE_SCOPE_LIST, 20'(Orders + 70));
    expected_parity_count++;
    expect_log(1'b1, 13, Orders + 70, "list maintenance event");
    write_ok(RegParityLog, 32'd0);
    pulse_parity(free_parity, TABLE_FREE_LIST, 20'd0);
    expected_parity_count++;
    expect_log(1'b1, 14, 0, "free list event");
    write_ok(RegParityLog, 32'd0);
    pulse_parity(report_parity, TABLE_POSITION, 20'd27);
    expected_parity_count++;
    expect_log(1'b1, 8, 27, "report state event");
    write_ok(RegParityLog, 32'd0);
    report_parity.event_valid <= 1'b1;
    report_parity.table_id    <= TABLE_ACCOUNT_EXPOSURE;
    report_parity.index       <= 20'd9;
    list_parity.event_valid   <= 1'b1;
    list_parity.table_id      <= TABLE_SCOPE_LIST;
    list_parity.index         <= 20'd3;
    free_parity.event_valid   <= 1'b1;
    @(posedge clk);
    report_parity.event_valid <= 1'b0;
    list_parity.event_valid   <= 1'b0;
    free_parity.event_valid   <= 1'b0;
    expected_parity_count += 3;
    repeat (3) @(posedge clk);
    expect_log(1'b1, 7, 9, "report state, list and free-list events in one cycle");
    write_ok(RegParityLog, 32'd0);
    list_parity.event_valid <= 1'b1;
    list_parity.table_id    <= TABLE_SCOPE_LIST;
    list_parity.index       <= 20'd33;
    free_parity.event_valid <= 1'b1;
    @(posedge clk);
    list_parity.event_valid <= 1'b0;
    free_parity.event_valid <= 1'b0;
    expected_parity_count += 2;
    repeat (3) @(posedge clk);
    expect_log(1'b1, 13, 33, "list and free-list events in one cycle");
    read_value(RegParityCount, value);
    check(value == expected_parity_count, $sformatf(
          "PARITY_COUNT %0d after state and list events, expected %0d", value, expected_parity_count
          ));

    // an order event, a report event, a report state event, a list event, a free-list event and a
    // host read event in one cycle
    words = random_words();
    write_ok(RegParityInject, 32'h102);
    table_write(2, 7, words, 1'b1);
    write_ok(RegTableIndex, 32'd7);
    write_ok(RegParityLog, 32'd0);
    report_record.key_valid             <= 1'b1;
    report_record.template_parity_error <= 1'b0;
    report_record.session_parity_error  <= 1'b1;
    report_record.session               <= 6'd44;
    report_record.template_index        <= 4'd0;
    @(posedge clk);
    report_record.key_valid <= 1'b0;
    fork
      write_ok(RegTableControl, {19'd0, 5'd2, 6'd0, 1'b0, 1'b0});
      begin
        // the host event of a flop-table read is raised four cycles after TABLE_CONTROL
        do @(posedge clk); while (!s_axil_awready);
        repeat (3) @(posedge clk);
        report_record.price_valid    <= 1'b1;
        report_record.report_invalid <= 1'b1;
        order_parity.event_valid     <= 1'b1;
        order_parity.table_id        <= TABLE_REFERENCE_PRICE;
        order_parity.index           <= 20'd30;
        report_parity.event_valid    <= 1'b1;
        report_parity.table_id       <= TABLE_ORDER_STORE;
        report_parity.index          <= 20'd12;
        list_parity.event_valid      <= 1'b1;
        list_parity.table_id         <= TABLE_SCOPE_LIST;
        list_parity.index            <= 20'd5;
        free_parity.event_valid      <= 1'b1;
        @(posedge clk);
        check(
            u_dut.u_parity_log.host_parity_event && u_dut.u_parity_log.order_parity_hit
              && u_dut.u_parity_log.report_parity_hit
              && u_dut.u_parity_log.state_parity_hit && u_dut.u_parity_log.list_parity_hit
              && u_dut.u_parity_log.free_parity_hit,
            "the six parity events are not in one cycle");
        report_record.price_valid <= 1'b0;
        order_parity.event_valid  <= 1'b0;
        report_parity.event_valid <= 1'b0;
        list_parity.event_valid   <= 1'b0;
        free_parity.event_valid   <= 1'b0;
      end
    join
    expected_parity_count += 6;
    wait_idle();
    read_value(RegParityCount, value);
    check(value == expected_parity_count, $sformatf(
          "PARITY_COUNT %0d after simultaneous events, expected %0d", value, expected_parity_count
          ));
    expect_log(1'b1, 6, 30, "simultaneous events");
    read_value(RegStatus, value);
    check(value[StatusTableParity], "TABLE_PARITY after a bad session read");
    table_write(2, 7, random_words(), 1'b0);

    // PARITY_INJECT for an absent table stays armed
    write_ok(RegParityInject, 32'h10A);
    table_write(4, 1, random_words(), 1'b0);
    read_expect(RegParityInject, 32'h10A, Okay);
    write_ok(RegParityInject, 32'd0);
    read_expect(RegParityInject, 32'd0, Okay);
  endtask

  task automatic pulse_parity(virtual ptg_parity_if port, input table_e table_id,
                              input logic [TABLE_INDEX_WIDTH-1:0] index);
    port.event_valid <= 1'b1;
    port.table_id    <= table_id;
    port.index       <= index;
    @(posedge clk);
    port.event_valid <= 1'b0;
    repeat (3) @(posedge clk);
  endtask

  task automatic test_log_clear_race();
    logic [31:0] value;
    logic [31:0] count_before;
    longint unsigned strobe_cycle;
    longint signed distance;
    bit hit_previous_cycle;
    int unsigned saved_gap;
    saved_gap = valid_gap_max;
    valid_gap_max = 0;
    hit_previous_cycle = 0;
    write_ok(RegIrqMask, 32'd1);

    // sweep the event strobe around the acceptance of a PARITY_LOG write, log empty throughout;
    // the write is also held back by a cycle so that the strobe lands right before its
    // acceptance without relying on the random skew of the write server
    for (int round = 0; round < 6; round++) begin
      for (int delay = 0; delay < 8; delay++) begin
        int lead;
        lead = round % 2;
        write_ok(RegParityLog, 32'd0);
        write_ok(RegIrqStatus, 32'd1);
        check(!irq, "irq before the log clear race");
        read_value(RegParityCount, count_before);
        fork
          begin
            repeat (lead) @(posedge clk);
            write_ok(RegParityLog, 32'd0);
          end
          begin
            repeat (delay) @(posedge clk);
            order_parity.event_valid <= 1'b1;
            order_parity.table_id    <= TABLE_ACCOUNT_CONFIG;
            order_parity.index       <= 20'(delay);
            @(posedge clk);
            strobe_cycle = cycle;
            order_parity.event_valid <= 1'b0;
          end
        join
        expected_parity_count++;
        repeat (3) @(posedge clk);
        distance = longint'(last_write_cycle) - longint'(strobe_cycle);
        if (distance == 1) hit_previous_cycle = 1;
        check(irq, $sformatf("irq low, event %0d cycles before the PARITY_LOG write", distance));
        read_value(RegIrqStatus, value);
        check(value[0], $sformatf(
              "IRQ_STATUS.PARITY clear, event %0d cycles before the PARITY_LOG write", distance));
        // an event that reaches the log in the cycle of the clear or later stays logged
        if (distance <= 1) begin
          expect_log(1'b1, int'(TABLE_ACCOUNT_CONFIG), delay, $sformatf(
                     "event %0d cycles before the PARITY_LOG write", distance));
        end
        read_value(RegParityCount, value);
        check(value == count_before + 1, $sformatf(
              "PARITY_COUNT %0d, expected %0d, event %0d cycles before the PARITY_LOG write",
              value,
              count_before + 1,
              distance
              ));
      end
    end
    check(hit_previous_cycle, "no event strobe fell in the cycle before the PARITY_LOG write");

    write_ok(RegParityLog, 32'd0);
    write_ok(RegIrqStatus, 32'd1);
    write_ok(RegIrqMask, 32'd0);
    valid_gap_max = saved_gap;
  endtask

  task automatic test_counters();
    logic [31:0] value;
    int next_report;
    int commit_kind;
    clear_expected_counters();
    write_ok(RegControl, 32'd1);
    repeat (2) @(posedge clk);
    check_counters("after clear");

    next_report = 0;
    for (int step = 0; step < 3000; step++) begin
      if ($urandom_range(1, 0) == 0) begin
        commit_kind = $urandom_range(NUM_REPORT_KINDS - 1, 0);
        queue_report_commit(commit_outcome_e'($urandom_range(3, 0)), commit_kind);
      end
      if ($urandom_range(2, 0) == 0) begin
        drive_verdict($urandom_range(NUM_REASONS - 1, 0));
      end else if (step >= next_report && $urandom_range(3, 0) == 0) begin
        fork
          drive_report($urandom_range(NUM_REPORT_KINDS - 1, 0), 1'($urandom_range(3, 0) == 0),
                       1'($urandom_range(15, 0) == 0), 1'($urandom_range(15, 0) == 0),
                       $urandom_range(15, 0), $urandom_range(63, 0));
          begin
            // verdicts keep arriving while the report is in flight
            for (int i = 0; i < MUL_SAT_LATENCY + 1; i++) begin
              if ($urandom_range(1, 0) == 0) drive_verdict($urandom_range(NUM_REASONS - 1, 0));
              else @(posedge clk);
            end
          end
        join
        next_report = step + 1;
      end else begin
        @(posedge clk);
      end
    end
    while (verdict_pending.size() != 0 || report_commit_pending.size() != 0) @(posedge clk);
    repeat (4) @(posedge clk);
    check_counters("after traffic");
    check(expected_reports_unknown > 100, "too few REPORTS_UNKNOWN strobes");
    check(expected_reports_invalid > 200, "too few REPORTS_INVALID strobes");

    // every reason at least once, back to back
    for (int r = 0; r < NUM_REASONS; r++) drive_verdict(r);
    while (verdict_pending.size() != 0) @(posedge clk);
    repeat (4) @(posedge clk);
    check_counters("after every reason");

    write_expect(RegControl, 32'd1, 4'hE, Slverr);
    read_value(RegVerdictCount0, value);
    check(value == expected_verdicts[0], "COUNTER_CLEAR with a partial strobe");
    write_ok(RegControl, 32'd1);
    clear_expected_counters();
    check_counters("after second clear");
  endtask

  // A report's validity is ready 12 cycles before its earliest commit, and its counts wait for the
  // commit strobe.
  localparam int RecordToCommit = 12;

  task automatic test_report_counts_at_commit();
    commit_outcome_e outcome;
    write_ok(RegControl, 32'd1);
    repeat (4) @(posedge clk);
    clear_expected_counters();
    check_counters("before the reports");

    for (int kind = 0; kind < NUM_REPORT_KINDS; kind++) begin
      for (int fault = 0; fault < 2; fault++) begin
        drive_report(kind, 1'(fault), 1'b0, 1'b0, kind, kind);
        repeat (RecordToCommit) @(posedge clk);
        check_counters($sformatf("kind %0d, fault %0d, extracted and not committed", kind, fault));
        queue_report_commit(fault != 0 ? COMMIT_EXTRACTION_FAULT : COMMIT_APPLIED, kind);
        drain_report_commits();
        repeat (4) @(posedge clk);
        check_counters($sformatf("kind %0d, fault %0d, after its commit", kind, fault));
      end
    end

    // commits without a record in flight, every outcome and kind
    for (int kind = 0; kind < NUM_REPORT_KINDS; kind++) begin
      outcome = outcome.first();
      do begin
        queue_report_commit(outcome, kind);
        outcome = outcome.next();
      end while (outcome != outcome.first());
    end
    drain_report_commits();
    repeat (4) @(posedge clk);
    check_counters("after commits alone");
  endtask

  // state tables read from the owners' stores
  task automatic test_state_tables();
    int tables[] = '{9, 10, 11, 12, 13};
    logic first_bad_seen;
    int first_bad_table;
    int first_bad_index;

    write_ok(RegParityLog, 32'd0);
    first_bad_seen = 1'b0;
    foreach (tables[t]) begin
      int table_id;
      int picks[$];
      table_id = tables[t];
      picks = '{0, table_entries(table_id) - 1};
      for (int i = 0; i < 10; i++) picks.push_back($urandom_range(table_entries(table_id) - 1, 0));
      if (table_id == 13) begin
        picks.push_back(Orders - 1);
        picks.push_back(Orders);
        picks.push_back(Orders + NUM_SESSIONS - 1);
        picks.push_back(Orders + NUM_SESSIONS);
      end
      foreach (picks[i]) begin
        stored_t entry;
        words_t expected;
        logic bad;
        int index;
        index = picks[i];

        // bits above the entry are noise that the staging window must not show
        for (int w = 0; w < STAGING_WORDS; w++) entry.data[32*w+:32] = $urandom;
        bad = $urandom_range(4, 0) == 0;
        entry.parity = (^entry.data) ^ bad;
        owner_ram[owner_key(table_e'(table_id), 1'b0, TABLE_INDEX_WIDTH'(index))] = entry;
        case (table_id)
          9: expected = order_words(order_entry_t'(entry.data[ORDER_ENTRY_WIDTH-1:0]));
          10:
          expected = throttle_words(account_throttle_t'(entry.data[ACCOUNT_THROTTLE_WIDTH-1:0]));
          11: begin
            foreach (expected[w]) expected[w] = '0;
            expected[0] = entry.data[31:0];
            expected[1] = entry.data[63:32];
          end
          12: expected = way_words(book_way_t'(entry.data[BOOK_WAY_WIDTH-1:0]));
          default: begin
            if (index < Orders) begin
              expected = links_words(scope_links_t'(entry.data[4*LINK_WIDTH-1:0]));
            end else begin
              foreach (expected[w]) expected[w] = '0;
              expected[0] = link_word(link_t'(entry.data[LINK_WIDTH-1:0]));
            end
          end
        endcase
        table_model[model_key(table_id, 1'b0, index)] = expected;
        parity_bad[model_key(table_id, 1'b0, index)]  = bad;
        if (bad && !first_bad_seen) begin
          first_bad_seen  = 1'b1;
          first_bad_table = table_id;
          first_bad_index = index;
        end
        table_read_check(table_id, index, 1'($urandom));
      end
    end
    if (first_bad_seen) expect_log(1'b1, first_bad_table, first_bad_index, "state table read");
    check(owner_port_requests[3] > 20 && owner_port_requests[4] > 10 && owner_port_requests[5] > 20,
          "book, scope-list or throttle owner saw too few requests");
  endtask

  // report frame strobes, placed by cycle or by offset from the next COMMIT write
  bit frame_start_at[longint unsigned];
  bit frame_done_at[longint unsigned];
  longint start_offsets[$];
  longint done_offsets[$];
  bit plan_armed;
  longint unsigned plan_commit_cycle;

  initial
    forever begin
      @(posedge clk);
      if (plan_armed && s_axil_awready && s_axil_wready && s_axil_wstrb == 4'hF
          && s_axil_awaddr[11:2] == RegCommit[11:2] && s_axil_wdata[0]) begin
        foreach (start_offsets[i]) frame_start_at[cycle+start_offsets[i]] = 1'b1;
        foreach (done_offsets[i]) frame_done_at[cycle+done_offsets[i]] = 1'b1;
        start_offsets.delete();
        done_offsets.delete();
        plan_commit_cycle = cycle;
        plan_armed = 1'b0;
      end
      report_frame.start <= frame_start_at.exists(cycle + 1);
      report_frame.done  <= frame_done_at.exists(cycle + 1);
    end

  // returns in the cycle before target, so that a nonblocking assignment lands in target
  task automatic wait_before(input longint unsigned target, input string text);
    check(cycle + 1 <= target, $sformatf("%s: cycle %0d already passed", text, target));
    while (cycle + 1 < target) @(posedge clk);
  endtask

  typedef struct {
    longint start_offset;
    longint done_offset;
  } frame_plan_t;

  // Reports are placed around a commit in cycle w, by offsets from w. A start offset below zero
  // places the report a few cycles before the commit. A template write to the old bank is
  // started right after the commit (early) or after the 24-cycle hold, and must land exactly when
  // the hold allows.
  task automatic report_hold_case(input frame_plan_t plans[3], input int count, input bit early,
                                  input string name);
    localparam int Index = 9;
    longint unsigned w;
    longint unsigned starts[$];
    longint unsigned dones[$];
    longint unsigned hold_last;
    longint unsigned command_cycle;
    longint unsigned visible;
    longint unsigned changed;
    longint unsigned finish;
    logic bank;
    words_t words;
    template_t previous_entry;
    int unsigned hold_reads;

    current_bank(bank);
    words = random_words();
    stage_words(words);
    write_ok(RegTableIndex, 32'(Index));
    order_templates.bank <= bank;

    for (int i = 0; i < count; i++) begin
      if (plans[i].start_offset < 0) begin
        starts.push_back(cycle + 3);
        frame_start_at[cycle+3] = 1'b1;
        repeat (4) @(posedge clk);
      end else begin
        start_offsets.push_back(plans[i].start_offset);
      end
      done_offsets.push_back(plans[i].done_offset);
    end
    plan_armed = 1'b1;
    commit(w);
    check(!plan_armed && plan_commit_cycle == w, $sformatf("%s: commit not seen", name));
    for (int i = 0; i < count; i++) begin
      if (plans[i].start_offset >= 0) starts.push_back(w + longint'(plans[i].start_offset));
      dones.push_back(w + longint'(plans[i].done_offset));
    end
    previous_entry = order_templates.entry[Index];

    // the hold lasts to w + 24 and to r_sched + 23 = done + 22 of every report that sampled the
    // old bank, that is every report that started by w + 4
    hold_last = w + longint'(SHADOW_HOLD_CYCLES);
    foreach (starts[i]) begin
      if (starts[i] <= w + longint'(HOST_VISIBLE_DELAY) && dones[i] + longint'(T_R) - 2 > hold_last)
        hold_last = dones[i] + longint'(T_R) - 2;
    end

    if (!early) wait_before(w + longint'(SHADOW_HOLD_CYCLES) + 1, name);
    write_ok(RegTableControl, {19'd0, 5'd0, 6'd0, 1'b0, 1'b1});
    command_cycle = last_write_cycle;
    visible = (command_cycle + 1 > hold_last + 1 ? command_cycle + 1 : hold_last + 1) + 2;
    finish = visible + 10;

    changed = 0;
    hold_reads = 0;
    fork
      while (cycle < finish) begin
        logic [31:0] value;
        longint unsigned r;
        read_value(RegStatus, value);
        r = last_read_cycle;
        hold_reads++;
        check(value[StatusShadowHold] == (r <= hold_last), $sformatf(
              "%s: SHADOW_HOLD %0d read in w + %0d, hold expected to w + %0d",
              name,
              value[StatusShadowHold],
              r - w,
              hold_last - w
              ));
      end
      while (cycle < finish) begin
        @(posedge clk);
        if (changed == 0 && order_templates.entry[Index] !== previous_entry) changed = cycle;
      end
    join
    check(changed == visible, $sformatf(
          "%s: held write seen in w + %0d, expected w + %0d (command in w + %0d)",
          name,
          changed - w,
          visible - w,
          command_cycle - w
          ));
    check(hold_reads > 3, $sformatf("%s: too few STATUS reads", name));
    model_set(0, bank, Index, words, 1'b0);
    wait_idle();
    table_read_check(0, Index, 1'b0);
    wait_hold_end();
    frame_start_at.delete();
    frame_done_at.delete();
  endtask

  // A report stops in mid-message across two commits. The hold, and a banked write that meets
  // it, last until the report is done, while no other host access waits.
  task automatic test_long_report_hold();
    localparam int Index = 11;
    localparam int SecondCommitOffset = 2000;
    localparam int DoneOffset = 5000;
    longint unsigned w;
    longint unsigned second;
    longint unsigned done;
    longint unsigned hold_last;
    longint unsigned command_cycle;
    longint unsigned visible;
    longint unsigned changed;
    logic bank;
    logic [31:0] value;
    words_t words;
    template_t report_entry;
    template_t shadow_entry;
    int unsigned hold_reads;
    int unsigned saved_gap;
    saved_gap = valid_gap_max;
    valid_gap_max = 0;

    // the report samples bank, and the commit makes !bank active
    current_bank(bank);
    frame_start_at[cycle+3] = 1'b1;
    repeat (4) @(posedge clk);
    commit(w);
    done = w + longint'(DoneOffset);
    frame_done_at[done] = 1'b1;
    hold_last = done + longint'(T_R) - 2;
    report_templates.bank <= bank;
    @(posedge clk);
    report_entry = report_templates.entry[Index];

    // registers, kills, a state-table write and reads of both banks go ahead during the hold
    while (cycle < w + longint'(SHADOW_HOLD_CYCLES) + 10) @(posedge clk);
    read_value(RegStatus, value);
    check(value[StatusShadowHold] && !value[StatusTableBusy], $sformatf(
          "long hold: STATUS %08h after the order-side hold", value));
    write_ok(RegIrqMask, 32'h4);
    read_expect(RegIrqMask, 32'h4, Okay);
    write_ok(RegIrqMask, 32'h0);
    kill_write(0, 0, 1'b1, 1'b0);
    repeat (KILL_VISIBLE_DELAY + 2) @(posedge clk);
    kill_read_check(RegKillStatus);
    kill_write(0, 0, 1'b0, 1'b0);
    repeat (KILL_VISIBLE_DELAY + 2) @(posedge clk);
    kill_read_check(RegKillStatus);
    write_ok(RegIrqStatus, 32'h2);
    table_write(7, 3, random_words(), 1'b0);
    table_read_check(7, 3, 1'b0);
    table_read_check(1, Index, 1'b0);
    table_read_check(1, Index, 1'b1);
    read_value(RegStatus, value);
    check(value[StatusShadowHold] && !value[StatusTableBusy], $sformatf(
          "long hold: STATUS %08h after the other accesses", value));

    // a banked write to the report's bank waits, and another command is refused
    words = random_words();
    stage_words(words);
    write_ok(RegTableIndex, 32'(Index));
    write_ok(RegTableControl, {19'd0, 5'd1, 6'd0, 1'b0, 1'b1});
    command_cycle = last_write_cycle;
    read_value(RegStatus, value);
    check(value[StatusShadowHold] && value[StatusTableBusy], $sformatf(
          "long hold: STATUS %08h with a banked write waiting", value));
    table_command(7, 3, 1'b0, 1'b0, Slverr);
    table_command(7, 3, 1'b1, 1'b0, Slverr);
    table_command(1, Index, 1'b0, 1'b1, Slverr);
    stage_words(random_words());

    // a second commit flips the bank back, and the write still waits
    while (cycle < w + longint'(SecondCommitOffset)) @(posedge clk);
    commit(second);
    while (cycle < second + longint'(HOST_VISIBLE_DELAY) + 2) @(posedge clk);
    read_value(RegStatus, value);
    check(value[StatusActiveBank] == bank && value[StatusShadowHold] && value[StatusTableBusy],
          $sformatf("long hold: STATUS %08h after the second commit", value));

    // the hold ends at the report's r_sched + T_R, and the write lands in the shadow bank of
    // the second commit
    visible = hold_last + 3;
    changed = 0;
    hold_reads = 0;
    report_templates.bank <= !bank;
    @(posedge clk);
    shadow_entry = report_templates.entry[Index];
    fork
      while (cycle < visible + 10) begin
        longint unsigned r;
        read_value(RegStatus, value);
        r = last_read_cycle;
        if (r + 40 >= hold_last) hold_reads++;
        check(value[StatusShadowHold] == (r <= hold_last), $sformatf(
              "long hold: SHADOW_HOLD %0d read in w + %0d, hold expected to w + %0d",
              value[StatusShadowHold],
              r - w,
              hold_last - w
              ));
        if (r <= hold_last) begin
          check(value[StatusTableBusy], $sformatf(
                "long hold: TABLE_BUSY clear in w + %0d during the hold", r - w));
        end
      end
      while (cycle < visible + 10) begin
        @(posedge clk);
        if (changed == 0 && report_templates.entry[Index] !== shadow_entry) changed = cycle;
      end
    join
    check(changed == visible, $sformatf(
          "long hold: write seen in w + %0d, expected w + %0d (command in w + %0d)",
          changed - w,
          visible - w,
          command_cycle - w
          ));
    check(hold_reads > 3, "long hold: too few STATUS reads near the end of the hold");
    model_set(1, !bank, Index, words, 1'b0);
    wait_idle();

    // the report's bank never changed
    report_templates.bank <= bank;
    @(posedge clk);
    check(report_templates.entry[Index] === report_entry, "long hold: the report's bank changed");
    table_read_check(1, Index, 1'b1);
    table_read_check(1, Index, 1'b0);
    frame_start_at.delete();
    frame_done_at.delete();
    valid_gap_max = saved_gap;
  endtask

  task automatic test_report_hold();
    int unsigned saved_gap;
    int unsigned saved_bready;
    int unsigned saved_rready;
    frame_plan_t none;
    saved_gap = valid_gap_max;
    saved_bready = bready_percent;
    saved_rready = rready_percent;
    valid_gap_max = 0;
    bready_percent = 100;
    rready_percent = 100;
    none = '{0, 0};

    // a gapped report from before the commit, the write right after the 24-cycle hold
    report_hold_case('{'{-1, 40}, none, none}, 1, 1'b0, "report open across the commit");
    report_hold_case('{'{-1, 40}, none, none}, 1, 1'b1, "report open across the commit, early");
    // first beat in w + 3 samples the old bank, in w + 4 the new one
    report_hold_case('{'{4, 30}, none, none}, 1, 1'b1, "report started in w + 4");
    report_hold_case('{'{5, 30}, none, none}, 1, 1'b1, "report started in w + 5");
    report_hold_case('{'{1, 30}, none, none}, 1, 1'b1, "report started in w + 1");
    // one-beat reports, started and done in the same cycle
    report_hold_case('{'{4, 4}, none, none}, 1, 1'b1, "one-beat report in w + 4");
    report_hold_case('{'{5, 5}, none, none}, 1, 1'b1, "one-beat report in w + 5");
    // done before the order-side hold ends
    report_hold_case('{'{-1, 1}, none, none}, 1, 1'b1, "report done in w + 1");
    report_hold_case('{'{2, 24}, none, none}, 1, 1'b0, "report done in w + 24");
    // the next report starts in the cycle the previous one is done
    report_hold_case('{'{-1, 10}, '{10, 40}, none}, 2, 1'b0, "report done beside the next start");
    report_hold_case('{'{-1, 3}, '{4, 4}, none}, 2, 1'b1, "one-beat report after a done");
    report_hold_case('{'{1, 12}, '{12, 18}, '{18, 26}}, 3, 1'b0, "three reports, one tracked");
    report_hold_case('{'{2, 3}, '{3, 4}, '{4, 30}}, 3, 1'b1, "three tracked reports");

    valid_gap_max  = saved_gap;
    bready_percent = saved_bready;
    rready_percent = saved_rready;
  endtask

  // cancel-layout port: requests against the model, answered three cycles later
  typedef struct {
    longint unsigned cycle;
    logic [SESSION_WIDTH-1:0] session;
  } layout_request_t;

  layout_request_t layout_requests[$];
  int unsigned layout_responses;
  int first_layout_table;
  int first_layout_index;
  bit first_layout_seen;

  initial
    forever begin
      @(posedge clk);
      if (!rst_n) begin
        layout_requests.delete();
      end else begin
        if (cancel_layout.request) layout_requests.push_back('{cycle, cancel_layout.session});
        if (cancel_layout.response) begin
          layout_request_t request;
          logic bank;
          session_config_t session_entry;
          cancel_image_t image;
          template_t cancel_template;
          logic session_bad;
          logic image_bad;
          logic template_bad;
          layout_responses++;
          if (layout_requests.size() == 0) begin
            check(1'b0, "cancel-layout response without a request");
          end else begin
            request = layout_requests.pop_front();
            check(request.cycle + longint'(CANCEL_LAYOUT_LATENCY) == cycle, $sformatf(
                  "cancel-layout response in cycle %0d for the request in %0d", cycle, request.cycle
                  ));
            bank = bank_history[request.cycle];
            session_entry = expected_session(model_words(2, bank, int'(request.session)));
            image = expected_cancel(model_words(3, bank, int'(session_entry.layout)));
            cancel_template = expected_template(model_words(0, bank, int'(image.template_index)));
            check(cancel_layout.layout === session_entry.layout, $sformatf(
                  "cancel layout of session %0d bank %0d", request.session, bank));
            check(cancel_layout.image === image, $sformatf(
                  "cancel image of session %0d bank %0d layout %0d",
                  request.session,
                  bank,
                  session_entry.layout
                  ));
            check(cancel_layout.cancel_template === cancel_template, $sformatf(
                  "cancel template of session %0d bank %0d, template %0d",
                  request.session,
                  bank,
                  image.template_index
                  ));
            template_bad = model_parity_bad(0, bank, int'(image.template_index));
            session_bad = model_parity_bad(2, bank, int'(request.session));
            image_bad = model_parity_bad(3, bank, int'(session_entry.layout));
            if (template_bad || session_bad || image_bad) begin
              expected_parity_count++;
              if (!first_layout_seen) begin
                first_layout_seen = 1'b1;
                first_layout_table = template_bad ? 0 : session_bad ? 2 : 3;
                first_layout_index = template_bad ? int'(image.template_index) :
                    session_bad ? int'(request.session) : int'(session_entry.layout);
              end
            end
          end
        end
      end
    end

  // one request in cycle target
  task automatic layout_request_at(input longint unsigned target, input int session);
    wait_before(target, "cancel-layout request");
    cancel_layout.request <= 1'b1;
    cancel_layout.session <= 6'(session);
    @(posedge clk);
    cancel_layout.request <= 1'b0;
    cancel_layout.session <= 6'($urandom);
  endtask

  // writes words to the shadow bank with chosen fields, optionally with bad parity
  task automatic shadow_write(input int table_id, input int index, input int field,
                              input logic bad);
    words_t words;
    words = random_words();
    case (table_id)
      2: words[0][2:1] = 2'(field);
      3: words[16][11:8] = 4'(field);
      default: ;
    endcase
    if (bad) write_ok(RegParityInject, 32'h100 | 32'(table_id));
    table_write(table_id, index, words, bad);
  endtask

  task automatic test_layout_port();
    logic [31:0] value;
    longint unsigned w;
    int unsigned responses_before;
    int sessions[6];
    int session_layouts[6];
    logic session_bad[6];
    int expected_table[6];
    int expected_index[6];

    // random traffic over the random contents, across two commits
    responses_before = layout_responses;
    write_ok(RegParityLog, 32'd0);
    first_layout_seen = 1'b0;
    for (int step = 0; step < 400; step++) begin
      if (step == 150 || step == 300) begin
        fork
          commit(w);
          for (int i = 0; i < 12; i++) begin
            cancel_layout.request <= 1'b1;
            cancel_layout.session <= 6'($urandom);
            @(posedge clk);
          end
        join
        cancel_layout.request <= 1'b0;
      end else begin
        cancel_layout.request <= $urandom_range(2, 0) != 0;
        cancel_layout.session <= 6'($urandom);
        @(posedge clk);
      end
    end
    cancel_layout.request <= 1'b0;
    repeat (8) @(posedge clk);
    wait_hold_end();
    if (MassCancelEnable) begin
      check(layout_responses - responses_before > 200 && layout_requests.size() == 0, $sformatf(
            "cancel-layout port answered %0d requests, %0d left",
            layout_responses - responses_before,
            layout_requests.size()
            ));
      if (first_layout_seen) begin
        expect_log(1'b1, first_layout_table, first_layout_index, "random cancel-layout reads");
      end
    end else begin
      check(layout_responses == 0, "cancel-layout response without MASS_CANCEL_EN");
      layout_requests.delete();
    end
    read_value(RegParityCount, value);
    check(value == expected_parity_count, $sformatf(
          "PARITY_COUNT %0d after cancel-layout reads, expected %0d", value, expected_parity_count
          ));

    // layouts 0 to 3 in the shadow bank: image 0 and template 0 good, template 1 bad, image 2
    // bad, image 3 and template 3 bad
    sessions = '{11, 12, 13, 14, 15, 16};
    session_layouts = '{0, 1, 0, 2, 3, 2};
    session_bad = '{1'b0, 1'b0, 1'b1, 1'b0, 1'b1, 1'b1};
    expected_table = '{-1, 0, 2, 3, 0, 2};
    expected_index = '{0, 1, 13, 2, 3, 16};
    for (int layout = 0; layout < NUM_LAYOUTS; layout++) begin
      shadow_write(3, layout, layout, layout >= 2);
      shadow_write(0, layout, 0, layout == 1 || layout == 3);
    end
    foreach (sessions[i]) shadow_write(2, sessions[i], session_layouts[i], session_bad[i]);
    commit(w);
    wait_hold_end();

    foreach (sessions[i]) begin
      int unsigned count_before;
      write_ok(RegParityLog, 32'd0);
      read_value(RegParityCount, count_before);
      first_layout_seen = 1'b0;
      layout_request_at(cycle + 3, sessions[i]);
      repeat (8) @(posedge clk);
      if (MassCancelEnable && expected_table[i] >= 0) begin
        expect_log(1'b1, expected_table[i], expected_index[i], $sformatf(
                   "cancel-layout read of session %0d", sessions[i]));
        read_expect(RegParityCount, count_before + 1, Okay);
      end else begin
        expect_log(1'b0, 0, 0, $sformatf("cancel-layout read of session %0d", sessions[i]));
        read_expect(RegParityCount, count_before, Okay);
      end
    end

    // one request a cycle over the six sessions, each read with its own entries
    write_ok(RegParityLog, 32'd0);
    first_layout_seen = 1'b0;
    wait_before(cycle + 3, "back-to-back requests");
    foreach (sessions[i]) begin
      cancel_layout.request <= 1'b1;
      cancel_layout.session <= 6'(sessions[i]);
      @(posedge clk);
    end
    cancel_layout.request <= 1'b0;
    repeat (8) @(posedge clk);
    if (MassCancelEnable) expect_log(1'b1, 0, 1, "back-to-back cancel-layout reads");
    read_value(RegParityCount, value);
    check(value == expected_parity_count, $sformatf(
          "PARITY_COUNT %0d after back-to-back cancel-layout reads, expected %0d",
          value,
          expected_parity_count
          ));

    // a cancel-layout event ranks below a free-list event and above a host read event
    if (MassCancelEnable) begin
      longint unsigned t;
      write_ok(RegParityLog, 32'd0);
      t = cycle + 4;
      layout_request_at(t, sessions[3]);
      wait_before(t + longint'(CANCEL_LAYOUT_LATENCY) + 1, "free-list event");
      free_parity.event_valid <= 1'b1;
      @(posedge clk);
      free_parity.event_valid <= 1'b0;
      expected_parity_count++;
      repeat (4) @(posedge clk);
      expect_log(1'b1, 14, 0, "cancel-layout and free-list events in one cycle");

      // a host read of the bad session 13, written on the pins so that its event falls in the
      // cycle of the cancel-layout event
      write_ok(RegParityLog, 32'd0);
      write_ok(RegTableIndex, 32'd13);
      bready_percent = 100;
      repeat (4) @(posedge clk);
      s_axil_awaddr         <= RegTableControl;
      s_axil_wdata          <= {19'd0, 5'd2, 6'd0, 1'b1, 1'b0};
      s_axil_wstrb          <= 4'hF;
      s_axil_awvalid        <= 1'b1;
      s_axil_wvalid         <= 1'b1;
      cancel_layout.request <= 1'b1;
      cancel_layout.session <= 6'(sessions[3]);
      @(posedge clk);
      check(s_axil_awready, "TABLE_CONTROL on the pins not accepted at once");
      s_axil_awvalid        <= 1'b0;
      s_axil_wvalid         <= 1'b0;
      cancel_layout.request <= 1'b0;
      bready_percent = 70;
      wait_idle();
      repeat (4) @(posedge clk);
      expected_parity_count++;
      expect_log(1'b1, 3, 2, "cancel-layout and host read events in one cycle");
    end
    read_value(RegParityCount, value);
    check(value == expected_parity_count, $sformatf(
          "PARITY_COUNT %0d after ranked events, expected %0d", value, expected_parity_count));

    // repair the entries, so that later sections see good parity
    for (int layout = 0; layout < NUM_LAYOUTS; layout++) begin
      shadow_write(3, layout, layout, 1'b0);
      shadow_write(0, layout, 0, 1'b0);
    end
    foreach (sessions[i]) shadow_write(2, sessions[i], session_layouts[i], 1'b0);
    commit(w);
    wait_hold_end();
    for (int layout = 0; layout < NUM_LAYOUTS; layout++) begin
      shadow_write(3, layout, layout, 1'b0);
      shadow_write(0, layout, 0, 1'b0);
    end
    foreach (sessions[i]) shadow_write(2, sessions[i], session_layouts[i], 1'b0);
    write_ok(RegParityLog, 32'd0);
  endtask

  // mass-cancel status, PASS_DONE and CANCELS_GENERATED
  longint unsigned last_verdict_cycle;

  always @(posedge clk) if (verdict.valid) last_verdict_cycle = cycle;

  task automatic pulse_cancel_built(input int count);
    int remaining;
    remaining = count;
    while (remaining > 0) begin
      logic pulse;
      pulse = $urandom_range(2, 0) != 0;
      pass_status.cancel_built <= pulse;
      @(posedge clk);
      if (pulse) remaining--;
    end
    pass_status.cancel_built <= 1'b0;
  endtask

  task automatic test_pass_status();
    logic [31:0] value;
    int unsigned saved_gap;

    for (int pattern = 0; pattern < 4; pattern++) begin
      pass_status.pass_active  <= pattern[0];
      pass_status.pass_pending <= pattern[1];
      @(posedge clk);
      read_value(RegKillStatus, value);
      check(value[2:1] == (MassCancelEnable ? 2'(pattern[1:0]) : 2'd0) && value[31:3] == '0,
            $sformatf(
            "KILL_STATUS %08h with pass active %0d and pending %0d", value, pattern[0], pattern[1]
            ));
    end
    pass_status.pass_active  <= 1'b0;
    pass_status.pass_pending <= 1'b0;

    // PASS_DONE
    write_ok(RegIrqStatus, 32'h7);
    write_ok(RegIrqMask, 32'h4);
    read_expect(RegIrqStatus, 32'd0, Okay);
    pass_status.pass_done <= 1'b1;
    @(posedge clk);
    pass_status.pass_done <= 1'b0;
    repeat (2) @(posedge clk);
    read_expect(RegIrqStatus, MassCancelEnable ? 32'h4 : 32'h0, Okay);
    check(irq == MassCancelEnable, "irq with PASS_DONE enabled");
    write_ok(RegIrqMask, 32'h3);
    @(posedge clk);
    check(!irq, "irq with PASS_DONE masked");
    write_ok(RegIrqStatus, 32'h3);
    read_expect(RegIrqStatus, MassCancelEnable ? 32'h4 : 32'h0, Okay);
    write_ok(RegIrqStatus, 32'h4);
    read_expect(RegIrqStatus, 32'd0, Okay);

    // a pass done in the cycle of a clear keeps the bit
    saved_gap = valid_gap_max;
    valid_gap_max = 0;
    for (int delay = 0; delay < 6; delay++) begin
      longint unsigned strobe_cycle;
      longint signed   distance;
      write_ok(RegIrqStatus, 32'h4);
      fork
        write_ok(RegIrqStatus, 32'h4);
        begin
          repeat (delay) @(posedge clk);
          pass_status.pass_done <= 1'b1;
          strobe_cycle = cycle + 1;
          @(posedge clk);
          pass_status.pass_done <= 1'b0;
        end
      join
      repeat (2) @(posedge clk);
      distance = longint'(strobe_cycle) - longint'(last_write_cycle);
      read_value(RegIrqStatus, value);
      check(value[2] == (MassCancelEnable && distance >= 0), $sformatf(
            "PASS_DONE %0d, strobe %0d cycles after the clear", value[2], distance));
    end
    valid_gap_max = saved_gap;
    write_ok(RegIrqStatus, 32'h4);
    write_ok(RegIrqMask, 32'd0);

    // CANCELS_GENERATED counts every strobe, back to back or not
    write_ok(RegControl, 32'd1);
    clear_expected_counters();
    pulse_cancel_built(37);
    if (MassCancelEnable) expected_cancels += 37;
    repeat (4) @(posedge clk);
    check_counters("after cancel strobes");
  endtask

  // A counter clear written in cycle w counts every event from cycle w on and none before.
  task automatic test_counter_clear_timing();
    logic [31:0] value;
    int unsigned saved_gap;
    saved_gap = valid_gap_max;
    valid_gap_max = 0;
    for (int round = 0; round < 3; round++) begin
      for (int delay = 0; delay < 8; delay++) begin
        longint unsigned strobe_cycle;
        longint signed   distance;
        write_ok(RegControl, 32'd1);
        repeat (4) @(posedge clk);
        clear_expected_counters();
        check_counters("before the clear race");
        fork
          begin
            repeat (round % 2) @(posedge clk);
            write_ok(RegControl, 32'd1);
          end
          begin
            repeat (delay) @(posedge clk);
            drive_verdict(int'(REASON_SESSION));
            pass_status.cancel_built <= 1'b1;
            strobe_cycle = cycle + 1;
            @(posedge clk);
            pass_status.cancel_built <= 1'b0;
          end
        join
        while (verdict_pending.size() != 0) @(posedge clk);
        repeat (4) @(posedge clk);
        distance = longint'(strobe_cycle) - longint'(last_write_cycle);
        read_value(RegCancelsGenerated, value);
        check(value == 32'(MassCancelEnable && distance >= 0), $sformatf(
              "CANCELS_GENERATED %0d, strobe %0d cycles after the clear", value, distance));
        distance = longint'(last_verdict_cycle) - longint'(last_write_cycle);
        read_value(RegVerdictCount0 + 12'(4 * int'(REASON_SESSION)), value);
        check(value == 32'(distance >= 0), $sformatf(
              "VERDICT_COUNT[5] %0d, verdict %0d cycles after the clear", value, distance));
      end
    end
    valid_gap_max = saved_gap;
    write_ok(RegControl, 32'd1);
    clear_expected_counters();
    repeat (4) @(posedge clk);
    check_counters("after the clear race");
  endtask

  // kill registers against a reference of the kill rules, kept by a monitor of the host port
  typedef struct {
    logic set;
    int   scope;
    int   id;
  } kill_op_t;

  kill_op_t kill_ops_at[int][$];
  logic ref_register_global;
  logic [NUM_SESSIONS-1:0] ref_register_session;
  logic [Accounts-1:0] ref_register_account;
  logic ref_pipeline_global;
  logic [NUM_SESSIONS-1:0] ref_pipeline_session;
  logic [Accounts-1:0] ref_pipeline_account;
  logic ref_irq_kill;
  logic [31:0] ref_kill_status_at[int];
  logic [31:0] ref_session_low_at[int];
  logic [31:0] ref_session_high_at[int];
  logic [31:0] ref_account_state_at[int];
  int unsigned kill_changes;
  int unsigned kill_raises;
  int unsigned kill_same_cycle;
  int unsigned pipeline_kill_hits;
  int raise_percent;
  bit kill_traffic;
  bit raise_global_only;
  int pipeline_focus;

  // raises from reports: drawn at random, or paired with the accept of a KILL_CONTROL write
  logic drawn_raise;
  logic drawn_raise_global;
  logic [ACCOUNT_ID_WIDTH-1:0] drawn_raise_account;
  logic paired_raise;
  logic paired_raise_global;
  logic [ACCOUNT_ID_WIDTH-1:0] paired_raise_account;
  logic kill_control_accept;
  logic raise_paired_now;

  assign kill_control_accept = s_axil_awvalid && s_axil_awready && s_axil_wvalid && s_axil_wready
      && s_axil_awaddr[11:2] == RegKillControl[11:2];
  assign raise_paired_now = paired_raise && kill_control_accept;
  assign kill_host.raise = drawn_raise || raise_paired_now;
  assign kill_host.raise_global = raise_paired_now ? paired_raise_global : drawn_raise_global;
  assign kill_host.raise_account = raise_paired_now ? paired_raise_account : drawn_raise_account;

  // cycles in which a host clear and a raise name the same kill bit
  int unsigned clear_raise_global;
  int unsigned clear_raise_account;
  longint unsigned clear_raise_cycle;
  logic [3:0] focus_views_at[longint unsigned];

  // applies the writes of one cycle, host first, and says whether a bit changed
  function automatic logic apply_kill_ops(input kill_op_t ops[$], inout logic global_kill,
                                          inout logic [NUM_SESSIONS-1:0] session_kill,
                                          inout logic [Accounts-1:0] account_kill);
    logic changed;
    changed = 1'b0;
    foreach (ops[i]) begin
      case (ops[i].scope)
        0: begin
          changed |= global_kill != ops[i].set;
          global_kill = ops[i].set;
        end
        1: begin
          changed |= session_kill[ops[i].id] != ops[i].set;
          session_kill[ops[i].id] = ops[i].set;
        end
        default: begin
          changed |= account_kill[ops[i].id] != ops[i].set;
          account_kill[ops[i].id] = ops[i].set;
        end
      endcase
    end
    return changed;
  endfunction

  initial
    forever begin
      @(posedge clk);
      if (!rst_n) begin
        kill_ops_at.delete();
        ref_register_global = 1'b0;
        ref_register_session = '0;
        ref_register_account = '0;
        ref_pipeline_global = 1'b0;
        ref_pipeline_session = '0;
        ref_pipeline_account = '0;
        ref_irq_kill = 1'b0;
        drawn_raise <= 1'b0;
      end else begin
        kill_op_t op;
        logic changed;
        logic host_op;
        int now;
        now = int'(cycle);

        // writes of this cycle: KILL_CONTROL on the host port, then a raise
        host_op = 1'b0;
        if (s_axil_awvalid && s_axil_awready && s_axil_wvalid && s_axil_wready
            && s_axil_awaddr[11:2] == RegKillControl[11:2] && s_axil_wstrb == 4'hF) begin
          op.set = s_axil_wdata[0];
          op.scope = int'(s_axil_wdata[2:1]);
          op.id = int'(s_axil_wdata[31:16]);
          if (op.scope == 0 || (op.scope == 1 && op.id < NUM_SESSIONS)
              || (op.scope == 2 && op.id < Accounts)) begin
            kill_ops_at[now].push_back(op);
            host_op = 1'b1;
          end
        end
        if (kill_host.raise) begin
          op.set = 1'b1;
          op.scope = kill_host.raise_global ? 0 : 2;
          op.id = int'(kill_host.raise_account);
          if (op.scope == 0 || op.id < Accounts) begin
            kill_ops_at[now].push_back(op);
            kill_raises++;
            if (host_op) kill_same_cycle++;
          end
        end
        if (host_op && kill_host.write && !kill_host.write_data[0] && kill_host.raise) begin
          if (kill_host.write_data[2:1] == 2'd0 && kill_host.raise_global) begin
            clear_raise_global++;
            clear_raise_cycle = cycle;
          end else if (kill_host.write_data[2:1] == 2'd2 && !kill_host.raise_global
                       && kill_host.write_data[31:16] == kill_host.raise_account) begin
            clear_raise_account++;
            clear_raise_cycle = cycle;
          end
        end

        // register view holds the writes up to now - 4, pipeline view up to now - 18
        changed = 1'b0;
        if (kill_ops_at.exists(now - KILL_VISIBLE_DELAY)) begin
          changed = apply_kill_ops(
              kill_ops_at[now-KILL_VISIBLE_DELAY],
              ref_register_global,
              ref_register_session,
              ref_register_account
          );
        end
        if (kill_ops_at.exists(now - C_KEYS - KILL_VISIBLE_DELAY)) begin
          void'(apply_kill_ops(
              kill_ops_at[now-C_KEYS-KILL_VISIBLE_DELAY],
              ref_pipeline_global,
              ref_pipeline_session,
              ref_pipeline_account
          ));
          kill_ops_at.delete(now - C_KEYS - KILL_VISIBLE_DELAY);
        end
        if (changed) kill_changes++;

        check(kill_host.changed === changed, $sformatf(
              "kill changed %b, expected %b", kill_host.changed, changed));
        check(
            kill_host.global_kill === ref_register_global
              && kill_host.session_kill === ref_register_session,
            "kill register view");
        check(
            kill_host.account_kill === (int'(kill_host.status_account) < Accounts
              && ref_register_account[kill_host.status_account[3:0]]),
            $sformatf(
            "account %0d kill register view %b", kill_host.status_account, kill_host.account_kill));
        check(
            kill_pipeline.global_kill === ref_pipeline_global
              && kill_pipeline.session_kill === ref_pipeline_session,
            "kill pipeline view");
        check(kill_pipeline.account_kill === ref_pipeline_account[kill_pipeline.account[3:0]],
              $sformatf(
              "account %0d kill pipeline view %b", kill_pipeline.account, kill_pipeline.account_kill
              ));
        if (ref_pipeline_account[kill_pipeline.account[3:0]]) pipeline_kill_hits++;
        if (pipeline_focus >= 0) begin
          focus_views_at[cycle] = {
            kill_host.global_kill,
            kill_host.account_kill,
            kill_pipeline.global_kill,
            kill_pipeline.account_kill
          };
        end

        // register reads in this cycle see these values
        ref_kill_status_at[now] = {31'd0, ref_register_global};
        ref_session_low_at[now] = ref_register_session[31:0];
        ref_session_high_at[now] = ref_register_session[63:32];
        ref_account_state_at[now] = {
          31'd0,
          int'(kill_host.status_account) < Accounts
            && ref_register_account[kill_host.status_account[3:0]]
        };

        // IRQ_STATUS.KILL: a clear in the cycle of a change keeps the bit
        if (s_axil_awvalid && s_axil_awready && s_axil_wvalid && s_axil_wready
            && s_axil_awaddr[11:2] == RegIrqStatus[11:2] && s_axil_wstrb == 4'hF
            && s_axil_wdata[1]) begin
          ref_irq_kill = 1'b0;
        end
        ref_irq_kill |= changed;

        // next cycle: the account the checks ask for, and raises from reports, drawn only while
        // the kill test runs so that the other sections keep their random sequences
        if (kill_traffic) begin
          kill_pipeline.account <= 16'($urandom_range(Accounts - 1, 0));
          drawn_raise <= $urandom_range(99, 0) < raise_percent;
          drawn_raise_global <= raise_global_only || $urandom_range(7, 0) == 0;
          drawn_raise_account <= 16'($urandom_range(Accounts + 3, 0));
          if (pipeline_focus >= 0) kill_pipeline.account <= 16'(pipeline_focus);
        end else begin
          kill_pipeline.account <= 16'(int'(cycle) % Accounts);
          drawn_raise <= 1'b0;
        end
      end
    end

  task automatic kill_read_check(input logic [11:0] address);
    logic [31:0] value;
    logic [31:0] expected;
    int r;
    read_value(address, value);
    r = int'(last_read_cycle);
    case (address)
      RegKillStatus: expected = ref_kill_status_at[r];
      RegSessionKillLow: expected = ref_session_low_at[r];
      RegSessionKillHigh: expected = ref_session_high_at[r];
      default: expected = ref_account_state_at[r];
    endcase
    check(value === expected, $sformatf(
          "kill register %03h read in cycle %0d: %08h, expected %08h", address, r, value, expected
          ));
  endtask

  task automatic kill_write(input int scope, input int id, input logic set, input logic mass);
    write_ok(RegKillControl, {16'(id), 12'd0, mass, 2'(scope), set});
  endtask

  // A host clear and a report raise of the same bit, accepted in one cycle w. The write applies
  // first and the raise last, so the bit reads set from w + 4 in the registers and from w + 18 in
  // the pipeline without a clear cycle, and IRQ_STATUS.KILL sets because a kill bit changed.
  task automatic kill_clear_beside_raise(input int scope, input int id, input logic was_set);
    logic [31:0] value;
    logic [11:0] address;
    int unsigned global_before;
    int unsigned account_before;
    int unsigned changes_before;
    longint unsigned write_cycle;
    string name;

    name = $sformatf("%s %0d, %s before", scope == 0 ? "global" : "account", id,
                     was_set ? "set" : "clear");
    address = scope == 0 ? RegKillStatus : RegAccountKillState;
    if (scope != 0) write_ok(RegAccountKillIndex, 32'(id));
    pipeline_focus = id;
    focus_views_at.delete();
    kill_write(scope, id, was_set, 1'b0);
    repeat (30) @(posedge clk);
    write_ok(RegIrqStatus, 32'h2);
    read_value(RegIrqStatus, value);
    check(!value[1], {"IRQ_STATUS.KILL before the pair, ", name});
    read_value(address, value);
    check(value[0] === was_set, {"kill bit before the pair, ", name});

    // the clear and the raise
    global_before = clear_raise_global;
    account_before = clear_raise_account;
    changes_before = kill_changes;
    paired_raise = 1'b1;
    paired_raise_global = scope == 0;
    paired_raise_account = ACCOUNT_ID_WIDTH'(id);
    kill_write(scope, id, 1'b0, 1'b0);
    paired_raise = 1'b0;
    write_cycle  = last_write_cycle;
    check(
        clear_raise_cycle == write_cycle && clear_raise_global == global_before + (scope == 0)
          && clear_raise_account == account_before + (scope != 0),
        $sformatf(
        "clear of cycle %0d and raise not in one cycle (last pair in %0d), %s",
        write_cycle,
        clear_raise_cycle,
        name
        ));

    // the views in every cycle from w to w + 30
    while (cycle <= write_cycle + 30) @(posedge clk);
    for (longint unsigned at = write_cycle; at <= write_cycle + 30; at++) begin
      int   age;
      logic register_view;
      logic pipeline_view;
      check(focus_views_at.exists(at), $sformatf(
            "no views recorded in w + %0d, %s", at - write_cycle, name));
      age = int'(at - write_cycle);
      register_view = scope == 0 ? focus_views_at[at][3] : focus_views_at[at][2];
      pipeline_view = scope == 0 ? focus_views_at[at][1] : focus_views_at[at][0];
      check(register_view === (age >= KILL_VISIBLE_DELAY ? 1'b1 : was_set), $sformatf(
            "register view %b in w + %0d, %s", register_view, age, name));
      check(pipeline_view === (age >= C_KEYS + KILL_VISIBLE_DELAY ? 1'b1 : was_set), $sformatf(
            "pipeline view %b in w + %0d, %s", pipeline_view, age, name));
    end
    pipeline_focus = -1;

    read_value(address, value);
    check(value[0] === 1'b1, {"kill bit after the pair, ", name});
    kill_read_check(address);
    read_value(RegIrqStatus, value);
    check(value[1] === 1'b1 && ref_irq_kill, {"IRQ_STATUS.KILL after the pair, ", name});
    check(kill_changes == changes_before + 1, {"kill changes after the pair, ", name});
  endtask

  task automatic test_kill();
    logic [11:0] views[] = '{
        RegKillStatus,
        RegSessionKillLow,
        RegSessionKillHigh,
        RegAccountKillState
    };
    logic [31:0] value;
    int unsigned changes_before;

    kill_traffic = 1'b1;
    write_ok(RegIrqStatus, 32'h7);
    write_ok(RegIrqMask, 32'h2);

    // one write of each scope, seen from w + 4 in the registers and w + 18 in the pipeline
    kill_write(0, 0, 1'b1, 1'b0);
    kill_read_check(RegKillStatus);
    repeat (30) @(posedge clk);
    kill_read_check(RegKillStatus);
    read_value(RegIrqStatus, value);
    check(value[1] && ref_irq_kill, "IRQ_STATUS.KILL after a global kill");
    check(irq, "irq with KILL enabled");
    write_ok(RegIrqStatus, 32'h2);
    read_value(RegIrqStatus, value);
    check(!value[1], "IRQ_STATUS.KILL after its clear");
    kill_write(0, 0, 1'b1, 1'b1);
    repeat (10) @(posedge clk);
    read_value(RegIrqStatus, value);
    check(!value[1], "IRQ_STATUS.KILL set by a write that changed nothing");
    kill_write(1, 63, 1'b1, 1'b0);
    kill_write(1, 5, 1'b1, 1'b0);
    kill_write(2, 7, 1'b1, 1'b0);
    write_ok(RegAccountKillIndex, 32'd7);
    kill_read_check(RegAccountKillState);
    repeat (30) @(posedge clk);
    foreach (views[i]) kill_read_check(views[i]);

    // a host write and a raise of the same set bit in one cycle change nothing
    changes_before = kill_changes;
    raise_global_only = 1'b1;
    raise_percent = 100;
    // the raise of the next cycle may already be drawn in this step
    @(posedge clk);
    kill_write(0, 0, 1'b1, 1'b0);
    raise_percent = 0;
    raise_global_only = 1'b0;
    repeat (30) @(posedge clk);
    check(kill_changes == changes_before, "a raise beside a host write of a set bit changed it");
    check(kill_same_cycle > 0, "no raise in the cycle of a host write");

    // a host clear and a raise of the same bit in one cycle
    kill_clear_beside_raise(0, 0, 1'b1);
    kill_clear_beside_raise(0, 0, 1'b0);
    kill_clear_beside_raise(2, 12, 1'b1);
    kill_clear_beside_raise(2, Accounts - 1, 1'b0);
    check(clear_raise_global >= 2 && clear_raise_account >= 2, $sformatf(
          "%0d global and %0d account clears beside a raise of the same bit",
          clear_raise_global,
          clear_raise_account
          ));

    // ids beyond the tables and the unused scope change nothing
    changes_before = kill_changes;
    kill_write(1, 64, 1'b1, 1'b0);
    kill_write(1, 65535, 1'b1, 1'b0);
    kill_write(2, Accounts, 1'b1, 1'b0);
    kill_write(3, 0, 1'b0, 1'b0);
    kill_write(3, 5, 1'b1, 1'b0);
    repeat (30) @(posedge clk);
    check(kill_changes == changes_before, "a kill write out of range changed a kill bit");
    write_ok(RegAccountKillIndex, 32'(Accounts));
    kill_read_check(RegAccountKillState);

    // random writes, reads and raises, with raise bursts across host writes
    for (int step = 0; step < 400; step++) begin
      int pick;
      raise_percent = step % 50 < 5 ? 100 : 3;
      pick = $urandom_range(9, 0);
      if (pick < 4) begin
        kill_write($urandom_range(3, 0), $urandom_range(1, 0) == 0 ? $urandom_range(Accounts + 2, 0
                   ) : $urandom_range(NUM_SESSIONS + 2, 0), $urandom_range(2, 0) != 0,
                   1'($urandom));
      end else if (pick < 8) begin
        kill_read_check(views[$urandom_range(3, 0)]);
      end else if (pick == 8) begin
        write_ok(RegAccountKillIndex, $urandom_range(Accounts + 1, 0));
      end else begin
        repeat ($urandom_range(20, 0)) @(posedge clk);
      end
    end
    raise_percent = 0;
    repeat (30) @(posedge clk);
    foreach (views[i]) kill_read_check(views[i]);
    read_value(RegIrqStatus, value);
    check(value[1] == ref_irq_kill, "IRQ_STATUS.KILL against the reference");
    check(kill_raises > 50 && kill_same_cycle > 0 && kill_changes > 50 && pipeline_kill_hits > 0,
          $sformatf(
          "kill traffic: %0d raises, %0d beside a host write, %0d changes",
          kill_raises,
          kill_same_cycle,
          kill_changes
          ));

    // clear everything again
    kill_write(0, 0, 1'b0, 1'b0);
    for (int id = 0; id < NUM_SESSIONS; id++) kill_write(1, id, 1'b0, 1'b0);
    for (int id = 0; id < Accounts; id++) kill_write(2, id, 1'b0, 1'b0);
    repeat (30) @(posedge clk);
    foreach (views[i]) kill_read_check(views[i]);
    check(!ref_register_global && ref_register_session == '0 && ref_register_account == '0,
          "kill state not cleared");
    write_ok(RegIrqStatus, 32'h2);
    write_ok(RegIrqMask, 32'd0);
    kill_traffic = 1'b0;
    $display("control: kill %0d changes, %0d raises, %0d raises beside a host write", kill_changes,
             kill_raises, kill_same_cycle);
    $display("control: %0d global and %0d account clears beside a raise of the same bit",
             clear_raise_global, clear_raise_account);
  endtask

  task automatic test_final_reset();
    logic [31:0] value;
    // reset with irq high, a kill set and a read response waiting
    kill_write(0, 0, 1'b1, 1'b0);
    kill_write(2, 3, 1'b1, 1'b0);
    write_ok(RegAccountKillIndex, 32'd3);
    write_ok(RegIrqMask, 32'd7);
    write_ok(RegParityLog, 32'd0);
    order_parity.event_valid <= 1'b1;
    order_parity.table_id    <= TABLE_ACCOUNT_CONFIG;
    order_parity.index       <= 20'd1;
    @(posedge clk);
    order_parity.event_valid <= 1'b0;
    repeat (3) @(posedge clk);
    check(irq, "irq before reset");
    rready_percent = 0;
    repeat (2) @(posedge clk);
    s_axil_arvalid <= 1'b1;
    s_axil_araddr  <= RegId;
    do @(posedge clk); while (!s_axil_arready);
    s_axil_arvalid <= 1'b0;
    @(posedge clk);
    check(s_axil_rvalid, "read response waiting before reset");
    apply_reset(4);
    rready_percent = 70;
    read_expect(RegIrqMask, 32'd0, Okay);
    read_expect(RegParityCount, 32'd0, Okay);
    read_expect(RegParityLog, 32'd0, Okay);
    read_expect(RegTableIndex, 32'd0, Okay);
    read_expect(RegKillStatus, 32'd0, Okay);
    read_expect(RegSessionKillLow, 32'd0, Okay);
    read_expect(RegSessionKillHigh, 32'd0, Okay);
    read_expect(RegAccountKillIndex, 32'd0, Okay);
    read_expect(RegAccountKillState, 32'd0, Okay);
    read_value(RegStatus, value);
    check(value == 32'd0, $sformatf("STATUS after the second reset %08h", value));
    for (int w = 0; w < STAGING_WORDS; w++) read_expect(RegData0 + 12'(4 * w), 32'd0, Okay);
    check_read_ports(1'b0);
    check_read_ports(1'b1);
    while (!status.ports_ready) @(posedge clk);
    check(init_pulses == 2, $sformatf("init_start pulses %0d after two resets", init_pulses));
    check_counters("after the second reset");
  endtask

  initial begin
    int unsigned seed;

    seed = DefaultSeed;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    $display("control: seed %0d", seed);

    cycle = 0;
    rst_n = 1'b0;
    s_axil_awvalid = 1'b0;
    s_axil_awaddr = '0;
    s_axil_awprot = '0;
    s_axil_wvalid = 1'b0;
    s_axil_wdata = '0;
    s_axil_wstrb = '0;
    s_axil_arvalid = 1'b0;
    s_axil_araddr = '0;
    s_axil_arprot = '0;
    s_axil_bready = 1'b0;
    s_axil_rready = 1'b0;
    bready_percent = 100;
    rready_percent = 100;
    valid_gap_max = 0;
    owner_delay_max = OwnerDelayMax;
    owner_delay_min = 0;

    order_templates.bank = 1'b0;
    report_templates.bank = 1'b0;
    order_session.bank = 1'b0;
    order_session.session = '0;
    report_session.bank = 1'b0;
    report_session.session = '0;
    throttle_session.bank = 1'b0;
    throttle_session.session = '0;
    cancel_layout.request = 1'b0;
    cancel_layout.session = '0;
    pass_status.pass_active = 1'b0;
    pass_status.pass_pending = 1'b0;
    pass_status.pass_done = 1'b0;
    pass_status.cancel_built = 1'b0;
    report_frame.start = 1'b0;
    report_frame.start_session = '0;
    report_frame.start_time = '0;
    report_frame.start_bank = 1'b0;
    report_frame.done = 1'b0;
    report_frame.byte_count = '0;
    report_frame.fault = 1'b0;
    order_parity.event_valid = 1'b0;
    order_parity.table_id = TABLE_ORDER_TEMPLATE;
    order_parity.index = '0;
    report_parity.event_valid = 1'b0;
    report_parity.table_id = TABLE_ORDER_STORE;
    report_parity.index = '0;
    list_parity.event_valid = 1'b0;
    list_parity.table_id = TABLE_SCOPE_LIST;
    list_parity.index = '0;
    free_parity.event_valid = 1'b0;
    free_parity.table_id = TABLE_FREE_LIST;
    free_parity.index = '0;
    report_event.extracted = 1'b0;
    report_event.kind = '0;
    report_event.unknown = 1'b0;
    report_event.invalid = 1'b0;
    drawn_raise = 1'b0;
    drawn_raise_global = 1'b0;
    drawn_raise_account = '0;
    paired_raise = 1'b0;
    paired_raise_global = 1'b0;
    paired_raise_account = '0;
    pipeline_focus = -1;
    kill_pipeline.account = '0;
    raise_percent = 0;
    kill_traffic = 1'b0;
    raise_global_only = 1'b0;
    verdict.valid = 1'b0;
    verdict.release_message = 1'b0;
    verdict.reason = REASON_NONE;
    verdict.session = '0;
    verdict.timestamp = '0;
    verdict.matched = 1'b0;
    verdict.template_index = '0;
    verdict.kind = '0;
    verdict.byte_count = '0;
    verdict.clordid = '0;
    verdict.account = '0;
    verdict.instrument = '0;
    verdict.side = SIDE_BUY;
    verdict.quantity = '0;
    verdict.price = '0;
    report_record.key_valid = 1'b0;
    report_record.session = '0;
    report_record.timestamp = '0;
    report_record.bank = 1'b0;
    report_record.matched = 1'b0;
    report_record.template_index = '0;
    report_record.kind = '0;
    report_record.template_parity_error = 1'b0;
    report_record.session_parity_error = 1'b0;
    report_record.session_enable = 1'b0;
    report_record.layout = '0;
    report_record.truncated = 1'b0;
    report_record.min_length = '0;
    report_record.max_length = '0;
    report_record.length_present = 1'b0;
    report_record.length_value = '0;
    report_record.present = '0;
    report_record.account = '0;
    report_record.account_in_range = 1'b0;
    report_record.instrument = '0;
    report_record.instrument_in_range = 1'b0;
    report_record.clordid = '0;
    report_record.side = SIDE_BUY;
    report_record.side_valid = 1'b0;
    report_record.quantity = '0;
    report_record.quantity_valid = 1'b0;
    report_record.locate = 1'b0;
    report_record.price_valid = 1'b0;
    report_record.price = '0;
    report_record.price_saturated = 1'b0;
    report_record.report_invalid = 1'b0;

    test_reset_and_init();
    $display("control: reset and init done, %0d checks failed", failed);
    test_register_map();
    $display("control: register map done, %0d checks failed", failed);
    valid_gap_max  = 2;
    bready_percent = 70;
    rready_percent = 70;
    test_concurrent_access();
    $display("control: concurrent access done, %0d checks failed", failed);
    test_response_backpressure();
    $display("control: response backpressure done, %0d checks failed", failed);
    test_command_errors();
    $display("control: command errors done, %0d checks failed", failed);
    test_flop_tables();
    $display("control: flop tables done, %0d checks failed", failed);
    test_owner_tables();
    $display("control: owner tables done, %0d checks failed", failed);
    test_shadow_hold();
    $display("control: shadow hold done, %0d checks failed", failed);
    test_parity();
    $display("control: parity done, %0d checks failed", failed);
    test_log_clear_race();
    $display("control: log clear race done, %0d checks failed", failed);
    test_counters();
    $display("control: counters done, %0d checks failed", failed);
    test_report_counts_at_commit();
    $display("control: report counts at commit done, %0d checks failed", failed);
    test_state_tables();
    $display("control: state tables done, %0d checks failed", failed);
    test_report_hold();
    $display("control: report shadow hold done, %0d checks failed", failed);
    test_long_report_hold();
    $display("control: long report hold done, %0d checks failed", failed);
    test_layout_port();
    $display("control: cancel-layout port done, %0d checks failed", failed);
    test_pass_status();
    $display("control: pass status done, %0d checks failed", failed);
    test_counter_clear_timing();
    $display("control: counter clear timing done, %0d checks failed", failed);
    test_kill();
    $display("control: kill done, %0d checks failed", failed);
    test_final_reset();
    $display("control: final reset done, %0d checks failed", failed);

    check(bank_flips > 0, "the active bank never changed");
    check(owner_injects >= 3, $sformatf("owner saw %0d injected writes", owner_injects));
    $display("control: %0d cycles, %0d bank flips, %0d owner requests, %0d simultaneous accepts",
             cycle, bank_flips, owner_requests, both_accepted);
    $display("control: %0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $display("TEST FAILED");
      $fatal(1);
    end
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    #2ms;
    $display("control: time-out at cycle %0d", cycle);
    $display("TEST FAILED");
    $fatal(1);
  end

endmodule
