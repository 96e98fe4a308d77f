module ptg_scope_lists_table
  import ptg_pkg::*;
#(
    parameter int DEPTH = DEFAULT_ORDERS,
    parameter int HISTORY_DEPTH = 16,
    parameter int LATENCY = 3,
    localparam int ADDRESS_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic clk,
    input logic rst_n,

    // init sweep, zero word at one address
    input logic                     clear,
    input logic [ADDRESS_WIDTH-1:0] clear_address,

    // read, answered in the cycle read + LATENCY + 1
    input  logic                      read,
    input  logic  [ADDRESS_WIDTH-1:0] read_address,
    output link_t                     read_link,
    output logic                      read_parity_error,

    // walker read at the lowest priority, issued only while walk_ready is high
    input  logic                     walk_read,
    input  logic [ADDRESS_WIDTH-1:0] walk_address,
    output logic                     walk_ready,
    output logic                     walk_parity_error,

    // writes of one operation, port 0 first
    input logic  [1:0]                    write,
    input logic  [1:0][ADDRESS_WIDTH-1:0] write_address,
    input link_t [1:0]                    write_link
);

  localparam int WORD_WIDTH = LINK_WIDTH + 1;
  localparam int POINTER_WIDTH = $clog2(HISTORY_DEPTH);
  localparam int COUNT_WIDTH = POINTER_WIDTH + 1;

  typedef logic [COUNT_WIDTH-1:0] pointer_t;

  if (HISTORY_DEPTH < 4 || (HISTORY_DEPTH & (HISTORY_DEPTH - 1)) != 0) begin : g_bad_history
    $error("ptg_scope_lists_table HISTORY_DEPTH must be a power of two of at least 4");
  end

  if (LATENCY < 1 || LATENCY > 3) begin : g_bad_latency
    $error("ptg_scope_lists_table LATENCY must be 1, 2 or 3");
  end

  // write history, a ring from retire to tail
  // Entries from issue to tail wait for the RAM. Entries from retire to issue are already
  // written but stay visible, because a read issued before their write can still be in flight.
  logic     [HISTORY_DEPTH-1:0][ADDRESS_WIDTH-1:0] entry_address;
  logic     [HISTORY_DEPTH-1:0][   WORD_WIDTH-1:0] entry_word;
  logic     [HISTORY_DEPTH-1:0]                    entry_live;
  logic     [HISTORY_DEPTH-1:0]                    entry_stale;

  pointer_t                                        tail;
  pointer_t                                        issue_pointer;
  pointer_t                                        retire_pointer;
  pointer_t                                        retire_next;
  pointer_t                                        tail_next;
  logic     [POINTER_WIDTH-1:0]                    tail_entry;
  logic     [POINTER_WIDTH-1:0]                    second_entry;
  logic     [POINTER_WIDTH-1:0]                    issue_entry;
  logic     [POINTER_WIDTH-1:0]                    retire_entry;
  logic                                            pending;
  logic                                            issue;
  logic     [   WORD_WIDTH-1:0]                    issue_word;
  logic     [ADDRESS_WIDTH-1:0]                    issue_address;
  logic     [              1:0][   WORD_WIDTH-1:0] write_word;

  assign pending = issue_pointer != tail;
  assign issue = pending && !read && !clear;
  assign tail_entry = tail[POINTER_WIDTH-1:0];
  assign second_entry = tail_entry + POINTER_WIDTH'(write[0]);
  assign issue_entry = issue_pointer[POINTER_WIDTH-1:0];
  assign retire_entry = retire_pointer[POINTER_WIDTH-1:0];
  assign issue_word = entry_word[issue_entry];
  assign issue_address = entry_address[issue_entry];
  assign tail_next = tail + pointer_t'(write[0]) + pointer_t'(write[1]);

  always_comb begin
    for (int port = 0; port < 2; port++) begin
      write_word[port] = {^write_link[port], write_link[port]};
    end
  end

  // The retire pointer trails the issue pointer by LATENCY - 1 cycles, so that a write stays
  // visible up to the cycle in which a read issued just before it returns.
  if (LATENCY == 1) begin : g_retire_now
    assign retire_pointer = issue_pointer;
    assign retire_next = issue_pointer + pointer_t'(issue);
  end else begin : g_retire_trail
    pointer_t trail[LATENCY-1];

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        for (int stage = 0; stage < LATENCY - 1; stage++) begin
          trail[stage] <= '0;
        end
      end else begin
        trail[0] <= issue_pointer;
        for (int stage = 1; stage < LATENCY - 1; stage++) begin
          trail[stage] <= trail[stage-1];
        end
      end
    end

    assign retire_pointer = trail[LATENCY-2];
    if (LATENCY == 2) begin : g_next_issue
      assign retire_next = issue_pointer;
    end else begin : g_next_trail
      assign retire_next = trail[LATENCY-3];
    end
  end

  // pointers and entry flags
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tail          <= '0;
      issue_pointer <= '0;
      entry_live    <= '0;
      entry_stale   <= '0;
    end else begin
      tail <= tail_next;
      if (issue) begin
        issue_pointer <= issue_pointer + 1'b1;
      end

      if (retire_next != retire_pointer) begin
        entry_live[retire_entry] <= 1'b0;
      end

      // an older write to the same address is hidden by the newer one
      for (int entry = 0; entry < HISTORY_DEPTH; entry++) begin
        for (int port = 0; port < 2; port++) begin
          if (write[port] && entry_address[entry] == write_address[port]) begin
            entry_stale[entry] <= 1'b1;
          end
        end
      end

      if (write[0]) begin
        entry_live[tail_entry]  <= 1'b1;
        entry_stale[tail_entry] <= write[1] && write_address[1] == write_address[0];
      end
      if (write[1]) begin
        entry_live[second_entry]  <= 1'b1;
        entry_stale[second_entry] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (write[0]) begin
      entry_address[tail_entry] <= write_address[0];
      entry_word[tail_entry]    <= write_word[0];
    end
    if (write[1]) begin
      entry_address[second_entry] <= write_address[1];
      entry_word[second_entry]    <= write_word[1];
    end
  end

  // ram port, sweep first, then reads, then queued writes
  logic                     ram_enable;
  logic                     ram_write;
  logic [ADDRESS_WIDTH-1:0] ram_address;
  logic [   WORD_WIDTH-1:0] ram_write_word;
  logic [   WORD_WIDTH-1:0] ram_read_word;

  assign walk_ready = !clear && !read && !pending;
  assign ram_enable = clear || read || walk_read || issue;
  assign ram_write  = clear || issue;

  always_comb begin
    if (clear) begin
      ram_address    = clear_address;
      ram_write_word = '0;
    end else if (read) begin
      ram_address    = read_address;
      ram_write_word = issue_word;
    end else if (walk_read) begin
      ram_address    = walk_address;
      ram_write_word = issue_word;
    end else begin
      ram_address    = issue_address;
      ram_write_word = issue_word;
    end
  end

  ptg_ram_sp #(
      .DEPTH  (DEPTH),
      .WIDTH  (WORD_WIDTH),
      .LATENCY(LATENCY)
  ) u_ram (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (ram_enable),
      .we   (ram_write),
      .addr (ram_address),
      .wdata(ram_write_word),
      .rdata(ram_read_word)
  );

  // read address trail, aligned with the ram data
  logic [LATENCY-1:0] lookup_trail;
  logic [LATENCY-1:0] walk_trail;
  logic [ADDRESS_WIDTH-1:0] lookup_address_trail[LATENCY];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lookup_trail <= '0;
      walk_trail   <= '0;
    end else begin
      lookup_trail[0] <= read && !clear;
      walk_trail[0]   <= walk_read;
      for (int stage = 1; stage < LATENCY; stage++) begin
        lookup_trail[stage] <= lookup_trail[stage-1];
        walk_trail[stage]   <= walk_trail[stage-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    lookup_address_trail[0] <= read ? read_address : walk_address;
    for (int stage = 1; stage < LATENCY; stage++) begin
      lookup_address_trail[stage] <= lookup_address_trail[stage-1];
    end
  end

  // history lookup, newest write wins over the ram word
  logic [HISTORY_DEPTH-1:0] lookup_match;
  logic [WORD_WIDTH-1:0] forwarded_word;
  logic lookup_hit;

  always_comb begin
    forwarded_word = '0;
    for (int entry = 0; entry < HISTORY_DEPTH; entry++) begin
      lookup_match[entry] = entry_live[entry] && !entry_stale[entry]
          && entry_address[entry] == lookup_address_trail[LATENCY-1];
      if (lookup_match[entry]) begin
        forwarded_word |= entry_word[entry];
      end
    end
  end

  assign lookup_hit = |lookup_match;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_parity_error <= 1'b0;
      walk_parity_error <= 1'b0;
    end else begin
      read_parity_error <= lookup_trail[LATENCY-1] && !lookup_hit && ^ram_read_word;
      walk_parity_error <= walk_trail[LATENCY-1] && !lookup_hit && ^ram_read_word;
    end
  end

  always_ff @(posedge clk) begin
    read_link <= lookup_hit ? forwarded_word[LINK_WIDTH-1:0] : ram_read_word[LINK_WIDTH-1:0];
  end

endmodule
