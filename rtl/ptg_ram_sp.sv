module ptg_ram_sp #(
    parameter int DEPTH = 1024,
    parameter int WIDTH = 32,
    parameter int LATENCY = 1,
    parameter int ROWS_PER_GROUP = 8,
    localparam int ADDR_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  en,
    input  logic                  we,
    input  logic [ADDR_WIDTH-1:0] addr,
    input  logic [     WIDTH-1:0] wdata,
    output logic [     WIDTH-1:0] rdata
);

  localparam int FLOP_LIMIT_BITS = 4096;

  // fakeram7 shapes, largest first so that ties keep fewer macros
  localparam int NUM_MACROS = 9;
  localparam int MACRO_DEPTH[NUM_MACROS] = '{2048, 256, 256, 256, 128, 64, 64, 64, 64};
  localparam int MACRO_WIDTH[NUM_MACROS] = '{39, 256, 32, 34, 64, 256, 21, 25, 28};

  // Cost per macro in um2 is its outline grown by the 2 um placement halo on every side, plus
  // 200 for routing and the read mux, so that many small macros lose to a few large ones.
  localparam int MACRO_COST[NUM_MACROS] = '{4351, 3478, 769, 795, 730, 2092, 345, 371, 386};

  function automatic int ceil_div(int numerator, int denominator);
    return (numerator + denominator - 1) / denominator;
  endfunction

  function automatic int pick_macro(int depth, int width);
    int best = 0;
    longint best_cost = 0;
    for (int kind = 0; kind < NUM_MACROS; kind++) begin
      longint cost;
      cost = longint'(ceil_div(depth, MACRO_DEPTH[kind])) * longint'(MACRO_COST[kind]);
      cost *= longint'(ceil_div(width, MACRO_WIDTH[kind]));
      if (kind == 0 || cost < best_cost) begin
        best = kind;
        best_cost = cost;
      end
    end
    return best;
  endfunction

`ifdef PTG_ASAP7_MACROS
  localparam bit MACROS_ENABLED = 1'b1;
`else
  localparam bit MACROS_ENABLED = 1'b0;
`endif
  localparam bit USE_MACROS = MACROS_ENABLED && DEPTH * WIDTH > FLOP_LIMIT_BITS;

  localparam int MACRO_KIND = pick_macro(DEPTH, WIDTH);
  localparam int TILE_DEPTH = MACRO_DEPTH[MACRO_KIND];
  localparam int TILE_WIDTH = MACRO_WIDTH[MACRO_KIND];
  localparam int TILE_ADDR_WIDTH = $clog2(TILE_DEPTH);
  localparam int ROWS = ceil_div(DEPTH, TILE_DEPTH);
  localparam int COLUMNS = ceil_div(WIDTH, TILE_WIDTH);
  localparam int PADDED_WIDTH = COLUMNS * TILE_WIDTH;
  localparam int GROUPS = ceil_div(ROWS, ROWS_PER_GROUP);

  // The address and write enable go to every column of a row, so a group keeps one copy of
  // them per ROWS_PER_COPY rows to hold each flop to about MACROS_PER_COPY macro pins.
  localparam int MACROS_PER_COPY = 8;
  localparam int ROWS_PER_COPY = COLUMNS < MACROS_PER_COPY ? MACROS_PER_COPY / COLUMNS : 1;

  if (DEPTH < 1 || WIDTH < 1) begin : g_bad_shape
    $error("ptg_ram_sp needs DEPTH and WIDTH of at least 1");
  end

  if (LATENCY < 1 || LATENCY > 3) begin : g_bad_latency
    $error("ptg_ram_sp LATENCY must be 1, 2 or 3, not %0d", LATENCY);
  end

  if (ROWS_PER_GROUP < 1) begin : g_bad_group
    $error("ptg_ram_sp needs ROWS_PER_GROUP of at least 1");
  end

`ifndef SYNTHESIS
  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    word = '0;
    for (int offset = 0; offset < WIDTH; offset += 32) begin
      word = WIDTH'({word, $urandom});
    end
    return word;
  endfunction
