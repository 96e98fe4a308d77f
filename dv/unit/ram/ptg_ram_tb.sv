module ptg_ram_tb;

  localparam int NUM_LATENCIES = 3;
  localparam int NUM_SHAPES = 12;
  localparam int NUM_GROUPED = 2;
  localparam int NUM_RUNS = NUM_LATENCIES * NUM_SHAPES + NUM_GROUPED;
  localparam int MIN_CHECKED_PERCENT = 20;
  localparam int MIN_HAZARD_PERCENT = 1;

  logic         clk;
  logic  [63:0] seed;
  int           operations;
  logic         done             [NUM_RUNS];
  int           errors           [NUM_RUNS];
  int           reads_checked    [NUM_RUNS];
  int           reads_after_write[NUM_RUNS];
  int           writes_after_read[NUM_RUNS];
  string        run_name         [NUM_RUNS];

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

  // Every shape runs at every latency. Depth, width and the macro tiling expected under
  // PTG_ASAP7_MACROS are given per shape, and no tiles means flops.
  for (genvar latency = 1; latency <= NUM_LATENCIES; latency++) begin : g_latency
    localparam int BASE = (latency - 1) * NUM_SHAPES;

    ptg_ram_shape_tb #(
        .DEPTH            (65536),
        .WIDTH            (52),
        .EXPECT_TILE_DEPTH(2048),
        .EXPECT_TILE_WIDTH(39),
        .EXPECT_TILES     (64),
        .LATENCY          (latency)
    ) u_65536x52 (
        .clk              (clk),
        .seed             (seed),
        .operations       (operations),
        .done             (done[BASE]),
        .errors           (errors[BASE]),
        .reads_checked    (reads_checked[BASE]),
        .reads_after_write(reads_after_write[BASE]),
        .writes_after_read(writes_after_read[BASE])
    );

    ptg_ram_shape_tb #(
        .DEPTH            (4096),
        .WIDTH            (361),
        .EXPECT_TILE_DEPTH(2048),
        .EXPECT_TILE_WIDTH(39),
        .EXPECT_TILES     (20),
        .LATENCY          (latency)
    ) u_4096x361 (
        .clk              (clk),
        .seed             (seed),
        .operations       (operations),
        .done             (done[BASE+1]),
        .errors           (errors[BASE+1]),
        .reads_checked    (reads_checked[BASE+1]),
        .reads_after_write(reads_after_write[BASE+1]),
        .writes_after_read(writes_after_read[BASE+1])
    );

    ptg_ram_shape_tb #(
        .DEPTH            (2048),
        .WIDTH            (39),
        .EXPECT_TILE_DEPTH(2048),
        .EXPECT_TILE_WIDTH(39),
        .EXPECT_TILES     (1),
        .LATENCY          (latency)
    ) u_2048x39 (
        .clk              (clk),
        .seed             (seed),
        .operations       (operations),
        .done             (done[BASE+2]),
        .errors           (errors[BASE+2]),
        .reads_checked    (reads_checked[BASE+2]),
        .reads_after_write(reads_after_write[BASE+2]),
        .writes_after_read(writes_after_read[BASE+2])
    );

    ptg_ram_shape_tb #(
        .DEPTH  (64),
        .WIDTH  (20),
        .LATENCY(latency)
    ) u_64x20 (
        .clk              (clk),
        .seed             (seed),
        .operations       (operations),
        .done             (done[BASE+3]),
        .errors           (errors[BASE+3]),
        .reads_checked    (reads_checked[BASE+3]),
        .reads_after_write(reads_after_write[BASE+3]),
        .writes_after_read(writes_after_read[BASE+3])
    );

    ptg_ram_shape_tb #(
        .DEPTH            (64),
        .WIDTH            (80),
        .EXPECT_TILE_DEPTH(64),
        .EXPECT_TILE_WIDTH(28),
        .EXPECT_TILES     (3),
        .LATENCY          (latency)
    ) u_64x80 (
        .clk              (clk),
        .seed             (seed),
        .operations       (operations),
        .done             (done[BASE+4]),
        .errors           (errors[BASE+4]),
        .reads_checked    (reads_checked[BASE+4]),
        .reads_after_write(reads_after_write[BASE+4]),
        .writes_after_read(writes_after_read[BASE+4])
    );

    ptg_ram_shape_tb #(
        .DEPTH            (1024),
        .WIDTH            (40),
        .EXPECT_TILE_DEPTH(128),
        .EXPECT_TILE_WIDTH(64),
        .EXPECT_TILES     (8),
        .LATENCY          (latency)
    ) u_1024x40 (
        .clk              (clk),
        .seed             (seed),
        .operations       (operations),
        .done             (done[BASE+5]),
        .errors           (errors[BASE+5]),
        .reads_checked    (reads_checked[BASE+5]),
        .reads_after_write(reads_after_write[BASE+5]),
        .writes_after_read(writes_after_read[BASE+5])
    );

    ptg_ram_shape_tb #(
        .DEPTH            (512),
        .WIDTH            (20),
        .EXPECT_TILE_DEPTH(256),
        .EXPECT_TILE_WIDTH(32),
        .EXPECT_TILES     (2),
        .LATENCY          (latency)
    ) u_512x20 (
        .clk              (clk),
        .seed             (seed),
        .operations       (operations),
        .done             (done[BASE+6]),
        .errors           (errors[BASE+6]),
        .reads_checked    (reads_checked[BASE+6]),
        .reads_after_write(reads_after_write[BASE+6]),
        .writes_after_read(writes_after_read[BASE+6])
    );

    ptg_ram_shape_tb #(
        .DEPTH            (3000),
        .WIDTH            (16),
        .EXPECT_TILE_DEPTH(2048),
        .EXPECT_TILE_WIDTH(39),
        .EXPECT_TILES     (2),
        .LATENCY          (latency)
    ) u_3000x16 (
        .clk              (clk),
        .seed             (seed),
        .operations       (operations),
        .done             (done[BASE+7]),
        .errors           (errors[BASE+7]),
        .reads_checked    (reads_checked[BASE+7]),
        .reads_after_write(reads_after_write[BASE+7]),
        .writes_after_read(writes_after_read[BASE+7])
    );

    ptg_ram_shape_tb #(
        .DEPTH            (256),
        .WIDTH            (256),
        .EXPECT_TILE_DEPTH(256),
        .EXPECT_TILE_WIDTH(256),
        .EXPECT_TILES     (1),
        .LATENCY          (latency)
    ) u_256x256 (
        .clk              (clk),
        .seed             (seed),
        .operations       (operations),
        .done             (done[BASE+8]),
        .errors           (errors[BASE+8]),
        .reads_checked    (reads_checked[BASE+8]),
        .reads_after_write(reads_after_write[BASE+8]),
        .writes_after_read(writes_after_read[BASE+8])
    );

    ptg_ram_shape_tb #(
        .DEPTH            (64),
        .WIDTH            (256),
        .EXPECT_TILE_DEPTH(64),
        .EXPECT_TILE_WIDTH(256),
        .EXPECT_TILES     (1),
        .LATENCY          (latency)
    ) u_64x256 (
        .clk              (clk),
        .seed             (seed),
        .operations       (operations),
        .done             (done[BASE+9]),
        .errors           (errors[BASE+9]),
        .reads_checked    (reads_checked[BASE+9]),
        .reads_after_write(reads_after_write[BASE+9]),
        .writes_after_read(writes_after_read[BASE+9])
    );

    ptg_ram_shape_tb #(
        .DEPTH            (256),
        .WIDTH            (34),
        .EXPECT_TILE_DEPTH(256),
        .EXPECT_TILE_WIDTH(34),
        .EXPECT_TILES     (1),
        .LATENCY          (latency)
    ) u_256x34 (
        .clk              (clk),
        .seed             (seed),
        .operations       (operations),
        .done             (done[BASE+10]),
        .errors           (errors[BASE+10]),
        .reads_checked    (reads_checked[BASE+10]),
        .reads_after_write(reads_after_write[BASE+10]),
        .writes_after_read(writes_after_read[BASE+10])
    );

    ptg_ram_shape_tb #(
        .DEPTH            (64),
        .WIDTH            (70),
        .EXPECT_TILE_DEPTH(64),
        .EXPECT_TILE_WIDTH(25),
        .EXPECT_TILES     (3),
        .LATENCY          (latency)
    ) u_64x70 (
        .clk              (clk),
        .seed             (seed),
        .operations       (operations),
        .done             (done[BASE+11]),
        .errors           (errors[BASE+11]),
        .reads_checked    (reads_checked[BASE+11]),
        .reads_after_write(reads_after_write[BASE+11]),
        .writes_after_read(writes_after_read[BASE+11])
    );
  end

  // row groups that do not divide the rows of the shape
  ptg_ram_shape_tb #(
      .DEPTH            (65536),
      .WIDTH            (52),
      .EXPECT_TILE_DEPTH(2048),
      .EXPECT_TILE_WIDTH(39),
      .EXPECT_TILES     (64),
      .LATENCY          (3),
      .ROWS_PER_GROUP   (3)
  ) u_65536x52_groups_of_3 (
      .clk              (clk),
      .seed             (seed),
      .operations       (operations),
      .done             (done[NUM_RUNS-2]),
      .errors           (errors[NUM_RUNS-2]),
      .reads_checked    (reads_checked[NUM_RUNS-2]),
      .reads_after_write(reads_after_write[NUM_RUNS-2]),
      .writes_after_read(writes_after_read[NUM_RUNS-2])
  );

  ptg_ram_shape_tb #(
      .DEPTH            (3000),
      .WIDTH            (16),
      .EXPECT_TILE_DEPTH(2048),
      .EXPECT_TILE_WIDTH(39),
      .EXPECT_TILES     (2),
      .LATENCY          (3),
      .ROWS_PER_GROUP   (1)
  ) u_3000x16_groups_of_1 (
      .clk              (clk),
      .seed             (seed),
      .operations       (operations),
      .done             (done[NUM_RUNS-1]),
      .errors           (errors[NUM_RUNS-1]),
      .reads_checked    (reads_checked[NUM_RUNS-1]),
      .reads_after_write(reads_after_write[NUM_RUNS-1]),
      .writes_after_read(writes_after_read[NUM_RUNS-1])
  );

  initial begin
    for (int latency = 1; latency <= NUM_LATENCIES; latency++) begin
      for (int shape = 0; shape < NUM_SHAPES; shape++) begin
        run_name[(latency-1)*NUM_SHAPES+shape] = $sformatf("latency %0d shape %0d", latency, shape);
      end
    end
    run_name[NUM_RUNS-2] = "latency 3 shape 0 in groups of 3 rows";
    run_name[NUM_RUNS-1] = "latency 3 shape 7 in groups of 1 row";
  end

  initial begin
    int total_errors;
    int minimum_checked;
    int minimum_hazards;

    #10;
    for (int run = 0; run < NUM_RUNS; run++) begin
      wait (done[run]);
    end

    total_errors = 0;
    minimum_checked = operations * MIN_CHECKED_PERCENT / 100;
    minimum_hazards = operations * MIN_HAZARD_PERCENT / 100;
    for (int run = 0; run < NUM_RUNS; run++) begin
      $display(
          "%s: %0d reads checked, %0d reads after a write, %0d writes after a read, %0d errors",
          run_name[run], reads_checked[run], reads_after_write[run], writes_after_read[run],
          errors[run]);
      total_errors += errors[run];
      if (reads_checked[run] < minimum_checked) begin
        $display("ERROR: %s checked %0d reads, fewer than %0d", run_name[run], reads_checked[run],
                 minimum_checked);
        total_errors++;
      end
      if (reads_after_write[run] < minimum_hazards || writes_after_read[run] < minimum_hazards)
          begin
        $display("ERROR: %s issued fewer than %0d reads after a write or writes after a read",
                 run_name[run], minimum_hazards);
        total_errors++;
      end
    end

    $display("ram: %0d runs, %0d operations each, seed %0d, %0d errors", NUM_RUNS, operations,
             seed, total_errors);
    if (total_errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
