module ptg_exposure_store
  import ptg_pkg::*;
#(
    parameter table_e TABLE_ID = TABLE_ACCOUNT_EXPOSURE,
    parameter int WAYS = 1,
    parameter int DEPTH = DEFAULT_ACCOUNTS,
    parameter int ENTRY_WIDTH = ACCOUNT_EXPOSURE_WIDTH,
    parameter int TAG_WIDTH = 1,
    parameter int PAYLOAD_WIDTH = 1,
    localparam int ADDRESS_WIDTH = $clog2(DEPTH),
    localparam int WAY_WIDTH = WAYS > 1 ? $clog2(WAYS) : 1
) (
    input logic clk,
    input logic rst_n,

    ptg_commit_if.unit commit,
    ptg_table_if.owner table_access,
    ptg_ctrl_if.unit   ctrl,

    // prefetch requests, in operation order per source
    input logic                     order_push,
    input logic                     order_read,
    input logic [ADDRESS_WIDTH-1:0] order_address,
    input logic [    TAG_WIDTH-1:0] order_tag,
    input logic [PAYLOAD_WIDTH-1:0] order_payload,
    input logic                     report_push,
    input logic                     report_read,
    input logic [ADDRESS_WIDTH-1:0] report_address,
    input logic [    TAG_WIDTH-1:0] report_tag,
    input logic [PAYLOAD_WIDTH-1:0] report_payload,

    // row of the operation in C0, as held and with the pending candidate merged in, and whether
    // the merged row stands because that candidate is applied in this cycle
    output logic [ADDRESS_WIDTH-1:0]                  c0_address,
    output logic [    TAG_WIDTH-1:0]                  c0_tag,
    output logic [PAYLOAD_WIDTH-1:0]                  c0_payload,
    output logic [         WAYS-1:0][ENTRY_WIDTH-1:0] c0_data,
    output logic [         WAYS-1:0]                  c0_bad,
    output logic [         WAYS-1:0]                  c0_match,
    output logic [         WAYS-1:0][ENTRY_WIDTH-1:0] c0_merged_data,
    output logic [         WAYS-1:0]                  c0_merged_bad,
    output logic [         WAYS-1:0]                  c0_merged_match,
    output logic                                      c0_merged,

    // operation in C1: key registers and its candidate
    input logic [ADDRESS_WIDTH-1:0] c1_address,
    input logic [    TAG_WIDTH-1:0] c1_tag,
    input logic                     c1_write,
    input logic [    WAY_WIDTH-1:0] c1_way,
    input logic [  ENTRY_WIDTH-1:0] c1_data,
    input logic                     c1_bad,
    input logic                     c1_tag_kept
);

  localparam int OrderSlots = 2;
  localparam int ReportSlots = REPORT_QUEUE_DEPTH;
  localparam int Slots = OrderSlots + ReportSlots;
  localparam int SlotIndexWidth = $clog2(Slots);
  localparam int ReportPointerWidth = $clog2(ReportSlots);
  localparam int WordWidth = ENTRY_WIDTH + 1;
  localparam int Latency = DEPTH * WordWidth > 65536 ? 3 : 2;
  localparam int HostSettle = 2;

  if (DEPTH < 2 || DEPTH != 2 ** ADDRESS_WIDTH) begin : g_bad_depth
    $error("ptg_exposure_store needs a power-of-two DEPTH of at least 2");
  end

  if (WAYS != 1 && WAYS != 2 ** WAY_WIDTH) begin : g_bad_ways
    $error("ptg_exposure_store needs WAYS of 1 or a power of two");
  end

  if (ReportSlots != 2 ** ReportPointerWidth) begin : g_bad_queue
    $error("REPORT_QUEUE_DEPTH must be a power of two");
  end

  // init sweep
  logic                     sweep_active;
  logic [ADDRESS_WIDTH-1:0] sweep_address;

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
      if (sweep_address == ADDRESS_WIDTH'(unsigned'(DEPTH - 1))) begin
        sweep_active   <= 1'b0;
        ctrl.init_done <= 1'b1;
      end
    end
  end

  // commit window stages
  logic c1_active;
  logic apply_active;
  logic c1_host;
  logic apply_host;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      c1_active    <= 1'b0;
      apply_active <= 1'b0;
      c1_host      <= 1'b0;
      apply_host   <= 1'b0;
    end else begin
      c1_active    <= commit.c0;
      apply_active <= c1_active;
      c1_host      <= commit.c0 && commit.source == SOURCE_HOST && commit.host_table == TABLE_ID;
      apply_host   <= c1_host;
    end
  end

  // candidate of the operation two cycles before the current one
  logic                     candidate_write;
  logic [ADDRESS_WIDTH-1:0] candidate_address;
  logic [    WAY_WIDTH-1:0] candidate_way;
  logic [  ENTRY_WIDTH-1:0] candidate_data;
  logic                     candidate_bad;
  logic                     candidate_tag_kept;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      candidate_write <= 1'b0;
    end else begin
      candidate_write <= c1_active && c1_write;
    end
  end

  always_ff @(posedge clk) begin
    if (c1_active) begin
      candidate_address  <= c1_address;
      candidate_way      <= c1_way;
      candidate_data     <= c1_data;
      candidate_bad      <= c1_bad;
      candidate_tag_kept <= c1_tag_kept;
    end
  end

  // The RAM is held for the candidate before the apply decision is known, so a cycle is lost when
  // the operation is not applied. Every read issued later sees the write in the RAM.
  logic write_reserved;
  logic write_now;

  assign write_reserved = apply_active && candidate_write;
  assign write_now = write_reserved && commit.apply;

  // slots: order ring first, then the report ring
  logic [             Slots-1:0]                                     slot_pending;
  logic [             Slots-1:0][ADDRESS_WIDTH-1:0]                  slot_address;
  logic [             Slots-1:0][    TAG_WIDTH-1:0]                  slot_tag;
  logic [             Slots-1:0][PAYLOAD_WIDTH-1:0]                  slot_payload;
  logic [             Slots-1:0][         WAYS-1:0][ENTRY_WIDTH-1:0] slot_data;
  logic [             Slots-1:0][         WAYS-1:0]                  slot_forwarded;
  logic [             Slots-1:0][         WAYS-1:0]                  slot_bad;
  logic [             Slots-1:0][         WAYS-1:0]                  slot_match;

  // ring pointers
  logic                                                              order_head;
  logic                                                              order_tail;
  logic [                   1:0]                                     order_count;
  logic [ReportPointerWidth-1:0]                                     report_head;
  logic [ReportPointerWidth-1:0]                                     report_tail;
  logic [  ReportPointerWidth:0]                                     report_count;
  logic                                                              order_pop;
  logic                                                              report_pop;

  assign order_pop  = commit.c0 && commit.source == SOURCE_ORDER;
  assign report_pop = commit.c0 && commit.source == SOURCE_REPORT;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      order_head   <= 1'b0;
      order_tail   <= 1'b0;
      order_count  <= '0;
      report_head  <= '0;
      report_tail  <= '0;
      report_count <= '0;
    end else begin
      if (order_push) begin
        order_tail <= !order_tail;
      end
      if (order_pop) begin
        order_head <= !order_head;
      end
      order_count <= order_count + 2'(order_push) - 2'(order_pop);
      if (report_push) begin
        report_tail <= report_tail + 1'b1;
      end
      if (report_pop) begin
        report_head <= report_head + 1'b1;
      end
      report_count <= report_count + (ReportPointerWidth + 1)'(report_push)
          - (ReportPointerWidth + 1)'(report_pop);
    end
  end

  logic [SlotIndexWidth-1:0] order_slot_in;
  logic [SlotIndexWidth-1:0] report_slot_in;
  logic [SlotIndexWidth-1:0] consumer;

  assign order_slot_in = SlotIndexWidth'(order_tail);
  assign report_slot_in = SlotIndexWidth'(unsigned'(OrderSlots)) + SlotIndexWidth'(report_tail);
  assign consumer = commit.source == SOURCE_REPORT
      ? SlotIndexWidth'(unsigned'(OrderSlots)) + SlotIndexWidth'(report_head)
      : SlotIndexWidth'(order_head);

  // keys of every slot after this cycle's pushes
  logic [Slots-1:0]                    slot_push;
  logic [Slots-1:0][ADDRESS_WIDTH-1:0] next_address;
  logic [Slots-1:0][    TAG_WIDTH-1:0] next_tag;

  always_comb begin
    for (int slot = 0; slot < Slots; slot++) begin
      slot_push[slot] = 1'b0;
      next_address[slot] = slot_address[slot];
      next_tag[slot] = slot_tag[slot];
      if (order_push && order_slot_in == SlotIndexWidth'(unsigned'(slot))) begin
        slot_push[slot] = 1'b1;
        next_address[slot] = order_address;
        next_tag[slot] = order_tag;
      end
      if (report_push && report_slot_in == SlotIndexWidth'(unsigned'(slot))) begin
        slot_push[slot] = 1'b1;
        next_address[slot] = report_address;
        next_tag[slot] = report_tag;
      end
    end
  end

  // The C1 keys are compared with every slot a cycle ahead, so that the apply cycle only muxes.
  logic [Slots-1:0] same_address;
  logic [Slots-1:0] same_tag;

  always_ff @(posedge clk) begin
    for (int slot = 0; slot < Slots; slot++) begin
      same_address[slot] <= c1_address == next_address[slot];
      same_tag[slot] <= c1_tag == next_tag[slot];
    end
  end

  // read arbitration: order prefetch, report prefetch, host
  logic                      host_busy;
  logic                      host_eligible;
  logic [ ADDRESS_WIDTH-1:0] host_address;
  logic [     WAY_WIDTH-1:0] host_way;
  logic                      order_want;
  logic [SlotIndexWidth-1:0] order_pick;
  logic                      report_want;
  logic [SlotIndexWidth-1:0] report_pick;
  logic                      read_port_free;
  logic                      order_issue;
  logic                      report_issue;
  logic                      host_issue;
  logic [SlotIndexWidth-1:0] issue_slot;
  logic [ ADDRESS_WIDTH-1:0] read_address;

  always_comb begin
    order_want = 1'b0;
    order_pick = SlotIndexWidth'(order_head);
    for (int offset = OrderSlots - 1; offset >= 0; offset--) begin
      if (slot_pending[SlotIndexWidth'(unsigned'((int'(order_head)+offset)%OrderSlots))]) begin
        order_want = 1'b1;
        order_pick = SlotIndexWidth'(unsigned'((int'(order_head) + offset) % OrderSlots));
      end
    end
    report_want = 1'b0;
    report_pick = SlotIndexWidth'(unsigned'(OrderSlots)) + SlotIndexWidth'(report_head);
    for (int offset = ReportSlots - 1; offset >= 0; offset--) begin
      if (slot_pending[OrderSlots+(int'(report_head)+offset)%ReportSlots]) begin
        report_want = 1'b1;
        report_pick = SlotIndexWidth'(unsigned'(
            OrderSlots + (int'(report_head) + offset) % ReportSlots));
      end
    end
  end

  assign read_port_free = !sweep_active && !write_reserved;
  assign order_issue = read_port_free && order_want;
  assign report_issue = read_port_free && !order_want && report_want;
  assign host_issue = read_port_free && !order_want && !report_want && host_eligible;
  assign issue_slot = order_want ? order_pick : report_pick;
  assign read_address = host_issue ? host_address : slot_address[issue_slot];

  // read returns
  logic [Latency-1:0] return_slot_valid;
  logic [Latency-1:0] return_host_valid;
  logic [SlotIndexWidth-1:0] return_slot[Latency];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      return_slot_valid <= '0;
      return_host_valid <= '0;
    end else begin
      return_slot_valid <= {return_slot_valid[Latency-2:0], order_issue || report_issue};
      return_host_valid <= {return_host_valid[Latency-2:0], host_issue};
    end
  end

  always_ff @(posedge clk) begin
    return_slot[0] <= issue_slot;
    for (int stage = 1; stage < Latency; stage++) begin
      return_slot[stage] <= return_slot[stage-1];
    end
  end

  // RAMs, one per way
  logic [         WAYS-1:0]                ram_en;
  logic [         WAYS-1:0]                ram_we;
  logic [ADDRESS_WIDTH-1:0]                ram_addr;
  logic [         WAYS-1:0][WordWidth-1:0] ram_wdata;
  logic [         WAYS-1:0][WordWidth-1:0] ram_rdata;
  logic                                    candidate_parity;

  assign candidate_parity = (^candidate_data) ^ candidate_bad;

  always_comb begin
    ram_addr = read_address;
    if (sweep_active) begin
      ram_addr = sweep_address;
    end else if (write_reserved) begin
      ram_addr = candidate_address;
    end
  end

  for (genvar way = 0; way < WAYS; way++) begin : g_way
    logic way_written;

    assign way_written = write_now && (WAYS == 1 || candidate_way == WAY_WIDTH'(unsigned'(way)));
    assign ram_en[way] = sweep_active || way_written || order_issue || report_issue || host_issue;
    assign ram_we[way] = sweep_active || way_written;
    assign ram_wdata[way] = sweep_active ? '0 : {candidate_parity, candidate_data};

    ptg_ram_sp #(
        .DEPTH  (DEPTH),
        .WIDTH  (WordWidth),
        .LATENCY(Latency)
    ) u_ram (
        .clk  (clk),
        .rst_n(rst_n),
        .en   (ram_en[way]),
        .we   (ram_we[way]),
        .addr (ram_addr),
        .wdata(ram_wdata[way]),
        .rdata(ram_rdata[way])
    );
  end

  // flags of the returning words
  logic [          WAYS-1:0] return_bad;
  logic [          WAYS-1:0] return_match;
  logic                      return_slot_now;
  logic [SlotIndexWidth-1:0] return_target;

  assign return_slot_now = return_slot_valid[Latency-1];
  assign return_target   = return_slot[Latency-1];

  always_comb begin
    for (int way = 0; way < WAYS; way++) begin
      return_bad[way]   = ^ram_rdata[way];
      return_match[way] = ram_rdata[way][TAG_WIDTH-1:0] == slot_tag[return_target];
    end
  end

  // slot state: push, then the applied write, then the RAM data for ways not yet forwarded
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_pending <= '0;
    end else begin
      for (int slot = 0; slot < Slots; slot++) begin
        if ((order_issue || report_issue) && issue_slot == SlotIndexWidth'(unsigned'(slot))) begin
          slot_pending[slot] <= 1'b0;
        end
        if (slot_push[slot]) begin
          slot_pending[slot] <= slot < OrderSlots ? order_read : report_read;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int slot = 0; slot < Slots; slot++) begin
      if (slot_push[slot]) begin
        slot_address[slot]   <= next_address[slot];
        slot_tag[slot]       <= next_tag[slot];
        slot_payload[slot]   <= slot < OrderSlots ? order_payload : report_payload;
        slot_forwarded[slot] <= '0;
      end else begin
        for (int way = 0; way < WAYS; way++) begin
          if (write_now && same_address[slot]
              && (WAYS == 1 || candidate_way == WAY_WIDTH'(unsigned'(way)))) begin
            slot_data[slot][way]      <= candidate_data;
            slot_bad[slot][way]       <= candidate_bad;
            slot_match[slot][way]     <= same_tag[slot] && candidate_tag_kept;
            slot_forwarded[slot][way] <= 1'b1;
          end else if (return_slot_now && return_target == SlotIndexWidth'(unsigned'(slot))
              && !slot_forwarded[slot][way]) begin
            slot_data[slot][way]  <= ram_rdata[way][ENTRY_WIDTH-1:0];
            slot_bad[slot][way]   <= return_bad[way];
            slot_match[slot][way] <= return_match[way];
          end
        end
      end
    end
  end

  // Consumer in C0. The merged row assumes that the pending candidate is applied, so that the
  // late apply decision only picks between the two results at the end of C0.
  assign c0_merged = write_now && same_address[consumer];
  assign c0_address = slot_address[consumer];
  assign c0_tag = slot_tag[consumer];
  assign c0_payload = slot_payload[consumer];

  always_comb begin
    for (int way = 0; way < WAYS; way++) begin
      c0_data[way] = slot_data[consumer][way];
      c0_bad[way] = slot_bad[consumer][way];
      c0_match[way] = slot_match[consumer][way];
      c0_merged_data[way] = c0_data[way];
      c0_merged_bad[way] = c0_bad[way];
      c0_merged_match[way] = c0_match[way];
      if (WAYS == 1 || candidate_way == WAY_WIDTH'(unsigned'(way))) begin
        c0_merged_data[way]  = candidate_data;
        c0_merged_bad[way]   = candidate_bad;
        c0_merged_match[way] = same_tag[consumer] && candidate_tag_kept;
      end
    end
  end

  // host reads wait until every commit before the request has reached the RAM
  logic [          1:0] host_settle;
  logic                 host_waiting;
  logic                 host_start;
  logic [WordWidth-1:0] host_word;

  assign host_start = table_access.request && !table_access.write && !host_busy;
  assign host_eligible = host_waiting && host_settle == '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      host_busy    <= 1'b0;
      host_waiting <= 1'b0;
      host_settle  <= '0;
    end else begin
      if (host_start) begin
        host_busy    <= 1'b1;
        host_waiting <= 1'b1;
        host_settle  <= 2'(HostSettle - 1);
      end else if (host_settle != '0) begin
        host_settle <= host_settle - 1'b1;
      end
      if (host_issue) begin
        host_waiting <= 1'b0;
      end
      if (table_access.ack) begin
        host_busy <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (host_start) begin
      host_address <= ADDRESS_WIDTH'(table_access.index >> (WAYS > 1 ? WAY_WIDTH : 0));
      host_way     <= WAY_WIDTH'(WAYS > 1 ? table_access.index : '0);
    end
  end

  always_comb begin
    host_word = ram_rdata[0];
    for (int way = 1; way < WAYS; way++) begin
      if (host_way == WAY_WIDTH'(unsigned'(way))) begin
        host_word = ram_rdata[way];
      end
    end
  end

  // host ack: a read once its data is back, a write once its commit is applied
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      table_access.ack <= 1'b0;
    end else begin
      table_access.ack <= return_host_valid[Latency-1] || (apply_host && commit.apply);
    end
  end

  always_ff @(posedge clk) begin
    if (return_host_valid[Latency-1]) begin
      table_access.read_data    <= STAGING_WIDTH'(host_word[ENTRY_WIDTH-1:0]);
      table_access.parity_error <= ^host_word;
    end else if (apply_host) begin
      table_access.read_data    <= '0;
      table_access.parity_error <= 1'b0;
    end
  end

endmodule
