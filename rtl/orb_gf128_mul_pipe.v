// Pipelined GF(2^128) multiplier

module orb_gf128_mul_pipe #(
    parameter REDUCE = 0
) (
    input          clk,
    input          adv_next,
    input  [127:0] a,
    input  [127:0] b,
    output [254:0] p
);

  reg  [126:0] low_reg;
  reg  [126:0] mid_reg;
  reg  [126:0] high_reg;
  reg  [254:0] product_reg;
  wire         adv;

  wire [126:0] low;
  wire [126:0] mid;
  wire [126:0] high;
  wire [254:0] product;
  wire [127:0] reduced;

  // Form Karatsuba partial products
  orb_gf128_clmul64 u_low (
      .a(a[63:0]),
      .b(b[63:0]),
      .p(low)
  );

  orb_gf128_clmul64 u_mid (
      .a(a[63:0] ^ a[127:64]),
      .b(b[63:0] ^ b[127:64]),
      .p(mid)
  );

  orb_gf128_clmul64 u_high (
      .a(a[127:64]),
      .b(b[127:64]),
      .p(high)
  );

  // Copy the hold enable
  orb_copy_reg #(
      .COPIES(1),
      .RESET (0)
  ) adv_copy (
      .clk(clk),
      .rst(1'b0),
      .d  (adv_next),
      .q  (adv)
  );

  always @(posedge clk) begin
    if (adv) begin
      low_reg  <= low;
      mid_reg  <= mid;
      high_reg <= high;
    end
  end

  // Recombine the halves
  assign product = {high_reg, 128'd0} ^ {64'd0, mid_reg ^ low_reg ^ high_reg, 64'd0} ^
      {128'd0, low_reg};

  orb_gf128_reduce u_reduce (
      .p(product),
      .r(reduced)
  );

  always @(posedge clk) begin
    if (adv) begin
      product_reg <= (REDUCE != 0) ? {127'd0, reduced} : product;
    end
  end

  assign p = product_reg;

endmodule
