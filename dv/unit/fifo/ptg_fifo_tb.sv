module ptg_fifo_tb;

  localparam int NUM_SHAPES = 4;

  logic clk;
  int   cycles;
  logic done   [NUM_SHAPES];
  int   errors [NUM_SHAPES];

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    if (!$value$plusargs("cycles=%d", cycles)) begin
      cycles = 20_000;
    end
  end

  ptg_fifo_shape_tb #(
      .WIDTH(5),
      .DEPTH(1)
  ) u_1x5 (
      .clk   (clk),
      .cycles(cycles),
      .done  (done[0]),
      .errors(errors[0])
  );

  ptg_fifo_shape_tb #(
      .WIDTH(70),
      .DEPTH(2)
  ) u_2x70 (
      .clk   (clk),
      .cycles(cycles),
      .done  (done[1]),
      .errors(errors[1])
  );

  ptg_fifo_shape_tb #(
      .WIDTH(12),
      .DEPTH(8)
  ) u_8x12 (
      .clk   (clk),
      .cycles(cycles),
      .done  (done[2]),
      .errors(errors[2])
  );

  ptg_fifo_shape_tb #(
      .WIDTH(33),
      .DEPTH(64)
  ) u_64x33 (
      .clk   (clk),
      .cycles(cycles),
      .done  (done[3]),
      .errors(errors[3])
  );

  initial begin
    int total_errors;

    #10;
    for (int shape = 0; shape < NUM_SHAPES; shape++) begin
      wait (done[shape]);
    end

    total_errors = 0;
    for (int shape = 0; shape < NUM_SHAPES; shape++) begin
      total_errors += errors[shape];
    end
    if (total_errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", total_errors);
    end
    $finish;
  end

endmodule
