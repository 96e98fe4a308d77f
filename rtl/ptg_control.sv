module ptg_control
  import ptg_pkg::*;
#(
    parameter bit MASS_CANCEL_EN       = 1'b1,
    parameter bit AUDIT_EN             = 1'b1,
    parameter bit RATIO_EN             = 1'b1,
    parameter int NUM_ACCOUNTS         = DEFAULT_ACCOUNTS,
    parameter int NUM_INSTRUMENTS      = DEFAULT_INSTRUMENTS,
    parameter int NUM_ORDERS           = DEFAULT_ORDERS,
    parameter int NUM_POSITION_BUCKETS = DEFAULT_POSITION_BUCKETS,
    parameter int NUM_BOOK_BUCKETS     = DEFAULT_BOOK_BUCKETS
) (
    input logic clk,
    input logic rst_n,

    // host
    input  logic        s_axil_awvalid,
    output logic        s_axil_awready,
    input  logic [11:0] s_axil_awaddr,
    input  logic [ 2:0] s_axil_awprot,
    input  logic        s_axil_wvalid,
    output logic        s_axil_wready,
    input  logic [31:0] s_axil_wdata,
    input  logic [ 3:0] s_axil_wstrb,
    output logic        s_axil_bvalid,
    input  logic        s_axil_bready,
    output logic [ 1:0] s_axil_bresp,
    input  logic        s_axil_arvalid,
    output logic        s_axil_arready,
    input  logic [11:0] s_axil_araddr,
    input  logic [ 2:0] s_axil_arprot,
    output logic        s_axil_rvalid,
    input  logic        s_axil_rready,
    output logic [31:0] s_axil_rdata,
    output logic [ 1:0] s_axil_rresp,
    output logic        irq,

    ptg_status_if.control        status,
    ptg_template_if.table_side   order_templates,
    ptg_template_if.table_side   report_templates,
    ptg_session_if.table_side    order_session,
    ptg_session_if.table_side    report_session,
    ptg_session_if.table_side    throttle_session,
    ptg_cancel_layout_if.control cancel_layout,
    ptg_ctrl_if.control          lookup_ctrl,
    ptg_ctrl_if.control          book_ctrl,
    ptg_ctrl_if.control          exposure_ctrl,
    ptg_ctrl_if.control          position_ctrl,
    ptg_ctrl_if.control          lists_ctrl,
    ptg_ctrl_if.control          throttle_ctrl,
    ptg_table_if.host            lookup_table,
    ptg_table_if.host            exposure_table,
    ptg_table_if.host            position_table,
    ptg_table_if.host            book_table,
    ptg_table_if.host            lists_table,
    ptg_table_if.host            throttle_table,
    ptg_parity_if.sink           order_parity,
    ptg_parity_if.sink           report_parity,
    ptg_parity_if.sink           list_parity,
    ptg_parity_if.sink           free_parity,
    ptg_report_event_if.sink     report_event,
    ptg_kill_host_if.control     kill,
    ptg_pass_status_if.control   pass_status,
    ptg_verdict_if.sink          verdict,
    ptg_record_if.sink           report_record,
    ptg_frame_if.sink            report_frame
);

  typedef logic [11:0] address_t;

  // register offsets
  localparam address_t OffsetId = 12'h000;
  localparam address_t OffsetVersion = 12'h004;
  localparam address_t OffsetFeatures = 12'h008;
  localparam address_t OffsetControl = 12'h010;
  localparam address_t OffsetStatus = 12'h014;
  localparam address_t OffsetCommit = 12'h018;
  localparam address_t OffsetIrqStatus = 12'h020;
  localparam address_t OffsetIrqMask = 12'h024;
  localparam address_t OffsetParityCount = 12'h030;
  localparam address_t OffsetParityLog = 12'h034;
  localparam address_t OffsetParityInject = 12'h038;
  localparam address_t OffsetTableControl = 12'h040;
  localparam address_t OffsetTableIndex = 12'h044;
  localparam address_t OffsetData = 12'h080;
  localparam address_t OffsetCounters = 12'h100;
  localparam address_t OffsetKillControl = 12'h200;
  localparam address_t OffsetKillStatus = 12'h204;
  localparam address_t OffsetSessionKillLow = 12'h208;
  localparam address_t OffsetSessionKillHigh = 12'h20C;
  localparam address_t OffsetAccountKillIndex = 12'h210;
  localparam address_t OffsetAccountKillState = 12'h214;

  localparam logic [31:0] IdValue = 32'h5054_4731;
  localparam logic [31:0] VersionValue = 32'h0001_0000;
  localparam logic [31:0] FeaturesValue = {
    3'd0,
    5'($clog2(NUM_ORDERS)),
    3'd0,
    5'($clog2(NUM_INSTRUMENTS)),
    3'd0,
    5'($clog2(NUM_ACCOUNTS)),
    5'd0,
    RATIO_EN,
    AUDIT_EN,
    MASS_CANCEL_EN
  };

  localparam int IrqBits = 3;
  localparam int CounterWords = 64;

  function automatic logic in_staging(input address_t address);
    return address >= OffsetData && address < OffsetData + address_t'(4 * STAGING_WORDS);
  endfunction

  // host interface
  logic write_valid;
  address_t write_address;
  logic [31:0] write_data;
  logic [3:0] write_strobe;
  logic write_error;
  address_t read_address;
  logic [31:0] read_data;
  logic read_error;

  ptg_axil u_axil (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_awprot (s_axil_awprot),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_arprot (s_axil_arprot),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .write_valid   (write_valid),
      .write_address (write_address),
      .write_data    (write_data),
      .write_strobe  (write_strobe),
      .write_error   (write_error),
      .read_address  (read_address),
      .read_data     (read_data),
      .read_error    (read_error)
  );

  // write decode
  logic write_writable;
  logic write_enable;
  logic command_error;

  always_comb begin
    case (write_address)
      OffsetControl,
      OffsetCommit,
      OffsetIrqStatus,
      OffsetIrqMask,
      OffsetParityLog,
      OffsetParityInject,
      OffsetTableControl,
      OffsetTableIndex,
      OffsetKillControl,
      OffsetAccountKillIndex:
      write_writable = 1'b1;
      default: write_writable = in_staging(write_address);
    endcase
  end

  assign write_error = write_strobe != 4'hF || !write_writable
      || (write_address == OffsetTableControl && command_error);
  assign write_enable = write_valid && !write_error;

  logic counter_clear;
  logic commit_write;
  logic irq_status_write;
  logic irq_mask_write;
  logic parity_log_write;
  logic parity_inject_write;
  logic command_valid;
  logic index_write;
  logic kill_write;
  logic kill_index_write;
  logic data_write;
  logic [4:0] data_word;

  assign counter_clear = write_enable && write_address == OffsetControl && write_data[0];
  assign commit_write = write_enable && write_address == OffsetCommit && write_data[0];
  assign irq_status_write = write_enable && write_address == OffsetIrqStatus;
  assign irq_mask_write = write_enable && write_address == OffsetIrqMask;
  assign parity_log_write = write_enable && write_address == OffsetParityLog;
  assign parity_inject_write = write_enable && write_address == OffsetParityInject;
  assign command_valid = write_enable && write_address == OffsetTableControl;
  assign index_write = write_enable && write_address == OffsetTableIndex;
  assign kill_write = write_enable && write_address == OffsetKillControl;
  assign kill_index_write = write_enable && write_address == OffsetAccountKillIndex;
  assign data_write = write_enable && in_staging(write_address);
  assign data_word = 5'((write_address - OffsetData) >> 2);

  // init sweep of every RAM owner, started together
  logic init_pending;
  logic init_start_q;
  logic ports_ready_q;
  logic ports_ready_next;
  logic init_done_all;

  assign init_done_all = lookup_ctrl.init_done && book_ctrl.init_done && exposure_ctrl.init_done
      && position_ctrl.init_done && lists_ctrl.init_done && throttle_ctrl.init_done;
  assign ports_ready_next = ports_ready_q || init_done_all;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      init_pending  <= 1'b1;
      init_start_q  <= 1'b0;
      ports_ready_q <= 1'b0;
    end else begin
      init_pending  <= 1'b0;
      init_start_q  <= init_pending;
      ports_ready_q <= ports_ready_next;
    end
  end

  assign lookup_ctrl.init_start = init_start_q;
  assign book_ctrl.init_start = init_start_q;
  assign exposure_ctrl.init_start = init_start_q;
  assign position_ctrl.init_start = init_start_q;
  assign lists_ctrl.init_start = init_start_q;
  assign throttle_ctrl.init_start = init_start_q;
  assign status.ports_ready = ports_ready_q;
  assign status.ports_ready_next = ports_ready_next;

  // banks and shadow hold
  logic active_bank;
  logic shadow_hold;

  ptg_shadow_bank u_shadow_bank (
      .clk         (clk),
      .rst_n       (rst_n),
      .commit_write(commit_write),
      .report_start(report_frame.start),
      .report_done (report_frame.done),
      .active_bank (active_bank),
      .shadow_hold (shadow_hold)
  );

  assign status.active_bank = active_bank;

  // tables
  logic [TABLE_INDEX_WIDTH-1:0] table_index;
  logic [STAGING_WIDTH-1:0] staging;
  logic table_busy;
  logic table_parity;
  logic inject_arm;
  logic [4:0] inject_table;
  logic inject_taken;
  logic host_parity_event;
  table_e host_parity_table;
  logic [TABLE_INDEX_WIDTH-1:0] host_parity_index;

  logic cancel_parity_event;
  table_e cancel_parity_table;
  logic [TABLE_INDEX_WIDTH-1:0] cancel_parity_index;

  ptg_table_access #(
      .MASS_CANCEL_EN      (MASS_CANCEL_EN),
      .RATIO_EN            (RATIO_EN),
      .NUM_ACCOUNTS        (NUM_ACCOUNTS),
      .NUM_INSTRUMENTS     (NUM_INSTRUMENTS),
      .NUM_ORDERS          (NUM_ORDERS),
      .NUM_POSITION_BUCKETS(NUM_POSITION_BUCKETS),
      .NUM_BOOK_BUCKETS    (NUM_BOOK_BUCKETS)
  ) u_table_access (
      .clk                (clk),
      .rst_n              (rst_n),
      .init_done          (ports_ready_q),
      .active_bank        (active_bank),
      .shadow_hold        (shadow_hold),
      .command_valid      (command_valid),
      .command_write      (write_data[0]),
      .command_active     (write_data[1]),
      .command_table      (write_data[12:8]),
      .command_error      (command_error),
      .index_write        (index_write),
      .data_write         (data_write),
      .data_word          (data_word),
      .write_value        (write_data),
      .table_index        (table_index),
      .staging            (staging),
      .busy               (table_busy),
      .table_parity       (table_parity),
      .inject_arm         (inject_arm),
      .inject_table       (inject_table),
      .inject_taken       (inject_taken),
      .parity_event       (host_parity_event),
      .parity_table       (host_parity_table),
      .parity_index       (host_parity_index),
      .cancel_parity_event(cancel_parity_event),
      .cancel_parity_table(cancel_parity_table),
      .cancel_parity_index(cancel_parity_index),
      .order_templates    (order_templates),
      .report_templates   (report_templates),
      .order_session      (order_session),
      .report_session     (report_session),
      .throttle_session   (throttle_session),
      .cancel_layout      (cancel_layout),
      .lookup_table       (lookup_table),
      .exposure_table     (exposure_table),
      .position_table     (position_table),
      .book_table         (book_table),
      .lists_table        (lists_table),
      .throttle_table     (throttle_table)
  );

  // parity count, log and injection
  logic [31:0] parity_count;
  logic log_valid;
  table_e log_table;
  logic [TABLE_INDEX_WIDTH-1:0] log_index;
  logic parity_unlogged;

  ptg_parity_log u_parity_log (
      .clk                (clk),
      .rst_n              (rst_n),
      .counter_clear      (counter_clear),
      .log_write          (parity_log_write),
      .inject_write       (parity_inject_write),
      .inject_write_table (write_data[4:0]),
      .inject_write_arm   (write_data[8]),
      .parity_count       (parity_count),
      .log_valid          (log_valid),
      .log_table          (log_table),
      .log_index          (log_index),
      .first_unlogged     (parity_unlogged),
      .inject_arm         (inject_arm),
      .inject_table       (inject_table),
      .inject_taken       (inject_taken),
      .order_parity       (order_parity),
      .report_parity      (report_parity),
      .list_parity        (list_parity),
      .free_parity        (free_parity),
      .report_record      (report_record),
      .cancel_parity_event(cancel_parity_event),
      .cancel_parity_table(cancel_parity_table),
      .cancel_parity_index(cancel_parity_index),
      .host_parity_event  (host_parity_event),
      .host_parity_table  (host_parity_table),
      .host_parity_index  (host_parity_index)
  );

  // interrupts
  logic irq_parity;
  logic irq_kill;
  logic irq_pass_done;
  logic [IrqBits-1:0] irq_mask;
  logic [IrqBits-1:0] irq_status;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      irq_parity    <= 1'b0;
      irq_kill      <= 1'b0;
      irq_pass_done <= 1'b0;
      irq_mask      <= '0;
    end else begin
      // A log clear in the same cycle must not swallow the interrupt of an event that found the
      // log empty.
      irq_parity <= (irq_parity && !(irq_status_write && write_data[0])) || parity_unlogged;
      irq_kill <= (irq_kill && !(irq_status_write && write_data[1])) || kill.changed;
      irq_pass_done <= (irq_pass_done && !(irq_status_write && write_data[2]))
          || (MASS_CANCEL_EN && pass_status.pass_done);
      if (irq_mask_write) begin
        irq_mask <= write_data[IrqBits-1:0];
      end
    end
  end

  assign irq_status = {irq_pass_done, irq_kill, irq_parity};
  assign irq = rst_n && |(irq_status & irq_mask);

  // kill registers
  logic [ACCOUNT_ID_WIDTH-1:0] kill_account_index;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      kill_account_index <= '0;
    end else if (kill_index_write) begin
      kill_account_index <= write_data[ACCOUNT_ID_WIDTH-1:0];
    end
  end

  assign kill.write = kill_write;
  assign kill.write_data = write_data;
  assign kill.status_account = kill_account_index;

  // event counters
  logic [CounterWords-1:0][31:0] counter_words;

  ptg_counters #(
      .COUNTER_WORDS(CounterWords)
  ) u_counters (
      .clk          (clk),
      .rst_n        (rst_n),
      .counter_clear(counter_clear),
      .cancel_built (MASS_CANCEL_EN && pass_status.cancel_built),
      .verdict      (verdict),
      .report_event (report_event),
      .counter_words(counter_words)
  );

  // read mux, registered in the host interface
  typedef logic [31:0][31:0] staging_words_t;

  staging_words_t staging_words;

  assign staging_words = staging_words_t'(1024'(staging));

  always_comb begin
    read_data  = '0;
    read_error = 1'b0;
    case (read_address)
      OffsetId: read_data = IdValue;
      OffsetVersion: read_data = VersionValue;
      OffsetFeatures: read_data = FeaturesValue;
      OffsetControl, OffsetCommit, OffsetTableControl, OffsetKillControl: read_data = '0;
      OffsetStatus:
      read_data = {27'd0, table_parity, shadow_hold, table_busy, active_bank, ports_ready_q};
      OffsetIrqStatus: read_data = 32'(irq_status);
      OffsetIrqMask: read_data = 32'(irq_mask);
      OffsetParityCount: read_data = parity_count;
      OffsetParityLog: read_data = {log_valid, 2'd0, log_table, 4'd0, log_index};
      OffsetParityInject: read_data = {23'd0, inject_arm, 3'd0, inject_table};
      OffsetTableIndex: read_data = 32'(table_index);
      OffsetKillStatus:
      read_data = {
        29'd0,
        MASS_CANCEL_EN && pass_status.pass_pending,
        MASS_CANCEL_EN && pass_status.pass_active,
        kill.global_kill
      };
      OffsetSessionKillLow: read_data = kill.session_kill[31:0];
      OffsetSessionKillHigh: read_data = kill.session_kill[63:32];
      OffsetAccountKillIndex: read_data = 32'(kill_account_index);
      OffsetAccountKillState: read_data = {31'd0, kill.account_kill};
      default: begin
        if (in_staging(read_address)) begin
          read_data = staging_words[read_address[6:2]];
        end else if (read_address[11:8] == OffsetCounters[11:8]) begin
          read_data = counter_words[read_address[7:2]];
        end else begin
          read_error = 1'b1;
        end
      end
    endcase
  end

endmodule
