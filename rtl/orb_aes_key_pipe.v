// AES key schedule pipeline

module orb_aes_key_pipe (
    input  wire          clk,
    input  wire          adv_next,
    input  wire [ 255:0] in_key,
    input  wire          in_k256,
    output wire [1791:0] round_keys
);

  wire [255:0] key      [0:14];
  wire         k256     [0:14];

  reg  [255:0] key_reg;
  reg          k256_reg;
  wire [ 14:0] adv_copy;

  // Copy the hold enable for the first stage and for each round
  orb_copy_reg #(
      .COPIES(15),
      .RESET (0)
  ) adv_copies (
      .clk(clk),
      .rst(1'b0),
      .d  (adv_next),
      .q  (adv_copy)
  );

  // Hold the key beside the first round key addition
  always @(posedge clk) begin
    if (adv_copy[0]) begin
      key_reg  <= in_key;
      k256_reg <= in_k256;
    end
  end

  assign key[0]  = key_reg;
  assign k256[0] = k256_reg;

  // Expand one round key per round, round r at [128*(r-1) +: 128]
  genvar round;
  generate
    for (round = 1; round <= 14; round = round + 1) begin : gen_round
      orb_aes_key_round #(
          .ROUND(round)
      ) key_round (
          .clk      (clk),
          .adv      (adv_copy[round]),
          .in_key   (key[round-1]),
          .in_k256  (k256[round-1]),
          .round_key(round_keys[128*(round-1)+:128]),
          .out_key  (key[round]),
          .out_k256 (k256[round])
      );
    end
  endgenerate

endmodule
