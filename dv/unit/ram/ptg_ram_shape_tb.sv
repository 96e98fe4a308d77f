module ptg_ram_shape_tb #(
    parameter int DEPTH = 64,
    parameter int WIDTH = 20,
    parameter int LATENCY = 1,
    parameter int ROWS_PER_GROUP = 8,
    parameter int EXPECT_TILE_DEPTH = 0,
    parameter int EXPECT_TILE_WIDTH = 0,
    parameter int EXPECT_TILES = 0,
    localparam int ADDR_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic        clk,
    input  logic [63:0] seed,
    input  int          operations,
    output logic        done,
    output int          errors,
    output int          reads_checked,
    output int          reads_after_write,
    output int          writes_after_read
);

  localparam int HOT_ADDRESSES = 32;
  localparam int ERROR_PRINT_LIMIT = 10;

  logic                  rst_n;
  logic                  en;
  logic                  we;
  logic [ADDR_WIDTH-1:0] addr;
  logic [     WIDTH-1:0] wdata;
  logic [     WIDTH-1:0] rdata;

  // reference
  logic [     WIDTH-1:0] expected_mem[        DEPTH];
  bit                    written     [        DEPTH];
  logic [ADDR_WIDTH-1:0] hot         [HOT_ADDRESSES];
  logic [          63:0] state;

  ptg_ram_sp #(
      .DEPTH         (DEPTH),
      .WIDTH         (WIDTH),
      .LATENCY       (LATENCY),
      .ROWS_PER_GROUP(ROWS_PER_GROUP)
  ) u_ram (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (en),
      .we   (we),
      .addr (addr),
      .wdata(wdata),
      .rdata(rdata)
  );

  // The sequence comes from a private xorshift generator, because the RAM models draw from
  // $urandom and would otherwise shift it between the two views.
  function automatic logic [63:0] next_random();
    state ^= state << 13;
    state ^= state >> 7;
    state ^= state << 17;
    return state;
  endfunction

  function automatic logic [ADDR_WIDTH-1:0] random_address();
    return ADDR_WIDTH'(next_random() % 64'(DEPTH));
  endfunction

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    word = '0;
    for (int offset = 0; offset < WIDTH; offset += 64) begin
      word = WIDTH'({word, next_random()});
    end
    return word;
  endfunction

  // shape chosen by the wrapper
  task automatic check_shape();
`ifdef PTG_ASAP7_MACROS
    if (u_ram.USE_MACROS != (EXPECT_TILES > 0)) begin
      $display("ERROR: %0dx%0d macro use is %0d", DEPTH, WIDTH, u_ram.USE_MACROS);
      errors++;
    end
    if (EXPECT_TILES > 0 && (u_ram.TILE_DEPTH != EXPECT_TILE_DEPTH
        || u_ram.TILE_WIDTH != EXPECT_TILE_WIDTH || u_ram.ROWS * u_ram.COLUMNS != EXPECT_TILES))
        begin
      $display("ERROR: %0dx%0d is %0d tiles of %0dx%0d, expected %0d of %0dx%0d", DEPTH, WIDTH,
               u_ram.ROWS * u_ram.COLUMNS, u_ram.TILE_DEPTH, u_ram.TILE_WIDTH, EXPECT_TILES,
               EXPECT_TILE_DEPTH, EXPECT_TILE_WIDTH);
      errors++;
    end
`else
    if (u_ram.USE_MACROS) begin
      $display("ERROR: %0dx%0d uses macros in the behavioral view", DEPTH, WIDTH);
      errors++;
    end
