// AES key schedule round

module orb_aes_key_round #(
    parameter ROUND = 1
) (
    input  wire         clk,
    input  wire         adv,
    input  wire [255:0] in_key,
    input  wire         in_k256,
    output wire [127:0] round_key,
    output wire [255:0] out_key,
    output wire         out_k256
);

  `include "orb_aes_sbox_fn.vh"

  // Round constants of the two key schedules
  localparam [7:0] RCON_128 = (ROUND == 1) ? 8'h01 :
                              (ROUND == 2) ? 8'h02 :
                              (ROUND == 3) ? 8'h04 :
                              (ROUND == 4) ? 8'h08 :
                              (ROUND == 5) ? 8'h10 :
                              (ROUND == 6) ? 8'h20 :
                              (ROUND == 7) ? 8'h40 :
                              (ROUND == 8) ? 8'h80 :
                              (ROUND == 9) ? 8'h1b :
                              (ROUND == 10) ? 8'h36 : 8'h00;
  localparam [7:0] RCON_256 = (ROUND == 1) ? 8'h01 :
                              (ROUND == 3) ? 8'h02 :
                              (ROUND == 5) ? 8'h04 :
                              (ROUND == 7) ? 8'h08 :
                              (ROUND == 9) ? 8'h10 :
                              (ROUND == 11) ? 8'h20 :
                              (ROUND == 13) ? 8'h40 : 8'h00;
  localparam ROTATE_256 = (ROUND % 2) == 1;

  wire [ 31:0] word_source;
  reg  [ 31:0] sub_word;
  wire [127:0] prev_key;
  wire [127:0] this_key;
  wire [ 31:0] rot_word;
  wire [ 31:0] temp_word;
  wire [127:0] next_key;

  reg  [255:0] key_reg;
  reg  [ 31:0] word_reg;
  reg          k256_reg;
  reg  [255:0] out_key_reg;
  reg          out_k256_reg;

  // Substitute the last word, in step with SubBytes of the data
  assign word_source = in_k256 ? in_key[31:0] : in_key[159:128];

  integer i;

  always @* begin
    /*verilator unroll_disable*/
    for (i = 0; i < 4; i = i + 1) begin
      sub_word[8*i+:8] = aes_sub_byte(word_source[8*i+:8]);
    end
  end

  always @(posedge clk) begin
    if (adv) begin
      key_reg  <= in_key;
      word_reg <= sub_word;
      k256_reg <= in_k256;
    end
  end

  // Expand the next round key
  assign prev_key = key_reg[255:128];
  assign this_key = key_reg[127:0];
  assign rot_word = {word_reg[23:0], word_reg[31:24]};
  assign temp_word = k256_reg ? (ROTATE_256 ? rot_word ^ {RCON_256, 24'd0} : word_reg)
                              : rot_word ^ {RCON_128, 24'd0};

  assign next_key[127:96] = prev_key[127:96] ^ temp_word;
  assign next_key[95:64] = prev_key[95:64] ^ next_key[127:96];
  assign next_key[63:32] = prev_key[63:32] ^ next_key[95:64];
  assign next_key[31:0] = prev_key[31:0] ^ next_key[63:32];

  // AES-256 uses the key it carries, AES-128 the one just expanded
  assign round_key = k256_reg ? this_key : next_key;

  always @(posedge clk) begin
    if (adv) begin
      out_key_reg  <= {round_key, next_key};
      out_k256_reg <= k256_reg;
    end
  end

  assign out_key  = out_key_reg;
  assign out_k256 = out_k256_reg;

endmodule
