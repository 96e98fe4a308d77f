module ptg_cancel_gen_marks
  import ptg_pkg::*;
#(
    parameter int NUM_ORDERS = DEFAULT_ORDERS,
    localparam int WORD_BITS = NUM_ORDERS < 64 ? NUM_ORDERS : 64,
    localparam int WORDS = NUM_ORDERS / WORD_BITS,
    localparam int WORD_ADDRESS_WIDTH = WORDS > 1 ? $clog2(WORDS) : 1
) (
    input logic clk,
    input logic rst_n,

    // forget every mark, at a pass start
    input logic clear,

    // slot handed over during a list walk
    input  logic  mark,
    input  slot_t mark_slot,
    output logic  mark_space,
    output logic  idle,

    // marks of one word of slots for the scan, answered by scan_answer
    input  logic                          scan_read,
    input  logic [WORD_ADDRESS_WIDTH-1:0] scan_word,
    output logic                          scan_answer,
    output logic [         WORD_BITS-1:0] scan_marks,

    // word read with bad parity, held until taken
    output logic                          parity_event,
    output logic [WORD_ADDRESS_WIDTH-1:0] parity_word,
    input  logic                          parity_ready
);

  localparam int RAM_LATENCY = 3;
  localparam int BIT_WIDTH = $clog2(WORD_BITS);
  localparam int QUEUE_DEPTH = 4;
  localparam int WAIT_WIDTH = $clog2(RAM_LATENCY + 1);
  localparam int RAM_WIDTH = WORD_BITS + 1;

  if (WORDS * WORD_BITS != NUM_ORDERS) begin : g_bad_orders
    $error("ptg_cancel_gen_marks NUM_ORDERS must be below 64 or a multiple of 64");
  end

  typedef enum logic [1:0] {
    MARK_IDLE,
    MARK_WAIT,
    MARK_WRITE
  } mark_state_e;

  // A word whose dirty bit is clear holds no mark of this pass, whatever the RAM holds, so a
  // pass start forgets every mark in one cycle.
  logic [WORDS-1:0] dirty;

  // marks waiting for their read-modify-write
  logic queue_full;
  logic queue_empty;
  logic queue_pop;
  // slot bits above the table size are always zero
  /* verilator lint_off UNUSEDSIGNAL */
  slot_t queue_slot;
  /* verilator lint_on UNUSEDSIGNAL */

  ptg_fifo #(
      .WIDTH(SLOT_WIDTH),
      .DEPTH(QUEUE_DEPTH)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (mark),
      .push_data(mark_slot),
      .full     (queue_full),
      .pop      (queue_pop),
      .pop_data (queue_slot),
      .empty    (queue_empty),
      /* verilator lint_off PINCONNECTEMPTY */
      .count    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign mark_space = !queue_full;

  // read-modify-write engine
  mark_state_e                          state;
  logic        [        WAIT_WIDTH-1:0] wait_count;
  logic        [WORD_ADDRESS_WIDTH-1:0] word_address;
  logic        [         BIT_WIDTH-1:0] bit_address;
  logic        [         WORD_BITS-1:0] word_bits;
  logic                                 scan_busy;
  logic        [        WAIT_WIDTH-1:0] scan_wait;
  logic                                 scan_dirty;
  logic        [         RAM_WIDTH-1:0] ram_read_word;
  logic                                 ram_enable;
  logic                                 ram_write;
  logic        [WORD_ADDRESS_WIDTH-1:0] ram_address;
  logic        [         WORD_BITS-1:0] ram_write_bits;
  logic        [WORD_ADDRESS_WIDTH-1:0] head_word;
  logic        [         BIT_WIDTH-1:0] head_bit;
  logic        [         WORD_BITS-1:0] read_bits;

  if (WORDS > 1) begin : g_word_address
    assign head_word = queue_slot[BIT_WIDTH+:WORD_ADDRESS_WIDTH];
  end else begin : g_one_word
    assign head_word = '0;
  end
  assign head_bit = queue_slot[BIT_WIDTH-1:0];

  // A word with bad parity reads as all marked, so that no order is cancelled twice, at the cost
  // of the live orders of that word that the pass has not yet reached.
  logic read_error;

  assign read_error = ^ram_read_word;
  assign read_bits = read_error ? '1 : ram_read_word[WORD_BITS-1:0];

  assign queue_pop = state == MARK_WRITE;
  assign idle = state == MARK_IDLE && queue_empty && !scan_busy && !parity_event;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state      <= MARK_IDLE;
      wait_count <= '0;
    end else begin
      case (state)
        MARK_IDLE: begin
          if (!queue_empty && !scan_busy && !parity_event) begin
            word_address <= head_word;
            bit_address  <= head_bit;
            if (dirty[head_word]) begin
              state      <= MARK_WAIT;
              wait_count <= '0;
            end else begin
              state     <= MARK_WRITE;
              word_bits <= '0;
            end
          end
        end
        MARK_WAIT: begin
          wait_count <= wait_count + 1'b1;
          if (wait_count == WAIT_WIDTH'(unsigned'(RAM_LATENCY - 1))) begin
            state     <= MARK_WRITE;
            word_bits <= read_bits;
          end
        end
        MARK_WRITE: state <= MARK_IDLE;
        default: state <= MARK_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      dirty <= '0;
    end else if (state == MARK_WRITE) begin
      dirty[word_address] <= 1'b1;
    end
  end

  // ram port, one user at a time
  always_comb begin
    ram_enable = 1'b0;
    ram_write = 1'b0;
    ram_address = word_address;
    ram_write_bits = word_bits;
    ram_write_bits[bit_address] = 1'b1;
    if (state == MARK_IDLE && !queue_empty && !scan_busy && !parity_event) begin
      ram_enable  = dirty[head_word];
      ram_address = head_word;
    end else if (state == MARK_WRITE) begin
      ram_enable = 1'b1;
      ram_write  = 1'b1;
    end else if (scan_read) begin
      ram_enable  = 1'b1;
      ram_address = scan_word;
    end
  end

  ptg_ram_sp #(
      .DEPTH  (WORDS),
      .WIDTH  (RAM_WIDTH),
      .LATENCY(RAM_LATENCY)
  ) u_ram (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (ram_enable),
      .we   (ram_write),
      .addr (ram_address),
      .wdata({^ram_write_bits, ram_write_bits}),
      .rdata(ram_read_word)
  );

  // scan reads, taken only while the engine is idle
  logic [WORD_ADDRESS_WIDTH-1:0] scan_address;
  logic                          mark_read_done;
  logic                          scan_read_done;

  assign mark_read_done = state == MARK_WAIT
      && wait_count == WAIT_WIDTH'(unsigned'(RAM_LATENCY - 1));
  assign scan_read_done = scan_busy && scan_wait == WAIT_WIDTH'(unsigned'(RAM_LATENCY - 1));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      scan_busy   <= 1'b0;
      scan_wait   <= '0;
      scan_answer <= 1'b0;
    end else begin
      scan_answer <= 1'b0;
      if (scan_read) begin
        scan_busy    <= 1'b1;
        scan_wait    <= '0;
        scan_dirty   <= dirty[scan_word];
        scan_address <= scan_word;
      end else if (scan_busy) begin
        scan_wait <= scan_wait + 1'b1;
        if (scan_wait == WAIT_WIDTH'(unsigned'(RAM_LATENCY - 1))) begin
          scan_busy   <= 1'b0;
          scan_answer <= 1'b1;
          scan_marks  <= scan_dirty ? read_bits : '0;
        end
      end
    end
  end

  // parity events of the read-modify-write and of dirty scan words
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      parity_event <= 1'b0;
    end else if ((mark_read_done || (scan_read_done && scan_dirty)) && read_error) begin
      parity_event <= 1'b1;
    end else if (parity_ready) begin
      parity_event <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (mark_read_done) begin
      parity_word <= word_address;
    end else if (scan_read_done) begin
      parity_word <= scan_address;
    end
  end

endmodule