`endif
  endtask

  // reads in flight, index 0 issued in the cycle before
  logic                  pending_read    [LATENCY];
  logic [ADDR_WIDTH-1:0] pending_addr    [LATENCY];
  logic [     WIDTH-1:0] pending_expected[LATENCY];
  bit                    pending_known   [LATENCY];

  initial begin
    logic                  last_write;
    logic                  last_read;
    logic [ADDR_WIDTH-1:0] last_addr;

    rst_n = 1'b0;
    done = 1'b0;
    errors = 0;
    reads_checked = 0;
    reads_after_write = 0;
    writes_after_read = 0;
    en = 1'b0;
    we = 1'b0;
    addr = '0;
    wdata = '0;
    last_write = 1'b0;
    last_read = 1'b0;
    last_addr = '0;
    foreach (written[entry]) written[entry] = 1'b0;
    foreach (pending_read[stage]) begin
      pending_read[stage] = 1'b0;
      pending_addr[stage] = '0;
      pending_expected[stage] = '0;
      pending_known[stage] = 1'b0;
    end

    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    state = seed ^ 64'(DEPTH) << 32 ^ 64'(WIDTH) ^ 64'(LATENCY) << 48 ^ 64'h9e37_79b9_7f4a_7c15;
    check_shape();

    // Most traffic goes to a few addresses at the ends and at tile boundaries, so that
    // reads find written data even in the large shapes.
    for (int index = 0; index < HOT_ADDRESSES; index++) begin
      case (index)
        0: hot[index] = '0;
        1: hot[index] = ADDR_WIDTH'(DEPTH - 1);
        2: hot[index] = ADDR_WIDTH'(DEPTH / 2);
        3: hot[index] = ADDR_WIDTH'(DEPTH / 2 - 1);
        default: begin
          logic [ADDR_WIDTH-1:0] boundary;
          boundary   = random_address() & ~ADDR_WIDTH'(63);
          hot[index] = (index % 2 == 0 && boundary != '0) ? boundary - 1'b1 : boundary;
        end
      endcase
    end

    // the last LATENCY cycles are idle and only drain the reads in flight
    for (int operation = 0; operation < operations + LATENCY; operation++) begin
      logic [63:0] draw;

      // next access
      draw = next_random();
      en = draw[6:0] < 7'd104 && operation < operations;
      we = draw[7];
      addr = draw[9:8] == 2'd0 ? random_address() : hot[draw[20:16]];
      wdata = random_word();

      // A quarter of the accesses after a write read the written address, and a quarter of
      // those after a read write over the address being read.
      if (draw[23:22] == 2'd0 && last_write) begin
        we   = 1'b0;
        addr = last_addr;
      end else if (draw[23:22] == 2'd0 && last_read) begin
        we   = 1'b1;
        addr = last_addr;
      end
      if (en && !we && last_write && addr == last_addr) reads_after_write++;
      if (en && we && last_read && addr == last_addr) writes_after_read++;
      last_write = en && we;
      last_read  = en && !we;
      last_addr  = addr;

      // The read issued LATENCY cycles ago is checked while the next access is already
      // applied, so that data arriving a cycle early or late, or a read path that follows the
      // live address, is caught.
      #2;
      if (pending_read[LATENCY-1] && pending_known[LATENCY-1]) begin
        reads_checked++;
        if (rdata !== pending_expected[LATENCY-1]) begin
          errors++;
          if (errors <= ERROR_PRINT_LIMIT) begin
            $display("ERROR: %0dx%0d latency %0d read of %0d returned %h, expected %h", DEPTH,
                     WIDTH, LATENCY, pending_addr[LATENCY-1], rdata, pending_expected[LATENCY-1]);
          end
        end
      end

      for (int stage = LATENCY - 1; stage > 0; stage--) begin
        pending_read[stage] = pending_read[stage-1];
        pending_addr[stage] = pending_addr[stage-1];
        pending_expected[stage] = pending_expected[stage-1];
        pending_known[stage] = pending_known[stage-1];
      end
      pending_read[0] = en && !we;
      pending_addr[0] = addr;
      pending_expected[0] = expected_mem[addr];
      pending_known[0] = written[addr];
      if (en && we) begin
        expected_mem[addr] = wdata;
        written[addr] = 1'b1;
      end

      @(negedge clk);
    end

    en   = 1'b0;
    done = 1'b1;
  end

endmodule