`endif

  if (USE_MACROS) begin : g_macro
    logic [TILE_ADDR_WIDTH-1:0] tile_addr;
    logic [           ROWS-1:0] row_select;
    logic [           ROWS-1:0] read_row;
    logic [   PADDED_WIDTH-1:0] row_rdata    [ROWS];
    logic [   PADDED_WIDTH-1:0] padded_rdata;

    // pins of each macro row
    logic [           ROWS-1:0] macro_ce;
    logic [           ROWS-1:0] macro_we;
    logic [TILE_ADDR_WIDTH-1:0] macro_addr   [ROWS];
    logic [   PADDED_WIDTH-1:0] macro_wdata  [ROWS];

    // row decode
    if (ROWS > 1) begin : g_rows
      localparam int ROW_WIDTH = ADDR_WIDTH - TILE_ADDR_WIDTH;

      logic [ROW_WIDTH-1:0] row_addr;

      assign tile_addr = addr[TILE_ADDR_WIDTH-1:0];
      assign row_addr  = addr[ADDR_WIDTH-1:TILE_ADDR_WIDTH];

      always_comb begin
        for (int row = 0; row < ROWS; row++) begin
          row_select[row] = en && (row_addr == ROW_WIDTH'(unsigned'(row)));
        end
      end
    end else begin : g_single_row
      if (ADDR_WIDTH == TILE_ADDR_WIDTH) begin : g_full_tile
        assign tile_addr = addr;
      end else begin : g_part_tile
        assign tile_addr = TILE_ADDR_WIDTH'(addr);
      end
      assign row_select = en;
    end

    if (LATENCY == 3) begin : g_input_stage
      // Every group of rows has its own copy of the access, so that no flop drives the pins of
      // more than ROWS_PER_GROUP rows. The copies are equal, and keep stops Yosys from merging
      // them.
      for (genvar group = 0; group < GROUPS; group++) begin : g_group
        localparam int FIRST = group * ROWS_PER_GROUP;
        localparam int COUNT = ROWS - FIRST < ROWS_PER_GROUP ? ROWS - FIRST : ROWS_PER_GROUP;
        localparam int COPIES = ceil_div(COUNT, ROWS_PER_COPY);

        logic [COUNT-1:0] select_q;
        logic             read_q;
        logic [WIDTH-1:0] wdata_q;
        logic [COUNT-1:0] read_select_q;

        (* keep *)
        always_ff @(posedge clk) begin
          if (!rst_n) begin
            select_q <= '0;
            read_q   <= 1'b0;
          end else begin
            select_q <= row_select[FIRST+:COUNT];
            read_q   <= en && !we;
          end
        end

        (* keep *)
        always_ff @(posedge clk) begin
          wdata_q <= wdata;
        end

        for (genvar copy = 0; copy < COPIES; copy++) begin : g_copy
          localparam int COPY_FIRST = copy * ROWS_PER_COPY;
          localparam int COPY_COUNT =
              COUNT - COPY_FIRST < ROWS_PER_COPY ? COUNT - COPY_FIRST : ROWS_PER_COPY;

          logic                       we_q;
          logic [TILE_ADDR_WIDTH-1:0] tile_addr_q;

          (* keep *)
          always_ff @(posedge clk) begin
            if (!rst_n) begin
              we_q <= 1'b0;
            end else begin
              we_q <= we;
            end
          end

          (* keep *)
          always_ff @(posedge clk) begin
            tile_addr_q <= tile_addr;
          end

          for (genvar member = 0; member < COPY_COUNT; member++) begin : g_pins
            assign macro_we[FIRST+COPY_FIRST+member]   = we_q;
            assign macro_addr[FIRST+COPY_FIRST+member] = tile_addr_q;
          end
        end

        // read mux select, held like the macro outputs between reads
        always_ff @(posedge clk) begin
          if (read_q) begin
            read_select_q <= select_q;
          end
        end

        for (genvar member = 0; member < COUNT; member++) begin : g_member
          assign macro_ce[FIRST+member] = select_q[member];
          assign macro_wdata[FIRST+member] = PADDED_WIDTH'(wdata_q);
          assign read_row[FIRST+member] = read_select_q[member];
        end
      end
    end else begin : g_direct
      logic [ROWS-1:0] read_row_q;

      for (genvar row = 0; row < ROWS; row++) begin : g_row_pins
        assign macro_ce[row] = row_select[row];
        assign macro_we[row] = we;
        assign macro_addr[row] = tile_addr;
        assign macro_wdata[row] = PADDED_WIDTH'(wdata);
      end

      // read mux select, registered with the read
      always_ff @(posedge clk) begin
        if (en && !we) begin
          read_row_q <= row_select;
        end
      end

      assign read_row = read_row_q;
    end

    // tiles
    for (genvar row = 0; row < ROWS; row++) begin : g_row
      for (genvar column = 0; column < COLUMNS; column++) begin : g_column
        logic [TILE_WIDTH-1:0] tile_wdata;
        logic [TILE_WIDTH-1:0] tile_rdata;

        assign tile_wdata = macro_wdata[row][column*TILE_WIDTH+:TILE_WIDTH];

        case (MACRO_KIND)
          0: begin : g_2048x39
            fakeram7_2048x39 u_macro (
                .clk    (clk),
                .ce_in  (macro_ce[row]),
                .we_in  (macro_we[row]),
                .addr_in(macro_addr[row]),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          1: begin : g_256x256
            fakeram7_256x256 u_macro (
                .clk    (clk),
                .ce_in  (macro_ce[row]),
                .we_in  (macro_we[row]),
                .addr_in(macro_addr[row]),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          2: begin : g_256x32
            fakeram7_256x32 u_macro (
                .clk    (clk),
                .ce_in  (macro_ce[row]),
                .we_in  (macro_we[row]),
                .addr_in(macro_addr[row]),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          3: begin : g_256x34
            fakeram7_256x34 u_macro (
                .clk    (clk),
                .ce_in  (macro_ce[row]),
                .we_in  (macro_we[row]),
                .addr_in(macro_addr[row]),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          4: begin : g_128x64
            fakeram7_128x64 u_macro (
                .clk    (clk),
                .ce_in  (macro_ce[row]),
                .we_in  (macro_we[row]),
                .addr_in(macro_addr[row]),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          5: begin : g_64x256
            fakeram7_64x256 u_macro (
                .clk    (clk),
                .ce_in  (macro_ce[row]),
                .we_in  (macro_we[row]),
                .addr_in(macro_addr[row]),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          6: begin : g_64x21
            fakeram7_64x21 u_macro (
                .clk    (clk),
                .ce_in  (macro_ce[row]),
                .we_in  (macro_we[row]),
                .addr_in(macro_addr[row]),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          7: begin : g_64x25
            fakeram7_64x25 u_macro (
                .clk    (clk),
                .ce_in  (macro_ce[row]),
                .we_in  (macro_we[row]),
                .addr_in(macro_addr[row]),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          8: begin : g_64x28
            fakeram7_64x28 u_macro (
                .clk    (clk),
                .ce_in  (macro_ce[row]),
                .we_in  (macro_we[row]),
                .addr_in(macro_addr[row]),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          default:
          begin : g_no_macro
            $error("ptg_ram_sp has no macro of kind %0d", MACRO_KIND);
          end
        endcase

        assign row_rdata[row][column*TILE_WIDTH+:TILE_WIDTH] = tile_rdata;
      end
    end

    // read mux
    always_comb begin
      padded_rdata = '0;
      for (int row = 0; row < ROWS; row++) begin
        if (read_row[row]) begin
          padded_rdata |= row_rdata[row];
        end
      end
    end

    if (LATENCY == 1) begin : g_mux_out
      assign rdata = padded_rdata[WIDTH-1:0];
    end else begin : g_mux_register
      always_ff @(posedge clk) begin
        rdata <= padded_rdata[WIDTH-1:0];
      end
    end

  end else begin : g_flop
    logic                  core_en;
    logic                  core_we;
    logic [ADDR_WIDTH-1:0] core_addr;
    logic [     WIDTH-1:0] core_wdata;
    logic [     WIDTH-1:0] core_rdata;
    logic [     WIDTH-1:0] mem        [DEPTH];

    if (LATENCY == 3) begin : g_input_stage
      always_ff @(posedge clk) begin
        if (!rst_n) begin
          core_en <= 1'b0;
          core_we <= 1'b0;
        end else begin
          core_en <= en;
          core_we <= we;
        end
      end

      always_ff @(posedge clk) begin
        core_addr  <= addr;
        core_wdata <= wdata;
      end
    end else begin : g_direct
      assign core_en    = en;
      assign core_we    = we;
      assign core_addr  = addr;
      assign core_wdata = wdata;
    end

    // a plain always, because the initial fill below writes the array too
    always @(posedge clk) begin
      if (core_en && core_we) begin
        mem[core_addr] <= core_wdata;
      end
    end

`ifdef SYNTHESIS
    always_ff @(posedge clk) begin
      if (core_en && !core_we) begin
        core_rdata <= mem[core_addr];
      end
    end
`else
    // In simulation the read data turns to noise after any cycle without a read, so that a
    // reader relying on a held value fails here as it would on a macro.
    always_ff @(posedge clk) begin
      if (core_en && !core_we) begin
        core_rdata <= mem[core_addr];
      end else begin
        core_rdata <= random_word();
      end
    end

    initial begin
      for (int entry = 0; entry < DEPTH; entry++) begin
        mem[entry] = random_word();
      end
    end
`endif

    if (LATENCY == 1) begin : g_core_out
      assign rdata = core_rdata;
    end else begin : g_output_register
      always_ff @(posedge clk) begin
        rdata <= core_rdata;
      end
    end
  end

endmodule
