module ptg_book_index
  import ptg_pkg::*;
  import ptg_book_pkg::*;
#(
    parameter int NUM_BOOK_BUCKETS = DEFAULT_BOOK_BUCKETS
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            init_start,
    output logic                            init_done,
    input  logic                            order_read,
    input  bucket_t    [1:0]                order_bucket,
    input  logic                            report_read,
    input  bucket_t    [1:0]                report_bucket,
    output logic                            read_valid,
    output logic                            read_report,
    output book_word_t [1:0][BOOK_WAYS-1:0] read_word,
    input  logic                            write,
    input  logic                            write_half,
    input  way_index_t                      write_way,
    input  bucket_t                         write_bucket,
    input  book_way_t                       write_entry,
    input  logic                            host_read,
    input  logic                            host_half,
    input  way_index_t                      host_way,
    input  bucket_t                         host_bucket,
    output logic                            host_valid,
    output book_word_t                      host_word
);

  localparam int BucketIndexWidth = $clog2(NUM_BOOK_BUCKETS);
  localparam int QueueDepth = 4;
  localparam int QueueCountWidth = $clog2(QueueDepth + 1);
  localparam int RamLatency = 3;
  localparam logic [BucketIndexWidth-1:0] SweepLast = BucketIndexWidth'(NUM_BOOK_BUCKETS - 1);

  if (NUM_BOOK_BUCKETS < 2 || NUM_BOOK_BUCKETS > 2 ** ptg_hash_pkg::BOOK_HASH_BITS
      || NUM_BOOK_BUCKETS != 2 ** BucketIndexWidth) begin : g_bad_buckets
    $error("NUM_BOOK_BUCKETS must be a power of two from 2 to 2^BOOK_HASH_BITS");
  end

  typedef struct packed {
    logic       half;
    way_index_t way;
    bucket_t    bucket;
    book_way_t  entry;
  } index_write_t;

  // init sweep
  logic                        sweep_active;
  logic [BucketIndexWidth-1:0] sweep_address;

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

  // A report read that meets an order read waits one cycle. Reports are six cycles apart, so
  // one held read is enough.
  logic          report_hold;
  bucket_t [1:0] report_hold_bucket;
  logic          order_issue;
  logic          report_issue;
  bucket_t [1:0] issue_bucket;

  assign order_issue  = order_read;
  assign report_issue = !order_read && (report_read || report_hold);

  always_comb begin
    issue_bucket = order_bucket;
    if (!order_read) begin
      issue_bucket = report_hold ? report_hold_bucket : report_bucket;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      report_hold <= 1'b0;
    end else begin
      report_hold <= order_read && (report_read || report_hold);
    end
  end

  always_ff @(posedge clk) begin
    if (report_read) begin
      report_hold_bucket <= report_bucket;
    end
  end

  // host read, one at a time, in a cycle without a lookup and ahead of queued writes
  logic       host_hold;
  logic       host_issue;
  logic       host_hold_half;
  way_index_t host_hold_way;
  bucket_t    host_hold_bucket;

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
      host_hold_half   <= host_half;
      host_hold_way    <= host_way;
      host_hold_bucket <= host_bucket;
    end
  end

  // write queue, oldest first
  index_write_t                       queue       [QueueDepth];
  logic         [QueueCountWidth-1:0] queue_count;
  logic                               write_issue;
  index_write_t                       incoming;

  assign write_issue = queue_count != '0 && !order_issue && !report_issue && !host_issue
      && !sweep_active;

  assign incoming.half = write_half;
  assign incoming.way = write_way;
  assign incoming.bucket = write_bucket;
  assign incoming.entry = write_entry;

  ptg_shift_queue #(
      .DEPTH  (QueueDepth),
      .entry_t(index_write_t)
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

  // Writes still queued, and the one arriving now, are laid over the read data so that a read
  // returns every write applied up to its own cycle.
  logic      [1:0][BOOK_WAYS-1:0] read_overlay;
  book_way_t [1:0][BOOK_WAYS-1:0] read_overlay_entry;
  logic                           host_overlay;
  book_way_t                      host_overlay_entry;

  always_comb begin
    read_overlay = '0;
    read_overlay_entry = '0;
    host_overlay = 1'b0;
    host_overlay_entry = '0;
    for (int position = 0; position <= QueueDepth; position++) begin
      index_write_t candidate;
      logic         present;
      if (position < QueueDepth) begin
        candidate = queue[position];
        present   = QueueCountWidth'(unsigned'(position)) < queue_count;
      end else begin
        candidate = incoming;
        present   = write;
      end
      for (int half = 0; half < 2; half++) begin
        if (present && candidate.half == half[0] && candidate.bucket == issue_bucket[half]) begin
          read_overlay[half][candidate.way] = 1'b1;
          read_overlay_entry[half][candidate.way] = candidate.entry;
        end
      end
      if (present && candidate.half == host_hold_half && candidate.way == host_hold_way
          && candidate.bucket == host_hold_bucket) begin
        host_overlay = 1'b1;
        host_overlay_entry = candidate.entry;
      end
    end
  end

  // read pipeline, aligned with the RAM latency, and the held host address selects the host word
  logic      [RamLatency-1:0]                     read_stage;
  logic      [RamLatency-1:0]                     report_stage;
  logic      [RamLatency-1:0]                     host_stage;
  logic      [RamLatency-1:0][1:0][BOOK_WAYS-1:0] overlay_stage;
  book_way_t [RamLatency-1:0][1:0][BOOK_WAYS-1:0] overlay_entry_stage;
  logic      [RamLatency-1:0]                     host_overlay_stage;
  book_way_t [RamLatency-1:0]                     host_entry_stage;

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

  always_ff @(posedge clk) begin
    overlay_stage[0]       <= read_overlay;
    overlay_entry_stage[0] <= read_overlay_entry;
    host_overlay_stage[0]  <= host_overlay;
    host_entry_stage[0]    <= host_overlay_entry;
    for (int stage = 1; stage < RamLatency; stage++) begin
      overlay_stage[stage]       <= overlay_stage[stage-1];
      overlay_entry_stage[stage] <= overlay_entry_stage[stage-1];
      host_overlay_stage[stage]  <= host_overlay_stage[stage-1];
      host_entry_stage[stage]    <= host_entry_stage[stage-1];
    end
  end

  // one RAM per half and way
  book_word_t [1:0][BOOK_WAYS-1:0] ram_rdata;

  for (genvar half = 0; half < 2; half++) begin : g_half
    for (genvar way = 0; way < BOOK_WAYS; way++) begin : g_way
      logic                              en;
      logic                              we;
      logic       [BucketIndexWidth-1:0] addr;
      book_word_t                        wdata;
      logic                              host_here;
      logic                              write_here;

      assign host_here  = host_hold_half == half[0] && host_hold_way == way_index_t'(way);
      assign write_here = queue[0].half == half[0] && queue[0].way == way_index_t'(way);

      always_comb begin
        en = 1'b0;
        we = 1'b0;
        addr = issue_bucket[half][BucketIndexWidth-1:0];
        wdata = '0;
        if (sweep_active) begin
          en   = 1'b1;
          we   = 1'b1;
          addr = sweep_address;
        end else if (order_issue || report_issue) begin
          en = 1'b1;
        end else if (host_issue) begin
          en   = host_here;
          addr = host_hold_bucket[BucketIndexWidth-1:0];
        end else if (write_issue) begin
          en = write_here;
          we = 1'b1;
          addr = queue[0].bucket[BucketIndexWidth-1:0];
          wdata = {^queue[0].entry, queue[0].entry};
        end
      end

      ptg_ram_sp #(
          .DEPTH  (NUM_BOOK_BUCKETS),
          .WIDTH  (BOOK_WORD_WIDTH),
          .LATENCY(RamLatency)
      ) u_ram (
          .clk  (clk),
          .rst_n(rst_n),
          .en   (en),
          .we   (we),
          .addr (addr),
          .wdata(wdata),
          .rdata(ram_rdata[half][way])
      );

      assign read_word[half][way] = overlay_stage[RamLatency-1][half][way]
          ? {^overlay_entry_stage[RamLatency-1][half][way],
             overlay_entry_stage[RamLatency-1][half][way]}
          : ram_rdata[half][way];
    end
  end

  assign read_valid = read_stage[RamLatency-1];
  assign read_report = report_stage[RamLatency-1];
  assign host_valid = host_stage[RamLatency-1];
  assign host_word   = host_overlay_stage[RamLatency-1]
      ? {^host_entry_stage[RamLatency-1], host_entry_stage[RamLatency-1]}
      : ram_rdata[host_hold_half][host_hold_way];

endmodule
