module ptg_ram_shape_tb #(
    parameter int DEPTH = 64,
    parameter int WIDTH = 20,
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
    output int          reads_checked
);

  localparam int HOT_ADDRESSES = 32;
  localparam int ERROR_PRINT_LIMIT = 10;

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
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk  (clk),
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

  initial begin
    logic                  read_pending;
    logic [ADDR_WIDTH-1:0] read_addr;
    logic [     WIDTH-1:0] read_expected;
    bit                    read_known;

    done = 1'b0;
    errors = 0;
    reads_checked = 0;
    en = 1'b0;
    we = 1'b0;
    addr = '0;
    wdata = '0;
    read_pending = 1'b0;
    read_addr = '0;
    read_expected = '0;
    read_known = 1'b0;
    foreach (written[entry]) written[entry] = 1'b0;

    @(negedge clk);
    state = seed ^ 64'(DEPTH) << 32 ^ 64'(WIDTH) ^ 64'h9e37_79b9_7f4a_7c15;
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

    for (int operation = 0; operation < operations; operation++) begin
      logic [63:0] draw;

      // next access
      draw = next_random();
      en = draw[6:0] < 7'd104;
      we = draw[7];
      addr = draw[9:8] == 2'd0 ? random_address() : hot[draw[20:16]];
      wdata = random_word();

      // The previous read is checked while the next access is already applied, so that a
      // read path that follows the live address instead of the registered one is caught.
      #2;
      if (read_pending && read_known) begin
        reads_checked++;
        if (rdata !== read_expected) begin
          errors++;
          if (errors <= ERROR_PRINT_LIMIT) begin
            $display("ERROR: %0dx%0d read of %0d returned %h, expected %h", DEPTH, WIDTH,
                     read_addr, rdata, read_expected);
          end
        end
      end

      read_pending = en && !we;
      read_addr = addr;
      read_expected = expected_mem[addr];
      read_known = written[addr];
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
