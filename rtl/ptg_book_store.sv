module ptg_book_store
  import ptg_pkg::*;
  import ptg_book_pkg::*;
#(
    parameter int NUM_ORDERS     = DEFAULT_ORDERS,
    parameter bit MASS_CANCEL_EN = 1'b1
) (
    input  logic         clk,
    input  logic         rst_n,
    input  logic         init_start,
    output logic         init_done,
    input  logic         order_read,
    input  slot_t        order_slot,
    input  logic         report_read,
    input  slot_t        report_slot,
    output logic         read_valid,
    output logic         read_report,
    output order_word_t  read_word,
    input  logic         write,
    input  slot_t        write_slot,
    input  order_entry_t write_entry,
    input  logic         host_read,
    input  slot_t        host_slot,
    output logic         host_valid,
    output order_word_t  host_word,
    input  logic         walk_read,
    input  slot_t        walk_slot,
    output logic         walk_ready,
    output logic         walk_valid,
    output order_entry_t walk_entry,
    output logic         walk_error
);

  localparam int SlotIndexWidth = $clog2(NUM_ORDERS);
  localparam int QueueDepth = 4;
  localparam int QueueCountWidth = $clog2(QueueDepth + 1);
  localparam int RamLatency = 3;
  localparam logic [SlotIndexWidth-1:0] SweepLast = SlotIndexWidth'(NUM_ORDERS - 1);

  if (NUM_ORDERS < 2 || NUM_ORDERS > 2 ** SLOT_WIDTH || NUM_ORDERS != 2 ** SlotIndexWidth)
  begin : g_bad_orders
    $error("NUM_ORDERS must be a power of two from 2 to 2^SLOT_WIDTH");
  end

  typedef struct packed {
    slot_t        slot;
    order_entry_t entry;
  } store_write_t;

  // init sweep
  logic                      sweep_active;
  logic [SlotIndexWidth-1:0] sweep_address;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sweep_active  <= 1'b0;
      sweep_address <= '0;
      init_done     <= 1'b0;
    end else if (init_start) begin
      sweep_active  <= 1'b1;
      sweep_address <= '0;
      init_done     <= 1'b0;
    end else if (sweep_active) begin
      sweep_address <= sweep_address + 1'b1;
      if (sweep_address == SweepLast) begin
        sweep_active <= 1'b0;
        init_done    <= 1'b1;
      end
    end
  end

  // Report reads go first, because the prefetch deadline of a report is tighter than the commit
  // of an order. An order read that meets one waits a cycle.
  logic  order_hold;
  slot_t order_hold_slot;
  logic  report_issue;
  logic  order_issue;
  slot_t issue_slot;

  assign report_issue = report_read;
  assign order_issue  = !report_read && (order_read || order_hold);
  assign issue_slot   = report_read ? report_slot : order_hold ? order_hold_slot : order_slot;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      order_hold <= 1'b0;
    end else begin
      order_hold <= report_read && (order_read || order_hold);
    end
  end

  always_ff @(posedge clk) begin
    if (order_read) begin
      order_hold_slot <= order_slot;
    end
  end

  // host read, one at a time, in a cycle without a lookup and ahead of queued writes
  logic  host_hold;
  logic  host_issue;
  slot_t host_hold_slot;

  assign host_issue = host_hold && !order_issue && !report_issue && !sweep_active;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      host_hold <= 1'b0;
    end else if (host_read) begin
      host_hold <= 1'b1;
    end else if (host_issue) begin
      host_hold <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (host_read) begin
      host_hold_slot <= host_slot;
    end
  end

  // write queue, oldest first
  store_write_t                       queue       [QueueDepth];
  logic         [QueueCountWidth-1:0] queue_count;
  logic                               write_issue;
  store_write_t                       incoming;

  assign write_issue = queue_count != '0 && !order_issue && !report_issue && !host_issue
      && !sweep_active;
  assign incoming.slot = write_slot;
  assign incoming.entry = write_entry;

  ptg_shift_queue #(
      .DEPTH  (QueueDepth),
      .entry_t(store_write_t)
  ) u_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (1'b0),
      .push      (write),
      .push_entry(incoming),
      .pop       (write_issue),
      .count     (queue_count),
      .entries   (queue)
  );

  // walker read, in a cycle that nothing else wants
  logic walk_issue;

  assign walk_ready = MASS_CANCEL_EN && !sweep_active && !order_issue && !report_issue
      && !host_issue && queue_count == '0;
  assign walk_issue = walk_read && walk_ready;

  // queued writes and the one arriving now, laid over the read data
  logic         read_overlay;
  order_entry_t read_overlay_entry;
  logic         host_overlay;
  order_entry_t host_overlay_entry;
  logic         walk_overlay;
  order_entry_t walk_overlay_entry;

  always_comb begin
    read_overlay = 1'b0;
    read_overlay_entry = '0;
    host_overlay = 1'b0;
    host_overlay_entry = '0;
    walk_overlay = 1'b0;
    walk_overlay_entry = '0;
    for (int position = 0; position <= QueueDepth; position++) begin
      store_write_t candidate;
      logic         present;
      if (position < QueueDepth) begin
        candidate = queue[position];
        present   = QueueCountWidth'(unsigned'(position)) < queue_count;
      end else begin
        candidate = incoming;
        present   = write;
      end
      if (present && candidate.slot == issue_slot) begin
        read_overlay = 1'b1;
        read_overlay_entry = candidate.entry;
      end
      if (present && candidate.slot == host_hold_slot) begin
        host_overlay = 1'b1;
        host_overlay_entry = candidate.entry;
      end
      if (present && candidate.slot == walk_slot) begin
        walk_overlay = 1'b1;
        walk_overlay_entry = candidate.entry;
      end
    end
  end

  // read pipeline, aligned with the RAM latency
  logic         [RamLatency-1:0] read_stage;
  logic         [RamLatency-1:0] report_stage;
  logic         [RamLatency-1:0] host_stage;
  logic         [RamLatency-1:0] overlay_stage;
  order_entry_t [RamLatency-1:0] overlay_entry_stage;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_stage   <= '0;
      report_stage <= '0;
      host_stage   <= '0;
    end else begin
      read_stage   <= {read_stage[RamLatency-2:0], order_issue || report_issue};
      report_stage <= {report_stage[RamLatency-2:0], report_issue};
      host_stage   <= {host_stage[RamLatency-2:0], host_issue};
    end
  end

  // the host and the lookups never issue in the same cycle, so they share the overlay stages
  always_ff @(posedge clk) begin
    overlay_stage[0] <= host_issue ? host_overlay : read_overlay;
    overlay_entry_stage[0] <= host_issue ? host_overlay_entry : read_overlay_entry;
    for (int stage = 1; stage < RamLatency; stage++) begin
      overlay_stage[stage]       <= overlay_stage[stage-1];
      overlay_entry_stage[stage] <= overlay_entry_stage[stage-1];
    end
  end

  // order store RAM
  logic                             ram_en;
  logic                             ram_we;
  logic        [SlotIndexWidth-1:0] ram_addr;
  order_word_t                      ram_wdata;
  order_word_t                      ram_rdata;
  order_word_t                      overlay_word;

  always_comb begin
    ram_en = 1'b0;
    ram_we = 1'b0;
    ram_addr = issue_slot[SlotIndexWidth-1:0];
    ram_wdata = '0;
    if (sweep_active) begin
      ram_en   = 1'b1;
      ram_we   = 1'b1;
      ram_addr = sweep_address;
    end else if (order_issue || report_issue) begin
      ram_en = 1'b1;
    end else if (host_issue) begin
      ram_en   = 1'b1;
      ram_addr = host_hold_slot[SlotIndexWidth-1:0];
    end else if (walk_issue) begin
      ram_en   = 1'b1;
      ram_addr = walk_slot[SlotIndexWidth-1:0];
    end else if (write_issue) begin
      ram_en = 1'b1;
      ram_we = 1'b1;
      ram_addr = queue[0].slot[SlotIndexWidth-1:0];
      ram_wdata = {^queue[0].entry, queue[0].entry};
    end
  end

  ptg_ram_sp #(
      .DEPTH  (NUM_ORDERS),
      .WIDTH  (ORDER_WORD_WIDTH),
      .LATENCY(RamLatency)
  ) u_ram (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (ram_en),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(ram_wdata),
      .rdata(ram_rdata)
  );

  assign overlay_word = overlay_stage[RamLatency-1]
      ? {^overlay_entry_stage[RamLatency-1], overlay_entry_stage[RamLatency-1]} : ram_rdata;

  // The walker answer carries every write up to the cycle before it, so each stage takes the
  // commit arriving in its cycle.
  logic         [RamLatency-1:0] walk_stage;
  slot_t        [RamLatency-1:0] walk_stage_slot;
  logic         [RamLatency-1:0] walk_stage_hit;
  order_entry_t [RamLatency-1:0] walk_stage_entry;
  logic         [RamLatency-1:0] walk_stage_write;

  always_comb begin
    for (int stage = 0; stage < RamLatency; stage++) begin
      walk_stage_write[stage] = write && write_slot == walk_stage_slot[stage];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      walk_stage <= '0;
      walk_valid <= 1'b0;
    end else begin
      walk_stage <= {walk_stage[RamLatency-2:0], walk_issue};
      walk_valid <= walk_stage[RamLatency-1];
    end
  end

  always_ff @(posedge clk) begin
    walk_stage_slot[0]  <= walk_slot;
    walk_stage_hit[0]   <= walk_overlay;
    walk_stage_entry[0] <= walk_overlay_entry;
    for (int stage = 1; stage < RamLatency; stage++) begin
      walk_stage_slot[stage] <= walk_stage_slot[stage-1];
      walk_stage_hit[stage] <= walk_stage_hit[stage-1] || walk_stage_write[stage-1];
      walk_stage_entry[stage] <= walk_stage_write[stage-1] ? write_entry
          : walk_stage_entry[stage-1];
    end
    walk_error <= 1'b0;
    if (walk_stage_write[RamLatency-1]) begin
      walk_entry <= write_entry;
    end else if (walk_stage_hit[RamLatency-1]) begin
      walk_entry <= walk_stage_entry[RamLatency-1];
    end else begin
      walk_entry <= ram_rdata[ORDER_ENTRY_WIDTH-1:0];
      walk_error <= ^ram_rdata;
    end
  end

  assign read_valid  = read_stage[RamLatency-1];
  assign read_report = report_stage[RamLatency-1];
  assign read_word   = overlay_word;
  assign host_valid  = host_stage[RamLatency-1];
  assign host_word   = overlay_word;

endmodule
