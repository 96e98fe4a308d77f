module ptg_collar
  import ptg_pkg::*;
(
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          in_valid,
    input  logic signed [PRICE_WIDTH-1:0] in_price,
    input  logic signed [PRICE_WIDTH-1:0] in_reference,
    input  logic        [           15:0] in_bps,
    output logic                          out_valid,
    output logic                          out_exceeded
);

  localparam int Stages = 5;
  localparam int Limbs = PRICE_WIDTH / 16;
  localparam int ProductWidth = PRICE_WIDTH + 16;
  localparam int HalfWidth = ProductWidth / 2;
  localparam logic [15:0] BasisPointScale = 16'd10_000;

  // valid pipeline
  logic [Stages-1:0] valid_pipe;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_pipe <= '0;
    end else begin
      valid_pipe <= {valid_pipe[Stages-2:0], in_valid};
    end
  end

  assign out_valid = valid_pipe[Stages-1];

  // stage 1: difference both ways and reference magnitude
  // The difference needs 65 bits because the reference may be -2^63.
  logic [PRICE_WIDTH:0] s1_rise;
  logic [PRICE_WIDTH-1:0] s1_fall;
  logic [PRICE_WIDTH-1:0] s1_reference_magnitude;
  logic [15:0] s1_bps;

  always_ff @(posedge clk) begin
    s1_rise <= {in_price[PRICE_WIDTH-1], in_price} - {in_reference[PRICE_WIDTH-1], in_reference};
    s1_fall <= $unsigned(in_reference - in_price);
    s1_reference_magnitude <= $unsigned(in_reference[PRICE_WIDTH-1] ? -in_reference : in_reference);
    s1_bps <= in_bps;
  end

  // stage 2: difference magnitude, reference partial products
  logic [PRICE_WIDTH-1:0] s2_distance;
  logic [31:0] s2_reference_partial[Limbs];

  always_ff @(posedge clk) begin
    s2_distance <= s1_rise[PRICE_WIDTH] ? s1_fall : s1_rise[PRICE_WIDTH-1:0];
    for (int limb = 0; limb < Limbs; limb++) begin
      s2_reference_partial[limb] <= s1_reference_magnitude[16*limb+:16] * s1_bps;
    end
  end

  // stage 3: distance partial products, reference product
  // limbs two apart do not overlap, so even and odd limbs are concatenated
  logic [31:0] s3_distance_partial[Limbs];
  logic [ProductWidth-1:0] s3_reference_product;

  always_ff @(posedge clk) begin
    for (int limb = 0; limb < Limbs; limb++) begin
      s3_distance_partial[limb] <= s2_distance[16*limb+:16] * BasisPointScale;
    end
    s3_reference_product[15:0] <= s2_reference_partial[0][15:0];
    s3_reference_product[ProductWidth-1:16] <= {s2_reference_partial[3], s2_reference_partial[1]}
        + {16'd0, s2_reference_partial[2], s2_reference_partial[0][31:16]};
  end

  // stage 4: distance product
  logic [ProductWidth-1:0] s4_distance_product;
  logic [ProductWidth-1:0] s4_reference_product;

  always_ff @(posedge clk) begin
    s4_distance_product[15:0] <= s3_distance_partial[0][15:0];
    s4_distance_product[ProductWidth-1:16] <= {s3_distance_partial[3], s3_distance_partial[1]}
        + {16'd0, s3_distance_partial[2], s3_distance_partial[0][31:16]};
    s4_reference_product <= s3_reference_product;
  end

  // stage 5: compare by halves
  logic s5_high_above;
  logic s5_high_equal;
  logic s5_low_above;

  always_ff @(posedge clk) begin
    s5_high_above <= s4_distance_product[ProductWidth-1:HalfWidth]
        > s4_reference_product[ProductWidth-1:HalfWidth];
    s5_high_equal <= s4_distance_product[ProductWidth-1:HalfWidth]
        == s4_reference_product[ProductWidth-1:HalfWidth];
    s5_low_above <= s4_distance_product[HalfWidth-1:0] > s4_reference_product[HalfWidth-1:0];
  end

  assign out_exceeded = s5_high_above || (s5_high_equal && s5_low_above);

endmodule
