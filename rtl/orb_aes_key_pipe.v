// AES key schedule pipeline

module orb_aes_key_pipe (
    input  wire          clk,
    input  wire          adv_next,
    input  wire [ 255:0] in_key,
    input  wire          in_k256,
    output wire [1791:0] round_keys
);

  wire [255:0] key           [0:14];
  wire         k256          [0:14];

  reg  [255:0] key_reg;
  reg          k256_reg;
  reg          first_adv_reg;

  // Copy the hold enable for the first stage and for each round
  (* keep *)
  always @(posedge clk) begin
    first_adv_reg <= adv_next;
  end

  // Hold the key beside the first round key addition
  always @(posedge clk) begin
    if (first_adv_reg) begin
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
      reg adv_reg;

      (* keep *)
      always @(posedge clk) begin
        adv_reg <= adv_next;
      end

      orb_aes_key_round #(
          .ROUND(round)
      ) key_round (
          .clk      (clk),
          .adv      (adv_reg),
          .in_key   (key[round-1]),
          .in_k256  (k256[round-1]),
          .round_key(round_keys[128*(round-1)+:128]),
          .out_key  (key[round]),
          .out_k256 (k256[round])
      );
    end
  endgenerate

endmodule
