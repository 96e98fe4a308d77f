module tb_ptg_mul_sat;

  localparam int TagWidth = 16;
  localparam int Latency = 5;
  localparam int ProductTarget = 220_000;
  localparam int ProductMinimum = 200_000;
  localparam int FailPrintLimit = 20;
  localparam int unsigned DefaultSeed = 32'd20_250_611;

  localparam logic signed [63:0] ProductMax = 64'sh7fff_ffff_ffff_ffff;
  localparam logic signed [63:0] ProductMin = 64'sh8000_0000_0000_0000;
  localparam logic signed [127:0] WideMax = {64'd0, ProductMax};
  localparam logic signed [127:0] WideMin = -WideMax;

  // dut ports
  logic clk;
  logic rst_n;
  logic in_valid;
  logic signed [63:0] in_a;
  logic [31:0] in_b;
  logic [TagWidth-1:0] in_tag;
  logic out_valid;
  logic signed [63:0] out_product;
  logic out_saturated;
  logic [TagWidth-1:0] out_tag;

  // default tag width instance on the same operands
  logic narrow_out_valid;
  logic signed [63:0] narrow_out_product;
  logic narrow_out_saturated;
  logic [0:0] narrow_out_tag;

  ptg_mul_sat #(
      .TAG_WIDTH(TagWidth)
  ) u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_valid     (in_valid),
      .in_a         (in_a),
      .in_b         (in_b),
      .in_tag       (in_tag),
      .out_valid    (out_valid),
      .out_product  (out_product),
      .out_saturated(out_saturated),
      .out_tag      (out_tag)
  );

  ptg_mul_sat u_dut_narrow (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_valid     (in_valid),
      .in_a         (in_a),
      .in_b         (in_b),
      .in_tag       (in_tag[0]),
      .out_valid    (narrow_out_valid),
      .out_product  (narrow_out_product),
      .out_saturated(narrow_out_saturated),
      .out_tag      (narrow_out_tag)
  );

  initial clk = 1'b0;
  always #1.28 clk = ~clk;

  typedef struct {
    longint unsigned     due;
    logic signed [63:0]  a;
    logic [31:0]         b;
    logic signed [63:0]  product;
    logic                saturated;
    logic [TagWidth-1:0] tag;
  } expected_t;

  expected_t expected[$];

  // stimulus classes that must each be issued at least once
  typedef enum int {
    BinZero,
    BinExactMax,
    BinExactNegMax,
    BinOneOverMax,
    BinTrueMin,
    BinSaturatedPositive,
    BinSaturatedNegative,
    BinAMin,
    BinBZero,
    BinBMax,
    BinBackToBack,
    BinAfterGap,
    BinResetDrop,
    BinCount
  } bin_e;

  int unsigned bin_hits[BinCount];
  int unsigned passed;
  int unsigned failed;
  int unsigned issued;
  int unsigned dropped;
  int unsigned compared;
  longint unsigned cycle;

  // operand tables
  logic signed [63:0] corner_a[] = '{
      64'sd0,
      64'sd1,
      -64'sd1,
      64'sd2,
      -64'sd2,
      ProductMax,
      ProductMax - 64'sd1,
      ProductMin,
      ProductMin + 64'sd1,
      64'sh0000_0000_8000_0000,
      -64'sh0000_0000_8000_0000,
      64'sh0000_0000_ffff_ffff,
      64'sh0000_0001_0000_0000,
      -64'sh0000_0001_0000_0000,
      64'sh0000_8000_0000_0000,
      -64'sh0000_8000_0000_0000
  };

  int unsigned load_percent[] = '{100, 95, 80, 50, 20};

  // the last seven divide 2^63-1 exactly
  logic [31:0] corner_b[] = '{
      32'd0,
      32'd1,
      32'd2,
      32'd3,
      32'hffff,
      32'h1_0000,
      32'h7fff_ffff,
      32'h8000_0000,
      32'hffff_ffff,
      32'd7,
      32'd49,
      32'd73,
      32'd127,
      32'd337,
      32'd92_737,
      32'd649_657
  };

  function automatic logic [63:0] random_bits(input int unsigned width);
    logic [63:0] value;
    value = {$urandom, $urandom};
    if (width < 64) value &= (64'd1 << width) - 64'd1;
    return value;
  endfunction

  function automatic logic signed [63:0] random_width_a();
    logic [63:0] value;
    value = random_bits($urandom_range(64, 0));
    return $urandom_range(1, 0) != 0 ? -$signed(value) : $signed(value);
  endfunction

  function automatic logic [31:0] random_width_b();
    return 32'(random_bits($urandom_range(32, 0)));
  endfunction

  function automatic logic [31:0] pick_b();
    if ($urandom_range(1, 0) != 0) return corner_b[$urandom_range(corner_b.size()-1, 0)];
    if ($urandom_range(3, 0) == 0) return 32'd1 << $urandom_range(31, 0);
    return random_width_b();
  endfunction

  // a at or next to the quotient of a saturation limit by b
  task automatic boundary_operands(output logic signed [63:0] a, output logic [31:0] b);
    logic [63:0] limit;
    logic [63:0] quotient;
    int delta;
    b = pick_b();
    if (b == 32'd0) b = 32'd1 << $urandom_range(31, 0);
    delta = int'($urandom_range(2, 0)) - 1;
    if ($urandom_range(1, 0) != 0) begin
      limit = 64'(ProductMax);
      quotient = limit / {32'd0, b};
      a = $signed(quotient + 64'(delta));
    end else begin
      limit = $urandom_range(1, 0) != 0 ? 64'h8000_0000_0000_0000 : 64'(ProductMax);
      quotient = limit / {32'd0, b};
      a = -$signed(quotient + 64'(delta));
    end
  endtask

  task automatic pick_operands(output logic signed [63:0] a, output logic [31:0] b);
    int unsigned mode;
    mode = $urandom_range(99, 0);
    if (mode < 15) begin
      a = corner_a[$urandom_range(corner_a.size()-1, 0)];
      b = pick_b();
    end else if (mode < 25) begin
      a = corner_a[$urandom_range(corner_a.size()-1, 0)];
      b = $urandom;
    end else if (mode < 40) begin
      a = random_width_a();
      b = corner_b[$urandom_range(corner_b.size()-1, 0)];
    end else if (mode < 60) begin
      boundary_operands(a, b);
    end else if (mode < 85) begin
      a = random_width_a();
      b = random_width_b();
    end else begin
      a = $signed({$urandom, $urandom});
      b = $urandom;
    end
  endtask

  // reference product, 128-bit signed
  task automatic reference(input logic signed [63:0] a, input logic [31:0] b,
                           output logic signed [63:0] product, output logic saturated);
    logic signed [127:0] wide_a;
    logic signed [127:0] wide_b;
    logic signed [127:0] full;
    wide_a = $signed({{64{a[63]}}, a});
    wide_b = $signed({96'd0, b});
    full = wide_a * wide_b;
    saturated = full > WideMax || full < WideMin;
    if (full > WideMax) product = ProductMax;
    else if (full < WideMin) product = -ProductMax;
    else product = full[63:0];

    if (full == 0) bin_hits[BinZero]++;
    if (full == WideMax) bin_hits[BinExactMax]++;
    if (full == WideMin) bin_hits[BinExactNegMax]++;
    if (full == WideMax + 1) bin_hits[BinOneOverMax]++;
    if (full == WideMin - 1) bin_hits[BinTrueMin]++;
    if (full > WideMax) bin_hits[BinSaturatedPositive]++;
    if (full < WideMin) bin_hits[BinSaturatedNegative]++;
    if (a == ProductMin) bin_hits[BinAMin]++;
    if (b == 32'd0) bin_hits[BinBZero]++;
    if (b == 32'hffff_ffff) bin_hits[BinBMax]++;
  endtask

  task automatic fail_message(input string text);
    failed++;
    if (failed <= FailPrintLimit) $display("FAIL cycle %0d: %s", cycle, text);
  endtask

  // outputs seen in the current cycle
  task automatic check_outputs();
    expected_t item;
    logic expect_valid;
    expect_valid = expected.size() != 0 && expected[0].due == cycle;
    if (out_valid !== expect_valid || narrow_out_valid !== expect_valid) begin
      fail_message($sformatf(
                   "out_valid %b, narrow out_valid %b, expected %b",
                   out_valid,
                   narrow_out_valid,
                   expect_valid
                   ));
    end
    if (!expect_valid) return;
    item = expected.pop_front();
    compared++;
    if (out_product !== item.product || out_saturated !== item.saturated
        || out_tag !== item.tag) begin
      fail_message($sformatf(
                   "a %0d b %0d: product %0d saturated %b tag %h, expected %0d %b %h",
                   item.a,
                   item.b,
                   out_product,
                   out_saturated,
                   out_tag,
                   item.product,
                   item.saturated,
                   item.tag
                   ));
    end else if (narrow_out_product !== item.product || narrow_out_saturated !== item.saturated
                 || narrow_out_tag !== item.tag[0]) begin
      fail_message($sformatf(
                   "narrow a %0d b %0d: product %0d saturated %b tag %b, expected %0d %b %b",
                   item.a,
                   item.b,
                   narrow_out_product,
                   narrow_out_saturated,
                   narrow_out_tag,
                   item.product,
                   item.saturated,
                   item.tag[0]
                   ));
    end else begin
      passed++;
    end
  endtask

  initial begin
    int unsigned seed;
    int unsigned valid_percent;
    int unsigned reset_left;
    int unsigned run_length;
    logic previous_valid;
    logic signed [63:0] a;
    logic [31:0] b;
    expected_t item;

    seed = DefaultSeed;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    $display("mul_sat: seed %0d", seed);

    rst_n = 1'b0;
    in_valid = 1'b0;
    in_a = '0;
    in_b = '0;
    in_tag = '0;
    cycle = 0;
    reset_left = 6;
    valid_percent = 100;
    run_length = 0;
    previous_valid = 1'b0;

    while (issued < ProductTarget || expected.size() != 0) begin
      @(negedge clk);
      cycle++;
      check_outputs();

      // load pattern changes every 1000 cycles
      if (cycle % 1000 == 0) begin
        valid_percent = load_percent[$urandom_range(load_percent.size()-1, 0)];
      end

      // occasional reset under traffic
      if (reset_left == 0 && cycle > 100 && $urandom_range(19_999, 0) == 0) begin
        reset_left = $urandom_range(6, 1);
      end

      rst_n = reset_left == 0;
      if (reset_left != 0) reset_left--;

      pick_operands(a, b);
      in_a = a;
      in_b = b;
      in_tag = TagWidth'($urandom);
      in_valid = issued < ProductTarget && $urandom_range(99, 0) < valid_percent;

      if (!rst_n) begin
        if (expected.size() != 0) bin_hits[BinResetDrop]++;
        dropped += expected.size();
        expected.delete();
        previous_valid = 1'b0;
        run_length = 0;
      end else if (in_valid) begin
        item.due = cycle + 64'(Latency);
        item.a   = a;
        item.b   = b;
        item.tag = in_tag;
        reference(a, b, item.product, item.saturated);
        expected.push_back(item);
        issued++;
        run_length++;
        if (run_length == 100) bin_hits[BinBackToBack]++;
        if (!previous_valid) bin_hits[BinAfterGap]++;
        previous_valid = 1'b1;
      end else begin
        previous_valid = 1'b0;
        run_length = 0;
      end
    end

    // nothing further may appear
    in_valid = 1'b0;
    repeat (2 * Latency) begin
      @(negedge clk);
      cycle++;
      check_outputs();
    end

    for (bin_e bin = bin_e'(0); bin < BinCount; bin = bin.next()) begin
      if (bin_hits[bin] == 0) begin
        failed++;
        $display("FAIL stimulus %s never issued", bin.name());
      end else begin
        $display("PASS stimulus %s issued %0d times", bin.name(), bin_hits[bin]);
      end
    end

    if (compared != issued - dropped || compared < ProductMinimum) begin
      failed++;
      $display("FAIL %0d products compared, %0d issued, %0d dropped by reset", compared, issued,
               dropped);
    end

    $display("%s mul_sat: %0d products issued, %0d dropped by reset, %0d cycles",
             failed == 0 ? "PASS" : "FAIL", issued, dropped, cycle);
    $display("mul_sat: %0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $display("TEST FAILED");
      $fatal(1);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
