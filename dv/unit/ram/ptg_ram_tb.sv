module ptg_ram_tb;

  localparam int NUM_SHAPES = 12;
  localparam int MIN_CHECKED_PERCENT = 20;

  logic        clk;
  logic [63:0] seed;
  int          operations;
  logic        done         [NUM_SHAPES];
  int          errors       [NUM_SHAPES];
  int          reads_checked[NUM_SHAPES];

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 64'd1;
    end
    if (!$value$plusargs("operations=%d", operations)) begin
      operations = 20_000;
    end
  end

  // depth, width, and the macro tiling expected under PTG_ASAP7_MACROS (no tiles means flops)
  ptg_ram_shape_tb #(
      .DEPTH(65536),
      .WIDTH(52),
      .EXPECT_TILE_DEPTH(2048),
      .EXPECT_TILE_WIDTH(39),
      .EXPECT_TILES(64)
  ) u_65536x52 (
      .clk          (clk),
      .seed         (seed),
      .operations   (operations),
      .done         (done[0]),
      .errors       (errors[0]),
      .reads_checked(reads_checked[0])
  );

  ptg_ram_shape_tb #(
      .DEPTH(4096),
      .WIDTH(361),
      .EXPECT_TILE_DEPTH(2048),
      .EXPECT_TILE_WIDTH(39),
      .EXPECT_TILES(20)
  ) u_4096x361 (
      .clk          (clk),
      .seed         (seed),
      .operations   (operations),
      .done         (done[1]),
      .errors       (errors[1]),
      .reads_checked(reads_checked[1])
  );

  ptg_ram_shape_tb #(
      .DEPTH(2048),
      .WIDTH(39),
      .EXPECT_TILE_DEPTH(2048),
      .EXPECT_TILE_WIDTH(39),
      .EXPECT_TILES(1)
  ) u_2048x39 (
      .clk          (clk),
      .seed         (seed),
      .operations   (operations),
      .done         (done[2]),
      .errors       (errors[2]),
      .reads_checked(reads_checked[2])
  );

  ptg_ram_shape_tb #(
      .DEPTH(64),
      .WIDTH(20)
  ) u_64x20 (
      .clk          (clk),
      .seed         (seed),
      .operations   (operations),
      .done         (done[3]),
      .errors       (errors[3]),
      .reads_checked(reads_checked[3])
  );

  ptg_ram_shape_tb #(
      .DEPTH(64),
      .WIDTH(80),
      .EXPECT_TILE_DEPTH(64),
      .EXPECT_TILE_WIDTH(28),
      .EXPECT_TILES(3)
  ) u_64x80 (
      .clk          (clk),
      .seed         (seed),
      .operations   (operations),
      .done         (done[4]),
      .errors       (errors[4]),
      .reads_checked(reads_checked[4])
  );

  ptg_ram_shape_tb #(
      .DEPTH(1024),
      .WIDTH(40),
      .EXPECT_TILE_DEPTH(128),
      .EXPECT_TILE_WIDTH(64),
      .EXPECT_TILES(8)
  ) u_1024x40 (
      .clk          (clk),
      .seed         (seed),
      .operations   (operations),
      .done         (done[5]),
      .errors       (errors[5]),
      .reads_checked(reads_checked[5])
  );

  ptg_ram_shape_tb #(
      .DEPTH(512),
      .WIDTH(20),
      .EXPECT_TILE_DEPTH(256),
      .EXPECT_TILE_WIDTH(32),
      .EXPECT_TILES(2)
  ) u_512x20 (
      .clk          (clk),
      .seed         (seed),
      .operations   (operations),
      .done         (done[6]),
      .errors       (errors[6]),
      .reads_checked(reads_checked[6])
  );

  ptg_ram_shape_tb #(
      .DEPTH(3000),
      .WIDTH(16),
      .EXPECT_TILE_DEPTH(2048),
      .EXPECT_TILE_WIDTH(39),
      .EXPECT_TILES(2)
  ) u_3000x16 (
      .clk          (clk),
      .seed         (seed),
      .operations   (operations),
      .done         (done[7]),
      .errors       (errors[7]),
      .reads_checked(reads_checked[7])
  );

  ptg_ram_shape_tb #(
      .DEPTH(256),
      .WIDTH(256),
      .EXPECT_TILE_DEPTH(256),
      .EXPECT_TILE_WIDTH(256),
      .EXPECT_TILES(1)
  ) u_256x256 (
      .clk          (clk),
      .seed         (seed),
      .operations   (operations),
      .done         (done[8]),
      .errors       (errors[8]),
      .reads_checked(reads_checked[8])
  );

  ptg_ram_shape_tb #(
      .DEPTH(64),
      .WIDTH(256),
      .EXPECT_TILE_DEPTH(64),
      .EXPECT_TILE_WIDTH(256),
      .EXPECT_TILES(1)
  ) u_64x256 (
      .clk          (clk),
      .seed         (seed),
      .operations   (operations),
      .done         (done[9]),
      .errors       (errors[9]),
      .reads_checked(reads_checked[9])
  );

  ptg_ram_shape_tb #(
      .DEPTH(256),
      .WIDTH(34),
      .EXPECT_TILE_DEPTH(256),
      .EXPECT_TILE_WIDTH(34),
      .EXPECT_TILES(1)
  ) u_256x34 (
      .clk          (clk),
      .seed         (seed),
      .operations   (operations),
      .done         (done[10]),
      .errors       (errors[10]),
      .reads_checked(reads_checked[10])
  );

  ptg_ram_shape_tb #(
      .DEPTH(64),
      .WIDTH(70),
      .EXPECT_TILE_DEPTH(64),
      .EXPECT_TILE_WIDTH(25),
      .EXPECT_TILES(3)
  ) u_64x70 (
      .clk          (clk),
      .seed         (seed),
      .operations   (operations),
      .done         (done[11]),
      .errors       (errors[11]),
      .reads_checked(reads_checked[11])
  );

  initial begin
    int total_errors;
    int minimum_checked;

    #10;
    for (int shape = 0; shape < NUM_SHAPES; shape++) begin
      wait (done[shape]);
    end

    total_errors = 0;
    minimum_checked = operations * MIN_CHECKED_PERCENT / 100;
    for (int shape = 0; shape < NUM_SHAPES; shape++) begin
      $display("shape %0d: %0d reads checked, %0d errors", shape, reads_checked[shape],
               errors[shape]);
      total_errors += errors[shape];
      if (reads_checked[shape] < minimum_checked) begin
        $display("ERROR: shape %0d checked %0d reads, fewer than %0d", shape, reads_checked[shape],
                 minimum_checked);
        total_errors++;
      end
    end

    $display("ram: %0d shapes, %0d operations each, seed %0d, %0d errors", NUM_SHAPES, operations,
             seed, total_errors);
    if (total_errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
