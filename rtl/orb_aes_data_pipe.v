// AES data pipeline on shared round keys

module orb_aes_data_pipe #(
    parameter NUM_KEY  = 1,
    parameter SELECT_W = 1
) (
    input  wire                    clk,
    input  wire                    adv_next,
    input  wire [           127:0] in_block,
    input  wire [           127:0] in_first_key,
    input  wire [    SELECT_W-1:0] in_select,
    input  wire                    in_k256,
    input  wire [NUM_KEY*1792-1:0] round_keys,
    output wire [           127:0] out_block
);

  wire [       127:0] state      [0:14];
  wire [SELECT_W-1:0] select     [0:14];
  wire                k256       [0:14];

  wire [       127:0] sub_state  [1:14];
  wire [SELECT_W-1:0] sub_select [1:14];
  wire                sub_k256   [1:14];

  reg  [       127:0] state_reg;
  reg  [SELECT_W-1:0] select_reg;
  reg                 k256_reg;
  wire [        14:0] adv_copy;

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

  // Add the first round key
  always @(posedge clk) begin
    if (adv_copy[0]) begin
      state_reg  <= in_block ^ in_first_key;
      select_reg <= in_select;
      k256_reg   <= in_k256;
    end
  end

  assign state[0]  = state_reg;
  assign select[0] = select_reg;
  assign k256[0]   = k256_reg;

  // Run fourteen rounds of two stages each
  genvar round, key;
  generate
    for (round = 1; round <= 14; round = round + 1) begin : gen_round
      wire [NUM_KEY*128-1:0] keys_of_round;

      for (key = 0; key < NUM_KEY; key = key + 1) begin : gen_key
        assign keys_of_round[key*128+:128] = round_keys[key*1792+128*(round-1)+:128];
      end

      orb_aes_round_sub #(
          .ROUND   (round),
          .SELECT_W(SELECT_W)
      ) sub_stage (
          .clk       (clk),
          .adv       (adv_copy[round]),
          .in_state  (state[round-1]),
          .in_select (select[round-1]),
          .in_k256   (k256[round-1]),
          .out_state (sub_state[round]),
          .out_select(sub_select[round]),
          .out_k256  (sub_k256[round])
      );

      orb_aes_round_mix #(
          .ROUND   (round),
          .NUM_KEY (NUM_KEY),
          .SELECT_W(SELECT_W)
      ) mix_stage (
          .clk       (clk),
          .adv       (adv_copy[round]),
          .in_state  (sub_state[round]),
          .in_select (sub_select[round]),
          .in_k256   (sub_k256[round]),
          .round_keys(keys_of_round),
          .out_state (state[round]),
          .out_select(select[round]),
          .out_k256  (k256[round])
      );
    end
  endgenerate

  assign out_block = state[14];

endmodule
