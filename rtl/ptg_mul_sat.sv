module ptg_mul_sat #(
    parameter int TAG_WIDTH = 1
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        in_valid,
    input  logic signed [         63:0] in_a,
    input  logic        [         31:0] in_b,
    input  logic        [TAG_WIDTH-1:0] in_tag,
    output logic                        out_valid,
    output logic signed [         63:0] out_product,
    output logic                        out_saturated,
    output logic        [TAG_WIDTH-1:0] out_tag
);

  localparam int Stages = 5;
  localparam logic signed [63:0] ProductMax = 64'sh7fff_ffff_ffff_ffff;

  // valid and tag pipelines
  logic [Stages-1:0] valid_pipe;
  logic [TAG_WIDTH-1:0] tag_pipe[Stages];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_pipe <= '0;
    end else begin
      valid_pipe <= {valid_pipe[Stages-2:0], in_valid};
    end
  end

  always_ff @(posedge clk) begin
    tag_pipe[0] <= in_tag;
    for (int stage = 1; stage < Stages; stage++) begin
      tag_pipe[stage] <= tag_pipe[stage-1];
    end
  end

  assign out_valid = valid_pipe[Stages-1];
  assign out_tag   = tag_pipe[Stages-1];

  // stage 1: magnitude and sign
  logic        s1_negative;
  logic [63:0] s1_magnitude;
  logic [31:0] s1_b;

  always_ff @(posedge clk) begin
    s1_negative  <= in_a[63];
    s1_magnitude <= in_a[63] ? $unsigned(-in_a) : $unsigned(in_a);
    s1_b         <= in_b;
  end

  // stage 2: partial products, limb i of a times limb j of b
  logic        s2_negative;
  logic [31:0] s2_partial  [4][2];

  always_ff @(posedge clk) begin
    s2_negative <= s1_negative;
    for (int i = 0; i < 4; i++) begin
      for (int j = 0; j < 2; j++) begin
        s2_partial[i][j] <= s1_magnitude[16*i+:16] * s1_b[16*j+:16];
      end
    end
  end

  // stage 3: magnitude times each limb of b
  // products two limbs apart do not overlap, so each row pair is concatenated
  logic        s3_negative;
  logic [79:0] s3_low;
  logic [79:0] s3_high;

  always_ff @(posedge clk) begin
    s3_negative <= s2_negative;
    s3_low <= {16'd0, s2_partial[2][0], s2_partial[0][0]}
        + {s2_partial[3][0], s2_partial[1][0], 16'd0};
    s3_high <= {16'd0, s2_partial[2][1], s2_partial[0][1]}
        + {s2_partial[3][1], s2_partial[1][1], 16'd0};
  end

  // stage 4: full magnitude, bits [15:0] pass straight through
  logic        s4_negative;
  logic [95:0] s4_magnitude;

  always_ff @(posedge clk) begin
    s4_negative  <= s3_negative;
    s4_magnitude <= {s3_high + {16'd0, s3_low[79:16]}, s3_low[15:0]};
  end

  // stage 5: saturation and sign
  logic s4_overflow;

  assign s4_overflow = |s4_magnitude[95:63];

  always_ff @(posedge clk) begin
    out_saturated <= s4_overflow;
    if (s4_overflow) begin
      out_product <= s4_negative ? -ProductMax : ProductMax;
    end else begin
      out_product <= s4_negative ? -$signed(s4_magnitude[63:0]) : $signed(s4_magnitude[63:0]);
    end
  end

endmodule
