module ptg_fakeram_model #(
    parameter int DEPTH = 64,
    parameter int WIDTH = 32,
    localparam int ADDR_WIDTH = $clog2(DEPTH)
) (
    input  logic                  clk,
    input  logic                  ce_in,
    input  logic                  we_in,
    input  logic [ADDR_WIDTH-1:0] addr_in,
    input  logic [     WIDTH-1:0] wd_in,
    output logic [     WIDTH-1:0] rd_out
);

  logic [WIDTH-1:0] mem[DEPTH];

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    word = '0;
    for (int offset = 0; offset < WIDTH; offset += 32) begin
      word = WIDTH'({word, $urandom});
    end
    return word;
  endfunction

  initial begin
    for (int entry = 0; entry < DEPTH; entry++) begin
      mem[entry] = random_word();
    end
  end

  // a plain always, because the initial fill writes the array too
  always @(posedge clk) begin
    if (ce_in && we_in) begin
      mem[addr_in] <= wd_in;
    end
  end

  // rd_out is only good after a read, so it turns to noise otherwise. The unknown check is a
  // reduction XOR because Icarus misreads $isunknown of a concatenation.
  always_ff @(posedge clk) begin
    if (ce_in !== 1'b0 && ^{ce_in, we_in, addr_in} === 1'bx) begin
      $error("%m: unknown control at an enabled edge, ce_in=%b we_in=%b addr_in=%h", ce_in, we_in,
             addr_in);
    end
    if (ce_in && !we_in) begin
      rd_out <= mem[addr_in];
    end else begin
      rd_out <= random_word();
    end
  end

endmodule
